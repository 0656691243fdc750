rtl/common/wv_pkg.sv
rtl/common/macros/fakeram7_128x64.sv
rtl/common/macros/fakeram7_256x32.sv
rtl/common/macros/fakeram_256x128.sv
rtl/common/macros/fakeram_256x64.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/wv_ram_sp.sv
rtl/common/wv_ram_1r1w.sv
rtl/common/wv_fifo.sv
rtl/common/wv_bank_ctrl.sv
-f rtl/ie/ie.f
dv/sva/wv_fifo_chk.sv
dv/sva/wv_bank_ctrl_chk.sv
-f dv/sva/ie_sva.f
dv/units/ie/tb_ie.sv
