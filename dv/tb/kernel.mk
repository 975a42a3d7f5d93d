# =============================================================================
# kernel.mk : MMSE inversion kernel on the reference model
# =============================================================================

BUILD     ?= build
VERILATOR ?= verilator
PYTHON    ?= python3

KERNEL_MK      := $(lastword $(MAKEFILE_LIST))
KERNEL_DIR     := dv/tb
KERNEL_BUILD   := $(BUILD)/kernel_model
KERNEL_CASES   := dv/tests/cases/mmse_gram_1024.txt
KERNEL_CHECK   := dv/scripts/check_mmse.py
KERNEL_TIMEOUT ?= 600
KERNEL_BUILDS  := large small

KERNEL_SOURCES := \
  dv/model/ils_model_pkg.sv \
  dv/model/ils_encoder_pkg.sv \
  $(KERNEL_DIR)/ils_kernel_pkg.sv \
  $(KERNEL_DIR)/ils_kernel_model_tb.sv

KERNEL_PARAMS_large := -GLANES=16 -GDMEM_WORDS=1024
KERNEL_PARAMS_small := -GLANES=4 -GDMEM_WORDS=256

KERNEL_VFLAGS := --binary -j 0 --top-module ils_kernel_model_tb --x-assign unique --x-initial unique

.PHONY: test-kernel-model

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------

$(KERNEL_BUILD)/%/Vils_kernel_model_tb: $(KERNEL_SOURCES) $(KERNEL_DIR)/kernel.mk
	@mkdir -p $(KERNEL_BUILD)/$*
	MAKEFLAGS= $(VERILATOR) $(KERNEL_VFLAGS) $(KERNEL_PARAMS_$*) -Mdir $(KERNEL_BUILD)/$*/obj \
	  -o ../Vils_kernel_model_tb $(KERNEL_SOURCES) > $(KERNEL_BUILD)/$*/build.log 2>&1 || \
	  { tail -40 $(KERNEL_BUILD)/$*/build.log; exit 1; }

# -----------------------------------------------------------------------------
# Run and check
# -----------------------------------------------------------------------------
# Each build runs the kernel on the model, then the checker on its outputs.
# A step that fails to build, crashes, times out or prints no result line
# counts as one failure, and so does an error exit with no failure reported.
# The build is a separate make so that a failed build still gets a summary.

test-kernel-model:
	@total_passed=0; total_failed=0; \
	for build in $(KERNEL_BUILDS); do \
	  dir=$(KERNEL_BUILD)/$$build; \
	  rm -f $$dir/outputs.txt $$dir/run.log $$dir/check.log; \
	  if ! $(MAKE) --no-print-directory -f $(KERNEL_MK) $$dir/Vils_kernel_model_tb; then \
	    echo "kernel_model_$$build: build failed"; \
	    total_failed=$$((total_failed + 1)); \
	    continue; \
	  fi; \
	  timeout $(KERNEL_TIMEOUT) $$dir/Vils_kernel_model_tb +verilator+rand+reset+2 \
	    +cases=$(KERNEL_CASES) +outputs=$$dir/outputs.txt > $$dir/run.log 2>&1; \
	  run_rc=$$?; \
	  timeout $(KERNEL_TIMEOUT) $(PYTHON) $(KERNEL_CHECK) --cases $(KERNEL_CASES) \
	    --outputs $$dir/outputs.txt > $$dir/check.log 2>&1; \
	  check_rc=$$?; \
	  for step in run check; do \
	    log=$$dir/$$step.log; \
	    rc=$$([ $$step = run ] && echo $$run_rc || echo $$check_rc); \
	    grep '^FAIL' $$log || true; \
	    grep -E '^kernel:|^worst' $$log | sed "s|^|kernel_model_$$build $$step: |" || true; \
	    line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1); \
	    if [ -z "$$line" ]; then \
	      echo "kernel_model_$$build $$step: no result, exit code $$rc, see $$log"; \
	      total_failed=$$((total_failed + 1)); \
	      continue; \
	    fi; \
	    echo "kernel_model_$$build $$step: $$line"; \
	    set -- $$line; \
	    total_passed=$$((total_passed + $$1)); \
	    total_failed=$$((total_failed + $$3)); \
	    if [ "$$rc" != 0 ] && [ "$$3" = 0 ]; then \
	      echo "kernel_model_$$build $$step: exit code $$rc, see $$log"; \
	      total_failed=$$((total_failed + 1)); \
	    fi; \
	  done; \
	done; \
	echo "$$total_passed passed, $$total_failed failed"; \
	test $$total_failed -eq 0
