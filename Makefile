# =============================================================================
# Makefile : Ilsan-VDSP lint, elaboration and tests
# =============================================================================

BUILD     ?= build
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
PYTHON    ?= python3
FLOW_HOME ?= /opt/orfs/flow

RTL_F     := rtl/ils_vdsp.f
CHECK_F   := rtl/ils_vdsp_checkers.f
TOP       := ils_vdsp

# build parameter sets
PARAM_NAMES  := LANES DMEM_WORDS AXI_DATA_W DMEM_MACRO
VALUES_large := 16 1024 512 1
VALUES_small := 4  256  128 0
VALUES_formal := 2 256  128 0

params = $(foreach i,1 2 3 4,$(word $(i),$(PARAM_NAMES))=$(word $(i),$(VALUES_$(1))))

# Verilator jobs of a unit testbench build, 0 for one per core
UNIT_BUILD_JOBS ?= 0

# Command put in front of a top-level model build, for example a flock that
# lets one such build run at a time. The large model holds 2 GB in
# Verilator while its C++ compiles, and up to 1.3 GB in each C++ job.
MODEL_LOCK ?=

# C++ compile cache
# Verilator's C++ goes through ccache when it is installed. The cache is
# placed in the build folder, so a clean clone starts empty, and it is
# exported so that planted-fault copies share it. Every model compiles the
# same run-time library, and a fault leaves most files of its model as they
# were. Precompiled headers are cached only with the pch_defines and
# time_macros sloppiness.
ifneq ($(shell command -v ccache 2>/dev/null),)
export OBJCACHE          ?= ccache
export CCACHE_DIR        ?= $(abspath $(BUILD))/ccache
export CCACHE_SLOPPINESS ?= pch_defines,time_macros
export CCACHE_NOHASHDIR  ?= 1
export CCACHE_MAXSIZE    ?= 10G
endif

.PHONY: all ci lint elab test help
all: ci
ci: lint elab test

help:
	@echo "make lint   Verilator -Wall and slang on each build, alone and with the checkers"
	@echo "make elab   Yosys elaboration checks on each build"
	@echo "make test   unit and top-level tests"
	@echo "make test-gates  gate-level test of the small build, not in CI"
	@echo "make synth-timing-reset  reset distribution of both tops at WC and BC, not in CI"

# =============================================================================
# Lint
# =============================================================================

LINT_BUILDS  := large small formal
LINT_TARGETS := $(foreach tool,verilator slang checkers-verilator checkers-slang, \
                  $(addprefix lint-$(tool)-,$(LINT_BUILDS)))

