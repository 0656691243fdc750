// =============================================================================
// wv_cmdq_formal.sv : proof harness for the descriptor queue
// =============================================================================

module wv_cmdq_formal
  import wv_pkg::*;
  import wv_ctrl_pkg::*;
(
    input logic                  clk_i,
    input logic                  push_i,
    input logic                  flush_i,
    input logic                  pop_i,
    input logic [DESC_PARTS-1:0] part_bits_i
);

  logic                          rst_n_q;
  logic     [    DESC_PARTS-1:0] part_bits_q;
  logic                          busy_q;
  wv_desc_t                      desc;
  logic                          busy;
  logic                          valid;
  logic                          word_valid;
  logic     [   DESC_PART_W-1:0] word_index;
  logic     [DESC_PART_BITS-1:0] word;
  logic                          word_last;
  logic     [  CMDQ_LEVEL_W-1:0] level;
  logic                          full;
  logic                          overflow;

  // Reset in the first cycle only
  initial rst_n_q = 1'b0;
  always_ff @(posedge clk_i) begin
    rst_n_q <= 1'b1;
  end

  // ===========================================================================
  // Descriptors
  // ===========================================================================
  // Each part carries one free bit, and the checker prints that bit alone.
  // Because every part of every push is chosen freely, a part read from the
  // wrong entry, a stale entry or the wrong place can differ from its print,
  // so one bit detects it as well as the whole word would.
  always_comb begin
    desc = '0;
    for (int part = 0; part < DESC_PARTS; part++) begin
      desc[part*DESC_PART_WORDS][0] = part_bits_i[part];
    end
  end

  always_ff @(posedge clk_i) begin
    part_bits_q <= part_bits_i;
    busy_q      <= busy;
  end

  // The register port holds off pushes and keeps its staging words while a
  // copy in runs
  always_comb begin
    if (rst_n_q) begin
      assume (!(busy && push_i));
      assume (!(busy && busy_q) || (part_bits_i == part_bits_q));
    end
  end

`ifdef CMDQ_REACH
  // The order proof reaches a whole read-out, a flush that drops a queued
  // descriptor and a read-out with two more queued
  always_comb begin
    if (rst_n_q) begin
      cover (word_last);
      cover (flush_i && (level != '0));
      cover (word_valid && (level == CMDQ_LEVEL_W'(2)));
    end
  end
`endif

`ifdef CMDQ_FULL
  // Written as an assertion that the run is expected to break: it fails when
  // a push is refused on a full queue, and its trace is the witness. Eight
  // copies in of twelve cycles each come first.
  always_comb begin
    if (rst_n_q) begin
      reach_push_refused : assert (!(full && overflow));
    end
  end
`endif
  wv_cmdq u_dut (
      .clk_i                 (clk_i),
      .rst_ni                (rst_n_q),
      .reg_cmdq_push_i       (push_i),
      .reg_cmdq_desc_i       (desc),
      .reg_cmdq_flush_i      (flush_i),
      .cmdq_reg_busy_o       (busy),
      .fctl_cmdq_pop_i       (pop_i),
      .cmdq_fctl_valid_o     (valid),
      .cmdq_fctl_word_valid_o(word_valid),
      .cmdq_fctl_word_index_o(word_index),
      .cmdq_fctl_word_o      (word),
      .cmdq_fctl_word_last_o (word_last),
      .cmdq_reg_level_o      (level),
      .cmdq_reg_full_o       (full),
      .cmdq_reg_ovf_o        (overflow)
  );

