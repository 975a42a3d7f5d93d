# =============================================================================
# formal.mk : MMSE channel buffer slot and register port proofs
# =============================================================================

SBY                      ?= sby
FORMAL_MMSE_STREAM_BUILD := $(BUILD)/formal/mmse_stream
FORMAL_MMSE_STREAM_RTL   ?= rtl

# Both proofs take seconds. The limit leaves room for a loaded two-core
# machine.
FORMAL_MMSE_STREAM_TIMEOUT ?= 600

FORMAL_MMSE_STREAM_PROOFS := slot csr

FORMAL_TARGETS += formal-mmse-stream

# A proof passes only on an sby exit code of zero, a status file reading PASS
# and a final DONE (PASS, rc=0) line.
.PHONY: formal-mmse-stream $(addprefix formal-mmse-stream-,$(FORMAL_MMSE_STREAM_PROOFS))
formal-mmse-stream: $(addprefix formal-mmse-stream-,$(FORMAL_MMSE_STREAM_PROOFS))
	@echo "formal-mmse-stream: $(words $(FORMAL_MMSE_STREAM_PROOFS)) proofs passed"

$(addprefix formal-mmse-stream-,$(FORMAL_MMSE_STREAM_PROOFS)): formal-mmse-stream-%:
	@command -v $(SBY) > /dev/null || { echo "formal-mmse-stream-$*: $(SBY) not found"; exit 1; }
	@mkdir -p $(FORMAL_MMSE_STREAM_BUILD)
	@sed -e 's|@RTL@|$(abspath $(FORMAL_MMSE_STREAM_RTL))|' \
	  -e 's|@HARNESS@|$(abspath dv/formal/mmse_stream)|' \
	  dv/formal/mmse_stream/$*.sby > $(FORMAL_MMSE_STREAM_BUILD)/$*.sby
	@cd $(FORMAL_MMSE_STREAM_BUILD) && TMPDIR=/tmp timeout $(FORMAL_MMSE_STREAM_TIMEOUT) \
	  $(SBY) -f $*.sby > $*.log 2>&1; rc=$$?; \
	status=$$(cut -d' ' -f1 $*/status 2>/dev/null); \
	done_line=$$(grep -E '\] DONE \([A-Z]+, rc=[0-9]+\)$$' $*.log | tail -n 1); \
	engine=$$(sed -n 's/.*summary: engine_0 (\(.*\)) returned.*/\1/p' $*.log | head -n 1); \
	seconds=$$(sed -n 's/.*summary: Elapsed clock time .* (\([0-9]*\))$$/\1/p' $*.log | head -n 1); \
	mode=$$(sed -n 's/^mode *\([a-z]*\)$$/\1/p' $*.sby); \
	depth=$$(sed -n 's/^depth *\([0-9]*\)$$/\1/p' $*.sby); \
	case "$$mode" in \
	  prove) bound="unbounded$${depth:+, induction depth $$depth}" ;; \
	  bmc) bound="bounded, depth $$depth" ;; \
	  *) bound="" ;; \
	esac; \
	if [ $$rc -ne 0 ] || [ "$$status" != PASS ] || [ -z "$$done_line" ] \
	   || ! echo "$$done_line" | grep -q 'DONE (PASS, rc=0)' || [ -z "$$bound" ] \
	   || [ -z "$$engine" ] || [ -z "$$seconds" ]; then \
	  grep -E 'failed assertion|summary:|ERROR' $*.log | head -n 20; \
	  echo "formal-mmse-stream-$*: FAIL (exit $$rc, status '$$status'), see $(FORMAL_MMSE_STREAM_BUILD)/$*.log"; \
	  exit 1; \
	fi; \
	echo "formal-mmse-stream-$*: PASS ($$engine, $$bound, $$seconds s)"
