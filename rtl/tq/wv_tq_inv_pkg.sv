// =============================================================================
// wv_tq_inv_pkg.sv : decoder inverse transforms split into pipeline stages
// =============================================================================

package wv_tq_inv_pkg;

  import wv_pkg::*;

  // Every intermediate is 32-bit two's complement and wraps like the decoder.
  typedef logic signed [31:0] word_t;
  typedef word_t vec_t[32];

  // Even stages multiply, odd stages add. The DCT keeps each value of the
  // butterfly network at its own index, so that the even half of a length is
  // the next shorter length run on the same stages.
  localparam int unsigned INV_STAGES = 8;

  // The ADST adds its rounding constant to one operand in the multiply stage
  // before, so that the add stages hold a two-operand sum and a shift. The
  // result is the same in 32-bit arithmetic.
  localparam word_t HALF = 32'sd8192;

  // A multiply stage is split in two pipeline stages. The first forms two
  // terms of each output, which the second adds and rounds where the stage
  // rounds. Add stages leave their second term at zero.
  typedef logic [31:0][31:0] lanes_t;

  // Add stages subtract by inverting an operand and adding the carry, so
  // that the terms need no adder, and the ADST's shifts without rounding
  // are marked in shift.
  typedef struct packed {
    lanes_t           x;
    lanes_t           y;
    logic [31:0][1:0] carry;
    logic [31:0]      round;
    logic [31:0]      shift;
  } inv_part_t;

  function automatic inv_part_t pass_through(vec_t s);
    inv_part_t p;
    p = '0;
    for (int k = 0; k < 32; k++) begin
      p.x[k] = s[k];
    end
    return p;
  endfunction

  // ===========================================================================
  // DCT
  // ===========================================================================
  function automatic inv_part_t idct4_stage(int unsigned stage, vec_t s);
    inv_part_t p;
    p = pass_through(s);
    case (stage)
      0: begin
        p.x[0] = s[0] * 32'sd11585;
        p.y[0] = s[2] * 32'sd11585;
        p.round[0] = 1'b1;
        p.x[1] = s[0] * 32'sd11585;
        p.y[1] = -(s[2] * 32'sd11585);
        p.round[1] = 1'b1;
        p.x[2] = s[1] * 32'sd6270;
        p.y[2] = -(s[3] * 32'sd15137);
        p.round[2] = 1'b1;
        p.x[3] = s[1] * 32'sd15137;
        p.y[3] = s[3] * 32'sd6270;
        p.round[3] = 1'b1;
      end
      1: begin
        p.x[0] = s[0];
        p.y[0] = s[3];
        p.carry[0] = 2'd0;
        p.shift[0] = 1'b0;
        p.x[1] = s[1];
        p.y[1] = s[2];
        p.carry[1] = 2'd0;
        p.shift[1] = 1'b0;
        p.x[2] = s[1];
        p.y[2] = ~s[2];
        p.carry[2] = 2'd1;
        p.shift[2] = 1'b0;
        p.x[3] = s[0];
        p.y[3] = ~s[3];
        p.carry[3] = 2'd1;
        p.shift[3] = 1'b0;
      end
      default: ;
    endcase
    return p;
  endfunction

  // Split the natural input order into even inputs first, odd inputs after
  function automatic vec_t even_first(vec_t s, int unsigned n_pts);
    vec_t r;
    r = s;
    for (int k = 0; k < 16; k++) begin
      if (k < n_pts / 2) begin
        r[k] = s[2*k];
      end
    end
    return r;
  endfunction

  function automatic inv_part_t idct8_stage(int unsigned stage, vec_t s);
    vec_t even;
    inv_part_t p;
    even = (stage == 0) ? even_first(s, 8) : s;
    p = idct4_stage(stage, even);
    case (stage)
      0: begin
        p.x[4] = s[1] * 32'sd3196;
        p.y[4] = -(s[7] * 32'sd16069);
        p.round[4] = 1'b1;
        p.x[5] = s[5] * 32'sd13623;
        p.y[5] = -(s[3] * 32'sd9102);
        p.round[5] = 1'b1;
        p.x[6] = s[5] * 32'sd9102;
        p.y[6] = s[3] * 32'sd13623;
        p.round[6] = 1'b1;
        p.x[7] = s[1] * 32'sd16069;
        p.y[7] = s[7] * 32'sd3196;
        p.round[7] = 1'b1;
      end
      1: begin
        p.x[4] = s[4];
        p.y[4] = s[5];
        p.carry[4] = 2'd0;
        p.shift[4] = 1'b0;
        p.x[5] = s[4];
        p.y[5] = ~s[5];
        p.carry[5] = 2'd1;
        p.shift[5] = 1'b0;
        p.x[6] = s[7];
        p.y[6] = ~s[6];
        p.carry[6] = 2'd1;
        p.shift[6] = 1'b0;
        p.x[7] = s[7];
        p.y[7] = s[6];
        p.carry[7] = 2'd0;
        p.shift[7] = 1'b0;
      end
      2: begin
        p.x[5] = s[6] * 32'sd11585;
        p.y[5] = -(s[5] * 32'sd11585);
        p.round[5] = 1'b1;
        p.x[6] = s[6] * 32'sd11585;
        p.y[6] = s[5] * 32'sd11585;
        p.round[6] = 1'b1;
      end
      3: begin
        for (int k = 0; k < 4; k++) begin
          p.x[k] = s[k];
          p.y[k] = s[7-k];
          p.carry[k] = 2'd0;
          p.shift[k] = 1'b0;
          p.x[7-k] = s[k];
          p.y[7-k] = ~s[7-k];
          p.carry[7-k] = 2'd1;
          p.shift[7-k] = 1'b0;
        end
      end
      default: ;
    endcase
    return p;
  endfunction

  function automatic inv_part_t idct16_stage(int unsigned stage, vec_t s);
    vec_t even;
    inv_part_t p;
    even = (stage == 0) ? even_first(s, 16) : s;
    p = idct8_stage(stage, even);
    case (stage)
      0: begin
        p.x[8] = s[1] * 32'sd1606;
        p.y[8] = -(s[15] * 32'sd16305);
        p.round[8] = 1'b1;
        p.x[15] = s[1] * 32'sd16305;
        p.y[15] = s[15] * 32'sd1606;
        p.round[15] = 1'b1;
        p.x[9] = s[9] * 32'sd12665;
        p.y[9] = -(s[7] * 32'sd10394);
        p.round[9] = 1'b1;
        p.x[14] = s[9] * 32'sd10394;
        p.y[14] = s[7] * 32'sd12665;
        p.round[14] = 1'b1;
        p.x[10] = s[5] * 32'sd7723;
        p.y[10] = -(s[11] * 32'sd14449);
        p.round[10] = 1'b1;
        p.x[13] = s[5] * 32'sd14449;
        p.y[13] = s[11] * 32'sd7723;
        p.round[13] = 1'b1;
        p.x[11] = s[13] * 32'sd15679;
        p.y[11] = -(s[3] * 32'sd4756);
        p.round[11] = 1'b1;
        p.x[12] = s[13] * 32'sd4756;
        p.y[12] = s[3] * 32'sd15679;
        p.round[12] = 1'b1;
      end
      1: begin
        p.x[8] = s[8];
        p.y[8] = s[9];
        p.carry[8] = 2'd0;
        p.shift[8] = 1'b0;
        p.x[9] = s[8];
        p.y[9] = ~s[9];
        p.carry[9] = 2'd1;
        p.shift[9] = 1'b0;
        p.x[10] = s[11];
        p.y[10] = ~s[10];
        p.carry[10] = 2'd1;
        p.shift[10] = 1'b0;
        p.x[11] = s[11];
        p.y[11] = s[10];
        p.carry[11] = 2'd0;
        p.shift[11] = 1'b0;
        p.x[12] = s[12];
        p.y[12] = s[13];
        p.carry[12] = 2'd0;
        p.shift[12] = 1'b0;
        p.x[13] = s[12];
        p.y[13] = ~s[13];
        p.carry[13] = 2'd1;
        p.shift[13] = 1'b0;
        p.x[14] = s[15];
        p.y[14] = ~s[14];
        p.carry[14] = 2'd1;
        p.shift[14] = 1'b0;
        p.x[15] = s[15];
        p.y[15] = s[14];
        p.carry[15] = 2'd0;
        p.shift[15] = 1'b0;
      end
      2: begin
        p.x[9] = s[14] * 32'sd6270;
        p.y[9] = -(s[9] * 32'sd15137);
        p.round[9] = 1'b1;
        p.x[14] = s[14] * 32'sd15137;
        p.y[14] = s[9] * 32'sd6270;
        p.round[14] = 1'b1;
        p.x[10] = -(s[13] * 32'sd15137);
        p.y[10] = -(s[10] * 32'sd6270);
        p.round[10] = 1'b1;
        p.x[13] = s[13] * 32'sd6270;
        p.y[13] = -(s[10] * 32'sd15137);
        p.round[13] = 1'b1;
      end
      3: begin
        p.x[8] = s[8];
        p.y[8] = s[11];
        p.carry[8] = 2'd0;
        p.shift[8] = 1'b0;
        p.x[9] = s[9];
        p.y[9] = s[10];
        p.carry[9] = 2'd0;
        p.shift[9] = 1'b0;
        p.x[10] = s[9];
        p.y[10] = ~s[10];
        p.carry[10] = 2'd1;
        p.shift[10] = 1'b0;
        p.x[11] = s[8];
        p.y[11] = ~s[11];
        p.carry[11] = 2'd1;
        p.shift[11] = 1'b0;
        p.x[12] = s[15];
        p.y[12] = ~s[12];
        p.carry[12] = 2'd1;
        p.shift[12] = 1'b0;
        p.x[13] = s[14];
        p.y[13] = ~s[13];
        p.carry[13] = 2'd1;
        p.shift[13] = 1'b0;
        p.x[14] = s[14];
        p.y[14] = s[13];
        p.carry[14] = 2'd0;
        p.shift[14] = 1'b0;
        p.x[15] = s[15];
        p.y[15] = s[12];
        p.carry[15] = 2'd0;
        p.shift[15] = 1'b0;
      end
      4: begin
        p.x[10] = s[13] * 32'sd11585;
        p.y[10] = -(s[10] * 32'sd11585);
        p.round[10] = 1'b1;
        p.x[13] = s[13] * 32'sd11585;
        p.y[13] = s[10] * 32'sd11585;
        p.round[13] = 1'b1;
        p.x[11] = s[12] * 32'sd11585;
        p.y[11] = -(s[11] * 32'sd11585);
        p.round[11] = 1'b1;
        p.x[12] = s[12] * 32'sd11585;
        p.y[12] = s[11] * 32'sd11585;
        p.round[12] = 1'b1;
      end
      5: begin
        for (int k = 0; k < 8; k++) begin
          p.x[k] = s[k];
          p.y[k] = s[15-k];
          p.carry[k] = 2'd0;
          p.shift[k] = 1'b0;
          p.x[15-k] = s[k];
          p.y[15-k] = ~s[15-k];
          p.carry[15-k] = 2'd1;
          p.shift[15-k] = 1'b0;
        end
      end
      default: ;
    endcase
    return p;
  endfunction

  function automatic inv_part_t idct32_stage(int unsigned stage, vec_t s);
    vec_t even;
    inv_part_t p;
    even = (stage == 0) ? even_first(s, 32) : s;
    p = idct16_stage(stage, even);
    case (stage)
      0: begin
        p.x[16] = s[1] * 32'sd804;
        p.y[16] = -(s[31] * 32'sd16364);
        p.round[16] = 1'b1;
        p.x[31] = s[1] * 32'sd16364;
        p.y[31] = s[31] * 32'sd804;
        p.round[31] = 1'b1;
        p.x[17] = s[17] * 32'sd12140;
        p.y[17] = -(s[15] * 32'sd11003);
        p.round[17] = 1'b1;
        p.x[30] = s[17] * 32'sd11003;
        p.y[30] = s[15] * 32'sd12140;
        p.round[30] = 1'b1;
        p.x[18] = s[9] * 32'sd7005;
        p.y[18] = -(s[23] * 32'sd14811);
        p.round[18] = 1'b1;
        p.x[29] = s[9] * 32'sd14811;
        p.y[29] = s[23] * 32'sd7005;
        p.round[29] = 1'b1;
        p.x[19] = s[25] * 32'sd15426;
        p.y[19] = -(s[7] * 32'sd5520);
        p.round[19] = 1'b1;
        p.x[28] = s[25] * 32'sd5520;
        p.y[28] = s[7] * 32'sd15426;
        p.round[28] = 1'b1;
        p.x[20] = s[5] * 32'sd3981;
        p.y[20] = -(s[27] * 32'sd15893);
        p.round[20] = 1'b1;
        p.x[27] = s[5] * 32'sd15893;
        p.y[27] = s[27] * 32'sd3981;
        p.round[27] = 1'b1;
        p.x[21] = s[21] * 32'sd14053;
        p.y[21] = -(s[11] * 32'sd8423);
        p.round[21] = 1'b1;
        p.x[26] = s[21] * 32'sd8423;
        p.y[26] = s[11] * 32'sd14053;
        p.round[26] = 1'b1;
        p.x[22] = s[13] * 32'sd9760;
        p.y[22] = -(s[19] * 32'sd13160);
        p.round[22] = 1'b1;
        p.x[25] = s[13] * 32'sd13160;
        p.y[25] = s[19] * 32'sd9760;
        p.round[25] = 1'b1;
        p.x[23] = s[29] * 32'sd16207;
        p.y[23] = -(s[3] * 32'sd2404);
        p.round[23] = 1'b1;
        p.x[24] = s[29] * 32'sd2404;
        p.y[24] = s[3] * 32'sd16207;
        p.round[24] = 1'b1;
      end
      1: begin
        p.x[16] = s[16];
        p.y[16] = s[17];
        p.carry[16] = 2'd0;
        p.shift[16] = 1'b0;
        p.x[17] = s[16];
        p.y[17] = ~s[17];
        p.carry[17] = 2'd1;
        p.shift[17] = 1'b0;
        p.x[18] = s[19];
        p.y[18] = ~s[18];
        p.carry[18] = 2'd1;
        p.shift[18] = 1'b0;
        p.x[19] = s[19];
        p.y[19] = s[18];
        p.carry[19] = 2'd0;
        p.shift[19] = 1'b0;
        p.x[20] = s[20];
        p.y[20] = s[21];
        p.carry[20] = 2'd0;
        p.shift[20] = 1'b0;
        p.x[21] = s[20];
        p.y[21] = ~s[21];
        p.carry[21] = 2'd1;
        p.shift[21] = 1'b0;
        p.x[22] = s[23];
        p.y[22] = ~s[22];
        p.carry[22] = 2'd1;
        p.shift[22] = 1'b0;
        p.x[23] = s[23];
        p.y[23] = s[22];
        p.carry[23] = 2'd0;
        p.shift[23] = 1'b0;
        p.x[24] = s[24];
        p.y[24] = s[25];
        p.carry[24] = 2'd0;
        p.shift[24] = 1'b0;
        p.x[25] = s[24];
        p.y[25] = ~s[25];
        p.carry[25] = 2'd1;
        p.shift[25] = 1'b0;
        p.x[26] = s[27];
        p.y[26] = ~s[26];
        p.carry[26] = 2'd1;
        p.shift[26] = 1'b0;
        p.x[27] = s[27];
        p.y[27] = s[26];
        p.carry[27] = 2'd0;
        p.shift[27] = 1'b0;
        p.x[28] = s[28];
        p.y[28] = s[29];
        p.carry[28] = 2'd0;
        p.shift[28] = 1'b0;
        p.x[29] = s[28];
        p.y[29] = ~s[29];
        p.carry[29] = 2'd1;
        p.shift[29] = 1'b0;
        p.x[30] = s[31];
        p.y[30] = ~s[30];
        p.carry[30] = 2'd1;
        p.shift[30] = 1'b0;
        p.x[31] = s[31];
        p.y[31] = s[30];
        p.carry[31] = 2'd0;
        p.shift[31] = 1'b0;
      end
      2: begin
        p.x[17] = s[30] * 32'sd3196;
        p.y[17] = -(s[17] * 32'sd16069);
        p.round[17] = 1'b1;
        p.x[30] = s[30] * 32'sd16069;
        p.y[30] = s[17] * 32'sd3196;
        p.round[30] = 1'b1;
        p.x[18] = -(s[29] * 32'sd16069);
        p.y[18] = -(s[18] * 32'sd3196);
        p.round[18] = 1'b1;
        p.x[29] = s[29] * 32'sd3196;
        p.y[29] = -(s[18] * 32'sd16069);
        p.round[29] = 1'b1;
        p.x[21] = s[26] * 32'sd13623;
        p.y[21] = -(s[21] * 32'sd9102);
        p.round[21] = 1'b1;
        p.x[26] = s[26] * 32'sd9102;
        p.y[26] = s[21] * 32'sd13623;
        p.round[26] = 1'b1;
        p.x[22] = -(s[25] * 32'sd9102);
        p.y[22] = -(s[22] * 32'sd13623);
        p.round[22] = 1'b1;
        p.x[25] = s[25] * 32'sd13623;
        p.y[25] = -(s[22] * 32'sd9102);
        p.round[25] = 1'b1;
      end
      3: begin
        p.x[16] = s[16];
        p.y[16] = s[19];
        p.carry[16] = 2'd0;
        p.shift[16] = 1'b0;
        p.x[17] = s[17];
        p.y[17] = s[18];
        p.carry[17] = 2'd0;
        p.shift[17] = 1'b0;
        p.x[18] = s[17];
        p.y[18] = ~s[18];
        p.carry[18] = 2'd1;
        p.shift[18] = 1'b0;
        p.x[19] = s[16];
        p.y[19] = ~s[19];
        p.carry[19] = 2'd1;
        p.shift[19] = 1'b0;
        p.x[20] = s[23];
        p.y[20] = ~s[20];
        p.carry[20] = 2'd1;
        p.shift[20] = 1'b0;
        p.x[21] = s[22];
        p.y[21] = ~s[21];
        p.carry[21] = 2'd1;
        p.shift[21] = 1'b0;
        p.x[22] = s[22];
        p.y[22] = s[21];
        p.carry[22] = 2'd0;
        p.shift[22] = 1'b0;
        p.x[23] = s[23];
        p.y[23] = s[20];
        p.carry[23] = 2'd0;
        p.shift[23] = 1'b0;
        p.x[24] = s[24];
        p.y[24] = s[27];
        p.carry[24] = 2'd0;
        p.shift[24] = 1'b0;
        p.x[25] = s[25];
        p.y[25] = s[26];
        p.carry[25] = 2'd0;
        p.shift[25] = 1'b0;
        p.x[26] = s[25];
        p.y[26] = ~s[26];
        p.carry[26] = 2'd1;
        p.shift[26] = 1'b0;
        p.x[27] = s[24];
        p.y[27] = ~s[27];
        p.carry[27] = 2'd1;
        p.shift[27] = 1'b0;
        p.x[28] = s[31];
        p.y[28] = ~s[28];
        p.carry[28] = 2'd1;
        p.shift[28] = 1'b0;
        p.x[29] = s[30];
        p.y[29] = ~s[29];
        p.carry[29] = 2'd1;
        p.shift[29] = 1'b0;
        p.x[30] = s[30];
        p.y[30] = s[29];
        p.carry[30] = 2'd0;
        p.shift[30] = 1'b0;
        p.x[31] = s[31];
        p.y[31] = s[28];
        p.carry[31] = 2'd0;
        p.shift[31] = 1'b0;
      end
      4: begin
        p.x[18] = s[29] * 32'sd6270;
        p.y[18] = -(s[18] * 32'sd15137);
        p.round[18] = 1'b1;
        p.x[29] = s[29] * 32'sd15137;
        p.y[29] = s[18] * 32'sd6270;
        p.round[29] = 1'b1;
        p.x[19] = s[28] * 32'sd6270;
        p.y[19] = -(s[19] * 32'sd15137);
        p.round[19] = 1'b1;
        p.x[28] = s[28] * 32'sd15137;
        p.y[28] = s[19] * 32'sd6270;
        p.round[28] = 1'b1;
        p.x[20] = -(s[27] * 32'sd15137);
        p.y[20] = -(s[20] * 32'sd6270);
        p.round[20] = 1'b1;
        p.x[27] = s[27] * 32'sd6270;
        p.y[27] = -(s[20] * 32'sd15137);
        p.round[27] = 1'b1;
        p.x[21] = -(s[26] * 32'sd15137);
        p.y[21] = -(s[21] * 32'sd6270);
        p.round[21] = 1'b1;
        p.x[26] = s[26] * 32'sd6270;
        p.y[26] = -(s[21] * 32'sd15137);
        p.round[26] = 1'b1;
      end
      5: begin
        p.x[16] = s[16];
        p.y[16] = s[23];
        p.carry[16] = 2'd0;
        p.shift[16] = 1'b0;
        p.x[17] = s[17];
        p.y[17] = s[22];
        p.carry[17] = 2'd0;
        p.shift[17] = 1'b0;
        p.x[18] = s[18];
        p.y[18] = s[21];
        p.carry[18] = 2'd0;
        p.shift[18] = 1'b0;
        p.x[19] = s[19];
        p.y[19] = s[20];
        p.carry[19] = 2'd0;
        p.shift[19] = 1'b0;
        p.x[20] = s[19];
        p.y[20] = ~s[20];
        p.carry[20] = 2'd1;
        p.shift[20] = 1'b0;
        p.x[21] = s[18];
        p.y[21] = ~s[21];
        p.carry[21] = 2'd1;
        p.shift[21] = 1'b0;
        p.x[22] = s[17];
        p.y[22] = ~s[22];
        p.carry[22] = 2'd1;
        p.shift[22] = 1'b0;
        p.x[23] = s[16];
        p.y[23] = ~s[23];
        p.carry[23] = 2'd1;
        p.shift[23] = 1'b0;
        p.x[24] = s[31];
        p.y[24] = ~s[24];
        p.carry[24] = 2'd1;
        p.shift[24] = 1'b0;
        p.x[25] = s[30];
        p.y[25] = ~s[25];
        p.carry[25] = 2'd1;
        p.shift[25] = 1'b0;
        p.x[26] = s[29];
        p.y[26] = ~s[26];
        p.carry[26] = 2'd1;
        p.shift[26] = 1'b0;
        p.x[27] = s[28];
        p.y[27] = ~s[27];
        p.carry[27] = 2'd1;
        p.shift[27] = 1'b0;
        p.x[28] = s[28];
        p.y[28] = s[27];
        p.carry[28] = 2'd0;
        p.shift[28] = 1'b0;
        p.x[29] = s[29];
        p.y[29] = s[26];
        p.carry[29] = 2'd0;
        p.shift[29] = 1'b0;
        p.x[30] = s[30];
        p.y[30] = s[25];
        p.carry[30] = 2'd0;
        p.shift[30] = 1'b0;
        p.x[31] = s[31];
        p.y[31] = s[24];
        p.carry[31] = 2'd0;
        p.shift[31] = 1'b0;
      end
      6: begin
        p.x[20] = s[27] * 32'sd11585;
        p.y[20] = -(s[20] * 32'sd11585);
        p.round[20] = 1'b1;
        p.x[27] = s[27] * 32'sd11585;
        p.y[27] = s[20] * 32'sd11585;
        p.round[27] = 1'b1;
        p.x[21] = s[26] * 32'sd11585;
        p.y[21] = -(s[21] * 32'sd11585);
        p.round[21] = 1'b1;
        p.x[26] = s[26] * 32'sd11585;
        p.y[26] = s[21] * 32'sd11585;
        p.round[26] = 1'b1;
        p.x[22] = s[25] * 32'sd11585;
        p.y[22] = -(s[22] * 32'sd11585);
        p.round[22] = 1'b1;
        p.x[25] = s[25] * 32'sd11585;
        p.y[25] = s[22] * 32'sd11585;
        p.round[25] = 1'b1;
        p.x[23] = s[24] * 32'sd11585;
        p.y[23] = -(s[23] * 32'sd11585);
        p.round[23] = 1'b1;
        p.x[24] = s[24] * 32'sd11585;
        p.y[24] = s[23] * 32'sd11585;
        p.round[24] = 1'b1;
      end
      7: begin
        for (int k = 0; k < 16; k++) begin
          p.x[k] = s[k];
          p.y[k] = s[31-k];
          p.carry[k] = 2'd0;
          p.shift[k] = 1'b0;
          p.x[31-k] = s[k];
          p.y[31-k] = ~s[31-k];
          p.carry[31-k] = 2'd1;
          p.shift[31-k] = 1'b0;
        end
      end
      default: ;
    endcase
    return p;
  endfunction

  // ===========================================================================
  // ADST
  // ===========================================================================
  function automatic inv_part_t iadst4_stage(int unsigned stage, vec_t s);
    inv_part_t p;
    p = pass_through(s);
    case (stage)
      0: begin
        p.x[0] = 32'sd5283 * s[0] + 32'sd15212 * s[2];
        p.y[0] = 32'sd9929 * s[3];
        p.round[0] = 1'b0;
        p.x[1] = 32'sd9929 * s[0] - 32'sd5283 * s[2];
        p.y[1] = -(32'sd15212 * s[3]);
        p.round[1] = 1'b0;
        p.x[2] = 32'sd13377 * (s[0] - s[2]) + HALF;
        p.y[2] = 32'sd13377 * s[3];
        p.round[2] = 1'b0;
        p.x[3] = 32'sd13377 * s[1] + HALF;
        p.y[3] = '0;
        p.round[3] = 1'b0;
      end
      1: begin
        p.x[0] = s[0];
        p.y[0] = s[3];
        p.carry[0] = 2'd0;
        p.shift[0] = 1'b1;
        p.x[1] = s[1];
        p.y[1] = s[3];
        p.carry[1] = 2'd0;
        p.shift[1] = 1'b1;
        p.x[2] = s[2];
        p.y[2] = '0;
        p.carry[2] = 2'd0;
        p.shift[2] = 1'b1;
        p.x[3] = (s[0] + s[1] - s[3] + 32'sd16384) >>> 14;
      end
      default: ;
    endcase
    return p;
  endfunction

  function automatic inv_part_t iadst8_stage(int unsigned stage, vec_t s);
    inv_part_t p;
    p = pass_through(s);
    case (stage)
      0: begin
        p.x[0] = 32'sd16305 * s[7] + HALF;
        p.y[0] = 32'sd1606 * s[0];
        p.round[0] = 1'b0;
        p.x[1] = 32'sd1606 * s[7] + HALF;
        p.y[1] = -(32'sd16305 * s[0]);
        p.round[1] = 1'b0;
        p.x[2] = 32'sd14449 * s[5] + HALF;
        p.y[2] = 32'sd7723 * s[2];
        p.round[2] = 1'b0;
        p.x[3] = 32'sd7723 * s[5] + HALF;
        p.y[3] = -(32'sd14449 * s[2]);
        p.round[3] = 1'b0;
        p.x[4] = 32'sd10394 * s[3];
        p.y[4] = 32'sd12665 * s[4];
        p.round[4] = 1'b0;
        p.x[5] = 32'sd12665 * s[3];
        p.y[5] = -(32'sd10394 * s[4]);
        p.round[5] = 1'b0;
        p.x[6] = 32'sd4756 * s[1];
        p.y[6] = 32'sd15679 * s[6];
        p.round[6] = 1'b0;
        p.x[7] = 32'sd15679 * s[1];
        p.y[7] = -(32'sd4756 * s[6]);
        p.round[7] = 1'b0;
      end
      1: begin
        for (int k = 0; k < 4; k++) begin
          p.x[k] = s[k];
          p.y[k] = s[k+4];
          p.carry[k] = 2'd0;
          p.shift[k] = 1'b1;
          p.x[k+4] = s[k];
          p.y[k+4] = ~s[k+4];
          p.carry[k+4] = 2'd1;
          p.shift[k+4] = 1'b1;
        end
      end
      2: begin
        p.x[4] = 32'sd15137 * s[4] + HALF;
        p.y[4] = 32'sd6270 * s[5];
        p.round[4] = 1'b0;
        p.x[5] = 32'sd6270 * s[4] + HALF;
        p.y[5] = -(32'sd15137 * s[5]);
        p.round[5] = 1'b0;
        p.x[6] = 32'sd15137 * s[7];
        p.y[6] = -(32'sd6270 * s[6]);
        p.round[6] = 1'b0;
        p.x[7] = 32'sd6270 * s[7];
        p.y[7] = 32'sd15137 * s[6];
        p.round[7] = 1'b0;
      end
      3: begin
        // outputs 0, 1, 6, 7 are final, slots 2 to 5 hold v2, v3, v6, v7
        p.x[0] = s[0];
        p.y[0] = s[2];
        p.carry[0] = 2'd0;
        p.shift[0] = 1'b0;
        p.x[7] = ~s[1];
        p.y[7] = ~s[3];
        p.carry[7] = 2'd2;
        p.shift[7] = 1'b0;
        p.x[2] = s[0];
        p.y[2] = ~s[2];
        p.carry[2] = 2'd1;
        p.shift[2] = 1'b0;
        p.x[3] = s[1];
        p.y[3] = ~s[3];
        p.carry[3] = 2'd1;
        p.shift[3] = 1'b0;
        p.x[1] = s[4];
        p.y[1] = s[6];
        p.carry[1] = 2'd0;
        p.shift[1] = 1'b1;
        p.x[6] = s[5];
        p.y[6] = s[7];
        p.carry[6] = 2'd0;
        p.shift[6] = 1'b1;
        p.x[4] = s[4];
        p.y[4] = ~s[6];
        p.carry[4] = 2'd1;
        p.shift[4] = 1'b1;
        p.x[5] = s[5];
        p.y[5] = ~s[7];
        p.carry[5] = 2'd1;
        p.shift[5] = 1'b1;
      end
      4: begin
        p.x[3] = s[2] * 32'sd11585;
        p.y[3] = s[3] * 32'sd11585;
        p.round[3] = 1'b1;
        p.x[4] = s[2] * 32'sd11585;
        p.y[4] = -(s[3] * 32'sd11585);
        p.round[4] = 1'b1;
        p.x[2] = s[4] * 32'sd11585;
        p.y[2] = s[5] * 32'sd11585;
        p.round[2] = 1'b1;
        p.x[5] = s[4] * 32'sd11585;
        p.y[5] = -(s[5] * 32'sd11585);
        p.round[5] = 1'b1;
      end
      5: begin
        // negations left over from the stages before
        p.x[1] = ~s[1];
        p.y[1] = '0;
        p.carry[1] = 2'd1;
        p.shift[1] = 1'b0;
        p.x[3] = ~s[3];
        p.y[3] = '0;
        p.carry[3] = 2'd1;
        p.shift[3] = 1'b0;
        p.x[5] = ~s[5];
        p.y[5] = '0;
        p.carry[5] = 2'd1;
        p.shift[5] = 1'b0;
      end
      default: ;
    endcase
    return p;
  endfunction

  function automatic inv_part_t iadst16_stage(int unsigned stage, vec_t s);
    inv_part_t p;
    p = pass_through(s);
    case (stage)
      0: begin
        p.x[0] = s[15] * 32'sd16364 + HALF;
        p.y[0] = s[0] * 32'sd804;
        p.round[0] = 1'b0;
        p.x[1] = s[15] * 32'sd804 + HALF;
        p.y[1] = -(s[0] * 32'sd16364);
        p.round[1] = 1'b0;
        p.x[2] = s[13] * 32'sd15893 + HALF;
        p.y[2] = s[2] * 32'sd3981;
        p.round[2] = 1'b0;
        p.x[3] = s[13] * 32'sd3981 + HALF;
        p.y[3] = -(s[2] * 32'sd15893);
        p.round[3] = 1'b0;
        p.x[4] = s[11] * 32'sd14811 + HALF;
        p.y[4] = s[4] * 32'sd7005;
        p.round[4] = 1'b0;
        p.x[5] = s[11] * 32'sd7005 + HALF;
        p.y[5] = -(s[4] * 32'sd14811);
        p.round[5] = 1'b0;
        p.x[6] = s[9] * 32'sd13160 + HALF;
        p.y[6] = s[6] * 32'sd9760;
        p.round[6] = 1'b0;
        p.x[7] = s[9] * 32'sd9760 + HALF;
        p.y[7] = -(s[6] * 32'sd13160);
        p.round[7] = 1'b0;
        p.x[8] = s[7] * 32'sd11003;
        p.y[8] = s[8] * 32'sd12140;
        p.round[8] = 1'b0;
        p.x[9] = s[7] * 32'sd12140;
        p.y[9] = -(s[8] * 32'sd11003);
        p.round[9] = 1'b0;
        p.x[10] = s[5] * 32'sd8423;
        p.y[10] = s[10] * 32'sd14053;
        p.round[10] = 1'b0;
        p.x[11] = s[5] * 32'sd14053;
        p.y[11] = -(s[10] * 32'sd8423);
        p.round[11] = 1'b0;
        p.x[12] = s[3] * 32'sd5520;
        p.y[12] = s[12] * 32'sd15426;
        p.round[12] = 1'b0;
        p.x[13] = s[3] * 32'sd15426;
        p.y[13] = -(s[12] * 32'sd5520);
        p.round[13] = 1'b0;
        p.x[14] = s[1] * 32'sd2404;
        p.y[14] = s[14] * 32'sd16207;
        p.round[14] = 1'b0;
        p.x[15] = s[1] * 32'sd16207;
        p.y[15] = -(s[14] * 32'sd2404);
        p.round[15] = 1'b0;
      end
      1: begin
        for (int k = 0; k < 8; k++) begin
          p.x[k] = s[k];
          p.y[k] = s[k+8];
          p.carry[k] = 2'd0;
          p.shift[k] = 1'b1;
          p.x[k+8] = s[k];
          p.y[k+8] = ~s[k+8];
          p.carry[k+8] = 2'd1;
          p.shift[k+8] = 1'b1;
        end
      end
      2: begin
        p.x[8] = s[8] * 32'sd16069 + HALF;
        p.y[8] = s[9] * 32'sd3196;
        p.round[8] = 1'b0;
        p.x[9] = s[8] * 32'sd3196 + HALF;
        p.y[9] = -(s[9] * 32'sd16069);
        p.round[9] = 1'b0;
        p.x[10] = s[10] * 32'sd9102 + HALF;
        p.y[10] = s[11] * 32'sd13623;
        p.round[10] = 1'b0;
        p.x[11] = s[10] * 32'sd13623 + HALF;
        p.y[11] = -(s[11] * 32'sd9102);
        p.round[11] = 1'b0;
        p.x[12] = s[13] * 32'sd16069;
        p.y[12] = -(s[12] * 32'sd3196);
        p.round[12] = 1'b0;
        p.x[13] = s[13] * 32'sd3196;
        p.y[13] = s[12] * 32'sd16069;
        p.round[13] = 1'b0;
        p.x[14] = s[15] * 32'sd9102;
        p.y[14] = -(s[14] * 32'sd13623);
        p.round[14] = 1'b0;
        p.x[15] = s[15] * 32'sd13623;
        p.y[15] = s[14] * 32'sd9102;
        p.round[15] = 1'b0;
      end
      3: begin
        for (int k = 0; k < 4; k++) begin
          p.x[k] = s[k];
          p.y[k] = s[k+4];
          p.carry[k] = 2'd0;
          p.shift[k] = 1'b0;
          p.x[k+4] = s[k];
          p.y[k+4] = ~s[k+4];
          p.carry[k+4] = 2'd1;
          p.shift[k+4] = 1'b0;
          p.x[k+8] = s[k+8];
          p.y[k+8] = s[k+12];
          p.carry[k+8] = 2'd0;
          p.shift[k+8] = 1'b1;
          p.x[k+12] = s[k+8];
          p.y[k+12] = ~s[k+12];
          p.carry[k+12] = 2'd1;
          p.shift[k+12] = 1'b1;
        end
      end
      4: begin
        p.x[4] = s[4] * 32'sd15137 + HALF;
        p.y[4] = s[5] * 32'sd6270;
        p.round[4] = 1'b0;
        p.x[5] = s[4] * 32'sd6270 + HALF;
        p.y[5] = -(s[5] * 32'sd15137);
        p.round[5] = 1'b0;
        p.x[6] = s[7] * 32'sd15137;
        p.y[6] = -(s[6] * 32'sd6270);
        p.round[6] = 1'b0;
        p.x[7] = s[7] * 32'sd6270;
        p.y[7] = s[6] * 32'sd15137;
        p.round[7] = 1'b0;
        p.x[12] = s[12] * 32'sd15137 + HALF;
        p.y[12] = s[13] * 32'sd6270;
        p.round[12] = 1'b0;
        p.x[13] = s[12] * 32'sd6270 + HALF;
        p.y[13] = -(s[13] * 32'sd15137);
        p.round[13] = 1'b0;
        p.x[14] = s[15] * 32'sd15137;
        p.y[14] = -(s[14] * 32'sd6270);
        p.round[14] = 1'b0;
        p.x[15] = s[15] * 32'sd6270;
        p.y[15] = s[14] * 32'sd15137;
        p.round[15] = 1'b0;
      end
      5: begin
        // outputs 0 to 3 and 12 to 15 are final, slots 4 to 11 hold the
        // differences e6, e7, e10, e11, e2, e3, e14, e15
        p.x[0] = s[0];
        p.y[0] = s[2];
        p.carry[0] = 2'd0;
        p.shift[0] = 1'b0;
        p.x[15] = ~s[1];
        p.y[15] = ~s[3];
        p.carry[15] = 2'd2;
        p.shift[15] = 1'b0;
        p.x[8] = s[0];
        p.y[8] = ~s[2];
        p.carry[8] = 2'd1;
        p.shift[8] = 1'b0;
        p.x[9] = s[1];
        p.y[9] = ~s[3];
        p.carry[9] = 2'd1;
        p.shift[9] = 1'b0;
        p.x[3] = s[4];
        p.y[3] = s[6];
        p.carry[3] = 2'd0;
        p.shift[3] = 1'b1;
        p.x[12] = s[5];
        p.y[12] = s[7];
        p.carry[12] = 2'd0;
        p.shift[12] = 1'b1;
        p.x[4] = s[4];
        p.y[4] = ~s[6];
        p.carry[4] = 2'd1;
        p.shift[4] = 1'b1;
        p.x[5] = s[5];
        p.y[5] = ~s[7];
        p.carry[5] = 2'd1;
        p.shift[5] = 1'b1;
        p.x[1] = ~s[8];
        p.y[1] = ~s[10];
        p.carry[1] = 2'd2;
        p.shift[1] = 1'b0;
        p.x[14] = s[9];
        p.y[14] = s[11];
        p.carry[14] = 2'd0;
        p.shift[14] = 1'b0;
        p.x[6] = s[8];
        p.y[6] = ~s[10];
        p.carry[6] = 2'd1;
        p.shift[6] = 1'b0;
        p.x[7] = s[9];
        p.y[7] = ~s[11];
        p.carry[7] = 2'd1;
        p.shift[7] = 1'b0;
        p.x[2] = s[12];
        p.y[2] = s[14];
        p.carry[2] = 2'd0;
        p.shift[2] = 1'b1;
        p.x[13] = s[13];
        p.y[13] = s[15];
        p.carry[13] = 2'd0;
        p.shift[13] = 1'b1;
        p.x[10] = s[12];
        p.y[10] = ~s[14];
        p.carry[10] = 2'd1;
        p.shift[10] = 1'b1;
        p.x[11] = s[13];
        p.y[11] = ~s[15];
        p.carry[11] = 2'd1;
        p.shift[11] = 1'b1;
      end
      6: begin
        p.x[7] = -(s[8] * 32'sd11585);
        p.y[7] = -(s[9] * 32'sd11585);
        p.round[7] = 1'b1;
        p.x[8] = s[8] * 32'sd11585;
        p.y[8] = -(s[9] * 32'sd11585);
        p.round[8] = 1'b1;
        p.x[4] = s[5] * 32'sd11585;
        p.y[4] = s[4] * 32'sd11585;
        p.round[4] = 1'b1;
        p.x[11] = s[5] * 32'sd11585;
        p.y[11] = -(s[4] * 32'sd11585);
        p.round[11] = 1'b1;
        p.x[6] = s[7] * 32'sd11585;
        p.y[6] = s[6] * 32'sd11585;
        p.round[6] = 1'b1;
        p.x[9] = s[7] * 32'sd11585;
        p.y[9] = -(s[6] * 32'sd11585);
        p.round[9] = 1'b1;
        p.x[5] = -(s[10] * 32'sd11585);
        p.y[5] = -(s[11] * 32'sd11585);
        p.round[5] = 1'b1;
        p.x[10] = s[10] * 32'sd11585;
        p.y[10] = -(s[11] * 32'sd11585);
        p.round[10] = 1'b1;
      end
      7: begin
        // negations left over from stage 5
        p.x[3] = ~s[3];
        p.y[3] = '0;
        p.carry[3] = 2'd1;
        p.shift[3] = 1'b0;
        p.x[13] = ~s[13];
        p.y[13] = '0;
        p.carry[13] = 2'd1;
        p.shift[13] = 1'b0;
      end
      default: ;
    endcase
    return p;
  endfunction

  // ===========================================================================
  // One stage over a beat of 32 / N vectors
  // ===========================================================================
  function automatic inv_part_t inv_stage_terms(int unsigned stage, wv_tx_size_e size, logic adst,
                                                vec_t in);
    vec_t      part_in;
    inv_part_t part_out;
    inv_part_t out;
    out = pass_through(in);
    case (size)
      TX_4X4: begin
        for (int group = 0; group < 4; group++) begin
          part_in = '{default: '0};
          for (int n = 0; n < 4; n++) part_in[n] = in[group*4+n];
          part_out = adst ? iadst4_stage(stage, part_in) : idct4_stage(stage, part_in);
          for (int n = 0; n < 4; n++) begin
            out.x[group*4+n]     = part_out.x[n];
            out.y[group*4+n]     = part_out.y[n];
            out.round[group*4+n] = part_out.round[n];
            out.carry[group*4+n] = part_out.carry[n];
            out.shift[group*4+n] = part_out.shift[n];
          end
        end
      end
      TX_8X8: begin
        for (int group = 0; group < 4; group++) begin
          part_in = '{default: '0};
          for (int n = 0; n < 8; n++) part_in[n] = in[group*8+n];
          part_out = adst ? iadst8_stage(stage, part_in) : idct8_stage(stage, part_in);
          for (int n = 0; n < 8; n++) begin
            out.x[group*8+n]     = part_out.x[n];
            out.y[group*8+n]     = part_out.y[n];
            out.round[group*8+n] = part_out.round[n];
            out.carry[group*8+n] = part_out.carry[n];
            out.shift[group*8+n] = part_out.shift[n];
          end
        end
      end
      TX_16X16: begin
        for (int group = 0; group < 2; group++) begin
          part_in = '{default: '0};
          for (int n = 0; n < 16; n++) part_in[n] = in[group*16+n];
          part_out = adst ? iadst16_stage(stage, part_in) : idct16_stage(stage, part_in);
          for (int n = 0; n < 16; n++) begin
            out.x[group*16+n]     = part_out.x[n];
            out.y[group*16+n]     = part_out.y[n];
            out.round[group*16+n] = part_out.round[n];
            out.carry[group*16+n] = part_out.carry[n];
            out.shift[group*16+n] = part_out.shift[n];
          end
        end
      end
      default: out = idct32_stage(stage, in);
    endcase
    return out;
  endfunction

  // The carry (bits 1 and 0) and the rounding constant (bit 13) share one
  // third operand, so the sum and its rounding take a single carry chain.
  function automatic vec_t inv_stage_sum(inv_part_t terms);
    vec_t out;
    for (int k = 0; k < 32; k++) begin
      word_t extra;
      word_t sum;
      extra = {18'd0, terms.round[k], 11'd0, terms.carry[k]};
      sum = $signed(terms.x[k]) + $signed(terms.y[k]) + extra;
      out[k] = (terms.round[k] || terms.shift[k]) ? (sum >>> 14) : sum;
    end
    return out;
  endfunction

  function automatic vec_t inv_stage(int unsigned stage, wv_tx_size_e size, logic adst, vec_t in);
    return inv_stage_sum(inv_stage_terms(stage, size, adst, in));
  endfunction

endpackage : wv_tq_inv_pkg
