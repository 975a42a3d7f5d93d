# =============================================================================
# tb.mk : Top-level testbench builds and test lists
# =============================================================================

TB_DIR      := dv/tb
TB_RTL_F    ?= rtl/ils_vdsp.f
TB_CHECK_F  ?= rtl/ils_vdsp_checkers.f
TB_JOBS     ?= $(shell nproc)
TB_TIMEOUT  ?= 1800
TB_COVERAGE := $(if $(filter 1,$(COVERAGE)),_coverage)

TB_COVERAGE_BUILDS := small large
tb_folder = top_$(1)$(if $(filter $(1),$(TB_COVERAGE_BUILDS)),$(TB_COVERAGE))
PYTHON      ?= python3

TB_KERNEL_CASES := dv/tests/cases/mmse_gram_1024.txt
TB_KERNEL_CHECK := dv/scripts/check_mmse.py

TB_SOURCES := \
  dv/model/ils_model_pkg.sv \
  dv/model/ils_encoder_pkg.sv \
  dv/model/ils_progen_pkg.sv \
  $(TB_DIR)/ils_kernel_pkg.sv \
  $(TB_DIR)/ils_tb_reset_if.sv \
  $(TB_DIR)/ils_axi_if.sv \
  $(TB_DIR)/ils_axil_if.sv \
  $(TB_DIR)/ils_tb_pkg.sv \
  $(TB_DIR)/ils_tb_monitor.sv \
  $(TB_DIR)/ils_tb_top.sv

