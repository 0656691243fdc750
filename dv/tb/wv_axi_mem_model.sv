// =============================================================================
// wv_axi_mem_model.sv : AXI4 slave memory model for testbenches
// =============================================================================

module wv_axi_mem_model #(
    parameter int unsigned ID_W   = 4,
    parameter int unsigned ADDR_W = 40,
    parameter int unsigned DATA_W = 128,
    parameter int unsigned MAX_RD = 16,
    parameter int unsigned MAX_WR = 8
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [    ID_W-1:0] s_axi_awid,
    input  logic [  ADDR_W-1:0] s_axi_awaddr,
    input  logic [         7:0] s_axi_awlen,
    input  logic [         2:0] s_axi_awsize,
    input  logic [         1:0] s_axi_awburst,
    input  logic                s_axi_awlock,
    input  logic [         3:0] s_axi_awcache,
    input  logic [         2:0] s_axi_awprot,
    input  logic                s_axi_awvalid,
    output logic                s_axi_awready,
    input  logic [  DATA_W-1:0] s_axi_wdata,
    input  logic [DATA_W/8-1:0] s_axi_wstrb,
    input  logic                s_axi_wlast,
    input  logic                s_axi_wvalid,
    output logic                s_axi_wready,
    output logic [    ID_W-1:0] s_axi_bid,
    output logic [         1:0] s_axi_bresp,
    output logic                s_axi_bvalid,
    input  logic                s_axi_bready,
    input  logic [    ID_W-1:0] s_axi_arid,
    input  logic [  ADDR_W-1:0] s_axi_araddr,
    input  logic [         7:0] s_axi_arlen,
    input  logic [         2:0] s_axi_arsize,
    input  logic [         1:0] s_axi_arburst,
    input  logic                s_axi_arlock,
    input  logic [         3:0] s_axi_arcache,
    input  logic [         2:0] s_axi_arprot,
    input  logic                s_axi_arvalid,
    output logic                s_axi_arready,
    output logic [    ID_W-1:0] s_axi_rid,
    output logic [  DATA_W-1:0] s_axi_rdata,
    output logic [         1:0] s_axi_rresp,
    output logic                s_axi_rlast,
    output logic                s_axi_rvalid,
    input  logic                s_axi_rready
);

  localparam int unsigned BEAT_BYTES = DATA_W / 8;
  localparam int unsigned IDS = 1 << ID_W;

  // ===========================================================================
  // Storage and settings
  // ===========================================================================
  byte unsigned storage                                             [longint unsigned];

  int unsigned  rd_lat_min = 4;
  int unsigned  rd_lat_max = 12;
  int unsigned  wr_lat_min = 2;
  int unsigned  wr_lat_max = 8;
  int unsigned  bp_ar = 0;  // percent of cycles each channel stalls
  int unsigned  bp_r = 0;
  int unsigned  bp_aw = 0;
  int unsigned  bp_w = 0;
  int unsigned  bp_b = 0;
  bit           reorder = 0;
  bit           apply_at_b = 0;
  bit           trace = 0;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;        // inclusive
    logic [1:0]      resp;
    bit              on_write;
  } err_range_t;
  err_range_t err_ranges[$];

  // Statistics for tests
  int unsigned rd_outstanding = 0;
  int unsigned wr_outstanding = 0;
  int unsigned rd_outstanding_max = 0;
  int unsigned wr_outstanding_max = 0;
  int unsigned ar_count = 0;
  int unsigned aw_count = 0;
  int unsigned r_beats = 0;
  int unsigned w_beats = 0;
  int unsigned b_count = 0;
  int unsigned w_owed_cycles = 0;
  int unsigned aw_one_beat[IDS];
  int unsigned protocol_errors = 0;

  initial begin
    int unsigned value;
    if ($value$plusargs("mem_rd_lat_min=%d", value)) rd_lat_min = value;
    if ($value$plusargs("mem_rd_lat_max=%d", value)) rd_lat_max = value;
    if ($value$plusargs("mem_wr_lat_min=%d", value)) wr_lat_min = value;
    if ($value$plusargs("mem_wr_lat_max=%d", value)) wr_lat_max = value;
    if ($value$plusargs("mem_bp=%d", value)) begin
      bp_ar = value;
      bp_r  = value;
      bp_aw = value;
      bp_w  = value;
      bp_b  = value;
    end
    if ($test$plusargs("mem_reorder")) reorder = 1;
    if ($test$plusargs("mem_apply_at_b")) apply_at_b = 1;
    if ($test$plusargs("mem_trace")) trace = 1;
  end

  // ===========================================================================
  // Backdoor and setting tasks
  // ===========================================================================
  function automatic byte unsigned read_byte(longint unsigned addr);
    if (storage.exists(addr)) return storage[addr];
    return byte'(addr ^ (addr >> 8) ^ 8'h5a);  // unwritten bytes read a fixed pattern
  endfunction

  function automatic void write_byte(longint unsigned addr, byte unsigned value);
    storage[addr] = value;
  endfunction

  task automatic write_bytes(longint unsigned addr, byte unsigned bytes[]);
    foreach (bytes[i]) storage[addr+i] = bytes[i];
  endtask

  task automatic set_latency(int unsigned rd_min, int unsigned rd_max, int unsigned wr_min,
                             int unsigned wr_max);
    rd_lat_min = rd_min;
    rd_lat_max = rd_max;
    wr_lat_min = wr_min;
    wr_lat_max = wr_max;
  endtask

  task automatic set_backpressure(int unsigned ar, int unsigned r, int unsigned aw, int unsigned w,
                                  int unsigned b);
    bp_ar = ar;
    bp_r  = r;
    bp_aw = aw;
    bp_w  = w;
    bp_b  = b;
  endtask

  task automatic set_reorder(bit on);
    reorder = on;
  endtask

  task automatic set_apply_at_b(bit on);
    apply_at_b = on;
  endtask

  task automatic add_error(longint unsigned lo, longint unsigned hi, logic [1:0] resp,
                           bit on_write);
    err_ranges.push_back('{lo: lo, hi: hi, resp: resp, on_write: on_write});
  endtask

  task automatic clear_errors();
    err_ranges.delete();
  endtask

  // One hex byte per line
  task automatic load_file(string name, longint unsigned addr);
    int fd;
    int unsigned value;
    fd = $fopen(name, "r");
    if (fd == 0) begin
      $error("mem model: cannot open %s", name);
      return;
    end
    while ($fscanf(
        fd, "%h", value
    ) == 1) begin
      storage[addr] = byte'(value);
      addr++;
    end
    $fclose(fd);
  endtask

  task automatic dump_file(string name, longint unsigned addr, int unsigned bytes);
    int fd;
    fd = $fopen(name, "w");
    if (fd == 0) begin
      $error("mem model: cannot open %s", name);
      return;
    end
    for (int unsigned i = 0; i < bytes; i++) $fdisplay(fd, "%02x", read_byte(addr + i));
    $fclose(fd);
  endtask

  function automatic logic [1:0] range_resp(longint unsigned addr, int unsigned bytes,
                                            bit on_write);
    foreach (err_ranges[i]) begin
      if (err_ranges[i].on_write == on_write && addr <= err_ranges[i].hi &&
          addr + bytes - 1 >= err_ranges[i].lo)
        return err_ranges[i].resp;
    end
    return 2'b00;
  endfunction

  function automatic bit stall(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic int unsigned latency(int unsigned lo, int unsigned hi);
    return (hi > lo) ? $urandom_range(hi, lo) : lo;
  endfunction

  // ===========================================================================
  // Burst checks at AR and AW
  // ===========================================================================
  function automatic void check_burst(string chan, longint unsigned addr, int unsigned len,
                                      logic [2:0] size, logic [1:0] burst);
    if ((addr % 4096) + (len + 1) * BEAT_BYTES > 4096) begin
      protocol_errors++;
      $error("mem model: %s burst at %h len %0d crosses 4 KB", chan, addr, len + 1);
    end
    if (len + 1 > 16 || size != 3'($clog2(
            BEAT_BYTES
        )) || burst != 2'b01 || addr % BEAT_BYTES != 0) begin
      protocol_errors++;
      $error("mem model: %s burst at %h len %0d size %0d burst %0d unsupported", chan, addr,
             len + 1, size, burst);
    end
  endfunction

  // ===========================================================================
  // Read side
  // ===========================================================================
  typedef struct {
    longint unsigned addr;
    int unsigned     len;
    int unsigned     beat;
    longint unsigned ready_at;
    longint unsigned seq;
    logic [1:0]      resp;
  } rd_burst_t;

  rd_burst_t       rd_q          [IDS][$];
  longint unsigned cycle = 0;
  longint unsigned seq = 0;
  int              r_id_cur = -1;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axi_arready <= 1'b0;
      s_axi_rvalid  <= 1'b0;
      s_axi_rid     <= '0;
      s_axi_rdata   <= '0;
      s_axi_rresp   <= '0;
      s_axi_rlast   <= 1'b0;
      for (int i = 0; i < IDS; i++) rd_q[i].delete();
      rd_outstanding = 0;
      r_id_cur = -1;
    end else begin
      // AR
      if (s_axi_arvalid && s_axi_arready) begin
        automatic rd_burst_t burst;
        check_burst("AR", s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst);
        burst.addr = s_axi_araddr;
        burst.len = s_axi_arlen;
        burst.beat = 0;
        burst.ready_at = cycle + latency(rd_lat_min, rd_lat_max);
        burst.seq = seq++;
        burst.resp = range_resp(s_axi_araddr, (s_axi_arlen + 1) * BEAT_BYTES, 0);
        rd_q[s_axi_arid].push_back(burst);
        if (trace)
          $display(
              "%0t mem model: read id %0d at %h, %0d beats",
              $time,
              s_axi_arid,
              burst.addr,
              burst.len + 1
          );
        rd_outstanding++;
        ar_count++;
        if (rd_outstanding > rd_outstanding_max) rd_outstanding_max = rd_outstanding;
        if (rd_outstanding > MAX_RD) begin
          protocol_errors++;
          $error("mem model: %0d reads outstanding", rd_outstanding);
        end
      end
      s_axi_arready <= !stall(bp_ar);

      // R
      if (s_axi_rvalid && s_axi_rready) begin
        r_beats++;
        rd_q[s_axi_rid][0].beat++;
        if (s_axi_rlast) begin
          void'(rd_q[s_axi_rid].pop_front());
          rd_outstanding--;
          r_id_cur = -1;
        end else if (reorder) begin
          r_id_cur = -1;  // beats of another ID may come in between
        end
      end
      if (!s_axi_rvalid || s_axi_rready) begin
        automatic int pick;
        pick = r_id_cur;
        if (pick < 0) begin
          automatic longint unsigned best;
          automatic int ready_ids[$];
          best = '1;
          for (int i = 0; i < IDS; i++) begin
            if (rd_q[i].size() != 0 && rd_q[i][0].ready_at <= cycle) begin
              ready_ids.push_back(i);
              if (rd_q[i][0].seq < best) begin
                best = rd_q[i][0].seq;
                pick = i;
              end
            end
          end
          // In order mode the oldest burst waits for its own latency
          if (!reorder && pick >= 0) begin
            for (int i = 0; i < IDS; i++) begin
              if (rd_q[i].size() != 0 && rd_q[i][0].seq < best) pick = -1;
            end
          end
          if (reorder && ready_ids.size() != 0)
            pick = ready_ids[$urandom_range(ready_ids.size()-1)];
        end
        if (pick >= 0 && !stall(bp_r)) begin
          automatic rd_burst_t burst;
          automatic logic [DATA_W-1:0] data;
          burst = rd_q[pick][0];
          for (int b = 0; b < BEAT_BYTES; b++)
          data[b*8+:8] = read_byte(burst.addr + burst.beat * BEAT_BYTES + b);
          s_axi_rvalid <= 1'b1;
          s_axi_rid    <= ID_W'(pick);
          s_axi_rdata  <= data;
          s_axi_rresp  <= burst.resp;
          s_axi_rlast  <= (burst.beat == burst.len);
          r_id_cur = pick;
        end else begin
          s_axi_rvalid <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Write side
  // ===========================================================================
  typedef struct {
    int unsigned     id;
    longint unsigned addr;
    int unsigned     len;
    logic [1:0]      resp;
    longint unsigned taken;
  } aw_t;

  typedef struct {
    logic [DATA_W-1:0]   data;
    logic [DATA_W/8-1:0] strb;
    logic                last;
  } w_t;

  typedef struct {
    longint unsigned addr;
    longint unsigned ready_at;
    longint unsigned seq;
    logic [1:0]      resp;
    w_t              beats[$];
  } b_t;

  aw_t aw_q[  $];
  w_t  w_q [  $];
  b_t  b_q [IDS] [$];

  // Beats of handshaken AWs less W beats taken, negative while W runs ahead
  int  w_owed = 0;

  function automatic void apply_write(b_t entry);
    if (entry.resp != 2'b00) return;
    foreach (entry.beats[i]) begin
      for (int b = 0; b < BEAT_BYTES; b++) begin
        if (entry.beats[i].strb[b])
          storage[entry.addr+i*BEAT_BYTES+b] = entry.beats[i].data[b*8+:8];
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axi_awready <= 1'b0;
      s_axi_wready  <= 1'b0;
      s_axi_bvalid  <= 1'b0;
      s_axi_bid     <= '0;
      s_axi_bresp   <= '0;
      aw_q.delete();
      w_q.delete();
      for (int i = 0; i < IDS; i++) b_q[i].delete();
      wr_outstanding = 0;
      w_owed = 0;
    end else begin
      // W held through every burst already accepted
      // Only AWs taken in earlier cycles count, because the block may raise WVALID in the cycle
      // after the AW handshake. WREADY low is the memory's own stall and does not excuse a gap.
      if (w_owed > 0) begin
        w_owed_cycles++;
        if (!s_axi_wvalid) begin
          protocol_errors++;
          $error(
              "mem model: WVALID low in cycle %0d, beat %0d of %0d owed to AWID %0d at %h (AW in %0d)",
              cycle, w_q.size(), aw_q[0].len + 1, aw_q[0].id, aw_q[0].addr, aw_q[0].taken);
        end
      end

      // AW and W
      if (s_axi_awvalid && s_axi_awready) begin
        check_burst("AW", s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst);
        aw_q.push_back('{id: s_axi_awid, addr: s_axi_awaddr, len: s_axi_awlen,
                       resp: range_resp(s_axi_awaddr, (s_axi_awlen + 1) * BEAT_BYTES, 1),
                       taken: cycle});
        w_owed += int'(s_axi_awlen) + 1;
        if (s_axi_awlen == 0) aw_one_beat[s_axi_awid]++;
        wr_outstanding++;
        aw_count++;
        if (wr_outstanding > wr_outstanding_max) wr_outstanding_max = wr_outstanding;
        if (wr_outstanding > MAX_WR) begin
          protocol_errors++;
          $error("mem model: %0d writes outstanding", wr_outstanding);
        end
      end
      if (s_axi_wvalid && s_axi_wready) begin
        w_q.push_back('{data: s_axi_wdata, strb: s_axi_wstrb, last: s_axi_wlast});
        w_owed--;
        w_beats++;
      end
      s_axi_awready <= !stall(bp_aw);
      s_axi_wready  <= !stall(bp_w);

      // Pair each AW with its beats
      while (aw_q.size() != 0 && w_q.size() > aw_q[0].len) begin
        automatic b_t  entry;
        automatic aw_t aw;
        aw = aw_q.pop_front();
        if (trace)
          $display(
              "%0t mem model: write id %0d at %h, %0d beats", $time, aw.id, aw.addr, aw.len + 1
          );
        entry.addr = aw.addr;
        entry.resp = aw.resp;
        entry.seq = seq++;
        entry.ready_at = cycle + latency(wr_lat_min, wr_lat_max);
        for (int i = 0; i <= aw.len; i++) begin
          automatic w_t beat;
          beat = w_q.pop_front();
          if (beat.last != (i == aw.len)) begin
            protocol_errors++;
            $error("mem model: WLAST %0b on beat %0d of a %0d-beat burst", beat.last, i,
                   aw.len + 1);
          end
          entry.beats.push_back(beat);
        end
        if (!apply_at_b) apply_write(entry);
        b_q[aw.id].push_back(entry);
      end

      // B
      if (s_axi_bvalid && s_axi_bready) begin
        automatic b_t entry;
        entry = b_q[s_axi_bid].pop_front();
        if (apply_at_b) apply_write(entry);
        wr_outstanding--;
        b_count++;
      end
      if (!s_axi_bvalid || s_axi_bready) begin
        automatic int pick;
        automatic longint unsigned best;
        automatic int ready_ids[$];
        pick = -1;
        best = '1;
        for (int i = 0; i < IDS; i++) begin
          if (b_q[i].size() != 0 && b_q[i][0].ready_at <= cycle) begin
            ready_ids.push_back(i);
            if (b_q[i][0].seq < best) begin
              best = b_q[i][0].seq;
              pick = i;
            end
          end
        end
        if (reorder && ready_ids.size() != 0) pick = ready_ids[$urandom_range(ready_ids.size()-1)];
        if (pick >= 0 && !stall(bp_b)) begin
          s_axi_bvalid <= 1'b1;
          s_axi_bid    <= ID_W'(pick);
          s_axi_bresp  <= b_q[pick][0].resp;
        end else begin
          s_axi_bvalid <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Master-side stability
  // ===========================================================================
  ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid && $stable(
      {s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst}
  ));
  aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid && $stable(
      {s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst}
  ));
  w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid && $stable(
      {s_axi_wdata, s_axi_wstrb, s_axi_wlast}
  ));

endmodule : wv_axi_mem_model
