# =============================================================================
# M24.eqy : output bank equivalence, fifth luma group
# =============================================================================
[gold]
read_slang --top wv_md_obank --blackboxed-module wv_ram_sp -f rtl/macros.f -f rtl/wv_venc.f
prep -top wv_md_obank

[gate]
read_slang --top wv_md_obank --blackboxed-module wv_ram_sp -Wno-error=index-oob -f rtl/macros.f -f gate.f
prep -top wv_md_obank

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
