rtl/rc/wv_rc_pkg.sv
rtl/rc/wv_rc_mul.sv
rtl/rc/wv_rc_bucket.sv
rtl/rc/wv_rc.sv
