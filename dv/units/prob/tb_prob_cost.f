rtl/common/wv_pkg.sv
rtl/bsw/wv_bsw_rom_pkg.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/wv_ram_1r1w.sv
-f rtl/prob/prob.f
-f dv/sva/prob_sva.f
dv/units/prob/tb_prob_cost.sv
