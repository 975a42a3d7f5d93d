# =============================================================================
# weight.mk : MMSE weight stage unit test and lint
# =============================================================================

WEIGHT_BUILD := $(BUILD)/mmse_weight$(if $(filter 1,$(COVERAGE)),_coverage)
WEIGHT_SEED  ?= 1
WEIGHT_SETS  ?= 200

WEIGHT_RTL := rtl/ils_mmse_pkg.sv \
              rtl/ils_fifo.sv \
              rtl/ils_mmse_weight_convert.sv \
              rtl/ils_mmse_weight_product.sv \
              rtl/ils_mmse_weight_write.sv \
              rtl/ils_mmse_weight.sv
WEIGHT_CHECKER := rtl/ils_mmse_weight_checker.sv
WEIGHT_TB := dv/mmse/weight/weight_ref_pkg.sv \
             dv/mmse/weight/tb_mmse_weight.sv

WEIGHT_VFLAGS := --binary --timing --assert -Wall \
                 --x-assign unique --x-initial unique \
                 --top-module tb_mmse_weight -o Vtb_mmse_weight \
                 --build-jobs 2 -CFLAGS -O1

# A planted fault that ties a port leaves a signal unused, and a lint warning
# is no kill, so a planted-fault run keeps building past warnings.
ifdef MUTANT
WEIGHT_VFLAGS += -Wno-fatal
endif

.PHONY: test-mmse-weight lint-mmse-weight

lint-mmse-weight:
	$(VERILATOR) --lint-only -Wall --top-module ils_mmse_weight $(WEIGHT_RTL)
	$(VERILATOR) --lint-only -Wall --top-module ils_mmse_weight \
	  $(WEIGHT_RTL) $(WEIGHT_CHECKER)
	$(SLANG) --top ils_mmse_weight -Werror $(WEIGHT_RTL) $(WEIGHT_CHECKER)

# A crash, a failed assertion or a missing summary counts as one more failure
test-mmse-weight:
	@mkdir -p $(WEIGHT_BUILD)
	@$(VERILATOR) $(WEIGHT_VFLAGS) $(COVERAGE_VFLAGS) -Mdir $(WEIGHT_BUILD)/obj \
	  $(WEIGHT_RTL) $(WEIGHT_CHECKER) $(WEIGHT_TB) > $(WEIGHT_BUILD)/build.log 2>&1 \
	  || { tail -n 40 $(WEIGHT_BUILD)/build.log; echo "test-mmse-weight: 0 passed, 1 failed"; exit 1; }
	@status=0; \
	$(WEIGHT_BUILD)/obj/Vtb_mmse_weight +seed=$(WEIGHT_SEED) +random_sets=$(WEIGHT_SETS) +stream_sets=24 \
	  +verilator+rand+reset+2 +verilator+seed+$(WEIGHT_SEED) $(call coverage_file,mmse_weight) \
	  > $(WEIGHT_BUILD)/sim.log 2>&1 \
	  || status=$$?; \
	grep -E 'MISMATCH|ERROR|Assertion|^  tile|^(random|back to back|idle|sets|events|        )' \
	  $(WEIGHT_BUILD)/sim.log | head -n 60; \
	summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(WEIGHT_BUILD)/sim.log | tail -n 1); \
	passed=$$(echo "$$summary" | sed -n 's/^\([0-9]*\) passed.*/\1/p'); \
	failed=$$(echo "$$summary" | sed -n 's/.* \([0-9]*\) failed$$/\1/p'); \
	passed=$${passed:-0}; failed=$${failed:-0}; \
	if [ $$status -ne 0 ] || [ -z "$$summary" ]; then \
	  tail -n 20 $(WEIGHT_BUILD)/sim.log; \
	  echo "simulation exited with status $$status"; \
	  failed=$$((failed + 1)); \
	fi; \
	echo "test-mmse-weight: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

MMSE_TESTS += test-mmse-weight
