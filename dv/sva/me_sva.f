dv/sva/wv_me_fill_chk.sv
dv/sva/wv_me_win_chk.sv
