dv/sva/wv_me_fill_chk.sv
dv/sva/wv_me_win_chk.sv
dv/sva/wv_me_chk.sv
dv/sva/wv_me_srch_chk.sv
dv/sva/wv_me_sel_chk.sv
dv/sva/wv_me_mdrd_chk.sv
