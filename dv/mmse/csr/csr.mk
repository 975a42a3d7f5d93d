# =============================================================================
# csr.mk : MMSE register block, header and checker tests
# =============================================================================

MMSE_CSR_BUILD := $(BUILD)/mmse_csr$(if $(filter 1,$(COVERAGE)),_coverage)
MMSE_CSR_SEEDS ?= 1 2 3
MMSE_CSR_CC    ?= cc

MMSE_CSR_RTL := rtl/ils_mmse_pkg.sv \
                rtl/ils_mmse_csr.sv \
                rtl/ils_mmse_csr_checker.sv

MMSE_CSR_HEADER := include/ils_mmse_regs.h
MMSE_CSR_REGS_C := dv/mmse/csr/ils_mmse_csr_tb_regs.c
MMSE_CSR_REGS   := $(MMSE_CSR_BUILD)/ils_mmse_csr_tb_regs_pkg.sv

MMSE_CSR_TB := dv/mmse/csr/tb.vlt \
               $(MMSE_CSR_REGS) \
               dv/mmse/csr/ils_mmse_csr_tb.sv

MMSE_CSR_VFLAGS := --binary --timing --assert -Wall \
                   --x-assign unique --x-initial unique \
                   --timescale 1ns/1ps --build-jobs 2 -CFLAGS -O1 \
                   --top-module ils_mmse_csr_tb

MMSE_CSR_LINT := $(VERILATOR) --quiet --lint-only -Wall dv/mmse/csr/lint.vlt

MMSE_STREAM_RTL := rtl/ils_mmse_stream_checker.sv
MMSE_STREAM_TB  := dv/mmse/csr/tb.vlt \
                   dv/mmse/csr/ils_mmse_stream_checker_tb.sv

# fault and the assertion that must stop the run, none for the legal run
MMSE_STREAM_FAULTS := none:none \
                      drop_valid:u_.*bound.a_valid_hold \
                      change_data:u_.*bound.a_payload_hold \
                      change_last:u_.*bound.a_payload_hold \
                      change_user:u_inbound.a_payload_hold \
                      valid_in_reset:u_outbound.g_outbound.a_reset_quiet \
                      ready_in_reset:u_inbound.g_inbound.a_reset_quiet

# A planted-fault run may name the register testbench seeds to run. The
# stream checker runs test the checker alone, so such a run leaves them out.
ifdef MUTANT_TESTS
MMSE_CSR_SEEDS     := $(MUTANT_TESTS)
MMSE_STREAM_FAULTS :=
endif

# =============================================================================
# Build
# =============================================================================

# The testbench takes its offsets and fields from the C header.
$(MMSE_CSR_REGS): $(MMSE_CSR_REGS_C) $(MMSE_CSR_HEADER)
	@mkdir -p $(@D)
	$(MMSE_CSR_CC) -std=c99 -Wall -Werror -Iinclude -o $(MMSE_CSR_BUILD)/regs $(MMSE_CSR_REGS_C)
	$(MMSE_CSR_BUILD)/regs > $@

$(MMSE_CSR_BUILD)/Vtb: $(MMSE_CSR_RTL) $(MMSE_CSR_TB)
	@mkdir -p $(@D)
	$(VERILATOR) $(MMSE_CSR_VFLAGS) $(COVERAGE_VFLAGS) --Mdir $(@D)/obj -o ../Vtb $(MMSE_CSR_RTL) $(MMSE_CSR_TB) \
	  > $(@D)/build.log 2>&1 || (cat $(@D)/build.log; exit 1)

$(MMSE_CSR_BUILD)/stream/Vtb: $(MMSE_STREAM_RTL) $(MMSE_STREAM_TB)
	@mkdir -p $(@D)
	$(VERILATOR) --binary --timing --assert -Wall --x-assign unique --x-initial unique \
	  --timescale 1ns/1ps --build-jobs 2 -CFLAGS -O1 --top-module ils_mmse_stream_checker_tb \
	  --Mdir $(@D)/obj -o ../Vtb $(MMSE_STREAM_RTL) $(MMSE_STREAM_TB) \
	  > $(@D)/build.log 2>&1 || (cat $(@D)/build.log; exit 1)

# =============================================================================
# Lint
# =============================================================================

