# Context store: the four saved contexts of wv_prob change only in the cycle
# after fctl_prob_commit_i, and no pool write reaches a slot that a saved or
# pending context holds. Unbounded proof (abc pdr). The frame-end pipeline
# runs as built, with its counts and working-set bytes free, so its pool
# writes are covered. RAM and ROM data and the frame-end arithmetic are cut
# free, because no property reads them.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL --top wv_prob_formal fakeregfile_64x64.sv wv_pkg.sv wv_tok_pkg.sv wv_bsw_rom_pkg.sv wv_prob_pkg.sv wv_prob_end_pkg.sv wv_prob_cost_pkg.sv wv_prob_bitcost_pkg.sv wv_ram_1r1w.sv wv_prob_default_rom.sv wv_prob_ctx_rule.sv wv_prob_div.sv wv_prob_seg.sv wv_prob_end_calc.sv wv_prob_end.sv wv_prob_cost_tree.sv wv_prob_cost.sv wv_prob.sv wv_prob_formal_chk.sv wv_prob_formal.sv
prep -top wv_prob_formal
flatten
cutpoint w:u_dut.pool_rdata w:u_dut.enc_rdata w:u_dut.rom_data w:u_dut.u_end.div_quo w:u_dut.u_end.u_calc.cand_prob_q w:u_dut.u_end.u_calc.cand_value_q w:u_dut.u_cost.even_rdata w:u_dut.u_cost.odd_rdata w:u_dut.u_cost.md_rdata w:u_dut.u_cost.tq_rdata
setundef -anyseq
opt_clean

[files]
../../../rtl/common/macros/fakeregfile_64x64.sv
../../../rtl/common/wv_pkg.sv
../../../rtl/tok/wv_tok_pkg.sv
../../../rtl/bsw/wv_bsw_rom_pkg.sv
../../../rtl/prob/wv_prob_pkg.sv
../../../rtl/prob/wv_prob_end_pkg.sv
../../../rtl/prob/wv_prob_cost_pkg.sv
../../../rtl/prob/wv_prob_bitcost_pkg.sv
../../../rtl/common/wv_ram_1r1w.sv
../../../rtl/prob/wv_prob_default_rom.sv
../../../rtl/prob/wv_prob_ctx_rule.sv
../../../rtl/prob/wv_prob_div.sv
../../../rtl/prob/wv_prob_seg.sv
../../../rtl/prob/wv_prob_end_calc.sv
../../../rtl/prob/wv_prob_end.sv
../../../rtl/prob/wv_prob_cost_tree.sv
../../../rtl/prob/wv_prob_cost.sv
../../../rtl/prob/wv_prob.sv
../../../dv/sva/wv_prob_formal_chk.sv
wv_prob_formal.sv
