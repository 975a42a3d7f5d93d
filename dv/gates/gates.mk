# =============================================================================
# gates.mk : Gate-level simulation of the small build
# =============================================================================

BUILD    ?= build
YOSYS    ?= yosys
IVERILOG ?= iverilog
VVP      ?= vvp

GATES_BUILD   := $(BUILD)/gates
GATES_NETLIST := $(GATES_BUILD)/ils_vdsp_small.v
GATES_YOSYS   := $(shell $(YOSYS)-config --datdir 2>/dev/null)
GATES_RTL     := $(shell cat $(RTL_F))

.PHONY: synth-gates test-gates

# Wall time and peak memory of one step, read from its time -v report
gates_figures = awk -v step='$(1)' '/Elapsed/ {wall = $$NF} /Maximum resident/ {peak = $$NF} \
  END {if (wall == "" || peak == "") {print "test-gates: no figures for " step; exit 1} \
  printf "test-gates: %-10s %s wall, %.0f MB peak\n", step, wall, peak / 1024}' $(2)

# =============================================================================
# Synthesis
# =============================================================================

# Generic cells only. The data memory wrappers become flops, and the program
# memory macros stay as black boxes from their Liberty files.
synth-gates: $(GATES_NETLIST)

$(GATES_NETLIST): $(GATES_RTL) $(RTL_F) dv/gates/ils_gates.ys
	@mkdir -p $(GATES_BUILD)
	@rm -f $@
	TMPDIR=/tmp TERM=$${TERM:-dumb} /usr/bin/time -v -o $(GATES_BUILD)/synth.time \
	  $(YOSYS) -q -l $(GATES_BUILD)/synth.log -p '$(strip \
	  $(foreach lib,$(MACRO_LIBS),read_liberty -lib $(lib);) \
	  read_slang -D SYNTHESIS -f $(RTL_F) --top $(TOP) $(addprefix -G ,$(call params,small)); \
	  script dv/gates/ils_gates.ys; \
	  tee -q -o $(GATES_BUILD)/stat.txt stat; \
	  write_verilog -noattr $@.tmp)'
	@mv $@.tmp $@
	@$(call gates_figures,synthesis,$(GATES_BUILD)/synth.time)
	@grep -E "^ +[0-9]+ +cells$$" $(GATES_BUILD)/stat.txt | tail -1

# =============================================================================
# Case files
# =============================================================================

GATES_CASE_DIR   := dv/tests/cases
GATES_CASE_NAMES := gates_program.hex gates_input.hex gates_expected.hex gates_status.hex
GATES_CASES      := $(addprefix $(GATES_CASE_DIR)/,$(GATES_CASE_NAMES))
GATES_CASE_BIN   := $(GATES_BUILD)/case/ils_gates_case
GATES_CASE_SRC   := dv/model/ils_model_pkg.sv dv/model/ils_encoder_pkg.sv \
                    dv/model/ils_progen_pkg.sv dv/gates/ils_gates_case.sv

.PHONY: gates-cases

$(GATES_CASE_BIN): $(GATES_CASE_SRC)
	@mkdir -p $(GATES_BUILD)
	$(VERILATOR) --binary -j 2 --x-assign unique --x-initial unique --top-module ils_gates_case \
	  -Mdir $(GATES_BUILD)/case -o ils_gates_case $(GATES_CASE_SRC) > $(GATES_BUILD)/case.log 2>&1 || \
	  { tail -20 $(GATES_BUILD)/case.log; exit 1; }

gates-cases: $(GATES_CASE_BIN)
	$(GATES_CASE_BIN) +dir=$(GATES_CASE_DIR)

# =============================================================================
# Gate-level test
# =============================================================================

# The committed cases must match what the generator writes today.
test-gates: $(GATES_NETLIST) $(GATES_CASES) $(GATES_CASE_BIN) dv/gates/ils_gates_tb.sv \
            dv/gates/ils_gates_fakeram.v
	@test -f $(GATES_YOSYS)/simcells.v -a -f $(GATES_YOSYS)/simlib.v || \
	  { echo "test-gates: no Yosys simulation library under '$(GATES_YOSYS)'"; exit 1; }
	@rm -rf $(GATES_BUILD)/cases $(GATES_BUILD)/sim.log
	@mkdir -p $(GATES_BUILD)/cases
	@$(GATES_CASE_BIN) +dir=$(GATES_BUILD)/cases > $(GATES_BUILD)/cases.log 2>&1 || \
	  { cat $(GATES_BUILD)/cases.log; exit 1; }
	@for name in $(GATES_CASE_NAMES); do \
	  cmp -s $(GATES_BUILD)/cases/$$name $(GATES_CASE_DIR)/$$name || \
	    { echo "test-gates: $(GATES_CASE_DIR)/$$name differs from the generator, run make gates-cases"; exit 1; }; \
	done
	/usr/bin/time -v -o $(GATES_BUILD)/compile.time \
	  $(IVERILOG) -g2012 -s ils_gates_tb -o $(GATES_BUILD)/ils_gates_tb.vvp \
	  dv/gates/ils_gates_tb.sv dv/gates/ils_gates_fakeram.v $(GATES_NETLIST) \
	  $(GATES_YOSYS)/simcells.v $(GATES_YOSYS)/simlib.v > $(GATES_BUILD)/compile.log 2>&1 || \
	  { tail -20 $(GATES_BUILD)/compile.log; exit 1; }
	/usr/bin/time -v -o $(GATES_BUILD)/sim.time \
	  $(VVP) -n $(GATES_BUILD)/ils_gates_tb.vvp +cases=$(GATES_CASE_DIR) > $(GATES_BUILD)/sim.log 2>&1 || \
	  { tail -20 $(GATES_BUILD)/sim.log; exit 1; }
	@grep -E "^(ERROR|gates:)|^  " $(GATES_BUILD)/sim.log
	@$(call gates_figures,synthesis,$(GATES_BUILD)/synth.time)
	@$(call gates_figures,compile,$(GATES_BUILD)/compile.time)
	@$(call gates_figures,simulation,$(GATES_BUILD)/sim.time)
	@grep -q "^gates: PASS$$" $(GATES_BUILD)/sim.log || { echo "test-gates: FAIL, log $(GATES_BUILD)/sim.log"; exit 1; }
	@echo "test-gates: PASS"
