-f rtl/mem/mem.f
-f rtl/me/me.f
dv/sva/wv_fifo_chk.sv
dv/sva/wv_bank_ctrl_chk.sv
-f dv/sva/me_sva.f
dv/tb/wv_axi_mem_model.sv
+incdir+dv/units/me
dv/units/me/tb_me.sv
