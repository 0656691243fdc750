# =============================================================================
# M18.sby : source fetch miter, SB row reset
# =============================================================================
[options]
mode prove

[engines]
abc pdr

[script]
# Product module
read_slang --top wv_mem_src_fetch -f macros.f -f wv_venc.f 
prep -top wv_mem_src_fetch
flatten
memory_map
# Compare every register but the mutated one as well
expose -dff wv_mem_src_fetch/w:* wv_mem_src_fetch/w:sb_row_q %d
rename wv_mem_src_fetch gold
design -stash gold

# Mutated copy
read_slang --top wv_mem_src_fetch -f macros.f -f gate.f 
prep -top wv_mem_src_fetch
flatten
memory_map
expose -dff wv_mem_src_fetch/w:* wv_mem_src_fetch/w:sb_row_q %d
rename wv_mem_src_fetch gate

# Miter from the state after one reset cycle
design -copy-from gold -as gold gold
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -zero
sim -clock in_clk_i -resetn in_rst_ni -n 0 -zinit -w miter

[files]
rtl
gate
gate.f
rtl/wv_venc.f
rtl/macros.f
