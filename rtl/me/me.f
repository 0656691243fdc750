rtl/me/wv_me_pkg.sv
rtl/me/wv_me_fill.sv
rtl/me/wv_me_win.sv
rtl/me/wv_me_ref.sv
