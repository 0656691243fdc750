rtl/me/wv_me_pkg.sv
rtl/me/wv_me_fill.sv
rtl/me/wv_me_win.sv
rtl/me/wv_me_ref.sv
rtl/me/wv_me_span.sv
rtl/me/wv_me_src.sv
rtl/me/wv_me_sad.sv
rtl/me/wv_me_sel_step.sv
rtl/me/wv_me_csel.sv
rtl/me/wv_me_fsel.sv
rtl/me/wv_me_srch.sv
rtl/me/wv_me_subpel.sv
rtl/me/wv_me_cand.sv
rtl/me/wv_me_mdrd.sv
rtl/me/wv_me.sv
