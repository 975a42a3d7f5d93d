# =============================================================================
# mutants.mk : Planted-fault campaign against unit and top-level tests
# =============================================================================

MUTANTS_BUILD   := $(BUILD)/mutants
MUTANTS_JOBS    ?= $(shell nproc 2>/dev/null || echo 2)
MUTANTS_MEMORY  ?= 0
MUTANTS_TIMEOUT ?= 2400
MUTANTS_TARGETS := test-cmac test-sfu test-permute test-axi test-fetch test-issue \
                   test-top-mutant

MUTANTS_RUN := $(or $(PYTHON),python3) dv/mutants/run_mutants.py \
               --build $(MUTANTS_BUILD) -j $(MUTANTS_JOBS) --memory $(MUTANTS_MEMORY) \
               --timeout $(MUTANTS_TIMEOUT)

.PHONY: mutants $(addprefix mutants-,$(MUTANTS_TARGETS))

# Rows whose target fails without a fault are reported as skipped, and they
# fail the run.
mutants:
	$(MUTANTS_RUN)

# The rows of the units with their own testbenches
MUTANTS_CI_UNITS := cmac sfu permute axi fetch issue

.PHONY: mutants-units
mutants-units:
	$(MUTANTS_RUN) $(addprefix --unit ,$(MUTANTS_CI_UNITS))

$(addprefix mutants-,$(MUTANTS_TARGETS)): mutants-%:
	$(MUTANTS_RUN) --target $*

# =============================================================================
# Top-level mutant target
# =============================================================================

# The small build without C++ optimization of the model, because a mutant
# build is run once for a test or two. A lane file of the model compiles
# in about 30 % less CPU time at -O0 than at -O1. The list reaches the host
# registers, run control, semaphores, faults, the lanes and the AXI4 paths
# of the top level.
MUTANT_TOP_BUILD := $(BUILD)/top_mutant
MUTANT_TOP_JOBS  ?= 2
MUTANT_TOP_LIMIT ?= 300
MUTANT_TOP_CXX   := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1

# A row stops at its first failing test, so the short tests that catch the
# most rows go first.
MUTANT_TOP_TESTS := \
  smoke:1 fault_record:1 selfcheck:1 random:1 axi_strobes:1 faults:1 halt_step:1 \
  register_count:1 halt_abort:1 breakpoint:1 start_ignored:1 semaphore_host:1 fp_specials:1 \
  f16_overflow:1 permute:1 lane_offset:1 nested_loops:1 modulo:1 loop_counts:1 \
  axi_contention:1 pmem_strobes:1 axi_decerr:1 pmem_running:1 reset_traffic:1 \
  $(addprefix random:,2 3 4) random_quiet:101

# A row may name its own tests (smoke:1 faults:1)
ifdef MUTANT_TESTS
MUTANT_TOP_TESTS := $(MUTANT_TESTS)
endif

.PHONY: test-top-mutant

# Verilator rewrites every file it generates, so each source that comes out
# the same as in the build before gets its old time back before the C++
# build. A row that starts from the fault-free build then recompiles only
# the files that its fault changed, which for a fault outside the lane is a
# small part of the model. The files are compiled one by one rather than in
# groups, so that one changed file does not recompile a whole group.
$(MUTANT_TOP_BUILD)/Vils_tb_top: $(TB_RTL_F) $(TB_CHECK_F) $(TB_RTL) $(TB_SOURCES) \
                                 $(TB_HEADERS) $(TB_DIR)/tb.mk dv/mutants/mutants.mk
	@mkdir -p $(@D)/obj
	@rm -rf $(@D)/previous
	@mkdir -p $(@D)/previous
	@cp -p $(@D)/obj/*.cpp $(@D)/obj/*.h $(@D)/obj/*.mk $(@D)/previous/ 2>/dev/null || true
	MAKEFLAGS= $(VERILATOR) $(filter-out --binary -j 0 -CFLAGS -O1,$(TB_VFLAGS)) \
	  --main --exe -j $(MUTANT_TOP_JOBS) --output-groups 0 $(TB_DEFINES_small) \
	  -f $(TB_RTL_F) -f $(TB_CHECK_F) $(TB_SOURCES) \
	  -Mdir $(@D)/obj -o ../Vils_tb_top > $(@D)/build.log 2>&1 || \
	  { tail -40 $(@D)/build.log; exit 1; }
	@for file in $(@D)/previous/*; do \
	  [ -f "$$file" ] || continue; \
	  if cmp -s "$$file" "$(@D)/obj/$${file##*/}"; then touch -r "$$file" "$(@D)/obj/$${file##*/}"; fi; \
	done
	MAKEFLAGS= $(MAKE) -C $(@D)/obj -f Vils_tb_top.mk -j $(MUTANT_TOP_JOBS) $(MUTANT_TOP_CXX) \
	  >> $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

test-top-mutant:
	@$(MAKE) --no-print-directory $(MUTANT_TOP_BUILD)/Vils_tb_top || \
	  { echo "FAIL build top_mutant"; echo "0 passed, 1 failed"; exit 1; }
	@TB_TARGET=$@ TB_STOP=1 bash $(TB_DIR)/ils_tb_run.sh $(MUTANT_TOP_BUILD) $(MUTANT_TOP_JOBS) \
	  $(MUTANT_TOP_LIMIT) $(MUTANT_TOP_TESTS)
