rtl/common/wv_pkg.sv
rtl/common/wv_fifo.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/wv_ram_1r1w.sv
-f rtl/bsw/bsw.f
-f rtl/prob/prob.f
-f dv/sva/bsw_sva.f
dv/units/bsw/tb_bsw_frame.sv
