# =============================================================================
# unit.mk : Decode and issue unit testbench
# =============================================================================

ISSUE_BUILD := $(BUILD)/issue$(if $(filter 1,$(COVERAGE)),_coverage)
ISSUE_LANES := 16 4 2

# A planted-fault run may name some of the runs (lanes4)
ifdef MUTANT_TESTS
ISSUE_LANES := $(filter $(patsubst lanes%,%,$(MUTANT_TESTS)),$(ISSUE_LANES))
endif

ISSUE_RTL := rtl/ils_pkg.sv \
             rtl/ils_issue_pkg.sv \
             rtl/ils_decode.sv \
             rtl/ils_scoreboard.sv \
             rtl/ils_agu.sv \
             rtl/ils_scalar.sv \
             rtl/ils_issue.sv \
             rtl/ils_issue_checker.sv \
             rtl/ils_issue_dist_checker.sv

ISSUE_TB := dv/unit/issue/ils_issue_tb_pkg.sv \
            dv/unit/issue/tb_issue.sv

ISSUE_FLAGS := --binary --timing --assert -j $(UNIT_BUILD_JOBS) \
               --x-assign unique --x-initial unique \
               --timescale 1ns/1ps --top-module tb_issue

.PHONY: test-issue lint-issue

$(ISSUE_BUILD)/lanes%/Vtb_issue: $(ISSUE_RTL) $(ISSUE_TB) dv/unit/issue/unit.mk
	@mkdir -p $(ISSUE_BUILD)
	$(VERILATOR) $(ISSUE_FLAGS) $(COVERAGE_VFLAGS) -GLANES=$* --Mdir $(ISSUE_BUILD)/lanes$* -o Vtb_issue \
	  $(ISSUE_RTL) $(ISSUE_TB) > $(ISSUE_BUILD)/build_lanes$*.log 2>&1 \
	  || (tail -n 40 $(ISSUE_BUILD)/build_lanes$*.log; exit 1)

# A run without its summary line counts as a failure.
test-issue: $(foreach lanes,$(ISSUE_LANES),$(ISSUE_BUILD)/lanes$(lanes)/Vtb_issue)
	@passed=0; failed=0; \
	for lanes in $(ISSUE_LANES); do \
	  log=$(ISSUE_BUILD)/lanes$$lanes/run.log; \
	  $(ISSUE_BUILD)/lanes$$lanes/Vtb_issue +verilator+rand+reset+2 +verilator+seed+7 \
	    $(call coverage_file,issue_lanes$$lanes) \
	    > $$log 2>&1 || echo "LANES=$$lanes: simulation exited with an error"; \
	  grep -E '^(FAIL|  error)' $$log | sed "s/^/[LANES=$$lanes] /" | head -n 60; \
	  summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1); \
	  if [ -z "$$summary" ]; then \
	    echo "LANES=$$lanes: no summary line, see $$log"; failed=$$((failed + 1)); \
	  else \
	    echo "LANES=$$lanes: $$summary"; \
	    passed=$$((passed + $$(echo $$summary | cut -d' ' -f1))); \
	    failed=$$((failed + $$(echo $$summary | cut -d' ' -f3))); \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

lint-issue:
	$(VERILATOR) --lint-only -Wall $(ISSUE_RTL) --top-module ils_issue
	$(VERILATOR) --lint-only -Wall $(ISSUE_RTL) --top-module ils_issue_checker
	$(VERILATOR) --lint-only -Wall $(ISSUE_RTL) --top-module ils_issue_dist_checker
