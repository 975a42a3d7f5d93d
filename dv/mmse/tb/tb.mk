# =============================================================================
# tb.mk : MMSE top-level testbench build and test lists
# =============================================================================

MMSE_TB_DIR     := dv/mmse/tb
MMSE_TB_BUILD   := $(BUILD)/mmse_top$(if $(filter 1,$(COVERAGE)),_coverage)
MMSE_TB_JOBS    ?= 2
MMSE_TB_BUILD_JOBS ?= 4
MMSE_TB_TIMEOUT ?= 900
MMSE_ACCURACY   ?= dv/mmse/scripts/mmse_accuracy.py
MMSE_TB_RTL_F   ?= rtl/ils_mmse.f
MMSE_TB_CHECK_F ?= rtl/ils_mmse_checkers.f

MMSE_TB_SOURCES := \
  dv/model/ils_model_pkg.sv \
  dv/mmse/model/ils_mmse_model_pkg.sv \
  dv/tb/ils_axil_if.sv \
  $(MMSE_TB_DIR)/ils_mmse_tb_if.sv \
  $(MMSE_TB_DIR)/ils_mmse_tb_checker.sv \
  $(MMSE_TB_DIR)/ils_mmse_tb_pkg.sv \
  $(MMSE_TB_DIR)/ils_mmse_tb_top.sv

MMSE_TB_HEADERS := $(wildcard $(MMSE_TB_DIR)/*.svh)

# A coverage build adds the test plan covergroups, and each run names its
# data file after its test and seed.
MMSE_TB_COVERAGE := $(MMSE_TB_DIR)/ils_mmse_tb_coverage.sv
MMSE_TB_COVERAGE_FLAGS = $(if $(COVERAGE_ON),$(COVERAGE_VFLAGS) +define+ILS_MMSE_TB_COVERAGE)
MMSE_TB_RTL      = $(filter %.sv,$(shell cat $(MMSE_TB_RTL_F) $(MMSE_TB_CHECK_F) 2>/dev/null))

# Code that runs once (constructors, settle code and the coverage point
# tables) is compiled without optimization. At -O1 the settle code of the
# coverage model alone took over half an hour to compile.
MMSE_TB_VFLAGS := \
  --binary --timing --assert \
  --top-module ils_mmse_tb_top \
  --timescale 1ns/1ps \
  --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style \
  -j $(MMSE_TB_BUILD_JOBS) \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
  -I$(MMSE_TB_DIR)

# =============================================================================
# Test lists (test:seed)
# =============================================================================

MMSE_TB_TESTS := \
  $(addprefix random:,1 2 3 4 5 6) \
  desc_illegal:1 chan_tlast:1 sample_tlast:1 sample_seq:1 inv_fail:1 weak_layer:1 \
  saturation:1 disable:1 reset_traffic:1 reset_traffic:2 first_cycle:1 m1_precode:1 \
  out_held:1 m5_extremes:1 registers:1 long_sets:1

MMSE_TB_PERF := perf_slot:1 perf_b2b:1 perf_latency:1 accuracy:1

# A planted-fault run may name the tests to run.
ifdef MUTANT_TESTS
MMSE_TB_TESTS := $(MUTANT_TESTS)
endif

# =============================================================================
# Build and runs
# =============================================================================

.PHONY: test-mmse-top test-mmse-perf mmse-top-build

MMSE_TESTS += test-mmse-top test-mmse-perf

$(MMSE_TB_BUILD)/Vils_mmse_tb_top: $(MMSE_TB_RTL_F) $(MMSE_TB_CHECK_F) $(MMSE_TB_RTL) \
                                   $(MMSE_TB_SOURCES) $(MMSE_TB_HEADERS) $(MMSE_TB_DIR)/tb.mk \
                                   $(if $(COVERAGE_ON),$(MMSE_TB_COVERAGE))
	@mkdir -p $(@D)
	MAKEFLAGS= $(MODEL_LOCK) $(VERILATOR) $(MMSE_TB_VFLAGS) $(MMSE_TB_COVERAGE_FLAGS) \
	  -f $(MMSE_TB_RTL_F) -f $(MMSE_TB_CHECK_F) $(MMSE_TB_SOURCES) \
	  $(if $(COVERAGE_ON),$(MMSE_TB_COVERAGE)) \
	  -Mdir $(@D)/obj -o ../Vils_mmse_tb_top > $(@D)/build.log 2>&1 || \
	  { tail -40 $(@D)/build.log; exit 1; }

mmse-top-build: $(MMSE_TB_BUILD)/Vils_mmse_tb_top

# Both targets share one build, and make test may start them at once, so
# the build runs under a lock. A failed build counts as one failure in the
# summary line.
test-mmse-top test-mmse-perf: test-mmse-%:
	@mkdir -p $(MMSE_TB_BUILD)
	@flock $(MMSE_TB_BUILD)/build.lock $(MAKE) --no-print-directory $(MMSE_TB_BUILD)/Vils_mmse_tb_top || \
	  { echo "FAIL build mmse_top"; echo "$@: 0 passed, 1 failed"; exit 1; }
	@MMSE_TARGET=$@ MMSE_PYTHON="$(PYTHON)" MMSE_ACCURACY=$(MMSE_ACCURACY) \
	  MMSE_COVERAGE_PREFIX=$(if $(COVERAGE_ON),$(abspath $(COVERAGE_DIR))/mmse_top) \
	  bash $(MMSE_TB_DIR)/ils_mmse_tb_run.sh $(MMSE_TB_BUILD) $(MMSE_TB_JOBS) $(MMSE_TB_TIMEOUT) \
	  $(if $(filter top,$*),$(MMSE_TB_TESTS),$(MMSE_TB_PERF))
