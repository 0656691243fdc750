// =============================================================================
// tb_prob_rules_pkg.sv : decoder context rules for the prob testbenches
// =============================================================================

package tb_prob_rules_pkg;
  import wv_pkg::*;

  typedef struct {
    bit reset_all;
    bit reset_zero;
    bit refresh;
    int idx;
  } rule_t;

  function automatic rule_t rules(input wv_frame_cfg_t cfg);
    rule_t rule;
    bit key;
    bit intra_only;
    key             = (cfg.frame_type == FRAME_KEY);
    intra_only      = (cfg.frame_type == FRAME_INTRA_ONLY);
    rule.reset_all  = key || cfg.error_res || (intra_only && cfg.reset_ctx == 3);
    rule.reset_zero = intra_only && cfg.reset_ctx == 2;
    rule.refresh    = cfg.refresh_ctx && !cfg.error_res;
    rule.idx        = (key || intra_only || cfg.error_res) ? 0 : int'(cfg.frame_ctx_idx);
    return rule;
  endfunction

endpackage : tb_prob_rules_pkg
