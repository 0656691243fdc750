# ============================================================================
# top.mk : top-level tests of wv_venc_top
# ============================================================================

TOP_F    := dv/tb/tb_top.f
TOP_CFG  := dv/tests/top/cfg

# $(call top_test,NAME,PLUSARGS[,TOP])
define top_test
TESTS += top_$(1)
top_$(1)_FILES := $(TOP_F)
top_$(1)_TOP   := $(or $(3),tb_top)
top_$(1)_ARGS  := $(2)
top_$(1)_CSRC  :=
endef

# ============================================================================
# Registers, queue, descriptor checks and reset
# ============================================================================
$(eval $(call top_test,regs,+test=regs +watchdog=200000))
$(eval $(call top_test,queue,+test=queue +watchdog=200000))
$(eval $(call top_test,config_err,+test=config_err +watchdog=200000))
$(eval $(call top_test,reset,+test=reset +watchdog=2000000))

# ============================================================================
# Keyframes against the model and the decoder
# ============================================================================
$(eval $(call top_test,kf_64_p1_q40,+test=encode +cfg=$(TOP_CFG)/kf_64_p1_q40.cfg +clip=testsrc2))
$(eval $(call top_test,kf_64_p5_q180,+test=encode +cfg=$(TOP_CFG)/kf_64_p5_q180.cfg +clip=noise))
$(eval $(call top_test,kf_128_p2_q100,+test=encode +cfg=$(TOP_CFG)/kf_128_p2_q100.cfg +clip=mandelbrot +mem_bp=20 +mem_apply_at_b +mem_wr_lat_min=50 +mem_wr_lat_max=300))
$(eval $(call top_test,kf_128_p3_q40,+test=encode +cfg=$(TOP_CFG)/kf_128_p3_q40.cfg +clip=smptebars +mem_bp=20 +mem_rd_lat_max=60))
$(eval $(call top_test,kf_128_p4_q180,+test=encode +cfg=$(TOP_CFG)/kf_128_p4_q180.cfg +clip=testsrc2))
$(eval $(call top_test,kf_128_p5_q100,+test=encode +cfg=$(TOP_CFG)/kf_128_p5_q100.cfg +clip=mandelbrot))
$(eval $(call top_test,kf_642_tiles_p4_q40,+test=encode +cfg=$(TOP_CFG)/kf_642_tiles_p4_q40.cfg +clip=smptebars +watchdog=5000000))

# Flat frames whose tile staging, bitstream and symbol writes include one-beat bursts, under a
# memory that is ready for AW and W in every cycle and answers within two cycles
TOP_FAST_MEM := +mem_bp=0 +mem_rd_lat_min=1 +mem_rd_lat_max=2 +mem_wr_lat_min=1 +mem_wr_lat_max=2
$(eval $(call top_test,seq_kf_flat_16,+test=frames +cfg=$(TOP_CFG)/seq_kf_flat_16.cfg +clip=flat $(TOP_FAST_MEM) +one_beat_writes=1c))
$(eval $(call top_test,kf_flat_16x2304,+test=encode +cfg=$(TOP_CFG)/kf_flat_16x2304.cfg +clip=flat $(TOP_FAST_MEM) +one_beat_writes=1c +watchdog=5000000))

# ============================================================================
# Abort and bus errors with a changed frame queued behind
# ============================================================================
$(eval $(call top_test,abort_start,+test=abort +phase=start))
$(eval $(call top_test,abort_mid,+test=abort +phase=mid +abort_delay=3000))
$(eval $(call top_test,abort_busy,+test=abort +phase=busy +mem_rd_lat_min=200 +mem_rd_lat_max=900 +mem_wr_lat_min=200 +mem_wr_lat_max=900))
$(eval $(call top_test,abort_busy_slow,+test=abort +phase=busy +keep_latency +mem_rd_lat_min=200 +mem_rd_lat_max=900 +mem_wr_lat_min=200 +mem_wr_lat_max=900))
$(eval $(call top_test,abort_write,+test=abort +phase=write))
$(eval $(call top_test,bus_err_src,+test=bus_err +where=src))
$(eval $(call top_test,bus_err_out,+test=bus_err +where=out))
# The sequence tests abort in the same phases with the same checks at the ports and on the records
# (phases 2 and 3 in top_seq_abort_phases_64, phase 4 in top_seq_abort_busy_128 under slow memory
# throughout), so these four run in make test-search-long
SEARCH_LONG += top_abort_mid top_abort_busy top_abort_busy_slow top_abort_write

