rtl/tok/wv_tok_pkg.sv
rtl/prob/wv_prob_pkg.sv
rtl/prob/wv_prob_end_pkg.sv
rtl/prob/wv_prob_default_rom.sv
rtl/prob/wv_prob_ctx_rule.sv
rtl/prob/wv_prob_div.sv
rtl/prob/wv_prob_seg.sv
rtl/prob/wv_prob_end_calc.sv
rtl/prob/wv_prob_end.sv
rtl/prob/wv_prob_cost_pkg.sv
rtl/prob/wv_prob_bitcost_pkg.sv
rtl/prob/wv_prob_cost_tree.sv
rtl/prob/wv_prob_cost.sv
rtl/prob/wv_prob.sv
