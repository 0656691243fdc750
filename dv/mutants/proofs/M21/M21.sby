# =============================================================================
# M21.sby : coefficient walk miter, item address reset
# =============================================================================
[options]
mode prove

[engines]
abc pdr

[script]
# Product module
read_slang --top wv_tok_walk_masked -f macros.f -f wv_venc.f wv_tok_walk_masked.sv
prep -top wv_tok_walk_masked
flatten
memory_map
# Compare every register but the mutated one as well
expose -dff wv_tok_walk_masked/w:* wv_tok_walk_masked/w:u_walk.item_addr_q %d
rename wv_tok_walk_masked gold
design -stash gold

# Mutated copy
read_slang --top wv_tok_walk_masked -f macros.f -f gate.f wv_tok_walk_masked.sv
prep -top wv_tok_walk_masked
flatten
memory_map
expose -dff wv_tok_walk_masked/w:* wv_tok_walk_masked/w:u_walk.item_addr_q %d
rename wv_tok_walk_masked gate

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
wv_tok_walk_masked.sv