# ============================================================================
# Reduced builds
# ============================================================================
$(eval $(call top_test,regs_tlayer0,+test=regs +watchdog=200000,tb_top_tlayer0))
$(eval $(call top_test,regs_roi0,+test=regs +watchdog=200000,tb_top_roi0))
$(eval $(call top_test,kf_64_p1_q40_tlayer0,+test=encode +cfg=$(TOP_CFG)/kf_64_p1_q40.cfg +clip=testsrc2,tb_top_tlayer0))
$(eval $(call top_test,kf_64_p1_q40_roi0,+test=encode +cfg=$(TOP_CFG)/kf_64_p1_q40.cfg +clip=testsrc2,tb_top_roi0))

# ============================================================================
# Frame sequences
# ============================================================================
$(eval $(call top_test,seq_kf_abort_64,+test=frames +cfg=$(TOP_CFG)/seq_kf_abort_64.cfg +clip=testsrc2))
$(eval $(call top_test,seq_ctx_64,+test=frames +cfg=$(TOP_CFG)/seq_ctx_64.cfg +clip=mandelbrot +watchdog=3000000))
$(eval $(call top_test,seq_cbr_64,+test=frames +cfg=$(TOP_CFG)/seq_cbr_64.cfg +clip=mandelbrot +watchdog=3000000))
$(eval $(call top_test,seq_vbr_layers_64,+test=frames +cfg=$(TOP_CFG)/seq_vbr_layers_64.cfg +clip=mandelbrot +watchdog=4000000))
$(eval $(call top_test,seq_drop_ctx_64,+test=frames +cfg=$(TOP_CFG)/seq_drop_ctx_64.cfg +clip=mandelbrot +watchdog=3000000))
$(eval $(call top_test,seq_abort_ctx_64,+test=frames +cfg=$(TOP_CFG)/seq_abort_ctx_64.cfg +clip=mandelbrot +watchdog=3000000))
$(eval $(call top_test,seq_io_among_kf_64,+test=frames +cfg=$(TOP_CFG)/seq_io_among_kf_64.cfg +clip=mandelbrot +watchdog=3000000))
$(eval $(call top_test,seq_abort_phases_64,+test=frames +cfg=$(TOP_CFG)/seq_abort_phases_64.cfg +clip=mandelbrot +watchdog=5000000))
$(eval $(call top_test,seq_abort_busy_128,+test=frames +cfg=$(TOP_CFG)/seq_abort_busy_128.cfg +clip=testsrc2 +mem_bp=30 +mem_rd_lat_min=600 +mem_rd_lat_max=1000 +mem_wr_lat_min=600 +mem_wr_lat_max=1000 +watchdog=8000000))
$(eval $(call top_test,seq_random_1,+test=frames +random_seed=1 +frames=12 +size=64x64 +clip=testsrc2 +watchdog=8000000))
# Partition search against the model and the decoder
$(eval $(call top_test,search_64_q40,+test=encode +cfg=$(TOP_CFG)/search_64_q40.cfg +clip=testsrc2 +watchdog=5000000))
$(eval $(call top_test,search_128_q100,+test=encode +cfg=$(TOP_CFG)/search_128_q100.cfg +clip=mandelbrot +watchdog=5000000))
$(eval $(call top_test,search_72x40_q180,+test=encode +cfg=$(TOP_CFG)/search_72x40_q180.cfg +clip=noise +watchdog=5000000))
# top_roi_kf_128_q100 runs the frame of top_search_128_q100 (clip, qindex and search settings) with
# two rectangles added, so the plain frame runs in make test-search-long
SEARCH_LONG += top_search_128_q100
$(eval $(call top_test,search_guard_136x80_q100,+test=encode +cfg=$(TOP_CFG)/search_guard_136x80_q100.cfg +clip=smptebars +watchdog=5000000))

