dv/sva/wv_md_seq_chk.sv
dv/sva/wv_md_ctrl_chk.sv
dv/sva/wv_md_rd_chk.sv
dv/sva/wv_md_txb_chk.sv
dv/sva/wv_md_obank_chk.sv
dv/sva/wv_md_srch_chk.sv
dv/sva/wv_md_chain_chk.sv
dv/sva/wv_md_lane_chk.sv
dv/sva/wv_md_seg_chk.sv
dv/sva/wv_md_mc_chk.sv
dv/sva/wv_md_inter_chk.sv
dv/sva/wv_md_ipath_chk.sv
dv/units/md/mvref/wv_md_mi_chk.sv
dv/units/md/mvref/wv_md_mvref_chk.sv
