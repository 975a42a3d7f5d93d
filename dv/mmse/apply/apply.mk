# =============================================================================
# apply.mk : Apply unit test and lint targets
# =============================================================================

APPLY_BUILD   := $(BUILD)/mmse_apply$(if $(filter 1,$(COVERAGE)),_coverage)
APPLY_SEED    ?= 1

APPLY_RTL     := rtl/ils_mmse_pkg.sv \
                 rtl/ils_fifo.sv \
                 rtl/ils_mmse_apply_row.sv \
                 rtl/ils_mmse_apply_bank.sv \
                 rtl/ils_mmse_apply_issue.sv \
                 rtl/ils_mmse_apply_info.sv \
                 rtl/ils_mmse_skid.sv \
                 rtl/ils_mmse_apply.sv
APPLY_CHECKER := rtl/ils_mmse_apply_checker.sv \
                 rtl/ils_mmse_apply_flow_checker.sv
APPLY_TB      := dv/mmse/apply/ils_mmse_apply_tb_pkg.sv \
                 dv/mmse/apply/ils_mmse_apply_tb.sv
APPLY_VLT     := dv/mmse/apply/lint.vlt

# Run-once code is compiled without optimization. At -O1 the settle code of
# the coverage model took over 17 minutes to compile.
APPLY_VFLAGS  := --binary --timing --assert -Wall \
                 --x-assign unique --x-initial unique \
                 --top-module ils_mmse_apply_tb -o Vils_mmse_apply_tb \
                 --build-jobs 2 \
                 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

# A planted fault that ties a port leaves a signal unused, and a lint warning
# is no kill, so a planted-fault run keeps building past warnings.
ifdef MUTANT
APPLY_VFLAGS += -Wno-fatal
endif

.PHONY: test-mmse-apply lint-mmse-apply

lint-mmse-apply:
	$(VERILATOR) --lint-only -Wall --top-module ils_mmse_apply $(APPLY_VLT) $(APPLY_RTL)
	$(VERILATOR) --lint-only -Wall --top-module ils_mmse_apply -GARRAY_ROWS=4 $(APPLY_VLT) $(APPLY_RTL)
	$(VERILATOR) --lint-only -Wall --top-module ils_mmse_apply $(APPLY_VLT) $(APPLY_RTL) \
	  $(APPLY_CHECKER)
	$(SLANG) --top ils_mmse_apply $(APPLY_RTL) $(APPLY_CHECKER) -Werror

# The last line is the summary. A failed build, a crash or a failed assertion
# counts as one more failure, since the testbench then never prints its own.
# A planted-fault run (MUTANT set) skips the unit lint, because a lint
# failure is no kill.
test-mmse-apply: $(if $(MUTANT),,lint-mmse-apply)
	@mkdir -p $(APPLY_BUILD)
	@$(VERILATOR) $(APPLY_VFLAGS) $(COVERAGE_VFLAGS) -Mdir $(APPLY_BUILD)/obj $(APPLY_VLT) \
	  $(APPLY_RTL) $(APPLY_CHECKER) $(APPLY_TB) > $(APPLY_BUILD)/build.log 2>&1 \
	  || { tail -n 40 $(APPLY_BUILD)/build.log; echo "test-mmse-apply: 0 passed, 1 failed"; exit 1; }
	@status=0; \
	$(APPLY_BUILD)/obj/Vils_mmse_apply_tb +seed=$(APPLY_SEED) +verilator+rand+reset+2 \
	  +verilator+seed+$(APPLY_SEED) $(call coverage_file,mmse_apply) > $(APPLY_BUILD)/sim.log 2>&1 || status=$$?; \
	grep -E '^FAIL|^  (got|expected)|Error|Assertion|^phase |^ties ' $(APPLY_BUILD)/sim.log | head -n 60; \
	summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(APPLY_BUILD)/sim.log | tail -n 1); \
	passed=$$(echo "$$summary" | sed -n 's/^\([0-9]*\) passed.*/\1/p'); \
	failed=$$(echo "$$summary" | sed -n 's/.* \([0-9]*\) failed$$/\1/p'); \
	passed=$${passed:-0}; failed=$${failed:-0}; \
	if [ $$status -ne 0 ] || [ -z "$$summary" ]; then \
	  tail -n 20 $(APPLY_BUILD)/sim.log; \
	  echo "simulation exited with status $$status"; \
	  failed=$$((failed + 1)); \
	fi; \
	if grep -qE '%Error|Assertion failed' $(APPLY_BUILD)/sim.log; then failed=$$((failed + 1)); fi; \
	echo "test-mmse-apply: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

MMSE_TESTS += test-mmse-apply