# One frame under two memory timings, each compared with the model's stream
$(eval $(call top_test,search_128_lat_fast,+test=encode +cfg=$(TOP_CFG)/search_128_lat_q180.cfg +clip=noise +mem_rd_lat_min=4 +mem_rd_lat_max=8 +mem_wr_lat_min=2 +mem_wr_lat_max=8 +watchdog=5000000))
$(eval $(call top_test,search_128_lat_slow,+test=encode +cfg=$(TOP_CFG)/search_128_lat_q180.cfg +clip=noise +mem_bp=30 +mem_apply_at_b +mem_rd_lat_min=200 +mem_rd_lat_max=600 +mem_wr_lat_min=100 +mem_wr_lat_max=400 +watchdog=10000000))

# Stage M walk cycles per SB in search mode at the production SEARCH_CTRL,
# printed at the end of the frame by a monitor bound into wv_md

# A frame of odd mi counts, and two tile columns, in search mode
$(eval $(call top_test,search_18x34_q60,+test=encode +cfg=$(TOP_CFG)/search_18x34_q60.cfg +clip=testsrc2 +watchdog=5000000))
$(eval $(call top_test,search_tiles_512x64_q100,+test=encode +cfg=$(TOP_CFG)/search_tiles_512x64_q100.cfg +clip=smptebars +watchdog=5000000))

# Longer search runs, outside CI (make test-search-long)

# $(call top_long_test,NAME,PLUSARGS)
define top_long_test
SEARCH_LONG += top_$(1)
top_$(1)_FILES := $(TOP_F)
top_$(1)_TOP   := tb_top
top_$(1)_ARGS  := $(2)
top_$(1)_CSRC  :=
endef

$(foreach size,640x360 1280x720,$(foreach clip,testsrc2 mandelbrot smptebars noise,$(foreach q,40 100 180,\
  $(eval $(call top_long_test,search_long_$(size)_$(clip)_q$(q),+test=encode +cfg=$(TOP_CFG)/search_long_$(size)_q$(q).cfg +clip=$(clip) +watchdog=400000000)))))

# Multi-frame, searched and fixed-partition runs at 642x358, outside CI (make test-search-long).
# top_kf_642_tiles_p4_q40 stays in make test as the directed 642x358 case, and
# top_seq_inter_tiles_512x32 keeps two tile columns over several frames.
$(eval $(call top_long_test,kf_642_p3_q100,+test=encode +cfg=$(TOP_CFG)/kf_642_p3_q100.cfg +clip=mandelbrot +watchdog=5000000))
$(eval $(call top_long_test,kf_642_p2_q180,+test=encode +cfg=$(TOP_CFG)/kf_642_p2_q180.cfg +clip=testsrc2 +mem_bp=10 +mem_rd_lat_max=40 +watchdog=5000000))
$(eval $(call top_long_test,seq_random_2,+test=frames +random_seed=2 +frames=12 +size=64x64 +clip=mandelbrot +mem_bp=20 +mem_rd_lat_max=60 +watchdog=8000000))
$(eval $(call top_long_test,seq_random_3,+test=frames +random_seed=3 +frames=12 +size=128x128 +clip=smptebars +mem_apply_at_b +mem_wr_lat_min=50 +mem_wr_lat_max=300 +watchdog=12000000))
$(eval $(call top_long_test,search_cycles_642_q100,+test=encode +cfg=$(TOP_CFG)/search_642_q100.cfg +clip=testsrc2 +watchdog=20000000))
top_search_cycles_642_q100_FILES := dv/units/md/tb_top_walk.f
$(eval $(call top_long_test,seq_tiles_642,+test=frames +cfg=$(TOP_CFG)/seq_tiles_642.cfg +clip=mandelbrot +mem_bp=10 +watchdog=8000000))
$(eval $(call top_long_test,seq_kf_642,+test=frames +cfg=$(TOP_CFG)/seq_kf_642.cfg +clip=mandelbrot +watchdog=3000000))
$(eval $(call top_long_test,search_642_q100,+test=encode +cfg=$(TOP_CFG)/search_642_q100.cfg +clip=mandelbrot +watchdog=20000000))
top_search_642_q100_FILES        := dv/units/md/tb_top_walk.f

SEARCH_LONG_RESULTS = $(addprefix $(BUILD)/test/,$(addsuffix .result,$(SEARCH_LONG)))

