# =============================================================================
# pnr.mk : Layout of the units through the OpenROAD flow
# =============================================================================

PNR_BUILD  ?= $(BUILD)/pnr
PNR_CONFIG := $(abspath syn/config.mk)
PNR_CHECK  := $(abspath syn/pnr_check.py)

# Units in order of size, smallest first. The whole core and the
# multiply-accumulate slot are past 40,000 cells, so the core is laid out unit
# by unit and the slot as its single-precision FMA. The permute unit has
# about 30,000 cells at four lanes already, so it is laid out at four lanes.
# The sub-bank arbiter is laid out at four lanes too, because at 16 lanes its
# ports size the die to twenty times its cells and detailed routing of that
# die needs more than 7 GB. One complex multiply-accumulate element of each
# format is laid out beside the FMA, so that the chained FMA pair and the
# operand modifiers are placed and routed too. The AXI4 slave is also laid
# out at four lanes with 128-bit data, whose detailed routing needs about half
# the memory of the full size.
PNR_UNITS  ?= debug acc lsu dmem bank_arb4 pmem fetch csr issue axi_slave \
              axi_slave4 vrf sfu permute4 fma cmac_elem16 cmac_elem32

# The MMSE detector and precoder, laid out by its own target. Only the units
# small enough for one run are listed so far.
PNR_MMSE_UNITS ?= mmse_csr mmse_chan mmse_hbuf

pnr_dir     = $(PNR_BUILD)/$(1)
pnr_nick    = ils_$(1)
pnr_reports = $(call pnr_dir,$(1))/reports/asap7/$(call pnr_nick,$(1))/base
pnr_logs    = $(call pnr_dir,$(1))/logs/asap7/$(call pnr_nick,$(1))/base

# Yosys's abc stalls when TERM is unset or TMPDIR is a long path
PNR_ENV  := TMPDIR=/tmp TERM=$${TERM:-dumb}
pnr_flow  = $(MAKE) --no-print-directory -C $(call pnr_dir,$(1)) -f $(FLOW_HOME)/Makefile \
            DESIGN_CONFIG=$(PNR_CONFIG) UNIT=$(1)

.PHONY: pnr pnr-check pnr-mmse

pnr-mmse:
	@$(MAKE) --no-print-directory pnr UNIT= PNR_UNITS="$(PNR_MMSE_UNITS)"

# =============================================================================
# Layout
# =============================================================================

ifneq ($(UNIT),)

# Every layout starts from an empty build folder, so no report of an earlier
# run is read. The check also runs after a failed flow, to name what is
# missing, and the target then fails.
pnr:
	@rm -rf $(addprefix $(call pnr_dir,$(UNIT))/,logs objects reports results)
	@mkdir -p $(call pnr_dir,$(UNIT))
	@start=$$(date +%s); \
	$(PNR_ENV) nice $(call pnr_flow,$(UNIT)) > $(call pnr_dir,$(UNIT))/flow.log 2>&1; \
	status=$$?; \
	echo "flow exit $$status after $$(( $$(date +%s) - start )) s" > $(call pnr_dir,$(UNIT))/runtime.txt; \
	cat $(call pnr_dir,$(UNIT))/runtime.txt; \
	test $$status -eq 0 || tail -5 $(call pnr_dir,$(UNIT))/flow.log; \
	$(MAKE) --no-print-directory pnr-check UNIT=$(UNIT) && test $$status -eq 0

pnr-check:
	@$(PYTHON) $(PNR_CHECK) $(call pnr_reports,$(UNIT)) $(call pnr_logs,$(UNIT))

else

# Units run one after another, so each has the machine's memory to itself
pnr:
	@failed=""; \
	for unit in $(PNR_UNITS); do \
	  echo "== $$unit"; \
	  $(MAKE) --no-print-directory pnr UNIT=$$unit || failed="$$failed $$unit"; \
	done; \
	test -z "$$failed" || { echo "pnr: failed$$failed"; exit 1; }; \
	echo "pnr: $(words $(PNR_UNITS)) units passed"

pnr-check:
	@failed=""; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-check UNIT=$$unit || failed="$$failed $$unit"; \
	done; \
	test -z "$$failed" || { echo "pnr-check: failed$$failed"; exit 1; }

endif
