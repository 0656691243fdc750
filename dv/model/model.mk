# ============================================================================
# model.mk : encoder model build and model-level tests
# ============================================================================

MODEL_SRCS     := $(sort $(wildcard dv/model/wv_model_*.cc))
MODEL_DPI_SRCS := $(filter-out dv/model/wv_model_main.cc,$(MODEL_SRCS))
MODEL_BIN      := $(BUILD)/model/wv_model
MODEL_TEST     := dv/tests/model_ffmpeg.sh

.PHONY: model
model: $(MODEL_BIN)

$(MODEL_BIN): $(MODEL_SRCS) $(wildcard dv/model/*.h)
	@mkdir -p $(@D)
	g++ -O2 -std=c++17 -Wall -o $@ $(MODEL_SRCS)

# ============================================================================
# Boolean coder against a second encoder and a decoder
# ============================================================================
TESTS_SCRIPT += model_bool
model_bool_CMD := mkdir -p $(BUILD)/model && g++ -O2 -std=c++17 -Idv/model \
  dv/model/wv_bool_check.cc dv/model/wv_model_bool.cc -o $(BUILD)/model/wv_bool_check \
  && $(BUILD)/model/wv_bool_check

# ============================================================================
# Keyframes, every fixed partition at qindex 40, 100 and 180
# ============================================================================
MODEL_SIZES := 64x64 128x128 642x358
MODEL_CLIPS := testsrc2 mandelbrot smptebars noise

define model_kf_case
TESTS_SCRIPT += model_kf_$(1)_$(2)
model_kf_$(1)_$(2)_CMD := $(MODEL_TEST) model_kf_$(1)_$(2) $(2) $(1)
endef
$(foreach size,$(MODEL_SIZES),$(foreach clip,$(MODEL_CLIPS),$(eval $(call model_kf_case,$(size),$(clip)))))

# ============================================================================
# Tile columns, frame sizes, modes, filter levels and sequences
# ============================================================================
TESTS_SCRIPT += model_tiles_testsrc2
model_tiles_testsrc2_CMD := $(MODEL_TEST) model_tiles_testsrc2 testsrc2 642x358 \
  tile_cols_log2=1 qindex=40,180

TESTS_SCRIPT += model_tiles_noise
model_tiles_noise_CMD := $(MODEL_TEST) model_tiles_noise noise 642x358 \
  tile_cols_log2=1 qindex=100 level=36

TESTS_SCRIPT += model_tiles4_mandelbrot
model_tiles4_mandelbrot_CMD := $(MODEL_TEST) model_tiles4_mandelbrot mandelbrot 1280x720 \
  tile_cols_log2=2 qindex=100 fixed_part=2,4 level=20

TESTS_SCRIPT += model_odd_18x34
model_odd_18x34_CMD := $(MODEL_TEST) model_odd_18x34 smptebars 18x34 qindex=60,200

TESTS_SCRIPT += model_odd_130x70
model_odd_130x70_CMD := $(MODEL_TEST) model_odd_130x70 mandelbrot 130x70 qindex=60,200

TESTS_SCRIPT += model_all_modes
model_all_modes_CMD := $(MODEL_TEST) model_all_modes noise 642x358 qindex=40,200 \
  tile_cols_log2=1 debug_candidates=1

TESTS_SCRIPT += model_lf_levels
model_lf_levels_CMD := $(MODEL_TEST) model_lf_levels mandelbrot 642x358 \
  qindex=100 fixed_part=3,5 level=0,1,8,15,16,31,32,47,48,63

TESTS_SCRIPT += model_sequence
model_sequence_CMD := $(MODEL_TEST) model_sequence testsrc2 642x358 frames=4 \
  descriptors=dv/tests/cases/seq_refused.cfg expect=DONE,CONFIG_ERROR,DONE,DONE

TESTS_SCRIPT += model_frames
model_frames_CMD := $(MODEL_TEST) model_frames testsrc2 128x128 \
  qindex=100 fixed_part=3 frames=3

# ============================================================================
# Refused descriptors
# ============================================================================
TESTS_SCRIPT += model_config_qindex0
model_config_qindex0_CMD := $(MODEL_TEST) model_config_qindex0 testsrc2 64x64 qindex=0 \
  fixed_part=3 outcome=CONFIG_ERROR

TESTS_SCRIPT += model_config_fixed6
model_config_fixed6_CMD := $(MODEL_TEST) model_config_fixed6 testsrc2 64x64 qindex=100 \
  fixed_part=6,7 outcome=CONFIG_ERROR

TESTS_SCRIPT += model_config_tiles
model_config_tiles_CMD := $(MODEL_TEST) model_config_tiles testsrc2 448x64 qindex=100 \
  fixed_part=2 tile_cols_log2=1 outcome=CONFIG_ERROR

# ============================================================================
# The model through DPI, as a testbench calls it
# ============================================================================
TESTS += model_dpi
model_dpi_FILES := dv/model/model_dpi.f
model_dpi_TOP   := tb_model_dpi
model_dpi_CSRC  := $(MODEL_DPI_SRCS)
model_dpi_SEED  := 1

# ============================================================================
# Contexts, adaptation and delta updates
# ============================================================================
TESTS_SCRIPT += model_delta
model_delta_CMD := mkdir -p $(BUILD)/model && g++ -O2 -std=c++17 -Idv/model \
  dv/model/wv_delta_check.cc $(MODEL_DPI_SRCS) -o $(BUILD)/model/wv_delta_check \
  && $(BUILD)/model/wv_delta_check

TESTS_SCRIPT += model_seq_ctx
model_seq_ctx_CMD := $(MODEL_TEST) model_seq_ctx testsrc2 64x64 frames=8 \
  descriptors=dv/tests/top/cfg/seq_ctx_64.cfg expect=DONE,DONE,DONE,DONE,DONE,DONE,DONE,DONE

TESTS_SCRIPT += model_seq_ctx_mandelbrot
model_seq_ctx_mandelbrot_CMD := $(MODEL_TEST) model_seq_ctx_mandelbrot mandelbrot 64x64 frames=8 \
  descriptors=dv/tests/top/cfg/seq_ctx_64.cfg expect=DONE,DONE,DONE,DONE,DONE,DONE,DONE,DONE

# ============================================================================
# Rate control and temporal layers
# ============================================================================
TESTS_SCRIPT += model_seq_cbr
model_seq_cbr_CMD := $(MODEL_TEST) model_seq_cbr mandelbrot 64x64 frames=7 \
  descriptors=dv/tests/top/cfg/seq_cbr_64.cfg expect=DROPPED,DONE,DROPPED,DONE,DROPPED,DONE,DONE

TESTS_SCRIPT += model_seq_vbr_layers
model_seq_vbr_layers_CMD := $(MODEL_TEST) model_seq_vbr_layers mandelbrot 64x64 frames=10 \
  descriptors=dv/tests/top/cfg/seq_vbr_layers_64.cfg \
  expect=DONE,DONE,DONE,DONE,DONE,DONE,DONE,DONE,DONE,DONE

# ============================================================================
# Rate-control figures over 90 frames, outside make test
# ============================================================================
RC_FIGURE_SIZES ?= 640x360 1280x720
RC_FIGURE_JOBS  ?= 2

.PHONY: rc-figures
rc-figures: $(MODEL_BIN)
	@JOBS=$(RC_FIGURE_JOBS) CLIPS="$(RC_FIGURE_CLIPS)" RUNS="$(RC_FIGURE_RUNS)" \
	  dv/tests/rc_figures.sh $(MODEL_BIN) $(RC_FIGURE_SIZES)

# ============================================================================
# Directed sequences of the top-level tests
# ============================================================================
TESTS_SCRIPT += model_seq_drop_ctx
model_seq_drop_ctx_CMD := $(MODEL_TEST) model_seq_drop_ctx mandelbrot 64x64 frames=4 \
  descriptors=dv/tests/top/cfg/seq_drop_ctx_64.cfg expect=DONE,DROPPED,DONE,DONE

TESTS_SCRIPT += model_seq_abort_ctx
model_seq_abort_ctx_CMD := $(MODEL_TEST) model_seq_abort_ctx mandelbrot 64x64 frames=4 \
  descriptors=dv/tests/top/cfg/seq_abort_ctx_64.cfg expect=DONE,ABORTED,DONE,DONE

TESTS_SCRIPT += model_seq_io_among_kf
model_seq_io_among_kf_CMD := $(MODEL_TEST) model_seq_io_among_kf mandelbrot 64x64 frames=6 \
  descriptors=dv/tests/top/cfg/seq_io_among_kf_64.cfg expect=DONE,DONE,DONE,DONE,DONE,DONE

TESTS_SCRIPT += model_seq_abort_phases
model_seq_abort_phases_CMD := $(MODEL_TEST) model_seq_abort_phases mandelbrot 64x64 frames=10 \
  descriptors=dv/tests/top/cfg/seq_abort_phases_64.cfg \
  expect=DONE,ABORTED,DONE,DONE,ABORTED,DONE,DONE,ABORTED,DONE,DONE

TESTS_SCRIPT += model_seq_tiles
model_seq_tiles_CMD := $(MODEL_TEST) model_seq_tiles mandelbrot 642x358 frames=3 \
  descriptors=dv/tests/top/cfg/seq_tiles_642.cfg expect=DONE,DONE,DONE
# Search quality against the exhaustive search, outside CI
.PHONY: search-quality
search-quality: $(MODEL_BIN)
	dv/tests/search_quality.sh $(MODEL_BIN) $(BUILD)/search_quality $(or $(JOBS),2) \
	  $(or $(SEARCH_CTRL),0x4E200003) "$(or $(SEARCH_KINDS),key inter)"

# Partition search, exhaustive and under SEARCH_CTRL
TESTS_SCRIPT += model_search_mandelbrot
model_search_mandelbrot_CMD := $(MODEL_TEST) model_search_mandelbrot mandelbrot 642x358 \
  fixed_part=0 qindex=40,100,180

TESTS_SCRIPT += model_search_tiles
model_search_tiles_CMD := $(MODEL_TEST) model_search_tiles testsrc2 642x358 \
  fixed_part=0 qindex=100 tile_cols_log2=1

TESTS_SCRIPT += model_search_odd_130x70
model_search_odd_130x70_CMD := $(MODEL_TEST) model_search_odd_130x70 smptebars 130x70 \
  fixed_part=0 qindex=60,200

TESTS_SCRIPT += model_search_odd_18x34
model_search_odd_18x34_CMD := $(MODEL_TEST) model_search_odd_18x34 noise 18x34 \
  fixed_part=0 qindex=60,200

TESTS_SCRIPT += model_search_ctrl
model_search_ctrl_CMD := $(MODEL_TEST) model_search_ctrl smptebars 136x80 frames=5 \
  descriptors=dv/tests/cases/search_ctrl.cfg expect=DONE,DONE,DONE,DONE,DONE

# Search rates against the cost of the symbols the tokenizer emits
TESTS_SCRIPT += model_rate_check
model_rate_check_CMD := mkdir -p $(BUILD)/model/rate_clips \
  && for c in mandelbrot:130x70 smptebars:136x80 testsrc2:72x40 pan_mid:136x80 pan_back:72x40; do \
       dv/tests/cases/gen_clip.sh $${c%:*} $${c\#*:} 2 $(BUILD)/model/rate_clips/$${c%:*}_$${c\#*:}.nv12 \
       || exit 1; done \
  && g++ -O2 -std=c++17 -Idv/model dv/model/wv_rate_check.cc $(MODEL_DPI_SRCS) \
       -o $(BUILD)/model/wv_rate_check \
  && $(BUILD)/model/wv_rate_check $(BUILD)/model/rate_clips

# Cost and rate entry points through DPI
TESTS += model_cost_dpi
model_cost_dpi_FILES := dv/model/model_cost_dpi.f
model_cost_dpi_TOP   := tb_model_cost_dpi
model_cost_dpi_CSRC  := $(MODEL_DPI_SRCS)
model_cost_dpi_SEED  := 1

# Motion search against a second reading of its unit document
TESTS_SCRIPT += model_me_check
model_me_check_CMD := mkdir -p $(BUILD)/model && g++ -O2 -std=c++17 -Idv/model \
  dv/model/wv_me_check.cc dv/model/wv_model_me.cc -o $(BUILD)/model/wv_me_check \
  && $(BUILD)/model/wv_me_check
# ============================================================================
# Inter frames of intra blocks, the sequences of the top-level tests
# ============================================================================
TESTS_SCRIPT += model_seq_inter_ctx
model_seq_inter_ctx_CMD := $(MODEL_TEST) model_seq_inter_ctx mandelbrot 64x64 frames=12 \
  libvpx=1 descriptors=dv/tests/top/cfg/seq_inter_ctx_64.cfg \
  expect=DONE,DONE,DONE,DONE,DONE,DONE,DONE,DONE,DONE,DONE,DONE,DONE

TESTS_SCRIPT += model_seq_inter_drop_ctx
model_seq_inter_drop_ctx_CMD := $(MODEL_TEST) model_seq_inter_drop_ctx mandelbrot 64x64 frames=5 \
  libvpx=1 descriptors=dv/tests/top/cfg/seq_inter_drop_ctx_64.cfg expect=DONE,DONE,DROPPED,DONE,DONE

TESTS_SCRIPT += model_seq_inter_after_key
model_seq_inter_after_key_CMD := $(MODEL_TEST) model_seq_inter_after_key mandelbrot 64x64 frames=4 \
  libvpx=1 descriptors=dv/tests/top/cfg/seq_inter_after_key_64.cfg expect=DONE,DROPPED,DONE,DONE

TESTS_SCRIPT += model_seq_inter_io
model_seq_inter_io_CMD := $(MODEL_TEST) model_seq_inter_io smptebars 128x128 frames=4 \
  libvpx=1 descriptors=dv/tests/top/cfg/seq_inter_io_128.cfg expect=DONE,DONE,DONE,DONE

TESTS_SCRIPT += model_seq_inter_layers
model_seq_inter_layers_CMD := $(MODEL_TEST) model_seq_inter_layers testsrc2 72x40 frames=9 \
  libvpx=1 descriptors=dv/tests/top/cfg/seq_inter_layers_72x40.cfg \
  expect=DONE,DONE,DONE,DONE,DONE,DONE,DONE,DONE,DONE

TESTS_SCRIPT += model_seq_inter_abort
model_seq_inter_abort_CMD := $(MODEL_TEST) model_seq_inter_abort mandelbrot 64x64 frames=4 \
  libvpx=1 descriptors=dv/tests/top/cfg/seq_inter_abort_64.cfg expect=DONE,ABORTED,DONE,DONE

# Inter frames that enable no reference are refused
TESTS_SCRIPT += model_seq_inter_refused
model_seq_inter_refused_CMD := $(MODEL_TEST) model_seq_inter_refused testsrc2 64x64 frames=7 \
  libvpx=1 descriptors=dv/tests/top/cfg/seq_inter_refused_64.cfg \
  expect=DONE,CONFIG_ERROR,DONE,DONE,CONFIG_ERROR,CONFIG_ERROR,DONE

TESTS_SCRIPT += model_seq_inter_tiles
model_seq_inter_tiles_CMD := $(MODEL_TEST) model_seq_inter_tiles mandelbrot 512x32 frames=2 \
  libvpx=1 descriptors=dv/tests/top/cfg/seq_inter_tiles_512x32.cfg expect=DONE,DONE

TESTS_SCRIPT += model_seq_inter_search
model_seq_inter_search_CMD := $(MODEL_TEST) model_seq_inter_search mandelbrot 64x64 frames=3 \
  libvpx=1 descriptors=dv/tests/top/cfg/seq_inter_search_64.cfg expect=DONE,DONE,DONE

# ============================================================================
# Inter blocks: the inputs of the top-level tests top_inter_*, and a larger
# pan over three references
# ============================================================================
TESTS_SCRIPT += model_inter_pan_slow
model_inter_pan_slow_CMD := $(MODEL_TEST) model_inter_pan_slow pan_slow 64x64 frames=4 \
  libvpx=1 descriptors=dv/tests/top/cfg/inter_pan_slow_64x64.cfg expect=DONE,DONE,DONE,DONE

TESTS_SCRIPT += model_inter_pan_mid_3ref
model_inter_pan_mid_3ref_CMD := $(MODEL_TEST) model_inter_pan_mid_3ref pan_mid 192x128 frames=6 \
  libvpx=1 descriptors=dv/tests/top/cfg/inter_pan_mid_3ref_192x128.cfg \
  expect=DONE,DONE,DONE,DONE,DONE,DONE

TESTS_SCRIPT += model_inter_pan_edge
model_inter_pan_edge_CMD := $(MODEL_TEST) model_inter_pan_edge pan_edge 192x64 frames=3 \
  libvpx=1 descriptors=dv/tests/top/cfg/inter_pan_edge_192x64.cfg expect=DONE,DONE,DONE

TESTS_SCRIPT += model_inter_pan_fast
model_inter_pan_fast_CMD := $(MODEL_TEST) model_inter_pan_fast pan_fast 192x64 frames=3 \
  libvpx=1 descriptors=dv/tests/top/cfg/inter_pan_edge_192x64.cfg expect=DONE,DONE,DONE

TESTS_SCRIPT += model_inter_border
model_inter_border_CMD := $(MODEL_TEST) model_inter_border pan_back 72x40 frames=4 \
  libvpx=1 descriptors=dv/tests/top/cfg/inter_border_72x40.cfg expect=DONE,DONE,DONE,DONE

TESTS_SCRIPT += model_inter_occlusion
model_inter_occlusion_CMD := $(MODEL_TEST) model_inter_occlusion occlusion 64x64 frames=6 \
  libvpx=1 descriptors=dv/tests/top/cfg/inter_occlusion_64x64.cfg \
  expect=DONE,DONE,DONE,DONE,DONE,DONE

TESTS_SCRIPT += model_inter_static
model_inter_static_CMD := $(MODEL_TEST) model_inter_static smptebars 128x64 frames=4 \
  libvpx=1 descriptors=dv/tests/top/cfg/inter_static_128x64.cfg expect=DONE,DONE,DONE,DONE

TESTS_SCRIPT += model_inter_prev_mvs
model_inter_prev_mvs_CMD := $(MODEL_TEST) model_inter_prev_mvs pan_mandel 64x64 frames=6 \
  libvpx=1 descriptors=dv/tests/top/cfg/inter_prev_mvs_64x64.cfg \
  expect=DONE,DONE,DONE,DONE,DONE,DONE

TESTS_SCRIPT += model_inter_tiles
model_inter_tiles_CMD := $(MODEL_TEST) model_inter_tiles pan_mid 512x32 frames=3 \
  libvpx=1 descriptors=dv/tests/top/cfg/inter_tiles_512x32.cfg expect=DONE,DONE,DONE

TESTS_SCRIPT += model_inter_drop_abort
model_inter_drop_abort_CMD := $(MODEL_TEST) model_inter_drop_abort pan_slow 64x64 frames=6 \
  libvpx=1 descriptors=dv/tests/top/cfg/inter_drop_abort_64x64.cfg \
  expect=DONE,DONE,DROPPED,DONE,ABORTED,DONE

TESTS_SCRIPT += model_inter_mvref3
model_inter_mvref3_CMD := $(MODEL_TEST) model_inter_mvref3 mvref3 192x128 frames=2 \
  libvpx=1 descriptors=dv/tests/top/cfg/inter_mvref3_192x128.cfg expect=DONE,DONE

TESTS_SCRIPT += model_inter_mvref3_prune
model_inter_mvref3_prune_CMD := $(MODEL_TEST) model_inter_mvref3_prune mvref3 192x128 frames=3 \
  libvpx=1 descriptors=dv/tests/top/cfg/inter_mvref3_prune_192x128.cfg expect=DONE,DONE,DONE

# The inputs of the top-level tests contain the cases they are named for
TESTS_SCRIPT += model_case_mvref3 model_case_mvref3_prune model_case_static model_case_occlusion
model_case_mvref3_CMD    := dv/tests/model_case.sh mvref3
model_case_mvref3_prune_CMD := dv/tests/model_case.sh mvref3_prune
model_case_static_CMD    := dv/tests/model_case.sh static
model_case_occlusion_CMD := dv/tests/model_case.sh occlusion

# ============================================================================
# ROI segmentation
# ============================================================================
TESTS_SCRIPT += model_roi_kf_64
model_roi_kf_64_CMD := $(MODEL_TEST) model_roi_kf_64 testsrc2 64x64 frames=1 \
  libvpx=1 descriptors=dv/tests/top/cfg/roi_kf_64_q60.cfg expect=DONE

TESTS_SCRIPT += model_roi_kf_128
model_roi_kf_128_CMD := $(MODEL_TEST) model_roi_kf_128 mandelbrot 128x128 frames=1 \
  libvpx=1 descriptors=dv/tests/top/cfg/roi_kf_128_q100.cfg expect=DONE

TESTS_SCRIPT += model_roi_kf_128_p3
model_roi_kf_128_p3_CMD := $(MODEL_TEST) model_roi_kf_128_p3 smptebars 128x128 frames=1 \
  libvpx=1 descriptors=dv/tests/top/cfg/roi_kf_128_p3_q100.cfg expect=DONE

TESTS_SCRIPT += model_roi_seq
model_roi_seq_CMD := $(MODEL_TEST) model_roi_seq testsrc2 64x64 frames=4 \
  libvpx=1 descriptors=dv/tests/top/cfg/roi_seq_64.cfg expect=DONE,DONE,DONE,DONE

TESTS_SCRIPT += model_roi_limits
model_roi_limits_CMD := $(MODEL_TEST) model_roi_limits testsrc2 72x40 frames=7 \
  libvpx=1 descriptors=dv/tests/top/cfg/roi_limits_72x40.cfg expect=DONE,DONE,DONE,DONE,DONE,DONE,DONE

TESTS_SCRIPT += model_roi_tiles
model_roi_tiles_CMD := $(MODEL_TEST) model_roi_tiles mandelbrot 512x64 frames=2 \
  libvpx=1 descriptors=dv/tests/top/cfg/roi_tiles_512x64.cfg expect=DONE,DONE