.PHONY: test-search-long
test-search-long:
	@rm -f $(SEARCH_LONG_RESULTS)
	@$(MAKE) --no-print-directory -k -j$(JOBS) TEST_TIMEOUT=$(or $(LONG_TIMEOUT),7200) \
	  $(SEARCH_LONG_RESULTS) || true
	@dv/summarize.sh "" $(SEARCH_LONG_RESULTS)

# ============================================================================
# Inter frames of intra blocks
# ============================================================================
$(eval $(call top_test,seq_inter_ctx_64,+test=frames +cfg=$(TOP_CFG)/seq_inter_ctx_er1_64.cfg +clip=mandelbrot +watchdog=6000000))
$(eval $(call top_test,seq_inter_drop_ctx_64,+test=frames +cfg=$(TOP_CFG)/seq_inter_drop_ctx_64.cfg +clip=mandelbrot +watchdog=3000000))
$(eval $(call top_test,seq_inter_after_key_64,+test=frames +cfg=$(TOP_CFG)/seq_inter_after_key_64.cfg +clip=mandelbrot +watchdog=3000000))
$(eval $(call top_test,seq_inter_io_128,+test=frames +cfg=$(TOP_CFG)/seq_inter_io_128.cfg +clip=smptebars +mem_bp=20 +mem_rd_lat_max=60 +watchdog=6000000))
$(eval $(call top_test,seq_inter_layers_72x40,+test=frames +cfg=$(TOP_CFG)/seq_inter_layers_72x40.cfg +clip=testsrc2 +watchdog=5000000))
$(eval $(call top_test,seq_inter_abort_64,+test=frames +cfg=$(TOP_CFG)/seq_inter_abort_64.cfg +clip=mandelbrot +mem_apply_at_b +mem_wr_lat_min=50 +mem_wr_lat_max=300 +watchdog=3000000))
$(eval $(call top_test,seq_inter_refused_64,+test=frames +cfg=$(TOP_CFG)/seq_inter_refused_64.cfg +clip=testsrc2 +watchdog=3000000))
$(eval $(call top_test,seq_random_inter_6,+test=frames +random_seed=6 +random_inter +frames=8 +size=64x64 +clip=mandelbrot +watchdog=6000000))
$(eval $(call top_test,seq_random_inter_10,+test=frames +random_seed=10 +random_inter +frames=8 +size=72x40 +clip=testsrc2 +mem_bp=20 +mem_rd_lat_max=60 +watchdog=6000000))
$(eval $(call top_test,seq_inter_tiles_512x32,+test=frames +cfg=$(TOP_CFG)/seq_inter_tiles_512x32.cfg +clip=mandelbrot +watchdog=6000000))
$(eval $(call top_test,seq_inter_search_64,+test=frames +cfg=$(TOP_CFG)/seq_inter_search_64.cfg +clip=mandelbrot +watchdog=8000000))
# ============================================================================
# Inter blocks
# ============================================================================
# Pans at several speeds, three references, the window limits, frame borders,
# references across an occlusion, still content, the previous frame's
# vectors and the design review's NEARESTMV from three mi rows up. Keyframes
# use fixed 16x16 blocks where the case allows it, to keep the runs short.
$(eval $(call top_test,inter_pan_slow_64x64,+test=frames +cfg=$(TOP_CFG)/inter_pan_slow_64x64.cfg +clip=pan_slow +watchdog=8000000))
$(eval $(call top_test,inter_pan_mid_3ref_64x64,+test=frames +cfg=$(TOP_CFG)/inter_pan_mid_3ref_64x64.cfg +clip=pan_mid +mem_bp=20 +mem_rd_lat_max=60 +watchdog=8000000))
$(eval $(call top_test,inter_pan_edge_192x64,+test=frames +cfg=$(TOP_CFG)/inter_pan_edge_192x64.cfg +clip=pan_edge +watchdog=10000000))
$(eval $(call top_test,inter_pan_fast_192x64,+test=frames +cfg=$(TOP_CFG)/inter_pan_edge_192x64.cfg +clip=pan_fast +watchdog=10000000))
$(eval $(call top_test,inter_border_72x40,+test=frames +cfg=$(TOP_CFG)/inter_border_72x40.cfg +clip=pan_back +watchdog=10000000))
$(eval $(call top_test,inter_occlusion_64x64,+test=frames +cfg=$(TOP_CFG)/inter_occlusion_64x64.cfg +clip=occlusion +mem_apply_at_b +mem_wr_lat_min=50 +mem_wr_lat_max=300 +watchdog=10000000))
$(eval $(call top_test,inter_static_128x64,+test=frames +cfg=$(TOP_CFG)/inter_static_3_128x64.cfg +clip=smptebars +watchdog=8000000))
$(eval $(call top_test,inter_prev_mvs_64x64,+test=frames +cfg=$(TOP_CFG)/inter_prev_mvs_er_64x64.cfg +clip=pan_mandel +watchdog=10000000))
$(eval $(call top_test,inter_drop_abort_64x64,+test=frames +cfg=$(TOP_CFG)/inter_drop_abort_64x64.cfg +clip=pan_slow +watchdog=10000000))
$(eval $(call top_test,inter_mvref3_192x128,+test=frames +cfg=$(TOP_CFG)/inter_mvref3_192x128.cfg +clip=mvref3 +watchdog=10000000))