`ifdef CMDQ_ORDER
  // ===========================================================================
  // Lemmas for the induction
  // ===========================================================================
  // The RAM words of every queued descriptor, and the parts of the one being
  // read out whose read is not yet issued, still hold the bits the checker
  // printed, and the staging words match the print of the descriptor being
  // copied in. The words are named through the macro model, because the proof
  // must see the stored bits to close the induction over a queue that holds
  // a descriptor for any number of cycles.
  localparam int unsigned SEQ_W = $clog2(2 * CMDQ_DEPTH);

  logic             words_held;
  logic             staging_held;
  logic [SEQ_W-1:0] head;
  logic [SEQ_W-1:0] tail;
  logic             copying;
  logic [SEQ_W-1:0] copy_seq;
  logic [      3:0] copy_part;
  logic             reading;
  logic [SEQ_W-1:0] read_seq;
  logic [      3:0] read_part;

  assign head      = u_dut.u_wv_cmdq_formal_chk.head_q;
  assign tail      = u_dut.u_wv_cmdq_formal_chk.tail_q;
  assign copying   = u_dut.u_wv_cmdq_formal_chk.g_access.copy_q;
  assign copy_seq  = u_dut.u_wv_cmdq_formal_chk.g_access.copy_seq_q;
  assign copy_part = u_dut.u_wv_cmdq_formal_chk.g_access.copy_part_q;
  assign reading   = u_dut.u_wv_cmdq_formal_chk.g_access.read_q;
  assign read_seq  = u_dut.u_wv_cmdq_formal_chk.g_access.read_seq_q;
  assign read_part = u_dut.u_wv_cmdq_formal_chk.g_access.read_part_q;

  // Entries are walked by number, so every RAM word is named by a constant
  // address. The queued descriptors sit in line from the read pointer, as
  // the checker proves, and the one being read out sits just behind it.
  // Each 64-word macro row holds four entries.
  logic [2:0] read_ptr;

  assign read_ptr = u_dut.rd_ptr_q;

  always_comb begin
    logic [      2:0] place;
    logic [SEQ_W-1:0] seq;
    int               addr;
    logic             word;
    words_held = 1'b1;
    for (int entry = 0; entry < CMDQ_DEPTH; entry++) begin
      place = 3'(3'(entry) - read_ptr);
      seq   = SEQ_W'(head + SEQ_W'(place));
      for (int part = 0; part < DESC_PARTS; part++) begin
        addr = entry * 16 + part;
        if (addr < 64) begin
          word = u_dut.u_ram.g_macros.g_row[0].g_col[0].u_macro.mem[addr][0];
        end else begin
          word = u_dut.u_ram.g_macros.g_row[1].g_col[0].u_macro.mem[addr-64][0];
        end
        if ((SEQ_W'(place) < SEQ_W'(tail - head))
            && !(copying && (seq == copy_seq) && (4'(part) >= copy_part))
            && (word != u_dut.u_wv_cmdq_formal_chk.g_order.print_q[seq][part])) begin
          words_held = 1'b0;
        end
        if (reading && (place == 3'd7) && (4'(part) >= read_part)
            && (word != u_dut.u_wv_cmdq_formal_chk.g_order.print_q[read_seq][part])) begin
          words_held = 1'b0;
        end
      end
    end
  end

  always_comb begin
    staging_held = 1'b1;
    for (int part = 0; part < DESC_PARTS; part++) begin
      if (copying && (copy_part != '0)
          && (part_bits_i[part] != u_dut.u_wv_cmdq_formal_chk.g_order.print_q[copy_seq][part])) begin
        staging_held = 1'b0;
      end
    end
  end

  // The order tracker follows the RAM reads one cycle behind, and a print is
  // taken in the first cycle of its copy in
  logic             out_busy;
  logic [SEQ_W-1:0] out_seq;
  logic [      3:0] out_part;
  logic             out_gap;
  logic             capturing;
  logic [SEQ_W-1:0] capture_seq;
  logic             tracker_in_step;

  assign out_busy    = u_dut.u_wv_cmdq_formal_chk.g_order.out_busy_q;
  assign out_seq     = u_dut.u_wv_cmdq_formal_chk.g_order.out_seq_q;
  assign out_part    = u_dut.u_wv_cmdq_formal_chk.g_order.out_part_q;
  assign out_gap     = u_dut.u_wv_cmdq_formal_chk.g_order.gap_q;
  assign capturing   = u_dut.u_wv_cmdq_formal_chk.g_order.capture_q;
  assign capture_seq = u_dut.u_wv_cmdq_formal_chk.g_order.capture_seq_q;

  always_comb begin
    if (reading && (read_part == '0)) begin
      tracker_in_step = out_busy && (out_seq == read_seq) && (out_part == '0) && !word_valid;
    end else if (reading) begin
      tracker_in_step = out_busy && (out_seq == read_seq) && word_valid
          && (out_part == 4'(read_part - 1'b1));
    end else begin
      tracker_in_step = (out_busy == word_valid)
          && (!word_valid || ((out_seq == read_seq) && (out_part == 4'(DESC_PARTS - 1))));
    end
  end

  // Pushes since the last pop. A copy in and a read-out both take twelve
  // cycles, so one read-out sees at most one push, and the sequence numbers
  // in use never wrap onto the one being read out.
  logic       accepted;
  logic       popped;
  logic [1:0] pushes_q;
  logic       out_any;

  assign accepted = u_dut.u_wv_cmdq_formal_chk.accepted;
  assign popped   = u_dut.u_wv_cmdq_formal_chk.popped;
  assign out_any  = reading || word_valid;

  always_ff @(posedge clk_i) begin
    if (!rst_n_q) begin
      pushes_q <= '0;
    end else if (popped) begin
      pushes_q <= 2'(accepted);
    end else if (accepted && (pushes_q != 2'd3)) begin
      pushes_q <= pushes_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_n_q) begin
      cmdq_one_push_a_read : assert (!out_any || (pushes_q <= 2'd1));
      cmdq_push_behind_read :
      assert (!reading || (pushes_q == '0) || (copying && (copy_part <= read_part)));
      cmdq_read_seq_behind :
      assert (!out_any || (SEQ_W'(tail - read_seq - 1'b1) < SEQ_W'(4'd8 + 4'(pushes_q))));
      cmdq_copy_not_read : assert (!(out_any && copying) || (copy_seq != read_seq));
    end
  end

  always_comb begin
    if (rst_n_q) begin
      cmdq_words_held : assert (words_held);
      cmdq_staging_held : assert (staging_held);
      cmdq_tracker_in_step : assert (tracker_in_step);
      cmdq_gap_first : assert (!out_gap || (reading && (read_part == 4'd1)));
      cmdq_capture_first : assert (capturing == (copying && (copy_part == '0)));
      cmdq_capture_seq : assert (!capturing || (capture_seq == copy_seq));
      cmdq_parts_in_range :
      assert ((!reading || (read_part < 4'(DESC_PARTS)))
          && (!copying || (copy_part < 4'(DESC_PARTS))) && (!out_busy || (out_part < 4'(DESC_PARTS))));
    end
  end
`endif

endmodule : wv_cmdq_formal

// The full run only shows a state, so it leaves the checker out
`ifndef CMDQ_FULL
bind wv_cmdq wv_cmdq_formal_chk #(.PRINT_W(1)) u_wv_cmdq_formal_chk (.*);
`endif
