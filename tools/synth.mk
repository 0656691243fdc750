# =============================================================================
# synth.mk : gatesyn synthesis of the design and its units
# =============================================================================

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
SYNTH_DIR      ?= $(BUILD)/syn
SYNTH_SDC      ?=
SYNTH_FILES    ?= $(RTL_F)
SYNTH_THREADS  ?= 2
SYNTH_JOBS     ?= 1
SYNTH_TIMEOUT  ?= 3600
SYNTH_MEM_KB   ?= 20971520
SYNTH_UNITS    ?= wv_rc wv_ctrl wv_tok wv_mem wv_prob wv_bsw wv_lf wv_ie wv_me wv_md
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

# The top's own constraints for wv_venc_top, those of a unit for any other top,
# unless SYNTH_SDC names a file (syn/registers.sdc gives register figures only)
synth_sdc = $(or $(SYNTH_SDC),$(if $(filter $(TOP),$(1)),syn/top.sdc,syn/unit.sdc))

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
	@ulimit -v $(SYNTH_MEM_KB); \
	  SYNTH_BLACKBOX="$(SYNTH_BLACKBOX)" SYNTH_PARAMS="$(SYNTH_PARAMS)" RESET_UNBUFFERED=1 \
	  timeout $(SYNTH_TIMEOUT) $(SYNTH_TOOL) --run-record $@ tools/synth/synth.tcl \
	  $* $(SYNTH_DIR)/$* $(SYNTH_FILES) $(call synth_sdc,$*) $(SYNTH_THREADS) \
	  $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS) > $(SYNTH_DIR)/$*/synth.log 2>&1; \
	  echo $$? > $(SYNTH_DIR)/$*/exit_code

# -----------------------------------------------------------------------------
# Layout of synthesized tops (make pnr-wv_ctrl, make pnr)
# -----------------------------------------------------------------------------
PNR_EXE        ?= $(shell command -v laypnr)
PNR_DIR        ?= $(SYNTH_DIR)/pnr
PNR_UNITS      ?= $(SYNTH_UNITS)
PNR_THREADS    ?= $(shell nproc)
PNR_JOBS       ?= 1

pnr-%: FORCE
	@test -s $(SYNTH_DIR)/$*/$*.v || { echo "pnr $*: no netlist, run make synth first"; exit 1; }
	@rm -rf $(PNR_DIR)/$*
	@mkdir -p $(PNR_DIR)/$*
	@echo "pnr $*"
	@# The flow's make must neither keep going after an error nor share the jobs of make pnr
	@$(MAKE) --no-print-directory -S -j1 -C $(PNR_DIR)/$* -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$* \
	  SYNTH_NETLIST_FILES=$(CURDIR)/$(SYNTH_DIR)/$*/$*.v \
	  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_THREADS) WORK_HOME=$(CURDIR)/$(PNR_DIR)/$* \
	  > $(PNR_DIR)/$*/flow.log 2>&1 || { tail -n 20 $(PNR_DIR)/$*/flow.log; exit 1; }
	@python3 tools/synth/reports.py layout $(PNR_DIR) $* | tee $(PNR_DIR)/$*/summary.txt; \
	  exit $${PIPESTATUS[0]}

# Every unit of PNR_UNITS, whole, one after another. A unit without a netlist,
# a flow that stops and a layout that misses each fail the target, and the
# summary then names them.
.PHONY: pnr
pnr:
	@mkdir -p $(PNR_DIR)
	@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-,$(PNR_UNITS)) || true
	@python3 tools/synth/reports.py layout $(PNR_DIR) $(PNR_UNITS) | tee $(PNR_DIR)/summary.txt; \
	  exit $${PIPESTATUS[0]}

# -----------------------------------------------------------------------------
# Equivalence of a routed netlist to the RTL (make eq-wv_ctrl)
# -----------------------------------------------------------------------------
EQ_TOOL        ?= eqcheck
EQ_DIR         ?= $(SYNTH_DIR)/eq
EQ_WALL        ?= 3600
EQ_NETLIST      = $(PNR_DIR)/$*/results/asap7/$*/base/6_final.v

# The checker refuses inputs in its working folder, so they go one folder
# below it, and the job names them from there.
eq-%: FORCE
	@test -s $(EQ_NETLIST) || { echo "eq $*: no routed netlist, run make pnr-$* first"; exit 1; }
	@rm -rf $(EQ_DIR)/$*
	@mkdir -p $(EQ_DIR)/$*/in
	@echo "eq $*"
	@$(SYNTH_TOOL) ref --top $* $(addprefix --lib ,$(SYNTH_MACRO_LIBS)) -o $(EQ_DIR)/$*/in/ref.v \
	  --findings $(EQ_DIR)/$*/in/findings.txt -f $(SYNTH_FILES) > $(EQ_DIR)/$*/ref.log 2>&1 \
	  || { tail -n 5 $(EQ_DIR)/$*/ref.log; exit 1; }
	@cp $(EQ_NETLIST) $(EQ_DIR)/$*/in/routed.v
	@cp -r $(SYNTH_DIR)/$*/stages $(EQ_DIR)/$*/in/stages
	@python3 tools/synth/eq_job.py $* $(EQ_DIR)/$*/in/findings.txt $(EQ_WALL) $(SYNTH_THREADS) \
	  $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS) > $(EQ_DIR)/$*/job.yaml
	@cd $(EQ_DIR)/$* && { ulimit -v $(SYNTH_MEM_KB); $(EQ_TOOL) --config job.yaml > eq.log 2>&1; \
	  echo $$? > exit_code; }
	@python3 tools/synth/reports.py eq $(EQ_DIR) $*

# -----------------------------------------------------------------------------
# Check of every report of synthesis, layout and equivalence
# -----------------------------------------------------------------------------
REPORT_TOPS    ?= $(SYNTH_TOPS)
REPORT_LAYOUT  ?=
REPORT_EQ      ?=

.PHONY: syn-report
syn-report:
	@python3 tools/synth/reports.py all $(SYNTH_DIR) "$(REPORT_TOPS)" "$(REPORT_LAYOUT)" "$(REPORT_EQ)"
