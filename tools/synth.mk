# =============================================================================
# synth.mk : gatesyn synthesis of the design and its units
# =============================================================================

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
SYNTH_DIR      ?= $(BUILD)/syn
SYNTH_SDC      ?= syn/constraints.sdc
SYNTH_FILES    ?= $(RTL_F)
SYNTH_THREADS  ?= 2
SYNTH_JOBS     ?= 2
SYNTH_TIMEOUT  ?= 3600
SYNTH_UNITS    ?= wv_ctrl wv_rc wv_mem wv_ie wv_md wv_lf wv_tok wv_prob wv_bsw
SYNTH_TOPS     ?= $(SYNTH_UNITS)
SYNTH_BLACKBOX ?=
SYNTH_PARAMS   ?=

# Slow corner, RVT cells, macros last because the first library sets the units
ASAP7_NLDM     ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS = $(addprefix $(ASAP7_NLDM)/, \
                    asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                    asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                    asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                    asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                    asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS = $(addprefix $(ASAP7_NLDM)/, \
                    $(addsuffix .lib,$(basename $(notdir $(MACRO_MODELS)))))

SYNTH_RUNS := $(addprefix $(SYNTH_DIR)/,$(addsuffix /run.json,$(SYNTH_TOPS)))

.PHONY: synth
synth:
	@rm -f $(SYNTH_DIR)/summary.txt
	@$(MAKE) --no-print-directory -k -j$(SYNTH_JOBS) $(SYNTH_RUNS) || true
	@python3 tools/synth/summary.py $(SYNTH_DIR) $(SYNTH_TOPS) | tee $(SYNTH_DIR)/summary.txt; \
	  exit $${PIPESTATUS[0]}

# A run record that is missing or not "pass" fails the summary, so the
# exit status of one run does not stop the others.
$(SYNTH_DIR)/%/run.json: FORCE
	@rm -rf $(SYNTH_DIR)/$*
	@mkdir -p $(SYNTH_DIR)/$*
	@echo "synth $*"
	@SYNTH_BLACKBOX="$(SYNTH_BLACKBOX)" SYNTH_PARAMS="$(SYNTH_PARAMS)" \
	  timeout $(SYNTH_TIMEOUT) $(SYNTH_TOOL) --run-record $@ tools/synth/synth.tcl \
	  $* $(SYNTH_DIR)/$* $(SYNTH_FILES) $(SYNTH_SDC) $(SYNTH_THREADS) \
	  $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS) > $(SYNTH_DIR)/$*/synth.log 2>&1; \
	  echo $$? > $(SYNTH_DIR)/$*/exit_code

# -----------------------------------------------------------------------------
# Layout trial of one synthesized top (make pnr-wv_rc)
# -----------------------------------------------------------------------------
PNR_EXE        ?= $(shell command -v laypnr)
PNR_DIR        ?= $(SYNTH_DIR)/pnr

pnr-%: FORCE
	@test -s $(SYNTH_DIR)/$*/$*.v || { echo "pnr $*: no netlist, run make synth first"; exit 1; }
	@rm -rf $(PNR_DIR)/$*
	@mkdir -p $(PNR_DIR)/$*
	@echo "pnr $*"
	@$(MAKE) --no-print-directory -C $(PNR_DIR)/$* -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$* \
	  SYNTH_NETLIST_FILES=$(CURDIR)/$(SYNTH_DIR)/$*/$*.v \
	  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(SYNTH_THREADS) WORK_HOME=$(CURDIR)/$(PNR_DIR)/$* \
	  > $(PNR_DIR)/$*/flow.log 2>&1 || { tail -n 20 $(PNR_DIR)/$*/flow.log; exit 1; }
	@python3 tools/synth/layout_summary.py $(PNR_DIR)/$* $* | tee $(PNR_DIR)/$*/summary.txt; \
	  exit $${PIPESTATUS[0]}
