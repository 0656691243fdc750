rtl/bsw/wv_bsw_pkg.sv
rtl/bsw/wv_bsw_rom_pkg.sv
rtl/bsw/wv_bool_enc.sv
rtl/bsw/wv_bsw_pack.sv
rtl/bsw/wv_bsw_mv_path.sv
rtl/bsw/wv_bsw_sym_exp.sv
rtl/bsw/wv_bsw_symfetch.sv
rtl/bsw/wv_bsw_stgwr.sv
rtl/bsw/wv_bsw_uhdr.sv
rtl/bsw/wv_bsw_chdr.sv
rtl/bsw/wv_bsw_out.sv
rtl/bsw/wv_bsw.sv
