rtl/common/macros/fakeram_256x128.sv
rtl/common/macros/fakeram_256x64.sv
rtl/common/macros/fakeram7_128x64.sv
rtl/common/macros/fakeram7_256x32.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/wv_pkg.sv
rtl/common/wv_quant_pkg.sv
rtl/common/wv_fifo.sv
rtl/common/wv_ram_sp.sv
rtl/common/wv_ram_1r1w.sv
rtl/lf/wv_lf_pkg.sv
rtl/lf/wv_lf_lane.sv
rtl/lf/wv_lf_mask.sv
rtl/lf/wv_lf_param.sv
rtl/lf/wv_lf_mvf.sv
rtl/lf/wv_lf.sv
