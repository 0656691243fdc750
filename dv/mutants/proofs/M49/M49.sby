# =============================================================================
# M49.sby : ranking tier miter, return flags reset
# =============================================================================
[options]
mode prove

[engines]
abc scorr; pdr

[script]
# Product module
read_slang --top wv_md_tier -f macros.f -f wv_venc.f
prep -top wv_md_tier
flatten
rename wv_md_tier gold
design -stash gold

# Mutated copy
read_slang --top wv_md_tier -f macros.f -f gate.f
prep -top wv_md_tier
flatten
rename wv_md_tier gate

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
