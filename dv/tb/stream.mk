# =============================================================================
# stream.mk : Streaming inversion kernel on the reference model
# =============================================================================

BUILD     ?= build
VERILATOR ?= verilator
PYTHON    ?= python3

STREAM_MK      := $(lastword $(MAKEFILE_LIST))
STREAM_DIR     := dv/tb
STREAM_BUILD   := $(BUILD)/stream_model
STREAM_CASES   := dv/tests/cases/mmse_gram_1024.txt
STREAM_CHECK   := dv/scripts/check_mmse.py
STREAM_TIMEOUT ?= 900
STREAM_BUILDS  := large small

STREAM_SOURCES := \
  dv/model/ils_model_pkg.sv \
  dv/model/ils_encoder_pkg.sv \
  $(STREAM_DIR)/ils_kernel_pkg.sv \
  $(STREAM_DIR)/ils_stream_kernel_pkg.sv \
  $(STREAM_DIR)/ils_stream_model_tb.sv

STREAM_PARAMS_large := -GLANES=16 -GDMEM_WORDS=1024
STREAM_PARAMS_small := -GLANES=4 -GDMEM_WORDS=256

# The schedule search runs at time zero and is several times faster at -O2.
STREAM_VFLAGS := --binary -j 2 --top-module ils_stream_model_tb --x-assign unique --x-initial unique \
                 -CFLAGS -O2

.PHONY: test-stream-model

# The top-level streaming test builds its program with the streaming package,
# so the package joins the testbench sources right after the batch kernel
# package that it imports. The testbench rules are absent when this file runs
# on its own for the model builds.
ifdef TB_SOURCES
TB_SOURCES := $(patsubst %/ils_kernel_pkg.sv,%/ils_kernel_pkg.sv $(STREAM_DIR)/ils_stream_kernel_pkg.sv,\
                $(TB_SOURCES))
$(BUILD)/top_small/Vils_tb_top $(BUILD)/top_large/Vils_tb_top: $(STREAM_DIR)/ils_stream_kernel_pkg.sv
endif

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------

$(STREAM_BUILD)/%/Vils_stream_model_tb: $(STREAM_SOURCES) $(STREAM_MK)
	@mkdir -p $(STREAM_BUILD)/$*
	MAKEFLAGS= $(VERILATOR) $(STREAM_VFLAGS) $(STREAM_PARAMS_$*) -Mdir $(STREAM_BUILD)/$*/obj \
	  -o ../Vils_stream_model_tb $(STREAM_SOURCES) > $(STREAM_BUILD)/$*/build.log 2>&1 || \
	  { tail -40 $(STREAM_BUILD)/$*/build.log; exit 1; }

# -----------------------------------------------------------------------------
# Run and check
# -----------------------------------------------------------------------------
# Each build runs the kernel on the model, then the checker on its outputs.
# A step that fails to build, crashes, times out or prints no result line
# counts as one failure, and so does an error exit with no failure reported.
# The build is a separate make so that a failed build still gets a summary.

test-stream-model:
	@total_passed=0; total_failed=0; \
	for build in $(STREAM_BUILDS); do \
	  dir=$(STREAM_BUILD)/$$build; \
	  rm -f $$dir/outputs.txt $$dir/program.txt $$dir/run.log $$dir/check.log; \
	  if ! $(MAKE) --no-print-directory -f $(STREAM_MK) $$dir/Vils_stream_model_tb; then \
	    echo "stream_model_$$build: build failed"; \
	    total_failed=$$((total_failed + 1)); \
	    continue; \
	  fi; \
	  timeout $(STREAM_TIMEOUT) $$dir/Vils_stream_model_tb +verilator+rand+reset+2 \
	    +cases=$(STREAM_CASES) +outputs=$$dir/outputs.txt +program=$$dir/program.txt > $$dir/run.log 2>&1; \
	  run_rc=$$?; \
	  timeout $(STREAM_TIMEOUT) $(PYTHON) $(STREAM_CHECK) --cases $(STREAM_CASES) \
	    --outputs $$dir/outputs.txt > $$dir/check.log 2>&1; \
	  check_rc=$$?; \
	  for step in run check; do \
	    log=$$dir/$$step.log; \
	    rc=$$([ $$step = run ] && echo $$run_rc || echo $$check_rc); \
	    grep '^FAIL' $$log || true; \
	    grep -E '^stream:|^estimate:|^worst' $$log | sed "s|^|stream_model_$$build $$step: |" || true; \
	    line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1); \
	    if [ -z "$$line" ]; then \
	      echo "stream_model_$$build $$step: no result, exit code $$rc, see $$log"; \
	      total_failed=$$((total_failed + 1)); \
	      continue; \
	    fi; \
	    echo "stream_model_$$build $$step: $$line"; \
	    set -- $$line; \
	    total_passed=$$((total_passed + $$1)); \
	    total_failed=$$((total_failed + $$3)); \
	    if [ "$$rc" != 0 ] && [ "$$3" = 0 ]; then \
	      echo "stream_model_$$build $$step: exit code $$rc, see $$log"; \
	      total_failed=$$((total_failed + 1)); \
	    fi; \
	  done; \
	done; \
	echo "$$total_passed passed, $$total_failed failed"; \
	test $$total_failed -eq 0
