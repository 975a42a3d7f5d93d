# =============================================================================
# unit.mk : Permute unit testbench and lint targets
# =============================================================================

PERMUTE_BUILD := $(BUILD)/permute$(if $(filter 1,$(COVERAGE)),_coverage)
PERMUTE_LANES := 16 4 2

# A planted-fault run may name some of the runs (lanes4)
ifdef MUTANT_TESTS
PERMUTE_LANES := $(filter $(patsubst lanes%,%,$(MUTANT_TESTS)),$(PERMUTE_LANES))
endif
PERMUTE_SEED  ?= 1

PERMUTE_RTL := rtl/ils_pkg.sv \
               rtl/ils_fadd.sv \
               rtl/ils_permute_node.sv \
               rtl/ils_permute.sv \
               rtl/ils_permute_checker.sv

PERMUTE_TB  := dv/unit/permute/perm_if.sv \
               dv/unit/permute/perm_tb_pkg.sv \
               dv/unit/permute/tb_permute.sv

PERMUTE_GEN := dv/scripts/gen_reduce_vectors.py

PERMUTE_VFLAGS := --binary --timing --assert \
                  --x-assign unique --x-initial unique \
                  --top-module tb_permute -O2

PERMUTE_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(PERMUTE_SEED)

PERMUTE_COLLISION_TEXT := exchange and reduction results in one cycle

PERMUTE_LINT_RTL := $(PERMUTE_RTL) \
                    rtl/ils_vrf.sv \
                    rtl/ils_acc.sv \
                    rtl/ils_vrf_checker.sv

# ==============================================================================
# Build
# ==============================================================================

$(PERMUTE_BUILD)/lanes%/Vtb_permute: $(PERMUTE_RTL) $(PERMUTE_TB)
	@mkdir -p $(@D)
	$(VERILATOR) $(PERMUTE_VFLAGS) $(COVERAGE_VFLAGS) -GLANES=$* --Mdir $(@D)/obj -o ../Vtb_permute \
	  $(PERMUTE_RTL) $(PERMUTE_TB) > $(@D)/build.log 2>&1 || (cat $(@D)/build.log; exit 1)

$(PERMUTE_BUILD)/lanes%/vectors.txt: $(PERMUTE_GEN)
	@mkdir -p $(@D)
	python3 $(PERMUTE_GEN) --lanes $* --seed $(PERMUTE_SEED) --out $@

$(PERMUTE_BUILD)/lanes%/collision.txt: $(PERMUTE_GEN)
	@mkdir -p $(@D)
	python3 $(PERMUTE_GEN) --lanes $* --seed $(PERMUTE_SEED) --collision --out $@

# ==============================================================================
# Test
# ==============================================================================

PERMUTE_INPUTS := $(foreach lanes,$(PERMUTE_LANES),\
                    $(PERMUTE_BUILD)/lanes$(lanes)/Vtb_permute \
                    $(PERMUTE_BUILD)/lanes$(lanes)/vectors.txt \
                    $(PERMUTE_BUILD)/lanes$(lanes)/collision.txt)

# A run that crashes, times out or prints no summary counts as one failure.
# The collision run passes only when the checker reports the collision.
.PHONY: test-permute
test-permute: $(PERMUTE_INPUTS)
	@passed=0; failed=0; \
	for lanes in $(PERMUTE_LANES); do \
	  dir=$(PERMUTE_BUILD)/lanes$$lanes; \
	  timeout 600 $$dir/Vtb_permute +vectors=$$dir/vectors.txt $(PERMUTE_RUN_FLAGS) \
	    $(call coverage_file,permute_lanes$$lanes) \
	    > $$dir/sim.log 2>&1; status=$$?; \
	  summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$dir/sim.log | tail -n 1); \
	  grep '^FAIL' $$dir/sim.log; \
	  if [ $$status -ne 0 ] || [ -z "$$summary" ]; then \
	    echo "lanes $$lanes: simulation failed (exit $$status), see $$dir/sim.log"; \
	    failed=$$((failed + 1)); \
	  else \
	    echo "lanes $$lanes: $$summary"; \
	    passed=$$((passed + $$(echo "$$summary" | cut -d' ' -f1))); \
	    failed=$$((failed + $$(echo "$$summary" | cut -d' ' -f3))); \
	  fi; \
	  timeout 600 $$dir/Vtb_permute +vectors=$$dir/collision.txt $(PERMUTE_RUN_FLAGS) \
	    $(call coverage_file,permute_collision_lanes$$lanes) \
	    > $$dir/collision.log 2>&1; \
	  if grep -q '$(PERMUTE_COLLISION_TEXT)' $$dir/collision.log; then \
	    echo "lanes $$lanes: collision assertion fired"; \
	    passed=$$((passed + 1)); \
	  else \
	    echo "lanes $$lanes: collision assertion did not fire, see $$dir/collision.log"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# ==============================================================================
# Lint
# ==============================================================================

.PHONY: lint-permute
lint-permute:
	@set -e; \
	for lanes in $(PERMUTE_LANES); do \
	  $(VERILATOR) --lint-only -Wall --top-module ils_permute -GLANES=$$lanes \
	    dv/unit/permute/lint.vlt $(PERMUTE_LINT_RTL); \
	done; \
	for top in ils_vrf ils_acc ils_vrf_checker; do \
	  $(VERILATOR) --lint-only -Wall --top-module $$top \
	    dv/unit/permute/lint.vlt $(PERMUTE_LINT_RTL); \
	done; \
	echo "lint-permute: clean"
