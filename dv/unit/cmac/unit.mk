# =============================================================================
# unit.mk : Complex MAC unit test and lint targets
# =============================================================================

CMAC_BUILD   := $(BUILD)/cmac$(if $(filter 1,$(COVERAGE)),_coverage)
CMAC_SEED    ?= 1
CMAC_JOBS    ?= $(shell nproc 2>/dev/null || echo 2)
CMAC_PYTHON  := $(or $(PYTHON),python3)

CMAC_RTL     := rtl/ils_pkg.sv \
                rtl/ils_fma_lza.sv \
                rtl/ils_fma.sv \
                rtl/ils_cmac_elem.sv \
                rtl/ils_cmac.sv
CMAC_CHECKER := rtl/ils_cmac_checker.sv
CMAC_TB      := dv/unit/cmac/cmac_if.sv \
                dv/unit/cmac/cmac_tb_pkg.sv \
                dv/unit/cmac/tb_cmac.sv

CMAC_VFLAGS  := --binary --timing --assert \
                --x-assign unique --x-initial unique \
                --top-module tb_cmac -o Vtb_cmac \
                --build-jobs $(CMAC_JOBS)

.PHONY: test-cmac lint-cmac

lint-cmac:
	$(VERILATOR) --lint-only -Wall $(CMAC_RTL) --top-module ils_cmac
	$(VERILATOR) --lint-only -Wall rtl/ils_pkg.sv $(CMAC_CHECKER) --top-module ils_cmac_checker

# The last line is the summary. A crash or a failed assertion counts as one
# more failure, since the testbench then never prints its own summary.
test-cmac:
	mkdir -p $(CMAC_BUILD)
	$(CMAC_PYTHON) dv/scripts/gen_fma_vectors.py $(CMAC_BUILD) --seed $(CMAC_SEED) --jobs $(CMAC_JOBS)
	$(VERILATOR) $(CMAC_VFLAGS) $(COVERAGE_VFLAGS) -Mdir $(CMAC_BUILD)/obj \
	  $(CMAC_RTL) $(CMAC_CHECKER) $(CMAC_TB) > $(CMAC_BUILD)/build.log 2>&1 \
	  || { tail -n 40 $(CMAC_BUILD)/build.log; echo "0 passed, 1 failed"; exit 1; }
	@status=0; \
	$(CMAC_BUILD)/obj/Vtb_cmac +vectors=$(CMAC_BUILD)/cmac_vectors.hex +seed=$(CMAC_SEED) \
	  +verilator+rand+reset+2 +verilator+seed+$(CMAC_SEED) $(call coverage_file,cmac) > $(CMAC_BUILD)/sim.log 2>&1 || status=$$?; \
	grep -E 'MISMATCH|Error|Assertion|^  (result|expect)' $(CMAC_BUILD)/sim.log | head -n 60; \
	grep -E '^(loaded|issued) ' $(CMAC_BUILD)/sim.log; \
	summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(CMAC_BUILD)/sim.log | tail -n 1); \
	passed=$$(echo "$$summary" | sed -n 's/^\([0-9]*\) passed.*/\1/p'); \
	failed=$$(echo "$$summary" | sed -n 's/.* \([0-9]*\) failed$$/\1/p'); \
	passed=$${passed:-0}; failed=$${failed:-0}; \
	if [ $$status -ne 0 ] || [ -z "$$summary" ]; then \
	  tail -n 20 $(CMAC_BUILD)/sim.log; \
	  echo "simulation exited with status $$status"; \
	  failed=$$((failed + 1)); \
	fi; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
