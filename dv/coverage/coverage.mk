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

# The MMSE block is checked on its own, against its own test plan and list.
COVERAGE_MMSE_MERGED := $(COVERAGE_DIR)/merged_mmse
COVERAGE_MMSE_LIST   := dv/coverage/mmse_exclusions.txt
COVERAGE_MMSE_PLAN   := doc/mmse_verification.rst

# The scope file keeps line points out of testbench code. Covergroups there
# are still recorded. The line counters split combinational blocks, so
# UNOPTFLAT appears in coverage builds only and is not fatal there.
COVERAGE_VFLAGS := $(if $(COVERAGE_ON),--coverage-line --coverage-user -Wno-UNOPTFLAT \
                     dv/coverage/scope.vlt)

coverage_file = $(if $(COVERAGE_ON),+verilator+coverage+file+$(COVERAGE_DIR)/$(1).dat)
coverage_file_abs = $(if $(COVERAGE_ON),+verilator+coverage+file+$(abspath $(COVERAGE_DIR))/$(1).dat)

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

# MMSE block. The reference model check runs no RTL and writes no data, and
# the stream checker runs of test-mmse-csr are built without coverage.
COVERAGE_MMSE_TARGETS := test-mmse-chan test-mmse-gram test-mmse-inv test-mmse-weight \
                         test-mmse-apply test-mmse-csr test-mmse-top test-mmse-perf

COVERAGE_RUNS_test-mmse-chan   = mmse_chan
COVERAGE_RUNS_test-mmse-gram   = $(addprefix mmse_gram.,$(GRAM_SEEDS))
COVERAGE_RUNS_test-mmse-inv    = mmse_inv
COVERAGE_RUNS_test-mmse-weight = mmse_weight
COVERAGE_RUNS_test-mmse-apply  = mmse_apply
COVERAGE_RUNS_test-mmse-csr    = $(addprefix mmse_csr.,$(MMSE_CSR_SEEDS))
COVERAGE_RUNS_test-mmse-top    = $(addprefix mmse_top.,$(subst :,.,$(MMSE_TB_TESTS)))
COVERAGE_RUNS_test-mmse-perf   = $(addprefix mmse_top.,$(subst :,.,$(MMSE_TB_PERF)))

# The top-level runner removes the file of each run itself.
COVERAGE_STALE_test-mmse-chan   := mmse_chan
COVERAGE_STALE_test-mmse-gram   := mmse_gram.*
COVERAGE_STALE_test-mmse-inv    := mmse_inv
COVERAGE_STALE_test-mmse-weight := mmse_weight
COVERAGE_STALE_test-mmse-apply  := mmse_apply
COVERAGE_STALE_test-mmse-csr    := mmse_csr.*

COVERAGE_MMSE_EXPECTED = $(foreach target,$(COVERAGE_MMSE_TARGETS),\
                           $(addprefix $(COVERAGE_DIR)/,$(addsuffix .dat,$(COVERAGE_RUNS_$(target)))))

# =============================================================================
# Coverage builds
# =============================================================================

# A run removes the data of its target first, so a crash leaves a gap
# rather than last run's file.
ifneq ($(COVERAGE_ON),)
$(foreach target,$(COVERAGE_TARGETS) $(filter-out test-mmse-top test-mmse-perf,$(COVERAGE_MMSE_TARGETS)),\
  $(eval $(target): coverage-clear-$(target)))
$(BUILD)/top_small_coverage/Vils_tb_top $(BUILD)/top_large_coverage/Vils_tb_top: $(COVERAGE_TB)
endif

.PHONY: $(addprefix coverage-clear-,$(COVERAGE_TARGETS) $(COVERAGE_MMSE_TARGETS))
$(addprefix coverage-clear-,$(COVERAGE_TARGETS) $(COVERAGE_MMSE_TARGETS)): coverage-clear-%:
	@mkdir -p $(COVERAGE_DIR)
	@rm -f $(addprefix $(COVERAGE_DIR)/,$(addsuffix .dat,$(COVERAGE_STALE_$*)))

# =============================================================================
# Merge and check
# =============================================================================

# merge_check,NAME,MERGED,EXPECTED,LIST,PLAN merges the expected files of one
# block and checks them. A missing file counts against the block.
define merge_check
	@rm -rf $(2)
	@mkdir -p $(2)
	@missing=0; present=""; \
	for file in $(3); do \
	  if [ -s $$file ]; then present="$$present $$file"; \
	  else echo "$(1): missing $$file"; missing=$$((missing + 1)); fi; \
	done; \
	if [ -n "$$present" ]; then \
	  $(COVERAGE_TOOL) --write $(2)/merged.dat $$present \
	    > $(2)/merge.log 2>&1 || { cat $(2)/merge.log; missing=$$((missing + 1)); }; \
	  $(COVERAGE_TOOL) --annotate $(2)/annotated $(2)/merged.dat \
	    > $(2)/annotate.log 2>&1 || true; \
	fi; \
	$(PYTHON) $(COVERAGE_CHECK) --name $(1) --merged $(2)/merged.dat --inputs $$present \
	  --list $(4) --plan $(5) --missing $$missing \
	  --line-min $(COVERAGE_LINE_MIN) --branch-min $(COVERAGE_BRANCH_MIN) \
	  --report $(2)/report.txt
endef

# Both blocks are checked, and the target fails when either fails.
.PHONY: coverage coverage-data coverage-core coverage-mmse
coverage: coverage-data
	@status=0; \
	$(MAKE) --no-print-directory coverage-core || status=1; \
	$(MAKE) --no-print-directory coverage-mmse || status=1; \
	exit $$status

coverage-data:
	@if ! ls $(COVERAGE_DIR)/*.dat > /dev/null 2>&1; then \
	  echo "coverage: no data in $(COVERAGE_DIR), running make test COVERAGE=1"; \
	  $(MAKE) --no-print-directory test COVERAGE=1 || echo "coverage: make test COVERAGE=1 failed"; \
	fi

coverage-core:
	$(call merge_check,coverage,$(COVERAGE_MERGED),$(COVERAGE_EXPECTED),$(COVERAGE_LIST),$(COVERAGE_PLAN))

coverage-mmse:
	$(call merge_check,coverage-mmse,$(COVERAGE_MMSE_MERGED),$(COVERAGE_MMSE_EXPECTED),$(COVERAGE_MMSE_LIST),$(COVERAGE_MMSE_PLAN))
