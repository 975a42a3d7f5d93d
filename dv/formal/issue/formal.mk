# =============================================================================
# formal.mk : Issue interlock proof and covers
# =============================================================================

SBY ?= sby

FORMAL_ISSUE_BUILD := $(BUILD)/formal/issue
FORMAL_ISSUE_SBY   := dv/formal/issue/issue.sby
FORMAL_ISSUE_TASKS := prove cover

# bound printed with each verdict
FORMAL_ISSUE_BOUND_prove := unbounded, abc pdr
FORMAL_ISSUE_BOUND_cover := bounded, depth 20, smtbmc yices

FORMAL_TARGETS += formal-issue

.PHONY: formal-issue $(addprefix formal-issue-,$(FORMAL_ISSUE_TASKS))

# The tasks run side by side on two cores whatever -j the caller gave.
formal-issue:
	@$(MAKE) --no-print-directory -j2 $(addprefix formal-issue-,$(FORMAL_ISSUE_TASKS))
	@echo "formal-issue: passed"

# A task passes only on a DONE line that reads PASS with rc=0 and a status
# file that agrees. A missing tool, a time-out (UNKNOWN) or an unreadable log
# fails the target.
$(addprefix formal-issue-,$(FORMAL_ISSUE_TASKS)): formal-issue-%:
	@command -v $(SBY) > /dev/null || { echo "formal-issue-$*: $(SBY) not found"; exit 1; }
	@mkdir -p $(FORMAL_ISSUE_BUILD)
	@log=$(FORMAL_ISSUE_BUILD)/$*.log; start=$$(date +%s); \
	TMPDIR=/tmp $(SBY) -f -d $(FORMAL_ISSUE_BUILD)/$* $(FORMAL_ISSUE_SBY) $* > $$log 2>&1; \
	code=$$?; seconds=$$(( $$(date +%s) - start )); \
	done_line=$$(grep -E 'DONE \([A-Z]+, rc=[0-9]+\)' $$log | tail -n 1); \
	verdict=$$(echo "$$done_line" | sed -E 's/.*DONE \(([A-Z]+), rc=([0-9]+)\).*/\1 \2/'); \
	status=$$(cut -d' ' -f1 $(FORMAL_ISSUE_BUILD)/$*/status 2>/dev/null); \
	grep -E 'summary: .*(failed assertion|unreached cover)' $$log | sed 's/^.*summary: */  /'; \
	if [ $$code -eq 0 ] && [ "$$verdict" = "PASS 0" ] && [ "$$status" = PASS ]; then \
	  echo "formal-issue-$*: PASS ($(FORMAL_ISSUE_BOUND_$*)) in $$seconds s"; \
	else \
	  echo "formal-issue-$*: FAIL (sby exit $$code, done '$${verdict:-none}', status '$${status:-none}'), log $$log"; \
	  exit 1; \
	fi
