# =============================================================================
# synth.mk : Flow synthesis and pre-placement timing of the large build
# =============================================================================

BUILD     ?= build
FLOW_HOME ?= /opt/orfs/flow
STA       ?= sta

SYNTH_BUILD   := $(BUILD)/synth
SYNTH_CONFIG  := $(abspath syn/config.mk)
SYNTH_RESULTS := $(SYNTH_BUILD)/results/asap7/ils_vdsp/base
SYNTH_REPORTS := $(SYNTH_BUILD)/reports/asap7/ils_vdsp/base
SYNTH_LOGS    := $(SYNTH_BUILD)/logs/asap7/ils_vdsp/base

# Yosys's abc stalls when TERM is unset or TMPDIR is a long path
SYNTH_ENV  := TMPDIR=/tmp TERM=$${TERM:-dumb}
SYNTH_FLOW  = $(MAKE) --no-print-directory -C $(SYNTH_BUILD) -f $(FLOW_HOME)/Makefile \
              DESIGN_CONFIG=$(SYNTH_CONFIG)

.PHONY: synth synth-timing

# =============================================================================
# Synthesis
# =============================================================================

# The lane must come out as one module shared by all lane instances. The
# flow's database step feeds layout only and needs over 7 GB for the whole
# core, so synthesis stops at the netlist.
synth:
	@mkdir -p $(SYNTH_BUILD)
	$(SYNTH_ENV) $(SYNTH_FLOW) ./results/asap7/ils_vdsp/base/1_2_yosys.v
	@grep -q '^module ils_lane(' $(SYNTH_RESULTS)/1_2_yosys.v || \
	  { echo "synth: ils_lane is not a module of the netlist"; exit 1; }
	@grep -h "Elapsed time" $(SYNTH_LOGS)/1_1_yosys_canonicalize.log \
	  $(SYNTH_LOGS)/1_2_yosys.log

# =============================================================================
# Timing of the synthesized netlist
# =============================================================================

# A results file without every section, a run time for every step and ten
# worst paths fails the target.
SYNTH_SECTIONS := "Step runtimes" "Worst setup slack" "Total negative slack" \
                  "Cells per unit" "Worst path per unit" "Ten worst paths"

synth-timing: synth
	@libs="$$($(SYNTH_FLOW) -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p')"; \
	test -n "$$libs" || { echo "synth-timing: no Liberty files from the flow"; exit 1; }; \
	start=$$(date +%s); \
	SYNTH_LIB_FILES="$$libs" \
	SYNTH_NETLIST=$(SYNTH_RESULTS)/1_2_yosys.v \
	SYNTH_SDC=$(SYNTH_RESULTS)/1_2_yosys.sdc \
	SYNTH_STAT=$(SYNTH_REPORTS)/synth_stat.txt \
	SYNTH_REPORT_DIR=$(SYNTH_BUILD)/timing \
	$(STA) -no_init -no_splash -exit syn/sta_synth.tcl > $(SYNTH_BUILD)/timing.log 2>&1 || \
	  { tail -20 $(SYNTH_BUILD)/timing.log; exit 1; }; \
	seconds=$$(( $$(date +%s) - start )); \
	{ echo "Step runtimes"; \
	  for step in 1_1_yosys_canonicalize 1_2_yosys; do \
	    printf '%-24s %s\n' $$step "$$(grep -h -o 'Elapsed time: [0-9:.]*' $(SYNTH_LOGS)/$$step.log)"; \
	  done; \
	  printf '%-24s Elapsed time: %d s\n' sta_synth $$seconds; \
	  echo; cat $(SYNTH_BUILD)/timing/summary.txt; } > $(SYNTH_BUILD)/RESULTS.txt
	@cat $(SYNTH_BUILD)/RESULTS.txt
	@results=$(SYNTH_BUILD)/RESULTS.txt; \
	for section in $(SYNTH_SECTIONS); do \
	  grep -q "^$$section" $$results || { echo "synth-timing: no section '$$section'"; exit 1; }; \
	done; \
	if grep -E '^[0-9a-z_]+ *$$' $$results; then echo "synth-timing: a step has no run time"; exit 1; fi; \
	paths=$$(sed -n '/^Ten worst paths/,$$p' $$results | grep -c '^ *pins '); \
	test "$$paths" -eq 10 || { echo "synth-timing: $$paths of the ten worst paths"; exit 1; }
