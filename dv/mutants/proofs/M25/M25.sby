# =============================================================================
# M25.sby : frame control miter, stop settle count reset
# =============================================================================
[options]
mode prove

[engines]
abc pdr

[script]
# Product module
read_slang --top wv_fctl -f macros.f -f wv_venc.f 
prep -top wv_fctl
flatten
memory_map
# Compare every register but the mutated one as well
expose -dff wv_fctl/w:* wv_fctl/w:settle_q %d
rename wv_fctl gold
design -stash gold

# Mutated copy
read_slang --top wv_fctl -f macros.f -f gate.f 
prep -top wv_fctl
flatten
memory_map
expose -dff wv_fctl/w:* wv_fctl/w:settle_q %d
rename wv_fctl gate

# Miter from the state after one reset cycle
design -copy-from gold -as gold gold
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -zero
sim -clock in_clk_i -resetn in_rst_ni -n 0 -zinit -w miter
setundef -zero -init
techmap
opt -fast
setundef -zero

[files]
rtl
gate
gate.f
rtl/wv_venc.f
rtl/macros.f
