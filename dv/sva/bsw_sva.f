dv/sva/wv_bool_enc_chk.sv
dv/sva/wv_bsw_chk.sv
dv/sva/wv_bsw_sym_exp_chk.sv
dv/sva/wv_bsw_chdr_chk.sv
