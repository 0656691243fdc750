rtl/common/wv_pkg.sv
rtl/mem/wv_mem_pkg.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/macros/fakeram_256x128.sv
rtl/common/macros/fakeram_256x64.sv
rtl/common/macros/fakeram7_128x64.sv
rtl/common/macros/fakeram7_256x32.sv
rtl/common/wv_fifo.sv
rtl/common/wv_bank_ctrl.sv
rtl/common/wv_ram_sp.sv
rtl/common/wv_ram_1r1w.sv
rtl/mem/wv_mem_buf.sv
rtl/mem/wv_mem_rr_arb.sv
rtl/mem/wv_mem_split.sv
rtl/mem/wv_mem_rd_chan.sv
rtl/mem/wv_mem_wr_chan.sv
rtl/mem/wv_mem_axi.sv
rtl/mem/wv_mem_src_fetch.sv
rtl/mem/wv_mem_srcbuf.sv
rtl/mem/wv_mem_rec_pack.sv
rtl/mem/wv_mem.sv
