# =============================================================================
# inv.mk : Inversion unit testbench
# =============================================================================

MMSE_INV_DIR    := dv/mmse/inv
MMSE_INV_BUILD  := $(BUILD)/mmse_inv$(if $(filter 1,$(COVERAGE)),_coverage)
MMSE_INV_PYTHON ?= $(or $(PYTHON),python3)
MMSE_INV_SEED   ?= 1

# package, shared leaf cells and every inversion file, packages first
MMSE_INV_UNIT  := $(wildcard rtl/ils_mmse_inv*.sv)
MMSE_INV_LEAF  := $(filter-out rtl/ils_pkg.sv rtl/ils_mmse%,$(filter %.sv,$(shell cat rtl/ils_mmse.f 2>/dev/null)))
MMSE_INV_RTL   := \
  rtl/ils_pkg.sv \
  rtl/ils_mmse_pkg.sv \
  $(MMSE_INV_LEAF) \
  $(filter %_pkg.sv,$(MMSE_INV_UNIT)) \
  $(filter-out %_pkg.sv,$(MMSE_INV_UNIT))

MMSE_INV_TB := \
  dv/model/ils_model_pkg.sv \
  dv/mmse/model/ils_mmse_model_pkg.sv \
  $(MMSE_INV_DIR)/ils_mmse_inv_tb.sv

MMSE_INV_SIM := $(MMSE_INV_BUILD)/obj/Vils_mmse_inv_tb

MMSE_INV_VFLAGS := \
  --binary --timing --assert -j 2 \
  --top-module ils_mmse_inv_tb \
  --timescale 1ns/1ps \
  -Irtl -Irtl/tables \
  -Wno-fatal \
  --x-assign unique --x-initial unique \
  -CFLAGS -O1

.PHONY: test-mmse-inv

# -----------------------------------------------------------------------------
# Build and cases
# -----------------------------------------------------------------------------

$(MMSE_INV_SIM): $(MMSE_INV_RTL) $(MMSE_INV_TB) rtl/ils_mmse.f
	@mkdir -p $(MMSE_INV_BUILD)
	$(VERILATOR) $(MMSE_INV_VFLAGS) $(COVERAGE_VFLAGS) -Mdir $(MMSE_INV_BUILD)/obj $(MMSE_INV_RTL) $(MMSE_INV_TB) \
	  > $(MMSE_INV_BUILD)/build.log 2>&1 || { tail -40 $(MMSE_INV_BUILD)/build.log; exit 1; }

$(MMSE_INV_BUILD)/cases.txt: $(MMSE_INV_DIR)/gen_inv_cases.py
	@mkdir -p $(MMSE_INV_BUILD)
	$(MMSE_INV_PYTHON) $< --out $@ --seed $(MMSE_INV_SEED)

# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------
# A failed build, a crash, a watchdog stop or a missing result line counts
# as a failure, as does the accuracy script on the dump of the run.

test-mmse-inv: $(MMSE_INV_BUILD)/cases.txt
	@rm -f $(MMSE_INV_BUILD)/sim.log $(MMSE_INV_BUILD)/accuracy.log $(MMSE_INV_BUILD)/dump.txt
	-@$(MAKE) --no-print-directory $(MMSE_INV_SIM); echo $$? > $(MMSE_INV_BUILD)/build.rc
	-@if [ "$$(cat $(MMSE_INV_BUILD)/build.rc)" = 0 ]; then \
	  cd $(MMSE_INV_BUILD) && ./obj/Vils_mmse_inv_tb +cases=cases.txt +dump=dump.txt \
	    +verilator+rand+reset+2 +verilator+seed+$(MMSE_INV_SEED) \
	    $(call coverage_file_abs,mmse_inv) > sim.log 2>&1; \
	  echo $$? > sim.rc; else echo 1 > $(MMSE_INV_BUILD)/sim.rc; fi
	-@$(MMSE_INV_PYTHON) $(MMSE_INV_DIR)/inv_accuracy.py $(MMSE_INV_BUILD)/dump.txt \
	  > $(MMSE_INV_BUILD)/accuracy.log 2>&1; echo $$? > $(MMSE_INV_BUILD)/accuracy.rc
	@passed=0; failed=0; \
	if [ "$$(cat $(MMSE_INV_BUILD)/build.rc)" != 0 ]; then echo "build failed"; failed=1; fi; \
	touch $(MMSE_INV_BUILD)/sim.log; \
	grep -E '^(FAIL|cases|cycles|sustained|sets checked)' $(MMSE_INV_BUILD)/sim.log | head -30 || true; \
	grep -E '%Error|%Fatal|Assertion' $(MMSE_INV_BUILD)/sim.log | head -5 || true; \
	line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(MMSE_INV_BUILD)/sim.log | tail -n 1); \
	if [ -z "$$line" ] || [ "$$(cat $(MMSE_INV_BUILD)/sim.rc)" != 0 ] || \
	   grep -qE '%Error|%Fatal' $(MMSE_INV_BUILD)/sim.log; then \
	  echo "simulation: no clean result, see $(MMSE_INV_BUILD)/sim.log"; failed=$$((failed + 1)); \
	fi; \
	if [ -n "$$line" ]; then set -- $$line; passed=$$((passed + $$1)); failed=$$((failed + $$3)); fi; \
	cat $(MMSE_INV_BUILD)/accuracy.log; \
	if [ "$$(cat $(MMSE_INV_BUILD)/accuracy.rc)" = 0 ]; then passed=$$((passed + 1)); \
	else failed=$$((failed + 1)); fi; \
	echo "test-mmse-inv: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

MMSE_TESTS += test-mmse-inv
