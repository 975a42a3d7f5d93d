# =============================================================================
# synth.mk : Flow synthesis and pre-placement timing
# =============================================================================

BUILD     ?= build
FLOW_HOME ?= /opt/orfs/flow
STA       ?= sta
YOSYS     ?= yosys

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

# =============================================================================
# Reset distribution, both blocks
# =============================================================================

# The synchronizer, its copies, the top-level glue and the lanes, with every
# unit left as a black box, timed at the slow and fast corners against the
# project's SDC. Each unit instance, in a lane or not, takes a copy of its
# own, and the flops of one lane share a copy of the lane's own. Every unit
# rst_n must arrive within the unit's input budget. Negative slack, a copy
# without a user, a unit or flop on the wrong copy, or a copy, unit port or
# reset pin without a check fails the target.
RESET_UNITS_ils_vdsp          := ils_csr ils_debug ils_pmem ils_fetch ils_issue ils_permute \
                                 ils_bank_arb ils_axi_slave ils_lsu ils_dmem ils_sfu ils_cmac
RESET_NO_RESET_UNITS_ils_vdsp := ils_vrf ils_acc
RESET_SHARED_ils_vdsp         := ils_lane
RESET_UNITS_ils_mmse          := ils_mmse_chan ils_mmse_hbuf ils_mmse_gram ils_mmse_inv \
                                 ils_mmse_weight ils_mmse_apply ils_mmse_csr

.PHONY: synth-timing-reset

# $(1) build folder, $(2) UNIT of the flow configuration, $(3) variable
reset_flow_var = $$($(call synth_flow,$(1),,$(2)) -s print-$(3) | sed -n 's/^$(3): //p')

# $(1) build folder, $(2) top, $(3) file list, $(4) UNIT, $(5) top parameters
define reset_timing
	@mkdir -p $(1)
	@wc_libs="$(call reset_flow_var,$(1),$(4),WC_LIB_FILES)"; \
	bc_libs="$(call reset_flow_var,$(1),$(4),BC_LIB_FILES)"; \
	dff_lib="$(call reset_flow_var,$(1),$(4),WC_NLDM_DFF_LIB_FILE)"; \
	dont_use="$(call reset_flow_var,$(1),$(4),DONT_USE_CELLS)"; \
	test -n "$$wc_libs" && test -n "$$bc_libs" && test -n "$$dff_lib" || \
	  { echo "synth-timing-reset: no Liberty files from the flow"; exit 1; }; \
	$(SYNTH_ENV) RESET_TOP=$(2) RESET_FILE_LIST=$(3) RESET_PARAMS="$(5)" \
	  RESET_UNITS="$(RESET_UNITS_$(2))" RESET_NO_RESET_UNITS="$(RESET_NO_RESET_UNITS_$(2))" \
	  RESET_SHARED="$(RESET_SHARED_$(2))" RESET_SHARED_LIST=$(1)/shared.txt \
	  RESET_LIBS="$$wc_libs" RESET_DFF_LIB="$$dff_lib" \
	  RESET_DONT_USE="$$dont_use" RESET_NETLIST=$(1)/netlist.v \
	  $(YOSYS) -q -l $(1)/synth.log -c syn/reset_synth.tcl > /dev/null || \
	  { tail -20 $(1)/synth.log; exit 1; }; \
	RESET_TOP=$(2) RESET_UNITS="$(RESET_UNITS_$(2))" \
	  RESET_NO_RESET_UNITS="$(RESET_NO_RESET_UNITS_$(2))" RESET_SHARED_LIST=$(1)/shared.txt \
	  RESET_NETLIST=$(1)/netlist.v RESET_SDC=syn/constraint.sdc \
	  RESET_WC_LIBS="$$wc_libs" RESET_BC_LIBS="$$bc_libs" RESET_REPORT=$(1)/RESULTS.txt \
	  $(STA) -no_init -no_splash -exit syn/sta_reset.tcl > $(1)/timing.log 2>&1 || \
	  { tail -20 $(1)/timing.log; exit 1; }
	@cat $(1)/RESULTS.txt
endef

synth-timing-reset:
	@rm -rf $(BUILD)/synth_reset
	$(call reset_timing,$(BUILD)/synth_reset/core,ils_vdsp,rtl/ils_vdsp.f,,$(call params,large))
	$(call reset_timing,$(BUILD)/synth_reset/mmse,ils_mmse,rtl/ils_mmse.f,mmse,)