.PHONY: lint-mmse-csr
lint-mmse-csr:
	$(MMSE_CSR_CC) -std=c99 -Wall -Werror -fsyntax-only $(MMSE_CSR_HEADER)
	$(MMSE_CSR_LINT) --top-module ils_mmse_csr rtl/ils_mmse_pkg.sv rtl/ils_mmse_csr.sv
	$(MMSE_CSR_LINT) --top-module ils_mmse_csr $(MMSE_CSR_RTL)
	$(MMSE_CSR_LINT) --top-module ils_mmse_stream_checker rtl/ils_mmse_stream_checker.sv
	$(MMSE_CSR_LINT) --top-module ils_mmse_stream_checker -GUSER_W=16 -GOUTBOUND=0 \
	  rtl/ils_mmse_stream_checker.sv
	$(SLANG) --top ils_mmse_csr -Werror -q $(MMSE_CSR_RTL)
	$(SLANG) --top ils_mmse_stream_checker -Werror -q rtl/ils_mmse_stream_checker.sv

# =============================================================================
# Test
# =============================================================================

# The lint counts once, each seed of the register testbench counts its own
# tests, and a run that crashes or prints no summary is one failure. Each
# stream checker run passes when its fault stops it on the named assertion,
# or when the legal run finishes.
.PHONY: test-mmse-csr
test-mmse-csr:
	@mkdir -p $(MMSE_CSR_BUILD)
	@passed=0; failed=0; \
	if [ -n "$(MUTANT)" ]; then \
	  echo "lint: skipped in a planted-fault run"; \
	elif $(MAKE) --no-print-directory lint-mmse-csr > $(MMSE_CSR_BUILD)/lint.log 2>&1; then \
	  echo "lint: clean"; passed=$$((passed + 1)); \
	else \
	  echo "lint: failed, see $(MMSE_CSR_BUILD)/lint.log"; failed=$$((failed + 1)); \
	fi; \
	if $(MAKE) --no-print-directory $(MMSE_CSR_BUILD)/Vtb > $(MMSE_CSR_BUILD)/make.log 2>&1; then \
	  for seed in $(MMSE_CSR_SEEDS); do \
	    log=$(MMSE_CSR_BUILD)/sim_$$seed.log; \
	    timeout 600 $(MMSE_CSR_BUILD)/Vtb +verilator+rand+reset+2 +verilator+seed+$$seed \
	      $(call coverage_file,mmse_csr.$$seed) \
	      > $$log 2>&1; status=$$?; \
	    summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1); \
	    grep -E '^(FAIL|ERROR|%Error)' $$log | head -n 20; \
	    if [ $$status -ne 0 ] || [ -z "$$summary" ]; then \
	      echo "seed $$seed: simulation failed (exit $$status), see $$log"; \
	      failed=$$((failed + 1)); \
	    else \
	      echo "seed $$seed: $$summary"; \
	      passed=$$((passed + $$(echo "$$summary" | cut -d' ' -f1))); \
	      failed=$$((failed + $$(echo "$$summary" | cut -d' ' -f3))); \
	    fi; \
	  done; \
	else \
	  echo "build failed, see $(MMSE_CSR_BUILD)/make.log"; failed=$$((failed + 1)); \
	fi; \
	if $(MAKE) --no-print-directory $(MMSE_CSR_BUILD)/stream/Vtb > $(MMSE_CSR_BUILD)/stream.log 2>&1; then \
	  for pair in $(MMSE_STREAM_FAULTS); do \
	    fault=$${pair%%:*}; name=$${pair#*:}; log=$(MMSE_CSR_BUILD)/stream/$$fault.log; \
	    timeout 60 $(MMSE_CSR_BUILD)/stream/Vtb +verilator+rand+reset+2 +fault=$$fault \
	      > $$log 2>&1; status=$$?; \
	    if [ $$fault = none ]; then \
	      if [ $$status -eq 0 ] && grep -q "fault none:" $$log; then ok=1; else ok=0; fi; \
	    else \
	      if [ $$status -ne 0 ] && grep -q "Assertion failed in ils_mmse_stream_checker_tb.$$name" $$log; \
	      then ok=1; else ok=0; fi; \
	    fi; \
	    if [ $$ok -eq 1 ]; then \
	      echo "stream checker, fault $$fault: as expected"; passed=$$((passed + 1)); \
	    else \
	      echo "stream checker, fault $$fault: unexpected result, see $$log"; failed=$$((failed + 1)); \
	    fi; \
	  done; \
	else \
	  echo "stream checker build failed, see $(MMSE_CSR_BUILD)/stream.log"; failed=$$((failed + 1)); \
	fi; \
	echo "test-mmse-csr: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

MMSE_TESTS += test-mmse-csr
