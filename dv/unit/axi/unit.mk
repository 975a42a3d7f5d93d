# =============================================================================
# unit.mk : Host access, data memory and load-store testbenches and lint
# =============================================================================

AXI_BUILD   := $(BUILD)/axi$(if $(filter 1,$(COVERAGE)),_coverage)
AXI_SEED    ?= 1
AXI_CONFIGS := large small formal
LSU_CONFIGS := large small

# lanes, words per lane, AXI4 data width, data memory macros
AXI_PARAMS_large  := 16 1024 512 1
AXI_PARAMS_small  := 4  256  128 0
AXI_PARAMS_formal := 2  256  128 0

axi_param = $(word $(2),$(AXI_PARAMS_$(1)))
axi_params = -GLANES=$(call axi_param,$(1),1) -GDMEM_WORDS=$(call axi_param,$(1),2) \
             -GAXI_DATA_W=$(call axi_param,$(1),3) -GDMEM_MACRO=$(call axi_param,$(1),4)

AXI_RTL := rtl/ils_pkg.sv \
           rtl/ils_axi_pkg.sv \
           rtl/ils_fifo.sv \
           rtl/ils_ram_sp.sv \
           rtl/ils_dmem.sv \
           rtl/ils_bank_arb.sv \
           rtl/ils_axi_burst.sv \
           rtl/ils_axi_decode.sv \
           rtl/ils_axi_wr_beat.sv \
           rtl/ils_axi_rd_beat.sv \
           rtl/ils_axi_slave.sv \
           rtl/ils_bank_arb_checker.sv \
           rtl/ils_axi_slave_wr_checker.sv \
           rtl/ils_axi_slave_rd_checker.sv

AXI_TB := dv/unit/axi/tb.vlt \
          dv/unit/axi/ils_axi_tb_if.sv \
          dv/unit/axi/ils_axi_tb.sv

