dv/sva/wv_cmdq_chk.sv
dv/sva/wv_reg_chk.sv
dv/sva/wv_fctl_chk.sv
dv/sva/wv_rc_chk.sv
