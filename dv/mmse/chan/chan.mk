# =============================================================================
# chan.mk : Channel ingress and channel buffer unit test
# =============================================================================

CHAN_BUILD   := $(BUILD)/mmse_chan$(if $(filter 1,$(COVERAGE)),_coverage)
CHAN_SEED    ?= 1

CHAN_RTL     := rtl/ils_mmse_pkg.sv \
                rtl/ils_fifo.sv \
                rtl/ils_ram_sp.sv \
                rtl/ils_mmse_chan.sv \
                rtl/ils_mmse_hbuf.sv
CHAN_CHECKER := rtl/ils_mmse_slot_checker.sv
CHAN_TB      := dv/mmse/chan/ils_mmse_chan_tb.sv
CHAN_VLT     := dv/mmse/chan/lint.vlt

CHAN_VFLAGS  := --binary --timing --assert -Wall \
                --x-assign unique --x-initial unique \
                --top-module ils_mmse_chan_tb -o Vils_mmse_chan_tb \
                --unroll-count 16 --build-jobs 2 -CFLAGS -O1

# A planted fault that ties a port leaves a signal unused, and a lint warning
# is no kill, so a planted-fault run keeps building past warnings.
ifdef MUTANT
CHAN_VFLAGS += -Wno-fatal
endif

.PHONY: test-mmse-chan lint-mmse-chan

lint-mmse-chan:
	$(VERILATOR) --lint-only -Wall --top-module ils_mmse_chan $(CHAN_VLT) $(CHAN_RTL)
	$(VERILATOR) --lint-only -Wall --top-module ils_mmse_hbuf $(CHAN_VLT) $(CHAN_RTL)
	$(SLANG) --top ils_mmse_chan $(CHAN_RTL) -Werror
	$(SLANG) --top ils_mmse_hbuf $(CHAN_RTL) -Werror

# The last line is the summary. A failed build, a crash or a failed assertion
# counts as one more failure, since the testbench then never prints its own.
# A planted-fault run (MUTANT set) skips the unit lint, because a lint
# failure is no kill.
test-mmse-chan: $(if $(MUTANT),,lint-mmse-chan)
	@mkdir -p $(CHAN_BUILD)
	@$(VERILATOR) $(CHAN_VFLAGS) $(COVERAGE_VFLAGS) -Mdir $(CHAN_BUILD)/obj $(CHAN_VLT) \
	  $(CHAN_RTL) $(CHAN_CHECKER) $(CHAN_TB) > $(CHAN_BUILD)/build.log 2>&1 \
	  || { tail -n 40 $(CHAN_BUILD)/build.log; echo "test-mmse-chan: 0 passed, 1 failed"; exit 1; }
	@status=0; \
	$(CHAN_BUILD)/obj/Vils_mmse_chan_tb +verilator+rand+reset+2 \
	  +verilator+seed+$(CHAN_SEED) $(call coverage_file,mmse_chan) > $(CHAN_BUILD)/sim.log 2>&1 || status=$$?; \
	grep -E '^FAIL|Error|Assertion|^sets ' $(CHAN_BUILD)/sim.log | head -n 40; \
	summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(CHAN_BUILD)/sim.log | tail -n 1); \
	passed=$$(echo "$$summary" | sed -n 's/^\([0-9]*\) passed.*/\1/p'); \
	failed=$$(echo "$$summary" | sed -n 's/.* \([0-9]*\) failed$$/\1/p'); \
	passed=$${passed:-0}; failed=$${failed:-0}; \
	if [ $$status -ne 0 ] || [ -z "$$summary" ]; then \
	  tail -n 20 $(CHAN_BUILD)/sim.log; \
	  echo "simulation exited with status $$status"; \
	  failed=$$((failed + 1)); \
	fi; \
	echo "test-mmse-chan: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

MMSE_TESTS += test-mmse-chan
