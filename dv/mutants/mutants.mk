# =============================================================================
# mutants.mk : Planted-fault campaign against the unit tests
# =============================================================================

MUTANTS_BUILD   := $(BUILD)/mutants
MUTANTS_JOBS    ?= $(shell nproc 2>/dev/null || echo 2)
MUTANTS_TIMEOUT ?= 5400
MUTANTS_TARGETS := test-cmac test-sfu test-permute test-axi test-fetch test-issue

MUTANTS_RUN := $(or $(PYTHON),python3) dv/mutants/run_mutants.py \
               --build $(MUTANTS_BUILD) -j $(MUTANTS_JOBS) --timeout $(MUTANTS_TIMEOUT)

.PHONY: mutants $(addprefix mutants-,$(MUTANTS_TARGETS))

# Rows whose target fails without a fault are reported as skipped.
mutants:
	$(MUTANTS_RUN)

$(addprefix mutants-,$(MUTANTS_TARGETS)): mutants-%:
	$(MUTANTS_RUN) --target $*
