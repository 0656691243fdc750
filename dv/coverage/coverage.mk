# =============================================================================
# coverage.mk : line, branch and cover point coverage in Verilator
# =============================================================================

COV_DIR        := $(BUILD)/cov
COV_EXCLUSIONS := dv/coverage/exclusions.txt
COV_TARGET     ?= 90
COV_TIMEOUT    ?= 3600

# The C++ of a coverage build is compiled without optimization, because compile time dominates the
# target and the unit runs are short
COV_OPT        ?= OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

# Unit testbenches first, so that their figures arrive before the long top-level builds
COV_TESTS      ?= $(filter-out top_%,$(TESTS)) $(filter top_%,$(TESTS))
COV_RESULTS    := $(addprefix $(COV_DIR)/run/,$(addsuffix .result,$(COV_TESTS)))

.PHONY: coverage coverage-report

coverage:
	@rm -rf $(COV_DIR)/run $(COV_DIR)/merged.dat $(COV_DIR)/annotated $(COV_DIR)/report.txt
	@mkdir -p $(COV_DIR)/run
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j$(JOBS) $(COV_RESULTS) || true; \
	echo "builds and runs took $$(( $$(date +%s) - start ))s" > $(COV_DIR)/time.txt
	@$(MAKE) --no-print-directory coverage-report

# A missing result or data file, a failed run or a failed merge fails the target. The report is
# still written, so that the figures of the other runs can be read.
coverage-report:
	@rc=0; \
	dv/coverage/merge.sh $(COV_DIR) "$(KNOWN_FAILING)" $(COV_TESTS) || rc=1; \
	dv/coverage/report.py --data $(COV_DIR)/merged.dat --exclusions $(COV_EXCLUSIONS) \
	  --filelist $(MACRO_F) --filelist $(RTL_F) --target $(COV_TARGET) \
	  --out $(COV_DIR)/report.txt || rc=1; \
	exit $$rc

# A build is redone when a file that Verilator read for it changes
cov_deps = $(shell sed -n "s/^.* : //p" $(COV_DIR)/bin/$(1)/V*__ver.d 2>/dev/null)

# A failed build leaves no binary and its runs fail, but the builds behind it still go on.
# Each build waits for the one before it, so that one Verilator build runs at a time while the runs
# of finished builds take the other job slot
define cov_build
$(COV_DIR)/bin/$(1)/sim: $(addprefix $(CURDIR)/,$($(2)_CSRC)) $$(call cov_deps,$(1)) | $(if $(3),$(COV_DIR)/bin/$(3)/sim)
	@mkdir -p $(COV_DIR)/bin/$(1)
	@echo "coverage build $(1)"
	@start=$$$$(date +%s); \
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 \
	  --coverage-line --coverage-user -MAKEFLAGS "$(COV_OPT)" \
	  -f $($(2)_FILES) $(addprefix $(CURDIR)/,$($(2)_CSRC)) --top-module $($(2)_TOP) \
	  -Mdir $(COV_DIR)/bin/$(1) -o sim > $(COV_DIR)/bin/$(1).log 2>&1 \
	  || { tail -n 20 $(COV_DIR)/bin/$(1).log; rm -f $$@; }; \
	echo "build took $$$$(( $$$$(date +%s) - start ))s" >> $(COV_DIR)/bin/$(1).log
endef

# Runs also go one behind the other, so that with two jobs one slot always builds. A run never
# fails its rule, so the runs behind a failed one still go on.
define cov_run
$(COV_DIR)/run/$(1).result: $(COV_DIR)/bin/$(call vl_key,$(1))/sim FORCE | $(if $(2),$(COV_DIR)/run/$(2).result)
	@mkdir -p $(COV_DIR)/run/$(1)
	@if [ ! -x $(COV_DIR)/bin/$(call vl_key,$(1))/sim ]; then \
	  echo "FAIL build failed ($(COV_DIR)/bin/$(call vl_key,$(1)).log)" > $$@; exit 0; fi; \
	start=$$$$(date +%s); \
	timeout $(COV_TIMEOUT) $(COV_DIR)/bin/$(call vl_key,$(1))/sim +verilator+seed+$(or $($(1)_SEED),1) \
	  +verilator+coverage+file+$(COV_DIR)/run/$(1).dat \
	  $($(1)_ARGS) +outdir=$(COV_DIR)/run/$(1) > $(COV_DIR)/run/$(1).log 2>&1; rc=$$$$?; \
	took=$$$$(( $$$$(date +%s) - start )); \
	if dv/verdict.sh $$$$rc $(COV_DIR)/run/$(1).log; then echo "PASS $$$${took}s" > $$@; \
	else echo "FAIL rc=$$$$rc $$$${took}s" > $$@; fi
endef

$(foreach t,$(COV_TESTS),$(if $(VLK_$(call vl_key,$(t))),,$(eval VLK_$(call vl_key,$(t)) := $(t))))
cov_unique = $(if $(1),$(firstword $(1)) $(call cov_unique,$(filter-out $(firstword $(1)),$(1))))
COV_KEYS := $(call cov_unique,$(foreach t,$(COV_TESTS),$(call vl_key,$(t))))
$(foreach k,$(COV_KEYS),$(eval $(call cov_build,$(k),$(VLK_$(k)),$(cov_previous)))$(eval cov_previous := $(k)))
$(foreach t,$(COV_TESTS),$(eval $(call cov_run,$(t),$(cov_before)))$(eval cov_before := $(t)))
