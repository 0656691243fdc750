-f rtl/macros.f
rtl/common/wv_pkg.sv
rtl/common/wv_ram_sp.sv
rtl/md/wv_md_pkg.sv
rtl/md/wv_md_mi_pkg.sv
rtl/md/wv_md_mi.sv
rtl/md/wv_md_mvref.sv
dv/units/md/mvref/wv_md_mi_chk.sv
dv/units/md/mvref/wv_md_mvref_chk.sv
dv/units/md/mvref/tb_mvref.sv
