-f rtl/macros.f
rtl/common/wv_pkg.sv
rtl/common/wv_quant_pkg.sv
rtl/common/wv_scan_pkg.sv
rtl/tq/wv_tq_tables_pkg.sv
rtl/tq/wv_tq_pkg.sv
rtl/tq/wv_tq_fwd_pkg.sv
rtl/tq/wv_tq_inv_pkg.sv
rtl/prob/wv_prob_cost_pkg.sv
rtl/common/wv_ram_sp.sv
rtl/common/wv_ram_1r1w.sv
rtl/common/wv_fifo.sv
rtl/tq/wv_tq_ram_fifo.sv
rtl/tq/wv_tq_fwd4.sv
rtl/tq/wv_tq_inv4.sv
rtl/tq/wv_tq_loop_pred.sv
rtl/tq/wv_tq_loop_pred8.sv
rtl/tq/wv_tq_loop_fwd8.sv
rtl/tq/wv_tq_loop_inv8.sv
rtl/tq/wv_tq_loop8.sv
rtl/tq/wv_tq_loop.sv
rtl/me/wv_me_pkg.sv
-f rtl/md/md.f
-f rtl/ie/intra_pred.f
-f dv/sva/md_sva.f
dv/sva/wv_tq_ram_fifo_chk.sv
dv/units/md/wv_tq_standin.sv
+incdir+dv/units/md
dv/units/md/tb_md.sv
