# =============================================================================
# M23.sby : coefficient walk miter, scan position default
# =============================================================================
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
# Product module
read_slang --top wv_tok_walk -f macros.f -f wv_venc.f 
prep -top wv_tok_walk
flatten
memory_map
# Compare every register but the mutated one as well
expose -dff wv_tok_walk/w:*
rename wv_tok_walk gold
design -stash gold

# Mutated copy
read_slang --top wv_tok_walk -f macros.f -f gate.f 
prep -top wv_tok_walk
flatten
memory_map
expose -dff wv_tok_walk/w:*
rename wv_tok_walk gate

# Miter from the state after one reset cycle
design -copy-from gold -as gold gold
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -zero
sim -clock in_clk_i -resetn in_rst_ni -n 0 -zinit -w miter
setundef -zero -init

[files]
rtl
gate
gate.f
rtl/wv_venc.f
rtl/macros.f
