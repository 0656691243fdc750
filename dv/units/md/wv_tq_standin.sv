// =============================================================================
// wv_tq_standin.sv : behavioural stand-in for wv_tq, unit tests only
// =============================================================================

// Stand-in with the port list of the transform unit. It quantizes the
// residual per sample with a power-of-two step, 2 ** (1 + qindex / 64), and
// uses no transform. Its rate is made up from the levels and nz_ctx. The
// mode decision reference models exactly this.
module wv_tq
  import wv_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      fctl_tq_stop_i,
    input  logic                      md_tq_req_valid_i,
    output logic                      tq_md_req_ready_o,
    input  wv_tq_req_t                md_tq_req_i,
    input  logic                      md_tq_beat_valid_i,
    output logic                      tq_md_beat_ready_o,
    input  logic       [  31:0][ 7:0] md_tq_src_i,
    input  logic       [  31:0][ 7:0] md_tq_pred_i,
    output logic                      tq_md_rec_valid_o,
    input  logic                      md_tq_rec_ready_i,
    output logic       [  31:0][ 7:0] tq_md_rec_o,
    output logic                      tq_md_coef_valid_o,
    input  logic                      md_tq_coef_ready_i,
    output logic       [  31:0][15:0] tq_md_coef_o,
    output logic                      tq_md_rsp_valid_o,
    input  logic                      md_tq_rsp_ready_i,
    output wv_tq_rsp_t                tq_md_rsp_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                      fctl_tq_frame_start_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      tq_prob_cost_en_o,
    output logic       [   6:0]       tq_prob_cost_addr_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [1187:0]       prob_tq_cost_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  // The stand-in forms no rate, so it reads no costs
  assign tq_prob_cost_en_o   = 1'b0;
  assign tq_prob_cost_addr_o = '0;

  typedef struct {
    wv_tq_req_t  req;
    int unsigned beats;
    int unsigned done;
    int          eob;
    int          rate;
    longint      sse;
  } block_t;

  typedef struct {
    wv_tq_rsp_t rsp;
    longint     rec_seq;
  } rsp_t;

  block_t              open_q     [$];
  logic   [31:0][ 7:0] rec_q      [$];
  logic   [31:0][15:0] coef_q     [$];
  rsp_t                rsp_q      [$];
  longint              rec_pushed;
  longint              rec_popped;
  bit                  throttle;

  assign tq_md_req_ready_o  = rst_ni && (open_q.size() < 2);
  assign tq_md_beat_ready_o = rst_ni && (open_q.size() > 0) && !throttle && (rec_q.size() < 8);
  always_comb begin
    tq_md_rec_valid_o  = (rec_q.size() > 0);
    tq_md_rec_o        = '0;
    tq_md_coef_valid_o = (coef_q.size() > 0);
    tq_md_coef_o       = '0;
    tq_md_rsp_valid_o  = 1'b0;
    tq_md_rsp_o        = '0;
    if (rec_q.size() > 0) begin
      tq_md_rec_o = rec_q[0];
    end
    if (coef_q.size() > 0) begin
      tq_md_coef_o = coef_q[0];
    end
    if (rsp_q.size() > 0) begin
      tq_md_rsp_valid_o = (rec_popped >= rsp_q[0].rec_seq);
      tq_md_rsp_o       = rsp_q[0].rsp;
    end
  end

  function automatic int unsigned block_beats(input wv_tx_size_e tx);
    case (tx)
      TX_4X4:   return 1;
      TX_8X8:   return 2;
      TX_16X16: return 8;
      default:  return 32;
    endcase
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni || fctl_tq_stop_i) begin
      open_q.delete();
      rec_q.delete();
      coef_q.delete();
      rsp_q.delete();
      rec_pushed <= 0;
      rec_popped <= 0;
      throttle   <= 1'b0;
    end else begin
      throttle <= ($urandom_range(0, 3) == 0);
      if (tq_md_rsp_valid_o && md_tq_rsp_ready_i) begin
        void'(rsp_q.pop_front());
      end
      if (tq_md_rec_valid_o && md_tq_rec_ready_i) begin
        void'(rec_q.pop_front());
        rec_popped <= rec_popped + 1;
      end
      if (tq_md_coef_valid_o && md_tq_coef_ready_i) begin
        void'(coef_q.pop_front());
      end
      if (md_tq_req_valid_i && tq_md_req_ready_o) begin
        block_t blk;
        blk.req   = md_tq_req_i;
        blk.beats = block_beats(md_tq_req_i.tx_size);
        blk.done  = 0;
        blk.eob   = 0;
        blk.rate  = 64 + 1500 * int'(md_tq_req_i.nz_ctx);
        blk.sse   = 0;
        open_q.push_back(blk);
      end
      if (md_tq_beat_valid_i && tq_md_beat_ready_o) begin
        logic [31:0][ 7:0] rec;
        logic [31:0][15:0] coef;
        int                shift;
        int                lanes;
        shift = 1 + int'(open_q[0].req.qindex >> 6);
        lanes = (open_q[0].req.tx_size == TX_4X4) ? 16 : 32;
        rec   = '0;
        coef  = '0;
        for (int lane = 0; lane < lanes; lane++) begin
          int diff;
          int level;
          int value;
          diff = int'(md_tq_src_i[lane]) - int'(md_tq_pred_i[lane]);
          level = (diff >= 0) ? (diff >>> shift) : -((-diff) >>> shift);
          value = int'(md_tq_pred_i[lane]) + level * (1 << shift);
          value = (value < 0) ? 0 : (value > 255) ? 255 : value;
          rec[lane] = 8'(value);
          coef[lane] = 16'(level);
          if (level != 0) begin
            open_q[0].eob = int'(open_q[0].done) * 32 + lane + 1;
            open_q[0].rate += 128 + 16 * ((level < 0 ? -level : level) < 31 ? (level < 0 ? -level : level) : 31);
          end
          open_q[0].sse += longint'((int'(md_tq_src_i[lane]) - value) * (int'(md_tq_src_i[lane]) - value));
        end
        coef_q.push_back(coef);
        rec_q.push_back(rec);
        open_q[0].done++;
        if (open_q[0].done == open_q[0].beats) begin
          rsp_t rsp;
          rsp.rsp.tag  = open_q[0].req.tag;
          rsp.rsp.eob  = 11'(open_q[0].eob);
          rsp.rsp.sse  = 32'(open_q[0].sse);
          rsp.rsp.rate = 20'(open_q[0].rate);
          rsp.rec_seq  = rec_pushed + 1;
          rsp_q.push_back(rsp);
          void'(open_q.pop_front());
        end
        rec_pushed <= rec_pushed + 1;
      end
    end
  end

endmodule : wv_tq
