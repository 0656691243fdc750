rtl/common/wv_pkg.sv
rtl/common/wv_scan_pkg.sv
rtl/common/wv_fifo.sv
rtl/common/wv_ram_1r1w.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/tok/wv_tok_pkg.sv
rtl/tok/wv_tok_walk.sv
rtl/tok/wv_tok_cnt.sv
rtl/tok/wv_tok_wr.sv
rtl/tok/wv_tok.sv
