# =============================================================================
# formal.mk : AXI4 slave and sub-bank arbiter proofs
# =============================================================================

SBY                ?= sby
FORMAL_AXI_BUILD   := $(BUILD)/formal/axi
FORMAL_AXI_RTL     ?= rtl

# Every proof is unbounded and none takes more than about two minutes. The
# limit of 15 minutes leaves room for a two-core CI machine, where other jobs
# can slow the SMT solvers several times over.
FORMAL_AXI_TIMEOUT ?= 900

FORMAL_AXI_PROOFS  := arb_grant slave_write slave_write_flow slave_read slave_read_flow

FORMAL_TARGETS += formal-axi

# A proof passes only on an sby exit code of zero, a status file reading PASS
# and a final DONE (PASS, rc=0) line. A bounded proof names its depth.
.PHONY: formal-axi $(addprefix formal-axi-,$(FORMAL_AXI_PROOFS))
formal-axi: $(addprefix formal-axi-,$(FORMAL_AXI_PROOFS))
	@echo "formal-axi: $(words $(FORMAL_AXI_PROOFS)) proofs passed"

$(addprefix formal-axi-,$(FORMAL_AXI_PROOFS)): formal-axi-%:
	@command -v $(SBY) > /dev/null || { echo "formal-axi-$*: $(SBY) not found"; exit 1; }
	@mkdir -p $(FORMAL_AXI_BUILD)
	@sed -e 's|@RTL@|$(abspath $(FORMAL_AXI_RTL))|' -e 's|@HARNESS@|$(abspath dv/formal/axi)|' \
	  dv/formal/axi/$*.sby > $(FORMAL_AXI_BUILD)/$*.sby
	@cd $(FORMAL_AXI_BUILD) && TMPDIR=/tmp timeout $(FORMAL_AXI_TIMEOUT) $(SBY) -f $*.sby \
	  > $*.log 2>&1; rc=$$?; \
	status=$$(cut -d' ' -f1 $*/status 2>/dev/null); \
	done_line=$$(grep -E '\] DONE \([A-Z]+, rc=[0-9]+\)$$' $*.log | tail -n 1); \
	engine=$$(sed -n 's/.*summary: engine_0 (\(.*\)) returned.*/\1/p' $*.log | head -n 1); \
	seconds=$$(sed -n 's/.*summary: Elapsed clock time .* (\([0-9]*\))$$/\1/p' $*.log | head -n 1); \
	mode=$$(sed -n 's/^mode *\([a-z]*\)$$/\1/p' $*.sby); \
	depth=$$(sed -n 's/^depth *\([0-9]*\)$$/\1/p' $*.sby); \
	case "$$mode" in prove) bound="unbounded" ;; bmc) bound="bounded, depth $$depth" ;; *) bound="" ;; esac; \
	if [ $$rc -ne 0 ] || [ "$$status" != PASS ] || [ -z "$$done_line" ] \
	   || ! echo "$$done_line" | grep -q 'DONE (PASS, rc=0)' || [ -z "$$bound" ] \
	   || [ -z "$$engine" ] || [ -z "$$seconds" ]; then \
	  grep -E 'failed assertion|summary:|ERROR' $*.log | head -n 20; \
	  echo "formal-axi-$*: FAIL (exit $$rc, status '$$status'), see $(FORMAL_AXI_BUILD)/$*.log"; \
	  exit 1; \
	fi; \
	echo "formal-axi-$*: PASS ($$engine, $$bound, $$seconds s)"
