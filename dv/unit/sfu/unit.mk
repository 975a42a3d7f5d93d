# =============================================================================
# unit.mk : Special-function unit tests
# =============================================================================

SFU_BUILD   := $(BUILD)/sfu$(if $(filter 1,$(COVERAGE)),_coverage)
SFU_PYTHON  ?= python3
SFU_SEED    ?= 1
SFU_COUNT   ?= 1000000
SFU_IDLE    ?= 10

SFU_RTL := \
  rtl/ils_pkg.sv \
  rtl/ils_sfu_unpack.sv \
  rtl/ils_sfu_seed.sv \
  rtl/ils_sfu_round.sv \
  rtl/ils_sfu_newton.sv \
  rtl/ils_sfu_convert.sv \
  rtl/ils_sfu.sv

SFU_CHECKER := rtl/ils_sfu_checker.sv
SFU_WAIVER  := dv/unit/sfu/ils_sfu_lint.vlt
SFU_CHECKER_WAIVER := dv/unit/sfu/ils_sfu_checker_lint.vlt
SFU_REF     := dv/scripts/sfu_ref.py
SFU_GEN     := rtl/tables/gen_ils_sfu_seed.py

SFU_TB := \
  dv/unit/sfu/ils_sfu_tb_if.sv \
  dv/unit/sfu/ils_sfu_tb_pkg.sv \
  dv/unit/sfu/ils_sfu_tb.sv

SFU_SIM := $(SFU_BUILD)/obj/Vils_sfu_tb

# A planted-fault run may name some of the steps (sim)
SFU_STEPS := lint sim accuracy
ifdef MUTANT_TESTS
SFU_STEPS := $(filter $(MUTANT_TESTS),$(SFU_STEPS))
endif

SFU_VFLAGS := \
  --binary --timing --assert -j $(UNIT_BUILD_JOBS) \
  --top-module ils_sfu_tb \
  --timescale 1ns/1ps \
  --x-assign unique --x-initial unique \
  -CFLAGS -O1

.PHONY: test-sfu test-sfu-accuracy lint-sfu sfu-lint-log sfu-sim-log sfu-accuracy-log

# =============================================================================
# Targets
# =============================================================================

test-sfu:
	@mkdir -p $(SFU_BUILD)
	@rm -f $(SFU_BUILD)/lint.log $(SFU_BUILD)/sim.log $(SFU_BUILD)/accuracy.log
	@$(if $(filter lint,$(SFU_STEPS)),$(MAKE) --no-print-directory sfu-lint-log || true)
	@$(if $(filter sim,$(SFU_STEPS)),$(MAKE) --no-print-directory sfu-sim-log || true)
	@$(if $(filter accuracy,$(SFU_STEPS)),$(MAKE) --no-print-directory sfu-accuracy-log SFU_TARGET=test-sfu || true)
	@$(SFU_PYTHON) $(SFU_REF) summary $(foreach step,$(SFU_STEPS),$(SFU_BUILD)/$(step).log)

test-sfu-accuracy:
	@mkdir -p $(SFU_BUILD)
	@rm -f $(SFU_BUILD)/accuracy.log
	@$(MAKE) --no-print-directory sfu-accuracy-log SFU_TARGET=test-sfu-accuracy || true
	@$(SFU_PYTHON) $(SFU_REF) summary $(SFU_BUILD)/accuracy.log

lint-sfu:
	@mkdir -p $(SFU_BUILD)
	@rm -f $(SFU_BUILD)/lint.log
	@$(MAKE) --no-print-directory sfu-lint-log || true
	@$(SFU_PYTHON) $(SFU_REF) summary $(SFU_BUILD)/lint.log

# =============================================================================
# Steps, each writes a log that the summary reads
# =============================================================================

sfu-lint-log:
	@( \
	  if $(VERILATOR) --lint-only -Wall $(SFU_WAIVER) $(SFU_RTL) --top-module ils_sfu \
	      > $(SFU_BUILD)/lint_rtl.txt 2>&1; then \
	    echo "PASS lint of the unit RTL"; \
	  else cat $(SFU_BUILD)/lint_rtl.txt; echo "FAIL lint of the unit RTL"; fi; \
	  if $(VERILATOR) --lint-only -Wall $(SFU_WAIVER) $(SFU_CHECKER_WAIVER) \
	      $(SFU_RTL) $(SFU_CHECKER) --top-module ils_sfu \
	      > $(SFU_BUILD)/lint_checker.txt 2>&1; then \
	    echo "PASS lint of the bound checker"; \
	  else cat $(SFU_BUILD)/lint_checker.txt; echo "FAIL lint of the bound checker"; fi; \
	  if $(SFU_PYTHON) $(SFU_GEN) $(SFU_BUILD)/ils_sfu_seed.sv \
	      && cmp -s $(SFU_BUILD)/ils_sfu_seed.sv rtl/ils_sfu_seed.sv; then \
	    echo "PASS seed table matches its generator"; \
	  else echo "FAIL seed table differs from its generator"; fi; \
	  $(SFU_PYTHON) $(SFU_REF) table --rtl rtl/ils_sfu_seed.sv > $(SFU_BUILD)/table.txt 2>&1; \
	  if grep -q "^table done" $(SFU_BUILD)/table.txt; then grep -E "^(PASS|FAIL) " $(SFU_BUILD)/table.txt; \
	  else cat $(SFU_BUILD)/table.txt; echo "FAIL seed table check did not finish"; fi; \
	  echo "lint done" \
	) 2>&1 | tee $(SFU_BUILD)/lint.log

$(SFU_BUILD)/vectors/vectors.lst: $(SFU_REF)
	@mkdir -p $(SFU_BUILD)/vectors
	$(SFU_PYTHON) $(SFU_REF) vectors --out $(SFU_BUILD)/vectors --seed $(SFU_SEED) --count $(SFU_COUNT)

$(SFU_SIM): $(SFU_RTL) $(SFU_CHECKER) $(SFU_TB)
	@mkdir -p $(SFU_BUILD)/obj
	$(VERILATOR) $(SFU_VFLAGS) $(COVERAGE_VFLAGS) -Mdir $(SFU_BUILD)/obj $(SFU_RTL) $(SFU_CHECKER) $(SFU_TB) \
	  > $(SFU_BUILD)/build.log 2>&1 || (tail -40 $(SFU_BUILD)/build.log; exit 1)

sfu-sim-log: $(SFU_BUILD)/vectors/vectors.lst $(SFU_SIM)
	@$(SFU_SIM) +vectors=$(SFU_BUILD)/vectors/vectors.lst +idle=$(SFU_IDLE) \
	  +verilator+rand+reset+2 +verilator+seed+$(SFU_SEED) $(call coverage_file,sfu) 2>&1 | tee $(SFU_BUILD)/sim.log

sfu-accuracy-log:
	@$(SFU_PYTHON) $(SFU_REF) accuracy --target $(SFU_TARGET) 2>&1 | tee $(SFU_BUILD)/accuracy.log