TB_HEADERS := $(wildcard $(TB_DIR)/*.svh)
TB_RTL     := $(filter %.sv,$(shell cat $(TB_RTL_F) $(TB_CHECK_F) 2>/dev/null))

TB_DEFINES_small := +define+ILS_TB_LANES=4 +define+ILS_TB_DMEM_WORDS=256 \
                    +define+ILS_TB_AXI_DATA_W=128 +define+ILS_TB_DMEM_MACRO=0
TB_DEFINES_large := +define+ILS_TB_LANES=16 +define+ILS_TB_DMEM_WORDS=1024 \
                    +define+ILS_TB_AXI_DATA_W=512 +define+ILS_TB_DMEM_MACRO=1

TB_VFLAGS := \
  --binary --timing --assert \
  --top-module ils_tb_top \
  --timescale 1ns/1ps \
  --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style \
  -I$(TB_DIR)

# =============================================================================
# Test lists (test:seed)
# =============================================================================

TB_DIRECTED := \
  smoke selfcheck loop_counts loop_end_last fetch_end loop_stall loop_pointer nested_loops \
  register_count zero_inner modulo lane_offset fp_specials f16_overflow permute stalled_end \
  end_last faults fault_priority halt_step halt_abort breakpoint debug_writes start_ignored \
  semaphore_host axi_contention axi_long_incr rready_low axi_strobes pmem_strobes axi_decerr \
  pmem_running reset_traffic \
  registers lite_strobes sem_order sem_data sem_race beat_counters break_fetch_end \
  debug_stops end_stops halt_end interrupts reset_burst cover_pairs cover_run_control \
  cover_edges fault_record

# The kernel run is the longest, so it goes first.
TB_TESTS_small := \
  kernel:1 \
  stream:1 \
  stream:2 \
  $(addsuffix :1,$(TB_DIRECTED)) \
  $(addprefix random:,1 2 3 4 5 6 7 8 9 10 11 12 13 14 15 16) \
  $(addprefix random_quiet:,101 102 103 104) \
  $(addprefix axi_strobes:,2 3) \
  $(addprefix axi_long_incr:,2 3) \
  $(addprefix reset_traffic:,2 3)

TB_TESTS_large := \
  kernel:1 \
  stream:1 \
  smoke:1 selfcheck:1 nested_loops:1 register_count:1 faults:1 fault_priority:1 halt_abort:1 \
  axi_contention:1 axi_long_incr:1 rready_low:1 axi_strobes:1 axi_decerr:1 reset_traffic:1 \
  permute:1 registers:1 lite_strobes:1 sem_order:1 break_fetch_end:1 interrupts:1 \
  $(addprefix random:,1 2 3 4) \
  random_quiet:101

# =============================================================================
# Builds
# =============================================================================

.PHONY: test-top-small test-top-large

# Jobs of one model build, for Verilation and for the C++ compile
TB_BUILD_JOBS                ?= $(shell nproc)
TB_BUILD_JOBS_large_coverage ?= $(TB_BUILD_JOBS)

# Code that runs once (constructors, settle code at time zero and coverage
# point tables) is compiled at -O0. It is half of the C++ of the large
# coverage model.
TB_CXX := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

tb_build = $(firstword $(subst _, ,$(1)))

# The RTL checkers bind themselves, so their list goes in with the design.
# The stem is the build name, with _coverage for a coverage model. The
# sources are expanded a second time because the streaming kernel makefile
# adds its package after this rule has been read.
.SECONDEXPANSION:
$(BUILD)/top_%/Vils_tb_top: $(TB_RTL_F) $(TB_CHECK_F) $(TB_RTL) $$(TB_SOURCES) $(TB_HEADERS) \
                            $(TB_DIR)/tb.mk
	@mkdir -p $(@D)
	MAKEFLAGS= $(MODEL_LOCK) $(VERILATOR) $(TB_VFLAGS) -j $(or $(TB_BUILD_JOBS_$*),$(TB_BUILD_JOBS)) \
	  -MAKEFLAGS "$(TB_CXX)" $(TB_DEFINES_$(call tb_build,$*)) \
	  -f $(TB_RTL_F) -f $(TB_CHECK_F) $(TB_SOURCES) \
	  $(if $(findstring _coverage,$*),$(call coverage_tb_flags,top_$(call tb_build,$*))) \
	  -Mdir $(@D)/obj -o ../Vils_tb_top > $(@D)/build.log 2>&1 || \
	  { tail -40 $(@D)/build.log; exit 1; }

test-top-small test-top-large: test-top-%:
	@$(MAKE) --no-print-directory $(BUILD)/$(call tb_folder,$*)/Vils_tb_top || \
	  { echo "FAIL build top_$*"; echo "0 passed, 1 failed"; exit 1; }
	@TB_TARGET=$@ TB_PYTHON="$(PYTHON)" TB_KERNEL_CASES=$(TB_KERNEL_CASES) \
	  TB_KERNEL_CHECK=$(TB_KERNEL_CHECK) \
	  bash $(TB_DIR)/ils_tb_run.sh $(BUILD)/$(call tb_folder,$*) $(TB_JOBS) $(TB_TIMEOUT) \
	  $(TB_TESTS_$*)

# =============================================================================
# Soak runs, outside CI
# =============================================================================

# SOAK_SEEDS holds test:first:last ranges. The runs use the CI build of the
# testbench and its run script, so a soak run and a CI run share one log
# folder and the later one replaces the results of the earlier.
SOAK_TRAFFIC := \
  axi_contention axi_long_incr axi_strobes rready_low axi_decerr pmem_running reset_traffic \
  reset_burst semaphore_host sem_order sem_data sem_race interrupts stream

SOAK_SEEDS_small ?= random:5:200 random_quiet:102:160 $(addsuffix :2:20,$(SOAK_TRAFFIC))
SOAK_SEEDS_large ?= random:5:30

# A malformed or empty range stops make, so that no soak passes on nothing.
soak_seq   = $(shell seq $(word 2,$(1)) $(word 3,$(1)) 2>/dev/null)
soak_range = $(if $(and $(word 3,$(1)),$(if $(word 4,$(1)),,1),$(call soak_seq,$(1))),\
               $(addprefix $(word 1,$(1)):,$(call soak_seq,$(1))),\
               $(error SOAK_SEEDS entry '$(subst $(eval) ,:,$(1))' is no test:first:last range))
soak_tests = $(foreach range,$(or $(SOAK_SEEDS),$(SOAK_SEEDS_$(1))),\
               $(call soak_range,$(subst :, ,$(range))))

.PHONY: soak-top-small soak-top-large

soak-top-small soak-top-large: soak-top-%:
	@$(MAKE) --no-print-directory $(BUILD)/$(call tb_folder,$*)/Vils_tb_top || \
	  { echo "FAIL build top_$*"; echo "0 passed, 1 failed"; exit 1; }
	@TB_TARGET=$@ TB_PYTHON="$(PYTHON)" TB_KERNEL_CASES=$(TB_KERNEL_CASES) \
	  TB_KERNEL_CHECK=$(TB_KERNEL_CHECK) \
	  bash $(TB_DIR)/ils_tb_run.sh $(BUILD)/$(call tb_folder,$*) $(TB_JOBS) $(TB_TIMEOUT) \
	  $(call soak_tests,$*)
