# =============================================================================
# md_search.mk : mode decision unit tests of the partition search
# =============================================================================

# $(call md_search_case,NAME,PLUSARGS,SEED)
define md_search_case
TESTS += md_search_$(1)
md_search_$(1)_FILES := dv/units/md/tb_md_search.f
md_search_$(1)_TOP   := tb_md_search
md_search_$(1)_CSRC   = dv/units/md/md_search_ref.cc $$(MODEL_DPI_SRCS)
md_search_$(1)_ARGS  := $(2) +seed=$(3)
md_search_$(1)_SEED  := $(3)
endef

$(eval $(call md_search_case,72x40,+width=72 +height=40 +prune=1 +guard=1 +limit=20000,101))
