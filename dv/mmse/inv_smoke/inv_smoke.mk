# =============================================================================
# inv_smoke.mk : Inversion unit smoke test against its own reference
# =============================================================================

INV_SMOKE_BUILD := $(BUILD)/mmse_inv_design
INV_SMOKE_SETS  ?= 100

INV_SMOKE_RTL   := rtl/ils_pkg.sv \
                   rtl/ils_mmse_pkg.sv \
                   rtl/ils_mmse_inv_pkg.sv \
                   rtl/ils_fma.sv \
                   rtl/ils_fma_lza.sv \
                   rtl/ils_sfu_newton.sv \
                   rtl/ils_sfu_round.sv \
                   rtl/ils_sfu_seed.sv \
                   rtl/ils_sfu_unpack.sv \
                   rtl/ils_mmse_inv_table.sv \
                   rtl/ils_mmse_inv_lane.sv \
                   rtl/ils_ram_rf.sv \
                   rtl/ils_mmse_inv_file.sv \
                   rtl/ils_mmse_inv_bbuf.sv \
                   rtl/ils_mmse_inv_layer.sv \
                   rtl/ils_mmse_inv.sv
INV_SMOKE_CHECK := rtl/ils_mmse_inv_checker.sv \
                   rtl/ils_mmse_inv_file_checker.sv
INV_SMOKE_TB    := dv/model/ils_model_pkg.sv \
                   dv/mmse/inv_smoke/inv_smoke_ref_pkg.sv \
                   dv/mmse/inv_smoke/tb_inv_smoke.sv
INV_SMOKE_GEN   := rtl/tables/gen_ils_mmse_inv_table.py

INV_SMOKE_VFLAGS := --binary --timing --assert -Wno-lint -Wno-style \
                    --x-assign unique --x-initial unique \
                    --top-module tb_inv_smoke -o tb_inv_smoke \
                    --build-jobs 2 -CFLAGS -O1

.PHONY: test-mmse-inv-smoke lint-mmse-inv-smoke check-mmse-inv-table

# The committed table must match its generator. make lint runs this check.
check-mmse-inv-table:
	@mkdir -p $(INV_SMOKE_BUILD)
	$(or $(PYTHON),python3) $(INV_SMOKE_GEN) --out $(INV_SMOKE_BUILD)/ils_mmse_inv_table.sv
	diff -q $(INV_SMOKE_BUILD)/ils_mmse_inv_table.sv rtl/ils_mmse_inv_table.sv

lint-mmse-inv-smoke: check-mmse-inv-table
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --top-module ils_mmse_inv $(INV_SMOKE_RTL) \
	  $(INV_SMOKE_CHECK)
	$(SLANG) --top ils_mmse_inv $(INV_SMOKE_RTL) $(INV_SMOKE_CHECK) -Werror

# Two runs: streams that never stall, for the cycle counts, then random gaps
# on both sides. A failed build, a crash or an assertion counts as a failure.
test-mmse-inv-smoke: lint-mmse-inv-smoke
	@mkdir -p $(INV_SMOKE_BUILD)
	@$(VERILATOR) $(INV_SMOKE_VFLAGS) -Mdir $(INV_SMOKE_BUILD)/obj $(INV_SMOKE_RTL) \
	  $(INV_SMOKE_CHECK) $(INV_SMOKE_TB) > $(INV_SMOKE_BUILD)/build.log 2>&1 \
	  || { tail -n 40 $(INV_SMOKE_BUILD)/build.log; \
	       echo "test-mmse-inv-smoke: 0 passed, 1 failed"; exit 1; }
	@passed=0; failed=0; \
	for run in "1 0 0 0" "2 30 50 0" "3 5 10 1024"; do \
	  set -- $$run; status=0; \
	  $(INV_SMOKE_BUILD)/obj/tb_inv_smoke +sets=$(INV_SMOKE_SETS) +input_gap=$$2 \
	    +output_gap=$$3 +spacing=$$4 +verilator+seed+$$1 +verilator+rand+reset+2 \
	    > $(INV_SMOKE_BUILD)/sim_$$1.log 2>&1 || status=$$?; \
	  grep -E '^set |cycles|sets with' $(INV_SMOKE_BUILD)/sim_$$1.log | head -n 20; \
	  summary=$$(grep -E '^test-mmse-inv-smoke: [0-9]+ passed, [0-9]+ failed$$' \
	    $(INV_SMOKE_BUILD)/sim_$$1.log | tail -n 1); \
	  run_passed=$$(echo "$$summary" | sed -n 's/.*: \([0-9]*\) passed.*/\1/p'); \
	  run_failed=$$(echo "$$summary" | sed -n 's/.* \([0-9]*\) failed$$/\1/p'); \
	  passed=$$((passed + $${run_passed:-0})); failed=$$((failed + $${run_failed:-0})); \
	  if [ $$status -ne 0 ] || [ -z "$$summary" ] \
	     || grep -qE '%Error|Assertion failed' $(INV_SMOKE_BUILD)/sim_$$1.log; then \
	    tail -n 5 $(INV_SMOKE_BUILD)/sim_$$1.log; failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "test-mmse-inv-smoke: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# The smoke test runs by hand. CI runs the inversion testbench against the
# reference model (test-mmse-inv), which covers the same cases and more.
