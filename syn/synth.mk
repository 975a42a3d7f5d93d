# =============================================================================
# synth.mk : Flow synthesis and pre-placement timing
# =============================================================================

BUILD     ?= build
FLOW_HOME ?= /opt/orfs/flow
STA       ?= sta

SYNTH_CONFIG := $(abspath syn/config.mk)

# Yosys's abc stalls when TERM is unset or TMPDIR is a long path
SYNTH_ENV := TMPDIR=/tmp TERM=$${TERM:-dumb}

# A results file without every section, a run time for every step and ten
# worst paths fails the target.
SYNTH_SECTIONS := "Step runtimes" "Worst setup slack" "Total negative slack" \
                  "Cells per unit" "Worst path per unit" "Ten worst paths"

.PHONY: synth synth-timing synth-mmse synth-timing-mmse

# =============================================================================
# Recipes, by block
# =============================================================================

# $(1) build folder, $(2) design name, $(3) UNIT of the flow configuration
synth_flow = $(MAKE) --no-print-directory -C $(1) -f $(FLOW_HOME)/Makefile \
             DESIGN_CONFIG=$(SYNTH_CONFIG) UNIT=$(3)
synth_results = $(1)/results/asap7/$(2)/base
synth_logs    = $(1)/logs/asap7/$(2)/base
synth_reports = $(1)/reports/asap7/$(2)/base

# The flow's database step feeds layout only and needs over 7 GB for the
# whole core, so synthesis stops at the netlist.
define synth_netlist
	@mkdir -p $(1)
	$(SYNTH_ENV) $(call synth_flow,$(1),$(2),$(3)) ./results/asap7/$(2)/base/1_2_yosys.v
	@grep -h "Elapsed time" $(call synth_logs,$(1),$(2))/1_1_yosys_canonicalize.log \
	  $(call synth_logs,$(1),$(2))/1_2_yosys.log
endef

define synth_timing
	@libs="$$($(call synth_flow,$(1),$(2),$(3)) -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p')"; \
	test -n "$$libs" || { echo "synth-timing: no Liberty files from the flow"; exit 1; }; \
	start=$$(date +%s); \
	SYNTH_TOP=$(2) \
	SYNTH_LIB_FILES="$$libs" \
	SYNTH_NETLIST=$(call synth_results,$(1),$(2))/1_2_yosys.v \
	SYNTH_SDC=$(call synth_results,$(1),$(2))/1_2_yosys.sdc \
	SYNTH_STAT=$(call synth_reports,$(1),$(2))/synth_stat.txt \
	SYNTH_REPORT_DIR=$(1)/timing \
	$(STA) -no_init -no_splash -exit syn/sta_synth.tcl > $(1)/timing.log 2>&1 || \
	  { tail -20 $(1)/timing.log; exit 1; }; \
	seconds=$$(( $$(date +%s) - start )); \
	{ echo "Step runtimes"; \
	  for step in 1_1_yosys_canonicalize 1_2_yosys; do \
	    printf '%-24s %s\n' $$step "$$(grep -h -o 'Elapsed time: [0-9:.]*' $(call synth_logs,$(1),$(2))/$$step.log)"; \
	  done; \
	  printf '%-24s Elapsed time: %d s\n' sta_synth $$seconds; \
	  echo; cat $(1)/timing/summary.txt; } > $(1)/RESULTS.txt
	@cat $(1)/RESULTS.txt
	@results=$(1)/RESULTS.txt; \
	for section in $(SYNTH_SECTIONS); do \
	  grep -q "^$$section" $$results || { echo "synth-timing: no section '$$section'"; exit 1; }; \
	done; \
	if grep -E '^[0-9a-z_]+ *$$' $$results; then echo "synth-timing: a step has no run time"; exit 1; fi; \
	paths=$$(sed -n '/^Ten worst paths/,$$p' $$results | grep -c '^ *pins '); \
	test "$$paths" -eq 10 || { echo "synth-timing: $$paths of the ten worst paths"; exit 1; }
endef

# =============================================================================
# Core, large build
# =============================================================================

# The lane must come out as one module shared by all lane instances.
synth:
	$(call synth_netlist,$(BUILD)/synth,ils_vdsp,)
	@grep -q '^module ils_lane(' $(call synth_results,$(BUILD)/synth,ils_vdsp)/1_2_yosys.v || \
	  { echo "synth: ils_lane is not a module of the netlist"; exit 1; }

synth-timing: synth
	$(call synth_timing,$(BUILD)/synth,ils_vdsp,)

# =============================================================================
# MMSE detector and precoder, apply array at four rows
# =============================================================================

synth-mmse:
	$(call synth_netlist,$(BUILD)/synth_mmse,ils_mmse,mmse)

synth-timing-mmse: synth-mmse
	$(call synth_timing,$(BUILD)/synth_mmse,ils_mmse,mmse)

# One unit of the block alone (synth-timing-mmse-inv and so on), with every
# port budgeted at 30 % of the cycle outside the unit
MMSE_SYNTH_UNITS := chan hbuf gram inv weight apply csr

.PHONY: $(addprefix synth-timing-mmse-,$(MMSE_SYNTH_UNITS))
$(addprefix synth-timing-mmse-,$(MMSE_SYNTH_UNITS)): synth-timing-mmse-%:
	$(call synth_netlist,$(BUILD)/synth_mmse_$*,ils_mmse_$*,mmse_$*)
	$(call synth_timing,$(BUILD)/synth_mmse_$*,ils_mmse_$*,mmse_$*)
