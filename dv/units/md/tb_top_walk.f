-f dv/tb/tb_top.f
dv/units/md/wv_md_walk_mon.sv
