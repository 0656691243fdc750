// =============================================================================
// wv_tq_fwd_pkg.sv : forward butterfly constants
// =============================================================================

package wv_tq_fwd_pkg;

  // ===========================================================================
  // Cosine constants, 16384 * cos(m * pi / 64)
  // ===========================================================================
  localparam int COS_1 = 16364;
  localparam int COS_2 = 16305;
  localparam int COS_3 = 16207;
  localparam int COS_4 = 16069;
  localparam int COS_5 = 15893;
  localparam int COS_6 = 15679;
  localparam int COS_7 = 15426;
  localparam int COS_8 = 15137;
  localparam int COS_9 = 14811;
  localparam int COS_10 = 14449;
  localparam int COS_11 = 14053;
  localparam int COS_12 = 13623;
  localparam int COS_13 = 13160;
  localparam int COS_14 = 12665;
  localparam int COS_15 = 12140;
  localparam int COS_16 = 11585;
  localparam int COS_17 = 11003;
  localparam int COS_18 = 10394;
  localparam int COS_19 = 9760;
  localparam int COS_20 = 9102;
  localparam int COS_21 = 8423;
  localparam int COS_22 = 7723;
  localparam int COS_23 = 7005;
  localparam int COS_24 = 6270;
  localparam int COS_25 = 5520;
  localparam int COS_26 = 4756;
  localparam int COS_27 = 3981;
  localparam int COS_28 = 3196;
  localparam int COS_29 = 2404;
  localparam int COS_30 = 1606;
  localparam int COS_31 = 804;

  // ===========================================================================
  // Sine constants of the 4-point ADST
  // ===========================================================================
  localparam int SIN_1 = 5283;
  localparam int SIN_2 = 9929;
  localparam int SIN_3 = 13377;
  localparam int SIN_4 = 15212;

  // ===========================================================================
  // Rounding
  // ===========================================================================
  localparam int ROUND_14 = 8192;
  localparam int SHIFT_14 = 14;

  // The negated rounded value -((v + 8192) >> 14) equals (8191 - v) >> 14
  localparam int ROUND_14_NEG = 8191;

  // Cosine constant of index m for the 16-point ADST's first step
  function automatic int cos_of(int unsigned m);
    case (m)
      1:       return COS_1;
      3:       return COS_3;
      5:       return COS_5;
      7:       return COS_7;
      9:       return COS_9;
      11:      return COS_11;
      13:      return COS_13;
      15:      return COS_15;
      17:      return COS_17;
      19:      return COS_19;
      21:      return COS_21;
      23:      return COS_23;
      25:      return COS_25;
      27:      return COS_27;
      29:      return COS_29;
      31:      return COS_31;
      default: return 0;
    endcase
  endfunction

endpackage : wv_tq_fwd_pkg
