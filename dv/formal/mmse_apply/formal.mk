# =============================================================================
# formal.mk : MMSE apply unit bank and beat proofs
# =============================================================================

SBY                       ?= sby
FORMAL_MMSE_APPLY_BUILD   := $(BUILD)/formal/mmse_apply
FORMAL_MMSE_APPLY_RTL     ?= rtl
FORMAL_MMSE_APPLY_SBY     := dv/formal/mmse_apply/apply.sby
FORMAL_MMSE_APPLY_TIMEOUT ?= 900
FORMAL_MMSE_APPLY_TASKS   := bank beats cover

FORMAL_TARGETS += formal-mmse-apply

.PHONY: formal-mmse-apply $(addprefix formal-mmse-apply-,$(FORMAL_MMSE_APPLY_TASKS))

# The tasks run on two cores whatever -j the caller gave. Each task has its
# own copy of the sby file and its own folder, because tasks of one file
# share a status database that parallel runs corrupt.
formal-mmse-apply:
	@$(MAKE) --no-print-directory -j2 $(addprefix formal-mmse-apply-,$(FORMAL_MMSE_APPLY_TASKS))
	@echo "formal-mmse-apply: $(words $(FORMAL_MMSE_APPLY_TASKS)) tasks passed"

# A task passes only on an sby exit code of zero, a status file reading PASS
# and a final DONE (PASS, rc=0) line. A proof must also report success by
# k-induction, so a basecase alone never passes, and a cover task must name
# every cover it reached.
$(addprefix formal-mmse-apply-,$(FORMAL_MMSE_APPLY_TASKS)): formal-mmse-apply-%:
	@command -v $(SBY) > /dev/null || { echo "formal-mmse-apply-$*: $(SBY) not found"; exit 1; }
	@mkdir -p $(FORMAL_MMSE_APPLY_BUILD)
	@sed -e 's|@RTL@|$(abspath $(FORMAL_MMSE_APPLY_RTL))|' \
	  -e 's|@HARNESS@|$(abspath dv/formal/mmse_apply)|' \
	  $(FORMAL_MMSE_APPLY_SBY) > $(FORMAL_MMSE_APPLY_BUILD)/$*.sby
	@cd $(FORMAL_MMSE_APPLY_BUILD) && TMPDIR=/tmp timeout $(FORMAL_MMSE_APPLY_TIMEOUT) \
	  $(SBY) -f -d $* $*.sby $* > $*.log 2>&1; rc=$$?; \
	status=$$(cut -d' ' -f1 $*/status 2>/dev/null); \
	done_line=$$(grep -E '\] DONE \([A-Z]+, rc=[0-9]+\)$$' $*.log | tail -n 1); \
	seconds=$$(sed -n 's/.*summary: Elapsed clock time .* (\([0-9]*\))$$/\1/p' $*.log | head -n 1); \
	engine=$$(sed -n 's/.*summary: engine_0 (\(.*\)) returned.*/\1/p' $*.log | head -n 1); \
	depth=$$(sed -n 's/^$*: depth *\([0-9]*\)$$/\1/p' $*.sby); \
	mode=$$(sed -n 's/^$*: mode *\([a-z]*\)$$/\1/p' $*.sby); \
	case "$$mode" in \
	  cover) bound="every cover reached within depth $$depth"; \
	         good=$$(grep -c 'summary: .*reached cover statement' $*.log) ;; \
	  bmc)   bound="bounded, depth $$depth"; \
	         good=$$(grep -c 'summary: engine_0 (.*) returned pass$$' $*.log) ;; \
	  prove) bound="unbounded, $$depth-induction"; \
	         good=$$(grep -c 'summary: successful proof by k-induction' $*.log) ;; \
	  *)     bound=""; good=0 ;; \
	esac; \
	if [ $$rc -ne 0 ] || [ "$$status" != PASS ] || [ -z "$$done_line" ] \
	   || ! echo "$$done_line" | grep -q 'DONE (PASS, rc=0)' || [ "$$good" = 0 ] \
	   || [ -z "$$depth" ] || [ -z "$$seconds" ] || [ -z "$$engine" ]; then \
	  grep -E 'failed assertion|unreached cover|summary:|ERROR' $*.log | head -n 20; \
	  echo "formal-mmse-apply-$*: FAIL (exit $$rc, status '$$status'), see $(FORMAL_MMSE_APPLY_BUILD)/$*.log"; \
	  exit 1; \
	fi; \
	echo "formal-mmse-apply-$*: PASS ($$engine, $$bound, $$seconds s)"
