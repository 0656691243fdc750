rtl/common/wv_pkg.sv
rtl/common/wv_fifo.sv
rtl/common/wv_bank_ctrl.sv
rtl/common/wv_ram_sp.sv
rtl/common/wv_ram_1r1w.sv
-f rtl/me/me.f
