-f rtl/macros.f
-f rtl/tq/tq.f
rtl/bsw/wv_bsw_rom_pkg.sv
rtl/prob/wv_prob_default_rom.sv
rtl/prob/wv_prob_cost_tree.sv
rtl/prob/wv_prob_cost.sv
-f dv/sva/tq_sva.f
-f dv/sva/common_sva.f
dv/sva/wv_prob_cost_chk.sv
dv/units/tq/tb_tq.sv
