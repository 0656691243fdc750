# Descriptor queue. The order task proves, unbounded by k-induction, that
# descriptors come out in push order, whole and once each, that a flush
# drops exactly the queued ones, and the RAM address rules behind them. The
# harness lemmas name the stored words so that the induction closes. The
# reach task shows a whole read-out, a flush of a queued descriptor and a
# read-out with two more queued. The full task is expected to fail: its
# trace fills the queue and has a push refused on it.
[tasks]
order
reach
full

[options]
order: mode prove
order: depth 3
reach: mode cover
reach: depth 32
full: mode bmc
full: depth 120
full: expect fail

[engines]
order: smtbmc bitwuzla
reach: smtbmc yices
full: abc bmc3

[script]
order: read_slang -DFORMAL -DCMDQ_ORDER --top wv_cmdq_formal fakeregfile_64x64.sv wv_pkg.sv wv_ctrl_pkg.sv wv_ram_1r1w.sv wv_cmdq.sv wv_cmdq_formal_chk.sv wv_cmdq_formal.sv
reach: read_slang -DFORMAL -DCMDQ_REACH --top wv_cmdq_formal fakeregfile_64x64.sv wv_pkg.sv wv_ctrl_pkg.sv wv_ram_1r1w.sv wv_cmdq.sv wv_cmdq_formal_chk.sv wv_cmdq_formal.sv
full: read_slang -DFORMAL -DCMDQ_FULL --top wv_cmdq_formal fakeregfile_64x64.sv wv_pkg.sv wv_ctrl_pkg.sv wv_ram_1r1w.sv wv_cmdq.sv wv_cmdq_formal_chk.sv wv_cmdq_formal.sv
prep -top wv_cmdq_formal
flatten
memory_map
splitcells
opt_clean
opt -fast
opt_clean

[files]
../../../rtl/common/macros/fakeregfile_64x64.sv
../../../rtl/common/wv_pkg.sv
../../../rtl/ctrl/wv_ctrl_pkg.sv
../../../rtl/common/wv_ram_1r1w.sv
../../../rtl/ctrl/wv_cmdq.sv
../../../dv/sva/wv_cmdq_formal_chk.sv
wv_cmdq_formal.sv
