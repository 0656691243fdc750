# =============================================================================
# me.mk : motion estimation unit tests
# =============================================================================

TESTS += me_win me_win_slow me_win_narrow

# 200x136: four strips, three SB rows, the last strip 8 pixels wide
me_win_FILES := dv/units/me/tb_me_win.f
me_win_TOP   := tb_me_win
me_win_ARGS  := +case=pan +width=200 +height=136
me_win_SEED  := 1

# 330x198 with long memory latency, stalls and slow window releases
me_win_slow_FILES := dv/units/me/tb_me_win.f
me_win_slow_TOP   := tb_me_win
me_win_slow_ARGS  := +case=slow +width=330 +height=198
me_win_slow_SEED  := 2

# 48x82: one strip per SB row, height 2 modulo 4
me_win_narrow_FILES := dv/units/me/tb_me_win.f
me_win_narrow_TOP   := tb_me_win
me_win_narrow_ARGS  := +case=pan +width=48 +height=82
me_win_narrow_SEED  := 3

ME_REF_CSRC := dv/units/me/me_ref.cc dv/model/wv_model_me.cc

TESTS += me_pan

# 192x128 with the source LAST moved by a known vector: every entry holds its
# own SAD and MV cost, and on LAST no more than the cost of the true motion
me_pan_FILES := dv/units/me/tb_me.f
me_pan_TOP   := tb_me
me_pan_ARGS  := +width=192 +height=128
me_pan_SEED  := 1
me_pan_CSRC  := $(ME_REF_CSRC)

TESTS += me_pan_edge me_pan_golden me_pan_altref

# 200x136: partial SBs on the right and at the bottom, three references, qindex 255
me_pan_edge_FILES := dv/units/me/tb_me.f
me_pan_edge_TOP   := tb_me
me_pan_edge_ARGS  := +width=200 +height=136 +qindex=255
me_pan_edge_SEED  := 2
me_pan_edge_CSRC  := $(ME_REF_CSRC)

# 256x128, LAST and GOLDEN searched, the source moved from GOLDEN, qindex 0
me_pan_golden_FILES := dv/units/me/tb_me.f
me_pan_golden_TOP   := tb_me
me_pan_golden_ARGS  := +width=256 +height=128 +refs=3 +src_ref=1 +qindex=0
me_pan_golden_SEED  := 3
me_pan_golden_CSRC  := $(ME_REF_CSRC)

# 48x82: one strip per SB row, height 2 modulo 4, ALTREF alone
me_pan_altref_FILES := dv/units/me/tb_me.f
me_pan_altref_TOP   := tb_me
me_pan_altref_ARGS  := +width=48 +height=82 +refs=4 +src_ref=2
me_pan_altref_SEED  := 4
me_pan_altref_CSRC  := $(ME_REF_CSRC)

TESTS += me_model_random me_model_smooth me_model_edge

# 192x128 random pixels, random MV field, entries compared with the reference's
# integer results
me_model_random_FILES := dv/units/me/tb_me.f
me_model_random_TOP   := tb_me
me_model_random_CSRC  := $(ME_REF_CSRC)
me_model_random_ARGS  := +model +mvf_buf=1 +kind=0 +model_seed=1 +width=192 +height=128 +use_prev=1 +qindex=60
me_model_random_SEED  := 5

# 256x192 smooth picture panned per reference, MV field near the LAST pan
me_model_smooth_FILES := dv/units/me/tb_me.f
me_model_smooth_TOP   := tb_me
me_model_smooth_CSRC  := $(ME_REF_CSRC)
me_model_smooth_ARGS  := +model +kind=1 +model_seed=7 +width=256 +height=192 +use_prev=1 +qindex=140
me_model_smooth_SEED  := 6

# 202x134 smooth picture: partial SBs, clamped reads at every edge, no MV field
me_model_edge_FILES := dv/units/me/tb_me.f
me_model_edge_TOP   := tb_me
me_model_edge_CSRC  := $(ME_REF_CSRC)
me_model_edge_ARGS  := +model +kind=1 +model_seed=3 +width=202 +height=134 +qindex=220
me_model_edge_SEED  := 7

TESTS += me_stop me_reset

# a stop in the middle of a frame, nothing handed over after it, then the
# frame again compared with the reference
me_stop_FILES := dv/units/me/tb_me.f
me_stop_TOP   := tb_me
me_stop_CSRC  := $(ME_REF_CSRC)
me_stop_ARGS  := +case=stop +model +kind=0 +model_seed=4 +width=192 +height=128 +use_prev=1
me_stop_SEED  := 8

# a reset in the middle of a frame with every port quiet, then a frame started
# in the first cycle after it
me_reset_FILES := dv/units/me/tb_me.f
me_reset_TOP   := tb_me
me_reset_CSRC  := $(ME_REF_CSRC)
me_reset_ARGS  := +case=reset +width=192 +height=128
me_reset_SEED  := 9

TESTS += me_refs_none me_model_refs

# 136x72 inter frame with no reference enabled: banks of zero entries only
me_refs_none_FILES := dv/units/me/tb_me.f
me_refs_none_TOP   := tb_me
me_refs_none_CSRC  := $(ME_REF_CSRC)
me_refs_none_ARGS  := +width=136 +height=72 +refs=0
me_refs_none_SEED  := 11

# 322x136 with LAST and ALTREF only, compared with the reference
me_model_refs_FILES := dv/units/me/tb_me.f
me_model_refs_TOP   := tb_me
me_model_refs_CSRC  := $(ME_REF_CSRC)
me_model_refs_ARGS  := +model +mvf_buf=2 +refs=5 +kind=1 +model_seed=13 +width=322 +height=136 +use_prev=1 +qindex=90
me_model_refs_SEED  := 12

TESTS += me_model_slow

# 200x136 with 40 to 120 cycles of read latency and 30 % stalls on every AXI
# channel, compared with the reference
me_model_slow_FILES := dv/units/me/tb_me.f
me_model_slow_TOP   := tb_me
me_model_slow_CSRC  := $(ME_REF_CSRC)
me_model_slow_ARGS  := +model +kind=0 +model_seed=17 +width=200 +height=136 +use_prev=1 \
                       +mem_rd_lat_min=40 +mem_rd_lat_max=120 +mem_bp=30
me_model_slow_SEED  := 13

TESTS += me_model_subpel

# 192x128 smooth picture against the reference with its sub-pel refinement,
# which the RTL does not have yet
me_model_subpel_FILES := dv/units/me/tb_me.f
me_model_subpel_TOP   := tb_me
me_model_subpel_CSRC  := $(ME_REF_CSRC)
me_model_subpel_ARGS  := +model +subpel=1 +kind=1 +model_seed=2 +width=192 +height=128 +use_prev=1
me_model_subpel_SEED  := 10

# ============================================================================
# Lint and elaboration of the unit, which the top does not instantiate yet
# ============================================================================
lint: lint-unit-me
elab: elab-unit-me

lint-unit-me: FORCE
	@echo "lint wv_me (verilator)"
	@verilator --lint-only -Wall rtl/lint/waivers.vlt -f $(MACRO_F) -f rtl/me/me_unit.f --top-module wv_me
	@echo "lint wv_me (slang)"
	@slang -q -f $(MACRO_F) -f rtl/me/me_unit.f --top wv_me

elab-unit-me: FORCE
	@mkdir -p $(BUILD)/elab
	@echo "elab wv_me"
	@$(call synth_lint,wv_me,rtl/me/me_unit.f,,$(MACRO_MODELS)) > $(BUILD)/elab/me.log 2>&1 \
	  || { cat $(BUILD)/elab/me.log; exit 1; }
