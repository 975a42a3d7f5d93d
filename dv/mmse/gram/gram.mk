# =============================================================================
# gram.mk : Gram unit test
# =============================================================================

GRAM_BUILD   := $(BUILD)/mmse_gram$(if $(filter 1,$(COVERAGE)),_coverage)
GRAM_SEEDS   ?= 1 2 3

# A planted-fault run may name the seeds to run.
ifdef MUTANT_TESTS
GRAM_SEEDS   := $(MUTANT_TESTS)
endif

GRAM_RTL     := rtl/ils_pkg.sv \
                rtl/ils_mmse_pkg.sv \
                rtl/ils_fifo.sv \
                rtl/ils_fma_lza.sv \
                rtl/ils_fma.sv \
                rtl/ils_mmse_gram_convert.sv \
                rtl/ils_mmse_gram.sv
GRAM_CHECKER := rtl/ils_mmse_gram_checker.sv
GRAM_TB      := dv/mmse/gram/gram.vlt \
                dv/model/ils_model_pkg.sv \
                dv/mmse/gram/tb_gram.sv

GRAM_VFLAGS  := --binary --timing --assert -Wall --timescale 1ns/1ps \
                --x-assign unique --x-initial unique \
                --top-module tb_gram -o Vtb_gram \
                --build-jobs 2 -CFLAGS -O1

# A planted fault that ties a port leaves a signal unused, and a lint warning
# is no kill, so a planted-fault run keeps building past warnings.
ifdef MUTANT
GRAM_VFLAGS += -Wno-fatal
endif

.PHONY: test-mmse-gram lint-mmse-gram
MMSE_TESTS += test-mmse-gram

# The package constants that the unit leaves unused are not its warnings.
lint-mmse-gram:
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --top-module ils_mmse_gram \
	  $(GRAM_RTL) $(GRAM_CHECKER)
	$(SLANG) --top ils_mmse_gram $(GRAM_RTL) $(GRAM_CHECKER) -Werror

# The last line is the summary. Each seed runs the whole sequence, and a
# crash, a failed assertion or a missing summary counts as one more failure,
# since the testbench then never prints its own.
# A planted-fault run (MUTANT set) skips the unit lint, because a lint
# failure is no kill.
test-mmse-gram: $(if $(MUTANT),,lint-mmse-gram)
	@mkdir -p $(GRAM_BUILD)
	@$(VERILATOR) $(GRAM_VFLAGS) $(COVERAGE_VFLAGS) -Mdir $(GRAM_BUILD)/obj \
	  $(GRAM_RTL) $(GRAM_CHECKER) $(GRAM_TB) > $(GRAM_BUILD)/build.log 2>&1 \
	  || { tail -n 40 $(GRAM_BUILD)/build.log; echo "test-mmse-gram: 0 passed, 1 failed"; exit 1; }
	@total_passed=0; total_failed=0; \
	for seed in $(GRAM_SEEDS); do \
	  log=$(GRAM_BUILD)/sim_$$seed.log; status=0; \
	  $(GRAM_BUILD)/obj/Vtb_gram +seed=$$seed +verilator+rand+reset+2 \
	    +verilator+seed+$$seed $(call coverage_file,mmse_gram.$$seed) > $$log 2>&1 || status=$$?; \
	  grep -E 'ERROR|Error|Assertion' $$log | head -n 20; \
	  summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1); \
	  passed=$$(echo "$$summary" | sed -n 's/^\([0-9]*\) passed.*/\1/p'); \
	  failed=$$(echo "$$summary" | sed -n 's/.* \([0-9]*\) failed$$/\1/p'); \
	  passed=$${passed:-0}; failed=$${failed:-0}; \
	  if [ $$status -ne 0 ] || [ -z "$$summary" ]; then \
	    tail -n 20 $$log; \
	    echo "seed $$seed: simulation exited with status $$status"; \
	    failed=$$((failed + 1)); \
	  fi; \
	  grep -E '^(latency|throughput):' $$log | sed "s/^/seed $$seed: /"; \
	  echo "seed $$seed: $$passed passed, $$failed failed"; \
	  total_passed=$$((total_passed + passed)); total_failed=$$((total_failed + failed)); \
	done; \
	echo "test-mmse-gram: $$total_passed passed, $$total_failed failed"; \
	[ $$total_failed -eq 0 ]
