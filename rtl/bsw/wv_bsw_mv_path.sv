// =============================================================================
// wv_bsw_mv_path.sv : bins and probability addresses of a vector component
// =============================================================================

module wv_bsw_mv_path
  import wv_pkg::*;
  import wv_bsw_pkg::*;
#(
    parameter int unsigned READS_W = 5,
    parameter int unsigned BIN_MAX = 32
) (
    input  logic [           15:0] value_i,
    input  logic                   component_i,  // 0 row, 1 column
    input  logic [    READS_W-1:0] index_i,
    output logic [    READS_W-1:0] len_o,
    output logic [PROB_ADDR_W-1:0] addr_o,       // probability of bin index_i
    output logic [    BIN_MAX-1:0] bins_o        // bin k in bit k
);

  // ===========================================================================
  // Fields and path lengths
  // ===========================================================================
  wv_bsw_mv_t                          fields;
  logic                                class0;
  logic       [               2:0]     class_len;
  logic       [MV_CLASS_PATH-1:0][3:0] class_nodes;
  logic       [MV_CLASS_PATH-1:0]      class_bins;
  logic       [               1:0]     fp_len;
  logic       [               2:0]     fp_bins;
  logic       [               3:0]     int_len;
  logic       [               9:0]     int_mask;
  logic       [       BIN_MAX-1:0]     int_bins;
  logic       [       READS_W-1:0]     int_start;
  logic       [       READS_W-1:0]     fp_start;

  assign fields = mv_split(value_i);
  assign class0 = (fields.mv_class == 4'd0);
  assign int_len = class0 ? 4'd1 : fields.mv_class;

  always_comb begin
    mv_class_path(fields.mv_class, class_len, class_nodes, class_bins);
    leaf4_path(fields.fraction, fp_len, fp_bins);
  end

  assign int_start = READS_W'(1) + READS_W'(class_len);
  assign fp_start  = int_start + READS_W'(int_len);
  assign len_o     = fp_start + READS_W'(fp_len);

  // ===========================================================================
  // Bins: sign, class path, integer bits from bit 0, fraction path
  // ===========================================================================
  assign int_mask = ~(10'h3ff << fields.mv_class);
  assign int_bins = class0 ? BIN_MAX'(fields.integer_part[0]) :
      BIN_MAX'(fields.integer_part & int_mask);

  assign bins_o = BIN_MAX'(fields.sign) | (BIN_MAX'(class_bins) << 1) |
      (int_bins << int_start) | (BIN_MAX'(fp_bins) << fp_start);

  // ===========================================================================
  // Probability of one bin
  // ===========================================================================
  logic [           2:0] class_index;
  logic [   READS_W-1:0] int_index;
  logic [           1:0] fp_index;
  logic [PROB_ADDR_W-1:0] class_base;
  logic [PROB_ADDR_W-1:0] bits_base;
  logic [PROB_ADDR_W-1:0] class0_fp_base;
  logic [PROB_ADDR_W-1:0] fp_base;

  assign class_index = 3'(index_i - READS_W'(1));
  assign int_index   = index_i - int_start;
  assign fp_index    = 2'(index_i - fp_start);

  assign class_base = PROB_ADDR_W'(PROB_OFS_MV_CLASS) + (component_i ? 11'd10 : 11'd0);
  assign bits_base = PROB_ADDR_W'(PROB_OFS_MV_BITS) + (component_i ? 11'd10 : 11'd0);
  assign class0_fp_base = PROB_ADDR_W'(PROB_OFS_MV_CLASS0_FP) + (component_i ? 11'd6 : 11'd0) +
      (fields.integer_part[0] ? 11'd3 : 11'd0);
  assign fp_base = PROB_ADDR_W'(PROB_OFS_MV_FP) + (component_i ? 11'd3 : 11'd0);

  always_comb begin
    if (index_i == '0) begin
      addr_o = PROB_ADDR_W'(PROB_OFS_MV_SIGN) + PROB_ADDR_W'(component_i);
    end else if (index_i < int_start) begin
      addr_o = class_base + PROB_ADDR_W'(class_nodes[class_index]);
    end else if (index_i < fp_start) begin
      addr_o = class0 ? PROB_ADDR_W'(PROB_OFS_MV_CLASS0) + PROB_ADDR_W'(component_i) :
          bits_base + PROB_ADDR_W'(int_index);
    end else begin
      addr_o = (class0 ? class0_fp_base : fp_base) + PROB_ADDR_W'(fp_index);
    end
  end

endmodule : wv_bsw_mv_path
