# Memory engine unit tests

TESTS += mem_split
mem_split_FILES := dv/units/mem/tb_mem.f
mem_split_TOP   := tb_mem
mem_split_ARGS  := +case=split
mem_split_SEED  := 1

TESTS += mem_outstanding
mem_outstanding_FILES := dv/units/mem/tb_mem.f
mem_outstanding_TOP   := tb_mem
mem_outstanding_ARGS  := +case=outstanding
mem_outstanding_SEED  := 1

TESTS += mem_reorder
mem_reorder_FILES := dv/units/mem/tb_mem.f
mem_reorder_TOP   := tb_mem
mem_reorder_ARGS  := +case=reorder
mem_reorder_SEED  := 1

TESTS += mem_raw
mem_raw_FILES := dv/units/mem/tb_mem.f
mem_raw_TOP   := tb_mem
mem_raw_ARGS  := +case=raw
mem_raw_SEED  := 1

TESTS += mem_err
mem_err_FILES := dv/units/mem/tb_mem.f
mem_err_TOP   := tb_mem
mem_err_ARGS  := +case=err
mem_err_SEED  := 1

TESTS += mem_stop
mem_stop_FILES := dv/units/mem/tb_mem.f
mem_stop_TOP   := tb_mem
mem_stop_ARGS  := +case=stop
mem_stop_SEED  := 1

TESTS += mem_stop_slow
mem_stop_slow_FILES := dv/units/mem/tb_mem.f
mem_stop_slow_TOP   := tb_mem
mem_stop_slow_ARGS  := +case=stop_slow
mem_stop_slow_SEED  := 1

TESTS += mem_reset
mem_reset_FILES := dv/units/mem/tb_mem.f
mem_reset_TOP   := tb_mem
mem_reset_ARGS  := +case=reset
mem_reset_SEED  := 1

TESTS += mem_rate
mem_rate_FILES := dv/units/mem/tb_mem.f
mem_rate_TOP   := tb_mem
mem_rate_ARGS  := +case=rate
mem_rate_SEED  := 1

TESTS += mem_src642
mem_src642_FILES := dv/units/mem/tb_mem.f
mem_src642_TOP   := tb_mem
mem_src642_ARGS  := +case=src642
mem_src642_SEED  := 1

TESTS += mem_src64
mem_src64_FILES := dv/units/mem/tb_mem.f
mem_src64_TOP   := tb_mem
mem_src64_ARGS  := +case=src64
mem_src64_SEED  := 1

TESTS += mem_recon
mem_recon_FILES := dv/units/mem/tb_mem.f
mem_recon_TOP   := tb_mem
mem_recon_ARGS  := +case=recon
mem_recon_SEED  := 1

TESTS += mem_stop_src
mem_stop_src_FILES := dv/units/mem/tb_mem.f
mem_stop_src_TOP   := tb_mem
mem_stop_src_ARGS  := +case=stop_src
mem_stop_src_SEED  := 1

TESTS += mem_files
mem_files_FILES := dv/units/mem/tb_mem.f
mem_files_TOP   := tb_mem
mem_files_ARGS  := +case=files
mem_files_SEED  := 1

TESTS += mem_short_wr
mem_short_wr_FILES := dv/units/mem/tb_mem.f
mem_short_wr_TOP   := tb_mem
mem_short_wr_ARGS  := +case=short_wr
mem_short_wr_SEED  := 1