AXI_TB_INC := $(wildcard dv/unit/axi/*.svh)

LSU_RTL := rtl/ils_pkg.sv \
           rtl/ils_ram_sp.sv \
           rtl/ils_dmem.sv \
           rtl/ils_lsu.sv

LSU_TB := dv/unit/axi/tb.vlt \
          dv/unit/axi/ils_lsu_tb.sv

AXI_VFLAGS := --binary --timing --assert \
              --x-assign unique --x-initial unique \
              --timescale 1ns/1ps -Idv/unit/axi -O2

AXI_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(AXI_SEED)

AXI_RUNS   := $(addprefix axi_,$(AXI_CONFIGS)) $(addprefix lsu_,$(LSU_CONFIGS))
AXI_STARVE := starve

# A planted-fault run may name some of the runs (axi_small, lsu_large, starve)
ifdef MUTANT_TESTS
AXI_RUNS   := $(filter $(MUTANT_TESTS),$(AXI_RUNS))
AXI_STARVE := $(filter $(MUTANT_TESTS),$(AXI_STARVE))
endif

# ==============================================================================
# Build
# ==============================================================================

$(AXI_BUILD)/axi_%/Vtb: $(AXI_RTL) $(AXI_TB) $(AXI_TB_INC)
	@mkdir -p $(@D)
	$(VERILATOR) $(AXI_VFLAGS) $(COVERAGE_VFLAGS) --top-module ils_axi_tb $(call axi_params,$*) \
	  --Mdir $(@D)/obj -o ../Vtb $(AXI_RTL) $(AXI_TB) > $(@D)/build.log 2>&1 \
	  || (cat $(@D)/build.log; exit 1)

$(AXI_BUILD)/lsu_%/Vtb: $(LSU_RTL) $(LSU_TB)
	@mkdir -p $(@D)
	$(VERILATOR) $(AXI_VFLAGS) $(COVERAGE_VFLAGS) --top-module ils_lsu_tb -GDMEM_WORDS=$(call axi_param,$*,2) \
	  --Mdir $(@D)/obj -o ../Vtb $(LSU_RTL) $(LSU_TB) > $(@D)/build.log 2>&1 \
	  || (cat $(@D)/build.log; exit 1)

# ==============================================================================
# Test
# ==============================================================================

# A run that crashes, times out, trips an assertion or prints no summary
# counts as one failure. The starvation run passes only when the checker
# reports a host beat that waited too long and, in the same cycle, the
# arbiter wait counter wrapping. It allows two errors so both are printed.
AXI_STARVE_TEXT := Assertion failed in ils_axi_tb.u_arb.u_checker.a_[a-z]*_wait_bound
AXI_WRAP_TEXT   := Assertion failed in ils_axi_tb.u_arb.u_checker.a_[a-z]*_wait_no_wrap
.PHONY: test-axi
test-axi: $(foreach run,$(AXI_RUNS) $(if $(AXI_STARVE),axi_small),$(AXI_BUILD)/$(run)/Vtb)
	@passed=0; failed=0; \
	for run in $(AXI_RUNS); do \
	  dir=$(AXI_BUILD)/$$run; \
	  timeout 1800 $$dir/Vtb $(AXI_RUN_FLAGS) $(call coverage_file,$$run) > $$dir/sim.log 2>&1; status=$$?; \
	  summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$dir/sim.log | tail -n 1); \
	  grep -E '^(FAIL|ERROR|%Error)' $$dir/sim.log | head -n 20; \
	  if [ $$status -ne 0 ] || [ -z "$$summary" ]; then \
	    echo "$$run: simulation failed (exit $$status), see $$dir/sim.log"; \
	    failed=$$((failed + 1)); \
	  else \
	    echo "$$run: $$summary"; \
	    passed=$$((passed + $$(echo "$$summary" | cut -d' ' -f1))); \
	    failed=$$((failed + $$(echo "$$summary" | cut -d' ' -f3))); \
	  fi; \
	done; \
	for run in $(AXI_STARVE); do \
	  dir=$(AXI_BUILD)/axi_small; \
	  timeout 1800 $$dir/Vtb $(AXI_RUN_FLAGS) +ignore_withhold +verilator+error+limit+2 \
	    $(call coverage_file,axi_starve) > $$dir/starve.log 2>&1; \
	  if grep -q '$(AXI_STARVE_TEXT)' $$dir/starve.log && grep -q '$(AXI_WRAP_TEXT)' $$dir/starve.log; then \
	    echo "starvation: wait bound and counter wrap assertions fired"; \
	    passed=$$((passed + 1)); \
	  else \
	    echo "starvation: wait bound or counter wrap assertion did not fire, see $$dir/starve.log"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# ==============================================================================
# Lint
# ==============================================================================

AXI_LINT_RTL := $(AXI_RTL) rtl/ils_lsu.sv

AXI_MACROS := $(FLOW_HOME)/platforms/asap7/verilog/fakeram7_256x32.v \
              $(FLOW_HOME)/platforms/asap7/verilog/fakeram_256x128.v

AXI_LINT := $(VERILATOR) --quiet --lint-only -Wall dv/unit/axi/lint.vlt

# Each build is linted with and without the synthesis view of the RAM wrapper
define axi_lint_config
	for define in "" "-DSYNTHESIS"; do \
	  $(AXI_LINT) $$define --top-module ils_axi_slave -GLANES=$(call axi_param,$(1),1) \
	    -GDMEM_WORDS=$(call axi_param,$(1),2) -GAXI_DATA_W=$(call axi_param,$(1),3) \
	    $(AXI_LINT_RTL) && \
	  $(AXI_LINT) $$define --top-module ils_bank_arb -GLANES=$(call axi_param,$(1),1) \
	    -GDMEM_WORDS=$(call axi_param,$(1),2) $(AXI_LINT_RTL) && \
	  $(AXI_LINT) $$define --top-module ils_dmem -GDMEM_WORDS=$(call axi_param,$(1),2) \
	    -GUSE_MACRO=$(call axi_param,$(1),4) $(AXI_LINT_RTL) $(AXI_MACROS) && \
	  $(AXI_LINT) $$define --top-module ils_lsu -GDMEM_WORDS=$(call axi_param,$(1),2) \
	    $(AXI_LINT_RTL) && \
	  $(AXI_LINT) $$define --top-module ils_bank_arb_checker \
	    -GLANES=$(call axi_param,$(1),1) -GDMEM_WORDS=$(call axi_param,$(1),2) \
	    $(AXI_LINT_RTL) && \
	  $(AXI_LINT) $$define --top-module ils_axi_slave_wr_checker \
	    -GLANES=$(call axi_param,$(1),1) -GDMEM_WORDS=$(call axi_param,$(1),2) \
	    -GAXI_DATA_W=$(call axi_param,$(1),3) $(AXI_LINT_RTL) && \
	  $(AXI_LINT) $$define --top-module ils_axi_slave_rd_checker \
	    -GLANES=$(call axi_param,$(1),1) -GDMEM_WORDS=$(call axi_param,$(1),2) \
	    -GAXI_DATA_W=$(call axi_param,$(1),3) $(AXI_LINT_RTL) || exit 1; \
	done;
endef

.PHONY: lint-axi
lint-axi:
	@$(foreach config,$(AXI_CONFIGS),$(call axi_lint_config,$(config))) \
	$(AXI_LINT) -DSYNTHESIS --top-module ils_ram_sp -GDEPTH=256 -GWIDTH=128 -GUSE_MACRO=1 \
	  $(AXI_LINT_RTL) $(AXI_MACROS) && \
	echo "lint-axi: clean"
