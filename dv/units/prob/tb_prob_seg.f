rtl/common/wv_pkg.sv
rtl/prob/wv_prob_div.sv
rtl/prob/wv_prob_seg.sv
dv/units/prob/tb_prob_seg.sv
