# =============================================================================
# unit.mk : Fetch and host control testbenches
# =============================================================================

FETCH_BUILD  := $(BUILD)/fetch$(if $(filter 1,$(COVERAGE)),_coverage)
FETCH_WIDTHS := 512 128
FETCH_SEED   ?= 1
FETCH_RANDOM ?= 1000

FETCH_RTL := rtl/ils_pkg.sv \
             rtl/ils_ram_sp.sv \
             rtl/ils_pmem.sv \
             rtl/ils_fetch_pmem_checker.sv \
             rtl/ils_loop_seq.sv \
             rtl/ils_fetch_queue.sv \
             rtl/ils_fetch.sv \
             rtl/ils_fetch_checker.sv

FETCH_TB := dv/unit/fetch/ils_fetch_tb_pkg.sv \
            dv/unit/fetch/ils_fetch_tb.sv

FETCH_WAIVER := dv/unit/fetch/lint.vlt

FETCH_VFLAGS := --binary --timing --assert -j $(UNIT_BUILD_JOBS) \
                --x-assign unique --x-initial unique \
                --top-module ils_fetch_tb -CFLAGS -O1

FETCH_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(FETCH_SEED) \
                   +seed=$(FETCH_SEED) +random=$(FETCH_RANDOM)

FETCH_HOST_LANES := 16 4

FETCH_HOST_TB := dv/unit/fetch/ils_host_tb.sv

FETCH_HOST_VFLAGS := --binary --timing --assert -j $(UNIT_BUILD_JOBS) \
                     --x-assign unique --x-initial unique \
                     --top-module ils_host_tb -CFLAGS -O1

FETCH_HOST_RTL := rtl/ils_pkg.sv \
                  rtl/ils_csr_counter.sv \
                  rtl/ils_csr.sv \
                  rtl/ils_csr_checker.sv \
                  rtl/ils_debug.sv \
                  rtl/ils_csr_run_checker.sv

# =============================================================================
# Build
# =============================================================================

$(FETCH_BUILD)/w%/Vils_fetch_tb: $(FETCH_RTL) $(FETCH_TB)
	@mkdir -p $(@D)
	$(VERILATOR) $(FETCH_VFLAGS) $(COVERAGE_VFLAGS) -GAXI_DATA_W=$* --Mdir $(@D)/obj -o ../Vils_fetch_tb \
	  $(FETCH_RTL) $(FETCH_TB) > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

$(FETCH_BUILD)/host%/Vils_host_tb: $(FETCH_HOST_RTL) $(FETCH_HOST_TB)
	@mkdir -p $(@D)
	$(VERILATOR) $(FETCH_HOST_VFLAGS) $(COVERAGE_VFLAGS) -GLANES=$* --Mdir $(@D)/obj -o ../Vils_host_tb \
	  $(FETCH_HOST_RTL) $(FETCH_HOST_TB) > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

# =============================================================================
# Test
# =============================================================================

FETCH_RUNS := $(foreach width,$(FETCH_WIDTHS),w$(width)/Vils_fetch_tb) \
              $(foreach lanes,$(FETCH_HOST_LANES),host$(lanes)/Vils_host_tb)

# A planted-fault run may name some of the runs (w128, host4)
ifdef MUTANT_TESTS
FETCH_RUNS := $(foreach run,$(FETCH_RUNS),$(if $(filter $(MUTANT_TESTS),$(patsubst %/,%,$(dir $(run)))),$(run)))
endif

# The simulators build side by side, because the C++ compile dominates.
.PHONY: fetch-build
fetch-build: $(addprefix $(FETCH_BUILD)/,$(FETCH_RUNS))

# A simulator that fails to build, crashes, times out, fires an assertion or
# prints no summary counts as one failure.
.PHONY: test-fetch
test-fetch:
	@$(MAKE) --no-print-directory -j 4 fetch-build || true
	@passed=0; failed=0; \
	for run in $(FETCH_RUNS); do \
	  dir=$(FETCH_BUILD)/$$(dirname $$run); \
	  timeout 600 $(FETCH_BUILD)/$$run $(FETCH_RUN_FLAGS) $(call coverage_file,fetch_$$(dirname $$run)) > $$dir/sim.log 2>&1; status=$$?; \
	  summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$dir/sim.log | tail -n 1); \
	  grep -E '^FAIL|Assertion failed|%Error' $$dir/sim.log | head -20; \
	  if [ $$status -ne 0 ] || [ -z "$$summary" ]; then \
	    echo "$$run: simulation failed (exit $$status), see $$dir/sim.log"; \
	    failed=$$((failed + 1)); \
	  else \
	    echo "$$run: $$summary"; \
	    passed=$$((passed + $$(echo "$$summary" | cut -d' ' -f1))); \
	    failed=$$((failed + $$(echo "$$summary" | cut -d' ' -f3))); \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# =============================================================================
# Lint
# =============================================================================

.PHONY: lint-fetch
lint-fetch:
	@set -e; \
	for width in $(FETCH_WIDTHS); do \
	  $(VERILATOR) --lint-only -Wall --top-module ils_pmem -GAXI_DATA_W=$$width \
	    $(FETCH_WAIVER) $(FETCH_RTL); \
	done; \
	$(VERILATOR) --lint-only -Wall --top-module ils_fetch $(FETCH_WAIVER) $(FETCH_RTL); \
	for lanes in 16 4 2; do \
	  $(VERILATOR) --lint-only -Wall --top-module ils_csr -GLANES=$$lanes \
	    $(FETCH_WAIVER) $(FETCH_HOST_RTL); \
	done; \
	$(VERILATOR) --lint-only -Wall --top-module ils_debug $(FETCH_WAIVER) $(FETCH_HOST_RTL); \
	echo "lint-fetch: clean"
