# =============================================================================
# M38.sby : compressed header miter, skip group reset
# =============================================================================
[options]
mode prove

[engines]
abc pdr

[script]
# Product module
read_slang --top wv_bsw_chdr -f macros.f -f wv_venc.f
prep -top wv_bsw_chdr
flatten
memory_map
# Compare every register but the mutated one as well
expose -dff wv_bsw_chdr/w:* wv_bsw_chdr/w:skip_group_q %d
rename wv_bsw_chdr gold
design -stash gold

# Mutated copy
read_slang --top wv_bsw_chdr -f macros.f -f gate.f
prep -top wv_bsw_chdr
flatten
memory_map
expose -dff wv_bsw_chdr/w:* wv_bsw_chdr/w:skip_group_q %d
rename wv_bsw_chdr gate

# Miter from the state after one reset cycle
design -copy-from gold -as gold gold
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
sim -clock in_clk_i -resetn in_rst_ni -n 0 -zinit -w miter

[files]
rtl
gate
gate.f
rtl/wv_venc.f
rtl/macros.f