# The bound checkers are linted with the design, so that their binds resolve.
# Checker files left out of the list are linted as well.
LINT_CHECKERS := $(sort $(filter %.sv,$(shell cat $(CHECK_F) 2>/dev/null)) \
                        $(filter-out rtl/ils_mmse_%,$(wildcard rtl/*_checker.sv)))

.PHONY: lint $(LINT_TARGETS)
lint: $(LINT_TARGETS)

$(addprefix lint-verilator-,$(LINT_BUILDS)): lint-verilator-%:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -f $(RTL_F) \
	  $(addprefix -G,$(call params,$*))

$(addprefix lint-slang-,$(LINT_BUILDS)): lint-slang-%:
	$(SLANG) --top $(TOP) -f $(RTL_F) -Werror \
	  $(addprefix -G ,$(call params,$*))

$(addprefix lint-checkers-verilator-,$(LINT_BUILDS)): lint-checkers-verilator-%: $(CHECK_F)
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -f $(RTL_F) $(LINT_CHECKERS) \
	  $(addprefix -G,$(call params,$*))

$(addprefix lint-checkers-slang-,$(LINT_BUILDS)): lint-checkers-slang-%: $(CHECK_F)
	$(SLANG) --top $(TOP) -f $(RTL_F) $(LINT_CHECKERS) -Werror \
	  $(addprefix -G ,$(call params,$*))

# MMSE detector and precoder, alone and with its bound checkers
MMSE_F       := rtl/ils_mmse.f
MMSE_CHECK_F := rtl/ils_mmse_checkers.f
MMSE_TOP     := ils_mmse
MMSE_CHECKERS = $(sort $(filter %.sv,$(shell cat $(MMSE_CHECK_F) 2>/dev/null)) \
                        $(wildcard rtl/ils_mmse_*_checker.sv))

.PHONY: lint-mmse lint-verilator-mmse lint-slang-mmse lint-checkers-verilator-mmse \
        lint-checkers-slang-mmse
lint: lint-mmse
lint-mmse: lint-verilator-mmse lint-slang-mmse lint-checkers-verilator-mmse lint-checkers-slang-mmse \
           check-mmse-inv-table

lint-verilator-mmse:
	$(VERILATOR) --lint-only -Wall --top-module $(MMSE_TOP) -f $(MMSE_F)

lint-slang-mmse:
	$(SLANG) --top $(MMSE_TOP) -f $(MMSE_F) -Werror

lint-checkers-verilator-mmse: $(MMSE_CHECK_F)
	$(VERILATOR) --lint-only -Wall --top-module $(MMSE_TOP) -f $(MMSE_F) $(MMSE_CHECKERS)

lint-checkers-slang-mmse: $(MMSE_CHECK_F)
	$(SLANG) --top $(MMSE_TOP) -f $(MMSE_F) $(MMSE_CHECKERS) -Werror

# =============================================================================
# Elaboration
# =============================================================================

ELAB_BUILDS := large small formal

.PHONY: elab $(addprefix elab-,$(ELAB_BUILDS))
elab: $(addprefix elab-,$(ELAB_BUILDS))

MACRO_LIBS := $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_256x32.lib \
              $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram_256x128.lib

# Latches are refused outright, loops and driver faults through check -assert.
elab_script = $(foreach lib,$(MACRO_LIBS),read_liberty -lib $(lib);) \
  read_slang -D SYNTHESIS -f $(RTL_F) --top $(TOP) $(addprefix -G ,$(call params,$(1))); \
  hierarchy -check -top $(TOP); proc; \
  select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr; \
  check -assert

$(addprefix elab-,$(ELAB_BUILDS)): elab-%:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/$*.log -p '$(strip $(call elab_script,$*))'

MMSE_MACRO_LIBS := $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_64x256.lib \
                   $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile_64x64.lib

.PHONY: elab-mmse
elab: elab-mmse
elab-mmse:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/mmse.log -p '$(strip \
	  $(foreach lib,$(MMSE_MACRO_LIBS),read_liberty -lib $(lib);) \
	  read_slang -D SYNTHESIS -f $(MMSE_F) --top $(MMSE_TOP); \
	  hierarchy -check -top $(MMSE_TOP); proc; \
	  select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr; \
	  check -assert)'

# =============================================================================
# Tests
# =============================================================================

include $(wildcard dv/unit/*/unit.mk)
include $(wildcard dv/model/unit.mk)
include $(wildcard dv/tb/tb.mk)
include $(wildcard dv/tb/kernel.mk)
include $(wildcard dv/tb/stream.mk)
include $(wildcard dv/mutants/mutants.mk)
include syn/synth.mk
include dv/gates/gates.mk
include syn/pnr.mk
include $(wildcard dv/formal/*/formal.mk)
include $(wildcard dv/coverage/coverage.mk)
include $(wildcard dv/mmse/*/*.mk)

# =============================================================================
# Formal
# =============================================================================

# Each proof folder adds its target to FORMAL_TARGETS. With none, the run
# fails rather than pass on nothing.
.PHONY: formal
formal: $(FORMAL_TARGETS)
	@test -n "$(strip $(FORMAL_TARGETS))" || { echo "formal: no proofs"; exit 1; }
	@echo "formal: $(words $(FORMAL_TARGETS)) proof targets passed"

# The top-level builds take longest, so they start first.
TESTS := test-top-large test-top-small $(filter test-mmse-top,$(MMSE_TESTS)) \
         test-model test-kernel-model test-stream-model test-cmac test-sfu \
         test-permute test-axi test-fetch test-issue $(filter-out test-mmse-top,$(MMSE_TESTS))
TEST_JOBS ?= 4

# Each target runs to the end and leaves its verdict and wall-clock time,
# so the summary names every target even when several run at once.
.PHONY: test $(addprefix verdict-,$(TESTS))
$(addprefix verdict-,$(TESTS)): verdict-%:
	@mkdir -p $(BUILD)/verdicts
	@start=$$(date +%s); \
	if $(MAKE) --no-print-directory $* > $(BUILD)/verdicts/$*.log 2>&1; \
	then echo pass > $(BUILD)/verdicts/$*; else echo fail > $(BUILD)/verdicts/$*; fi; \
	echo $$(( $$(date +%s) - start )) > $(BUILD)/verdicts/$*.seconds; \
	tail -1 $(BUILD)/verdicts/$*.log | sed 's/^/$*: /'

test:
	@rm -rf $(BUILD)/verdicts
	@$(MAKE) --no-print-directory -j$(TEST_JOBS) $(addprefix verdict-,$(TESTS))
	@pass=0; fail=0; \
	for target in $(TESTS); do \
	  if [ "$$(cat $(BUILD)/verdicts/$$target 2>/dev/null)" = pass ]; then pass=$$((pass + 1)); \
	  else fail=$$((fail + 1)); echo "FAILED $$target, log $(BUILD)/verdicts/$$target.log"; \
	  tail -20 $(BUILD)/verdicts/$$target.log; fi; \
	done; \
	for target in $(TESTS); do \
	  printf '%-22s %6s s\n' $$target "$$(cat $(BUILD)/verdicts/$$target.seconds 2>/dev/null || echo '?')"; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0

# =============================================================================
# Formatting
# =============================================================================

# The seed table is left as its generator writes it.
FORMAT_FILES := $(filter-out rtl/ils_sfu_seed.sv,$(wildcard rtl/*.sv dv/*/*.sv dv/*/*.svh dv/unit/*/*.sv dv/unit/*/*.svh \
                  dv/mmse/*/*.sv dv/mmse/*/*.svh))

.PHONY: format
format:
	verible-verilog-format --flagfile=verible.flags --inplace $(FORMAT_FILES)
