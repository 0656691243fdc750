dv/sva/wv_tq_ram_fifo_chk.sv
dv/sva/wv_tq_transpose_chk.sv
dv/sva/wv_tq_chk.sv
dv/sva/wv_tq_short_chk.sv
dv/sva/wv_tq_order_chk.sv
dv/sva/wv_tq_rate_chk.sv
