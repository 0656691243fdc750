# =============================================================================
# M03.sby : boolean coder miter, flush count reset
# =============================================================================
[options]
mode prove

[engines]
abc scorr; pdr

[script]
# Product module
read_slang --top wv_bool_enc -f macros.f -f wv_venc.f 
prep -top wv_bool_enc
flatten
memory_map
# Compare every register but the mutated one as well
expose -dff wv_bool_enc/w:* wv_bool_enc/w:flush_count_q %d
rename wv_bool_enc gold
design -stash gold

# Mutated copy
read_slang --top wv_bool_enc -f macros.f -f gate.f 
prep -top wv_bool_enc
flatten
memory_map
expose -dff wv_bool_enc/w:* wv_bool_enc/w:flush_count_q %d
rename wv_bool_enc gate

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