# Longer inter runs with cycles per SB, outside CI (make test-search-long)
$(eval $(call top_long_test,inter_mvref3_prune_192x128,+test=frames +cfg=$(TOP_CFG)/inter_mvref3_prune_192x128.cfg +clip=mvref3 +watchdog=20000000))
$(eval $(call top_long_test,inter_tiles_512x32,+test=frames +cfg=$(TOP_CFG)/inter_tiles_512x32.cfg +clip=pan_mid +watchdog=20000000))
$(eval $(call top_long_test,inter_long_640x360_pan_mid,+test=frames +cfg=$(TOP_CFG)/inter_long_640x360.cfg +clip=pan_mid +throughput +watchdog=400000000))
$(eval $(call top_long_test,inter_long_640x360_pan_mandel,+test=frames +cfg=$(TOP_CFG)/inter_long_640x360.cfg +clip=pan_mandel +throughput +watchdog=400000000))
$(eval $(call top_long_test,inter_long_1280x720_pan_slow,+test=frames +cfg=$(TOP_CFG)/inter_long_1280x720.cfg +clip=pan_slow +throughput +watchdog=1600000000))
$(eval $(call top_long_test,inter_long_1280x720_pan_edge,+test=frames +cfg=$(TOP_CFG)/inter_long_1280x720.cfg +clip=pan_edge +throughput +watchdog=1600000000))

# ROI segmentation
# Keyframes at 64x64 and 128x128, searched and fixed, and a short inter
# sequence, with two or three rectangles and deltas of both signs, and
# seven rectangles at 72x40 over every fixed size with the segment qindex
# clamped at both ends. The rectangle keys are roi<r>_x0, _y0, _x1, _y1 and _delta (Interface
# Specification, section 5.6).
$(eval $(call top_test,roi_kf_64_q60,+test=encode +cfg=$(TOP_CFG)/roi_kf_64_q60.cfg +clip=testsrc2 +watchdog=5000000))
$(eval $(call top_test,roi_kf_128_q100,+test=encode +cfg=$(TOP_CFG)/roi_kf_128_q100.cfg +clip=mandelbrot +watchdog=10000000))
$(eval $(call top_test,roi_kf_128_p3_q100,+test=encode +cfg=$(TOP_CFG)/roi_kf_128_p3_q100.cfg +clip=smptebars))
$(eval $(call top_test,roi_seq_64,+test=frames +cfg=$(TOP_CFG)/roi_seq_64.cfg +clip=testsrc2 +watchdog=10000000))
$(eval $(call top_test,roi_limits_72x40,+test=frames +cfg=$(TOP_CFG)/roi_limits_72x40.cfg +clip=testsrc2 +watchdog=10000000))
$(eval $(call top_test,roi_tiles_512x64,+test=frames +cfg=$(TOP_CFG)/roi_tiles_512x64.cfg +clip=mandelbrot +watchdog=20000000))
$(eval $(call top_test,seq_roi_random_11,+test=frames +random_seed=11 +random_roi +frames=8 +size=64x64 +clip=mandelbrot +watchdog=12000000))
$(eval $(call top_test,seq_roi_random_inter_12,+test=frames +random_seed=12 +random_inter +random_roi +frames=8 +size=72x40 +clip=testsrc2 +mem_bp=20 +watchdog=12000000))

