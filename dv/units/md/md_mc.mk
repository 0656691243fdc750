# =============================================================================
# md_mc.mk : motion compensation engine tests
# =============================================================================

TESTS += md_mc md_mc_far md_mc_gaps md_mc_stalls

# 200x136 random reference, every block shape, both planes, back to back
md_mc_FILES := dv/units/md/tb_md_mc.f
md_mc_TOP   := tb_md_mc
md_mc_ARGS  := +width=200 +height=136 +jobs=400
md_mc_SEED  := 1

# Vectors up to 300 pels, most reads clamped at the frame edges, odd sizes
md_mc_far_FILES := dv/units/md/tb_md_mc.f
md_mc_far_TOP   := tb_md_mc
md_mc_far_ARGS  := +width=74 +height=42 +jobs=300 +far=1
md_mc_far_SEED  := 2

# Idle cycles between jobs
md_mc_gaps_FILES := dv/units/md/tb_md_mc.f
md_mc_gaps_TOP   := tb_md_mc
md_mc_gaps_ARGS  := +width=130 +height=70 +jobs=300 +gaps=1
md_mc_gaps_SEED  := 3

# Span requests held back in random cycles, as the prediction credit does
md_mc_stalls_FILES := dv/units/md/tb_md_mc.f
md_mc_stalls_TOP   := tb_md_mc
md_mc_stalls_ARGS  := +width=96 +height=64 +jobs=200 +stalls=1
md_mc_stalls_SEED  := 4
