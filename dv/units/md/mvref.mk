# =============================================================================
# mvref.mk : mode-info store and MV reference list unit tests
# =============================================================================

# The model's sources are listed after the unit lists are read, so the C
# sources are expanded when a test runs
MVREF_FILES := dv/units/md/mvref/tb_mvref.f
MVREF_TOP   := tb_mvref

define mvref_case
TESTS += mvref_$(1)
mvref_$(1)_FILES := $(MVREF_FILES)
mvref_$(1)_TOP   := $(MVREF_TOP)
mvref_$(1)_CSRC   = $$(MODEL_DPI_SRCS)
mvref_$(1)_ARGS  := $(2)
mvref_$(1)_SEED  := $(3)
endef

# Random frames up to 512x256, in raster and tile order
$(eval $(call mvref_case,rand,+case=rand +frames=6,1))
# Small frames: partial SBs, one SB row or column, odd mi counts
$(eval $(call mvref_case,small,+case=rand +frames=30 +max_width=200 +max_height=200,2))
# Two to four tile columns at 512 to 1032 wide, left edges inside the frame
$(eval $(call mvref_case,tiles,+case=rand +frames=3 +most_tiles +max_width=1032 +max_height=136,6))
# Large blocks among neighbours with three vectors only, so that the later
# positions decide the lists
$(eval $(call mvref_case,sparse,+case=rand +frames=8 +intra=50 +few_mvs +big_blocks +max_width=320 +max_height=256,8))
# No previous-frame field, with garbage on its port
$(eval $(call mvref_case,noprev,+case=noprev +frames=3,3))
# 4096 wide: the last SB columns of the line buffer and the widest borders
$(eval $(call mvref_case,wide,+case=wide +frames=1 +max_height=64,4))
# Stops with lists in flight, the end writes running and a start held
$(eval $(call mvref_case,stop,+case=rand +frames=6 +stop +max_width=200 +max_height=200,7))
# The 32x32 block at mi (8,16) whose NEARESTMV lies three mi rows up
$(eval $(call mvref_case,review,+case=review,5))

# The longer random runs stay outside CI
SEARCH_LONG += mvref_small mvref_sparse mvref_wide
