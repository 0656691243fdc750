rtl/common/wv_pkg.sv
rtl/common/wv_quant_pkg.sv
rtl/ctrl/wv_ctrl_pkg.sv
rtl/lf/wv_lf_pkg.sv
-f rtl/rc/rc.f
dv/units/rc/rc_ref.sv
dv/units/rc/tb_rc.sv
dv/sva/wv_rc_chk.sv
