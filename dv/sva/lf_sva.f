dv/sva/wv_lf_chk.sv
dv/sva/wv_lf_mvf_chk.sv
