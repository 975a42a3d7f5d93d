# =============================================================================
# coverage.mk : Code and functional coverage over the unit and top-level tests
# =============================================================================

COVERAGE_ON       := $(filter 1,$(COVERAGE))
COVERAGE_DIR      := $(BUILD)/coverage
COVERAGE_MERGED   := $(COVERAGE_DIR)/merged
COVERAGE_TOOL     ?= verilator_coverage
COVERAGE_CHECK    := dv/coverage/check_coverage.py
COVERAGE_LIST     := dv/coverage/exclusions.txt
COVERAGE_PLAN     := doc/verification.rst
COVERAGE_TB       := dv/tb/ils_tb_coverage.sv
COVERAGE_LINE_MIN := 90
COVERAGE_BRANCH_MIN := 90

# The scope file keeps line points out of testbench code. Covergroups there
# are still recorded. The line counters split combinational blocks, so
# UNOPTFLAT appears in coverage builds only and is not fatal there.
COVERAGE_VFLAGS := $(if $(COVERAGE_ON),--coverage-line --coverage-user -Wno-UNOPTFLAT \
                     dv/coverage/scope.vlt)

coverage_file = $(if $(COVERAGE_ON),+verilator+coverage+file+$(COVERAGE_DIR)/$(1).dat)

# The top-level runner passes no coverage file, so the testbench names its own
# from +TEST and +SEED.
coverage_tb_flags = $(if $(COVERAGE_ON),$(COVERAGE_VFLAGS) +define+ILS_TB_COVERAGE \
  '+define+ILS_TB_COVERAGE_PREFIX="$(abspath $(COVERAGE_DIR))/$(1)"' $(COVERAGE_TB))

# =============================================================================
# Expected data files, one per run
# =============================================================================

COVERAGE_TARGETS := test-cmac test-sfu test-permute test-axi test-fetch test-issue \
                    test-top-small test-top-large

COVERAGE_RUNS_test-cmac      := cmac
COVERAGE_RUNS_test-sfu       := sfu
COVERAGE_RUNS_test-permute   := $(addprefix permute_lanes,$(PERMUTE_LANES))
COVERAGE_RUNS_test-axi       := $(AXI_RUNS)
COVERAGE_RUNS_test-fetch     := $(addprefix fetch_,$(patsubst %/,%,$(dir $(FETCH_RUNS))))
COVERAGE_RUNS_test-issue     := $(addprefix issue_lanes,$(ISSUE_LANES))
COVERAGE_RUNS_test-top-small := $(addprefix top_small.,$(subst :,.,$(TB_TESTS_small)))
COVERAGE_RUNS_test-top-large := $(addprefix top_large.,$(subst :,.,$(TB_TESTS_large)))

# Runs that must stop on an assertion write no data and are not expected.
COVERAGE_STALE_test-cmac      := cmac
COVERAGE_STALE_test-sfu       := sfu
COVERAGE_STALE_test-permute   := permute_*
COVERAGE_STALE_test-axi       := axi_* lsu_*
COVERAGE_STALE_test-fetch     := fetch_*
COVERAGE_STALE_test-issue     := issue_*
COVERAGE_STALE_test-top-small := top_small.*
COVERAGE_STALE_test-top-large := top_large.*

COVERAGE_EXPECTED := $(foreach target,$(COVERAGE_TARGETS),\
                       $(addprefix $(COVERAGE_DIR)/,$(addsuffix .dat,$(COVERAGE_RUNS_$(target)))))

# =============================================================================
# Coverage builds
# =============================================================================

# A run removes the data of its target first, so a crash leaves a gap
# rather than last run's file.
ifneq ($(COVERAGE_ON),)
$(foreach target,$(COVERAGE_TARGETS),$(eval $(target): coverage-clear-$(target)))
$(BUILD)/top_small_coverage/Vils_tb_top $(BUILD)/top_large_coverage/Vils_tb_top: $(COVERAGE_TB)
endif

.PHONY: $(addprefix coverage-clear-,$(COVERAGE_TARGETS))
$(addprefix coverage-clear-,$(COVERAGE_TARGETS)): coverage-clear-%:
	@mkdir -p $(COVERAGE_DIR)
	@rm -f $(addprefix $(COVERAGE_DIR)/,$(addsuffix .dat,$(COVERAGE_STALE_$*)))

# =============================================================================
# Merge and check
# =============================================================================

.PHONY: coverage
coverage:
	@if ! ls $(COVERAGE_DIR)/*.dat > /dev/null 2>&1; then \
	  echo "coverage: no data in $(COVERAGE_DIR), running make test COVERAGE=1"; \
	  $(MAKE) --no-print-directory test COVERAGE=1 || echo "coverage: make test COVERAGE=1 failed"; \
	fi
	@rm -rf $(COVERAGE_MERGED)
	@mkdir -p $(COVERAGE_MERGED)
	@missing=0; present=""; \
	for file in $(COVERAGE_EXPECTED); do \
	  if [ -s $$file ]; then present="$$present $$file"; \
	  else echo "coverage: missing $$file"; missing=$$((missing + 1)); fi; \
	done; \
	if [ -n "$$present" ]; then \
	  $(COVERAGE_TOOL) --write $(COVERAGE_MERGED)/merged.dat $$present \
	    > $(COVERAGE_MERGED)/merge.log 2>&1 || { cat $(COVERAGE_MERGED)/merge.log; missing=$$((missing + 1)); }; \
	  $(COVERAGE_TOOL) --annotate $(COVERAGE_MERGED)/annotated $(COVERAGE_MERGED)/merged.dat \
	    > $(COVERAGE_MERGED)/annotate.log 2>&1 || true; \
	fi; \
	$(PYTHON) $(COVERAGE_CHECK) --merged $(COVERAGE_MERGED)/merged.dat --inputs $$present \
	  --list $(COVERAGE_LIST) --plan $(COVERAGE_PLAN) --missing $$missing \
	  --line-min $(COVERAGE_LINE_MIN) --branch-min $(COVERAGE_BRANCH_MIN) \
	  --report $(COVERAGE_MERGED)/report.txt
