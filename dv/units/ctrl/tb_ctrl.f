-f rtl/macros.f
rtl/common/wv_pkg.sv
rtl/common/wv_quant_pkg.sv
rtl/lf/wv_lf_pkg.sv
rtl/common/wv_ram_1r1w.sv
rtl/common/wv_fifo.sv
-f rtl/ctrl/ctrl.f
-f rtl/rc/rc.f
dv/sva/wv_fifo_chk.sv
-f dv/sva/ctrl_sva.f
-f dv/sva/ctrl_formal_sva.f
+incdir+dv/units/ctrl
dv/units/ctrl/ctrl_model.sv
dv/units/ctrl/tb_ctrl.sv
