# =============================================================================
# unit.mk : Reference model, encoder and generator checks
# =============================================================================

MODEL_DIR      := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
MODEL_BUILD    := $(BUILD)/model
MODEL_SCRIPT   := $(MODEL_DIR)/../scripts/gen_model_vectors.py
MODEL_PKGS     := $(MODEL_DIR)/ils_model_pkg.sv $(MODEL_DIR)/ils_encoder_pkg.sv $(MODEL_DIR)/ils_progen_pkg.sv
MODEL_VFLAGS   := --binary -j 0 --x-assign unique --x-initial unique
MODEL_PYTHON   ?= $(or $(PYTHON),python3)
MODEL_VECTORS  ?= 30000
MODEL_PROGRAMS ?= 200
MODEL_SEED     ?= 1

.PHONY: test-model

# -----------------------------------------------------------------------------
# Reference vectors and checkers
# -----------------------------------------------------------------------------

$(MODEL_BUILD)/vectors.txt: $(MODEL_SCRIPT)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_PYTHON) $(MODEL_SCRIPT) --out $@ --count $(MODEL_VECTORS) --seed $(MODEL_SEED)

$(MODEL_BUILD)/fp/check_model_fp: $(MODEL_DIR)/ils_model_pkg.sv $(MODEL_DIR)/check_model_fp.sv
	@mkdir -p $(MODEL_BUILD)
	$(VERILATOR) $(MODEL_VFLAGS) --top-module check_model_fp -Mdir $(MODEL_BUILD)/fp -o check_model_fp $^

$(MODEL_BUILD)/prog/check_model_prog: $(MODEL_PKGS) $(MODEL_DIR)/check_model_prog.sv
	@mkdir -p $(MODEL_BUILD)
	$(VERILATOR) $(MODEL_VFLAGS) --top-module check_model_prog -Mdir $(MODEL_BUILD)/prog -o check_model_prog $^

# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------
# A checker that crashes, exits with an error or prints no result line
# counts as one failure.

test-model: $(MODEL_BUILD)/vectors.txt $(MODEL_BUILD)/fp/check_model_fp $(MODEL_BUILD)/prog/check_model_prog
	@rm -f $(MODEL_BUILD)/fp.log $(MODEL_BUILD)/prog.log
	-@$(MODEL_BUILD)/fp/check_model_fp +vectors=$(MODEL_BUILD)/vectors.txt > $(MODEL_BUILD)/fp.log 2>&1; \
	  echo $$? > $(MODEL_BUILD)/fp.rc
	-@$(MODEL_BUILD)/prog/check_model_prog +programs=$(MODEL_PROGRAMS) > $(MODEL_BUILD)/prog.log 2>&1; \
	  echo $$? > $(MODEL_BUILD)/prog.rc
	@total_passed=0; total_failed=0; \
	for check in fp prog; do \
	  grep '^FAIL' $(MODEL_BUILD)/$$check.log || true; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(MODEL_BUILD)/$$check.log | tail -n 1); \
	  if [ -z "$$line" ] || [ "$$(cat $(MODEL_BUILD)/$$check.rc)" != 0 ]; then \
	    echo "check_model_$$check: no result, see $(MODEL_BUILD)/$$check.log"; \
	    total_failed=$$((total_failed + 1)); \
	  fi; \
	  if [ -n "$$line" ]; then \
	    echo "check_model_$$check: $$line"; \
	    set -- $$line; \
	    total_passed=$$((total_passed + $$1)); \
	    total_failed=$$((total_failed + $$3)); \
	  fi; \
	done; \
	echo "$$total_passed passed, $$total_failed failed"; \
	test $$total_failed -eq 0
