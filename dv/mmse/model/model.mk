# =============================================================================
# model.mk : MMSE reference model self-check
# =============================================================================

MMSE_MODEL_DIR    := dv/mmse/model
MMSE_MODEL_BUILD  := $(BUILD)/mmse_model
MMSE_MODEL_PYTHON ?= $(or $(PYTHON),python3)
MMSE_MODEL_SETS   ?= 80
MMSE_MODEL_RES    ?= 6
MMSE_MODEL_SEED   ?= 1

MMSE_MODEL_SRC := \
  dv/model/ils_model_pkg.sv \
  $(MMSE_MODEL_DIR)/ils_mmse_model_pkg.sv \
  $(MMSE_MODEL_DIR)/check_mmse_model.sv

MMSE_MODEL_SIM := $(MMSE_MODEL_BUILD)/obj/Vcheck_mmse_model

MMSE_MODEL_VFLAGS := \
  --binary -j 2 \
  --top-module check_mmse_model \
  --x-assign unique --x-initial unique \
  -CFLAGS -O1

.PHONY: test-mmse-model

# -----------------------------------------------------------------------------
# Build and cases
# -----------------------------------------------------------------------------

$(MMSE_MODEL_SIM): $(MMSE_MODEL_SRC)
	@mkdir -p $(MMSE_MODEL_BUILD)
	$(VERILATOR) $(MMSE_MODEL_VFLAGS) -Mdir $(MMSE_MODEL_BUILD)/obj $(MMSE_MODEL_SRC)

$(MMSE_MODEL_BUILD)/cases.txt: $(MMSE_MODEL_DIR)/gen_mmse_model_cases.py
	@mkdir -p $(MMSE_MODEL_BUILD)
	$(MMSE_MODEL_PYTHON) $< --out $@ --sets $(MMSE_MODEL_SETS) --res $(MMSE_MODEL_RES) \
	  --seed $(MMSE_MODEL_SEED)

# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------
# Three checks: the simulation (exact and stream cases), the stage results
# against Python and NumPy, and the set dump against the float64 detector.
# A check that crashes or prints no result line counts as one failure.

test-mmse-model: $(MMSE_MODEL_SIM) $(MMSE_MODEL_BUILD)/cases.txt
	@rm -f $(MMSE_MODEL_BUILD)/*.log $(MMSE_MODEL_BUILD)/stage.txt $(MMSE_MODEL_BUILD)/sets.txt
	-@cd $(MMSE_MODEL_BUILD) && ./obj/Vcheck_mmse_model +cases=cases.txt +stage=stage.txt \
	  +sets=sets.txt > sim.log 2>&1; echo $$? > sim.rc
	-@$(MMSE_MODEL_PYTHON) $(MMSE_MODEL_DIR)/check_mmse_model.py $(MMSE_MODEL_BUILD)/stage.txt \
	  > $(MMSE_MODEL_BUILD)/stage.log 2>&1; echo $$? > $(MMSE_MODEL_BUILD)/stage.rc
	-@$(MMSE_MODEL_PYTHON) dv/mmse/scripts/mmse_accuracy.py $(MMSE_MODEL_BUILD)/sets.txt \
	  > $(MMSE_MODEL_BUILD)/accuracy.log 2>&1; echo $$? > $(MMSE_MODEL_BUILD)/accuracy.rc
	@passed=0; failed=0; \
	for check in sim stage; do \
	  grep '^FAIL' $(MMSE_MODEL_BUILD)/$$check.log | head -20 || true; \
	  grep '^inverse error' $(MMSE_MODEL_BUILD)/$$check.log || true; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(MMSE_MODEL_BUILD)/$$check.log | tail -n 1); \
	  if [ -z "$$line" ] || [ "$$(cat $(MMSE_MODEL_BUILD)/$$check.rc)" != 0 ]; then \
	    echo "$$check: no result or error exit, see $(MMSE_MODEL_BUILD)/$$check.log"; \
	    failed=$$((failed + 1)); \
	  fi; \
	  if [ -n "$$line" ]; then \
	    echo "$$check: $$line"; set -- $$line; \
	    passed=$$((passed + $$1)); failed=$$((failed + $$3)); \
	  fi; \
	done; \
	cat $(MMSE_MODEL_BUILD)/accuracy.log; \
	if [ "$$(cat $(MMSE_MODEL_BUILD)/accuracy.rc)" = 0 ]; then passed=$$((passed + 1)); \
	else failed=$$((failed + 1)); fi; \
	echo "test-mmse-model: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

MMSE_TESTS += test-mmse-model