# ============================================================================
# Searched inter frames
# ============================================================================
# Each input runs under the default memory and under backpressure with late
# responses. The stop tests bind the walk monitor, so that the abort lands
# while stage M walks the SB.
TOP_STAGE_F := dv/tb/tb_top_stage.f
TOP_SLOW_MEM := +mem_bp=20 +mem_rd_lat_min=20 +mem_rd_lat_max=120 +mem_apply_at_b +mem_wr_lat_min=50 +mem_wr_lat_max=300

$(eval $(call top_test,inter_layers_search_64x64,+test=frames +cfg=$(TOP_CFG)/inter_layers_search_64x64.cfg +clip=pan_mid +watchdog=20000000))
$(eval $(call top_test,inter_layers_search_64x64_slow,+test=frames +cfg=$(TOP_CFG)/inter_layers_search_64x64.cfg +clip=pan_mid $(TOP_SLOW_MEM) +watchdog=30000000))
# The descriptors and clip of the slow layer run are those of top_inter_layers_search_64x64, and
# searched inter frames run under the same slow memory in the ROI and stop pairs below, so the slow
# layer run is left to make test-search-long
SEARCH_LONG += top_inter_layers_search_64x64_slow
$(eval $(call top_test,inter_roi_search_128x64,+test=frames +cfg=$(TOP_CFG)/inter_roi_search_128x64.cfg +clip=pan_slow +watchdog=20000000))
$(eval $(call top_test,inter_roi_search_128x64_slow,+test=frames +cfg=$(TOP_CFG)/inter_roi_search_128x64.cfg +clip=pan_slow $(TOP_SLOW_MEM) +watchdog=30000000))
$(eval $(call top_test,inter_stop_search_64x64,+test=frames +cfg=$(TOP_CFG)/inter_stop_search_64x64.cfg +clip=pan_mid +abort_walk_delay=1000 +watchdog=20000000))
top_inter_stop_search_64x64_FILES := $(TOP_STAGE_F)
$(eval $(call top_test,inter_stop_search_64x64_slow,+test=frames +cfg=$(TOP_CFG)/inter_stop_search_64x64.cfg +clip=pan_mid +abort_walk_delay=200 $(TOP_SLOW_MEM) +watchdog=30000000))
top_inter_stop_search_64x64_slow_FILES := $(TOP_STAGE_F)

# Ten-frame inter runs at 640x360 and 1280x720, outside CI (make test-inter-long).
# Every run fails on a mean above 9,000 cycles per SB from the first frame
# start to the last record, or on any stage above 12,000 cycles on one SB.

# $(call top_inter_long_test,NAME,PLUSARGS)
define top_inter_long_test
INTER_LONG += top_$(1)
top_$(1)_FILES := $(TOP_STAGE_F)
top_$(1)_TOP   := tb_top
top_$(1)_ARGS  := $(2)
top_$(1)_CSRC  :=
endef

INTER_LONG_CLIPS := pan_slow pan_mid pan_edge pan_fast pan_mandel pan_mandel_mid pan_mandel_fast

$(foreach size,640x360 1280x720,$(foreach q,40 100 180,\
  $(foreach clip,$(INTER_LONG_CLIPS),\
    $(eval $(call top_inter_long_test,inter_long_$(size)_$(clip)_q$(q),+test=frames +cfg=$(TOP_CFG)/inter_long_pan_$(size)_q$(q).cfg +clip=$(clip) +throughput +stage_limits +watchdog=$(if $(filter 640x360,$(size)),400000000,1600000000))))\
  $(eval $(call top_inter_long_test,inter_long_$(size)_occlusion_q$(q),+test=frames +cfg=$(TOP_CFG)/inter_long_occl_$(size)_q$(q).cfg +clip=occlusion +throughput +stage_limits +watchdog=$(if $(filter 640x360,$(size)),400000000,1600000000)))))

INTER_LONG_RESULTS = $(addprefix $(BUILD)/test/,$(addsuffix .result,$(INTER_LONG)))

.PHONY: test-inter-long
test-inter-long:
	@rm -f $(INTER_LONG_RESULTS)
	@$(MAKE) --no-print-directory -k -j$(or $(LONG_JOBS),2) TEST_TIMEOUT=$(or $(LONG_TIMEOUT),86400) \
	  $(INTER_LONG_RESULTS) || true
	@dv/summarize.sh "" $(INTER_LONG_RESULTS)
