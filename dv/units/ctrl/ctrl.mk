# =============================================================================
# ctrl.mk : control and rate-control unit tests
# =============================================================================

CTRL_CASES := regs queue abort errors keyframe alloc config stat_full reset latency random layers rate

define ctrl_case
TESTS += ctrl_$(1)
ctrl_$(1)_FILES := dv/units/ctrl/tb_ctrl.f
ctrl_$(1)_TOP   := tb_ctrl
ctrl_$(1)_ARGS  := +case=$(1)
ctrl_$(1)_SEED  := 1
ctrl_$(1)_CSRC   = $$(MODEL_DPI_SRCS)
endef

$(foreach c,$(CTRL_CASES),$(eval $(call ctrl_case,$(c))))

# Build without temporal layers and ROI
CTRL_REDUCED_CASES := regs random

define ctrl_reduced_case
TESTS += ctrl_reduced_$(1)
ctrl_reduced_$(1)_FILES := dv/units/ctrl/tb_ctrl.f
ctrl_reduced_$(1)_TOP   := tb_ctrl_reduced
ctrl_reduced_$(1)_ARGS  := +case=$(1)
ctrl_reduced_$(1)_SEED  := 2
ctrl_reduced_$(1)_CSRC   = $$(MODEL_DPI_SRCS)
endef

$(foreach c,$(CTRL_REDUCED_CASES),$(eval $(call ctrl_reduced_case,$(c))))
