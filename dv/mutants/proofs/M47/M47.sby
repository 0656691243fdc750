# =============================================================================
# M47.sby : segment unit port miter, lambda valid reset
# =============================================================================
[options]
mode prove

[engines]
abc scorr; pdr

[script]
# Product module
read_slang --top wv_md_seg -f macros.f -f wv_venc.f 
prep -top wv_md_seg
flatten
memory_map
rename wv_md_seg gold
design -stash gold

# Mutated copy
read_slang --top wv_md_seg -f macros.f -f gate.f 
prep -top wv_md_seg
flatten
memory_map
rename wv_md_seg gate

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
