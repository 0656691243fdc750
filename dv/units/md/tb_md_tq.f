-f rtl/macros.f
-f rtl/tq/tq.f
rtl/common/wv_ram_sp.sv
rtl/me/wv_me_pkg.sv
-f rtl/md/md.f
-f rtl/ie/intra_pred.f
-f dv/sva/md_sva.f
dv/sva/wv_tq_ram_fifo_chk.sv
+incdir+dv/units/md
dv/units/md/tb_md.sv
