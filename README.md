# Ilsan-VDSP

Ilsan-VDSP is a four-slot VLIW vector DSP core in SystemVerilog for MMSE
matrix inversion in 5G base stations. One 128-bit bundle issues per cycle,
with a scalar and control slot, a vector load-store slot and two complex
floating-point compute slots, across 16 complex lanes (4 in the small build).

```
 AXI4-Lite --> ils_csr <--> ils_debug
                  |             |
 AXI4 ----> ils_axi_slave --> ils_pmem --> ils_fetch --> ils_issue -----+
                  |                        (3 loops)    (scoreboard,    |
                  v                                      AGU, scalars)  |
            ils_bank_arb                                                | distribution
                  |      +------------- ils_lane x LANES ---------------v----+
                  +----> | ils_dmem  ils_lsu  ils_vrf  ils_acc x2             |
                         | ils_cmac x2 (binary32 / 2x binary16)  ils_sfu      |
                         +----------------------------------------------------+
                                      ^                 |
                                      +-- ils_permute <-+
```

## Features

- 128-bit bundles, one per cycle, issued whole or stalled whole, with
  interlocks and full forwarding across three result paths.
- Three nested zero-overhead hardware loops with loop-end pointer advance,
  predecoded in fetch.
- Per lane: 32 x 64-bit vector registers (five read and three write ports),
  four accumulators per compute slot, two complex multiply-accumulate units
  (two chained IEEE fused multiply-adds per component, binary32 or packed
  binary16, eight-cycle latency), a pipelined reciprocal and reciprocal
  square root unit with Q15 conversions, and 8 KiB of data memory in four
  sub-banks (2 KiB in the small build).
- Cross-lane broadcast, butterfly and fixed-order reduction tree.
- AXI4 slave (512-bit, 128-bit in the small build) sharing the sub-banks with
  the core, with a bounded wait for host beats, and AXI4-Lite control with
  run control, debug, semaphores, counters and a level interrupt.

The builds are selected by the top-level parameters of `ils_vdsp`.

| Build | LANES | DMEM_WORDS | AXI_DATA_W | DMEM_MACRO |
|-------|-------|------------|------------|------------|
| Large | 16    | 1024       | 512        | 1          |
| Small | 4     | 256        | 128        | 0          |

## Repository

| Folder     | Contents                                                                |
|------------|-------------------------------------------------------------------------|
| `rtl/`     | RTL, file lists `ils_vdsp.f`, `ils_vdsp_checkers.f`, `ils_mmse.f` and `ils_mmse_checkers.f` |
| `dv/`      | Reference models, testbenches, test inputs, scripts (`dv/mmse/` for the MMSE block) |
| `doc/`     | Interface specifications, architecture, verification, design review     |
| `include/` | C register headers                                                      |
| `syn/`     | Synthesis configuration and constraints                                 |

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
eqy, Icarus Verilog, Python 3 with NumPy and softfloatpy, and the ASAP7
platform of the OpenROAD flow scripts.

```
make lint           # Verilator -Wall and slang on the large, small and two-lane builds
                    # and the MMSE block, on the design alone and with the bound checkers
make elab           # Yosys elaboration with latch, loop and driver checks
make test           # unit and top-level tests (COVERAGE=1 adds coverage collection)
make coverage       # merged line, branch and test-plan coverage of rtl/, core and MMSE block
                    # checked separately (coverage-core, coverage-mmse)
make formal         # SymbiYosys proofs: the core on the two-lane build, the MMSE slots, registers and apply unit
make mutants        # the whole planted-fault table
make mutants-units  # the rows of the units with their own testbenches
make synth-timing   # flow synthesis of the large build, timed before placement
make synth-timing-mmse  # the same for the MMSE block, apply array at four rows
make synth-timing-reset # reset synchronizer and its copies of both blocks, WC and BC
make pnr            # layout unit by unit (UNIT=<unit> for one)
make pnr-mmse       # layout of the MMSE units listed so far
make test-gates     # gate-level run of the small build in Icarus
```

The CI test command is `bash .ci/run`. It installs the Python packages and
ccache and runs five steps: lint with elab, `test COVERAGE=1`, coverage,
formal and mutants. Each step writes its own log under `build/ci`. When
every step has ended, the logs are printed in that order, each closed by
the step's wall-clock and CPU time, and any failed step fails the run, as
does a step that did not run. The test step ends with a plain
`N passed, M failed` line over its targets. A planted-fault row runs only
the test that its table entry names, starting from the objects of that
test's fault-free build, so it recompiles only the generated C++ that its
fault changed (Ilsan-VDSP Verification, section 5).

On a machine of eight cores or more the steps run side by side, each with
the share of jobs given below, and on fewer cores they run one after
another in the order above. The shares add up to about the core count and
keep the run within the 23 GB of the machine. The proofs start at once on
two cores of their own, and the three top-level models are built one at a
time under a lock. The shares are listed in the following table.

| Step | Starts | Jobs |
|------|------|------|
| `make mutants` | at once, lower priority | 4 rows at a time within 4 GB |
| `make -j2 formal` | at once | 2 |
| `make -j2 lint elab` | after formal | 2 |
| `make test COVERAGE=1` | at once | 5 targets at a time, 3 jobs for a model build, 2 jobs for a unit build, 2 tests at a time in a top-level target |
| `make coverage` | after test | 1 |

The jobs that need most memory and CPU time are listed in the next table,
measured one at a time with `/usr/bin/time` on a clean clone at four jobs
each. Other work kept the machine busy during the measurement, so wall-clock
times were longer than on an idle machine and are not given. Verilator
stays in memory while the C++ of its model compiles, and each C++ job of a
top-level coverage model was seen to hold 1.0 to 1.3 GB.

| Target | CPU time | Largest process |
|------|------|------|
| Large top-level coverage model, build | 1,307 s | 2.0 GB (Verilator) |
| Large top-level tests, run | 730 s | 0.3 GB |
| Small top-level coverage model, build | 470 s | 1.0 GB |
| Small top-level tests, run | 368 s | 0.1 GB |
| `elab-large` | 146 s | 3.5 GB |
| `elab-mmse` | 147 s | 1.6 GB |
| `lint-verilator-large` | 115 s | 1.7 GB |
| `lint-checkers-verilator-large` | 107 s | 1.7 GB |

Verilator's C++ is compiled through ccache, with the cache in
`build/ccache`. A clean clone starts with an empty cache. Later builds of
the same run then reuse the compiled run-time library, and a planted-fault
build reuses every file that its fault leaves unchanged. A unit testbench
build that took 133 s of CPU time took 15 s when built again in a new
folder from a filled cache. The cache only saves time, so a run without
ccache compiles everything.

The step times below were measured by `bash .ci/run` on a clean clone of
the current tree with an empty HOME, on an otherwise idle eight-core
machine. The whole run, package installation included, took 2,921 s and
passed. The test step sets the length of the run, because the large
top-level coverage model is built and run last.

| Step (side by side) | Wall clock | CPU time |
|------|------|------|
| `make -j2 formal` | 511 s | 746 s |
| `make -j2 lint elab` | 521 s | 680 s |
| `make test COVERAGE=1` | 2,908 s | 7,450 s |
| `make coverage` | 11 s | 10 s |
| `make mutants` (90 rows, 4 at a time) | 2,127 s | 9,882 s |

The Ilsan-VDSP Verification document describes the tests, coverage, the
test plan, the proofs, the planted faults and the gate-level run.

## Measured results

The figures below name the make target that produced them. The targets
are those of the requirements. The throughput figures come from the core's
counters (CYCLES, COMPUTE_OPS and READ_BEATS) in the streaming kernel
test, which runs the
software-pipelined inversion over ring buffers paced by the semaphores while
the testbench host loads inputs and drains results through AXI4.

| Figure | Result | Target | Make target |
|--------|--------|--------|-------------|
| Complex MAC against SoftFloat (both formats, specials) | 285,680 vectors bit exact | bit exact | `test-cmac` |
| Reciprocal, worst error over all binary16 inputs | 0.4998 ulp | 1 ulp | `test-sfu` |
| Reciprocal square root, worst error over all binary16 inputs | 0.4996 ulp | 1 ulp | `test-sfu` |
| Reciprocal, worst error over 10^6 random binary32 inputs | 0.5051 ulp | 1 ulp | `test-sfu` |
| Reciprocal square root, worst error over 10^6 random binary32 inputs | 0.5049 ulp | 1 ulp | `test-sfu` |
| Inversion kernel, worst normwise relative error (1,024 matrices, condition number up to 100) | 1.05e-5 | 1e-4 | `test-top-small`, `test-top-large` |
| Cycles per inversion, large build, streaming kernel | 2.24 | 3.5 | `test-top-large` |
| Cycles per inversion, small build, streaming kernel | 8.42 | 13 | `test-top-small` |
| Compute-slot utilization, streaming kernel | 78.2 % (large), 83.1 % (small) | 70 % | `test-top-large`, `test-top-small` |
| Read-channel utilization, streaming kernel | 55.0 % (large), 59.1 % (small) | reported | `test-top-large`, `test-top-small` |
| Line and branch coverage of the core's RTL, unit and top-level tests of both builds | 100.00 % of lines (2,566 points), 100.00 % of branches (702 points), 608 of 614 test-plan bins (6 listed as known) | 90 % each | `coverage` |
| Issue interlock: no bundle issues with a source in flight, writes to one register land in order | proved, unbounded (abc pdr) | proved | `formal-issue` |
| AXI4 beat waiting at most 16 cycles for its sub-bank | proved, unbounded (abc pdr) | proved | `formal-axi-arb_grant` |
| AXI4 slave write beats written once before BRESP | proved, unbounded (1-induction, smtbmc bitwuzla) | proved | `formal-axi-slave_write` |
| AXI4 slave read data and responses in request order | proved, unbounded (1-induction, smtbmc bitwuzla) | proved | `formal-axi-slave_read` |
| AXI4 slave write queues, credits and open-burst count | proved, unbounded (1-induction, smtbmc boolector) | proved | `formal-axi-slave_write_flow` |
| AXI4 slave read queues, credits and open-burst count | proved, unbounded (1-induction, smtbmc boolector) | proved | `formal-axi-slave_read_flow` |
| Planted faults of the core, rows m01 to m44 | 41 killed, m36 proved equivalent with eqy, m02 and m06 waived | every row killed or proved equivalent, two waivers at most | `mutants` |
| Gate-level run of the small build from unknown initial values: result beats, register reads, control outputs known after reset | 384 result beats and every register read match, 0 control outputs unknown where checked | passes | `test-gates` |

The batch kernel (test `kernel`) runs one matrix per lane per loop pass with
no overlap and stays as a reference at 15.14 (large) and 60.72 (small)
cycles per inversion. With a slow host (test `stream` seed 2, small build)
the semaphores hold the core back to 16.41 cycles per inversion, so the
figures above assume a host that keeps up.

### Synthesis

`make synth-timing` synthesizes the large build with the flow, keeping the
lane hierarchy with one lane module shared by the 16 lane instances, and
times the netlist at the slow corner before placement against the 2.5 ns
clock. On the current RTL, with the program memory launching its macro
inputs from falling-edge flops, the whole core has 3,756,476 cells and meets
the clock, with a worst setup slack of +269.3 ps and no negative slack. The
half-cycle path from the fetch request to the falling-edge flops of the
program memory has +816.7 ps (the fetch row below). The run took 41
minutes of synthesis and 9 minutes of timing on a machine shared with a
layout, a gate-level run and planted-fault runs, and its largest process
(the timing) held 12.8 GB. The table below gives the cells of each unit (the lane units
for one lane, so the core holds 16 of each) and its worst path.

| Unit | Cells | Worst setup slack | Logic levels | Worst path |
|------|-------|-------------------|--------------|------------|
| Complex MAC FMAs (24 per lane) | 138,286 | +509.9 ps | 38 | operand control to the FMA partial product |
| Complex MAC control | 7,504 | +1,802.0 ps | 13 | slot 1 write-back to the MAC operand |
| Special-function unit | 33,078 | +1,035.1 ps | 34 | slot 1 write-back to the Newton step |
| Vector register file | 29,943 | +1,953.2 ps | 10 | write-back to the register array |
| Load-store datapath and data memory | 3,755 | +1,856.3 ps | 14 | write-back to the load-store address stage |
| Lane glue | 7,247 | +2,078.1 ps | 7 | compute valid to the slot 1 write-back |
| Decode and issue | 28,873 | +269.3 ps | 49 | head bundle through the zero-count flag into the address registers |
| Fetch and program memory | 15,095 | +816.7 ps | 10 | fetch request to the falling-edge row flops of the program memory |
| Permute and reduction | 152,248 | +1,383.1 ps | 23 | adder tree alignment to the sum stage |
| AXI4 slave | 28,073 | +1,340.4 ps | 27 | write beat builder to the burst counter |
| Sub-bank arbiter | 4,854 | +1,861.4 ps | 14 | write beat sub-bank to the lane write mask |
| Register block | 9,889 | +488.3 ps | 43 | issue valid to the semaphore update |
| Top level | 436 | +1,947.3 ps | 1 | reset synchronizer to its copies |

### Reset release

The two-stage reset synchronizer builds its second stage once per unit
instance, and each copy drives the `rst_n` port of one unit, in the lanes
too. Each lane takes one more copy for its own control flops. Every unit
therefore leaves reset on the same clock edge, and its ready outputs rise
from a flop. Each unit's layout times its reset tree, recovery, removal
and ready outputs from its `rst_n` port, which it assumes at 30 % of the
cycle like every other input. `make synth-timing-reset` synthesizes both
tops with the core's lanes elaborated and every unit as a black box, and
times the synchronizer, the copies, the top-level flops and the lanes'
control flops at the slow (WC) and fast (BC) corners before placement.
Every copy must deliver its reset to its unit's port between 25 ps and
30 % of the cycle. The table below gives the worst slack of each check and
the number of endpoints checked. `make synth-timing` and
`make synth-timing-mmse` make every path from a copy false, because before
placement a copy drives every reset pin of its unit over one unbuffered
net, and time recovery and removal everywhere else.

| Block | Corner | Setup | Hold | Recovery | Removal | Make target |
|-------|--------|-------|------|----------|---------|-------------|
| Core (104 copies, 88 unit ports, 2,912 lane flop reset pins) | WC | +660.9 ps (192) | +55.3 ps (192) | +1,535.6 ps (2,912) | +620.9 ps (2,912) | `synth-timing-reset` |
| Core | BC | +710.2 ps (192) | +13.5 ps (192) | +2,116.6 ps (2,912) | +282.7 ps (2,912) | `synth-timing-reset` |
| MMSE block (8 copies, 7 unit ports, 32 cycle count flops) | WC | +660.9 ps (15) | +55.3 ps (15) | +2,280.6 ps (32) | +157.7 ps (32) | `synth-timing-reset` |
| MMSE block | BC | +710.2 ps (15) | +13.5 ps (15) | +2,409.5 ps (32) | +70.0 ps (32) | `synth-timing-reset` |

### Layout

`make pnr` lays the core out unit by unit, each unit with 30 % of the cycle
assumed outside it on every port. The fetch request to the program memory
is the one exception, because the program memory takes it into
falling-edge flops, so the fetch unit must deliver it within 30 % of the
cycle. The whole core and one complex MAC slot are past 40,000 cells, so
the slot is laid out as its binary32 FMA and as one complex MAC element in
each format, and the permute unit and the sub-bank arbiter at four lanes.
The AXI4 slave is laid out at full size and at four lanes with 128-bit
data. Every other unit has the size it has in the large build. The list is
below, with the result of the last run of each unit.

| Unit | Size | Result | Make target |
|------|------|--------|-------------|
| `ils_debug` | large build | clean | `pnr UNIT=debug` |
| `ils_acc` | large build | clean | `pnr UNIT=acc` |
| `ils_lsu` | large build | clean | `pnr UNIT=lsu` |
| `ils_dmem` | large build, eight 256 x 32 macros | clean | `pnr UNIT=dmem` |
| `ils_bank_arb` | four lanes | clean | `pnr UNIT=bank_arb4` |
| `ils_pmem` | large build, eight 256 x 128 macros | clean | `pnr UNIT=pmem` |
| `ils_fetch` | large build | clean | `pnr UNIT=fetch` |
| `ils_csr` | large build | clean | `pnr UNIT=csr` |
| `ils_issue` | large build | clean | `pnr UNIT=issue` |
| `ils_axi_slave` | large build | clean | `pnr UNIT=axi_slave` |
| `ils_axi_slave` | four lanes, 128-bit data | clean | `pnr UNIT=axi_slave4` |
| `ils_vrf` | large build | clean | `pnr UNIT=vrf` |
| `ils_sfu` | large build | clean | `pnr UNIT=sfu` |
| `ils_permute` | four lanes | clean | `pnr UNIT=permute4` |
| `ils_fma` | binary32 | clean | `pnr UNIT=fma` |
| `ils_cmac_elem` | binary16 | clean | `pnr UNIT=cmac_elem16` |
| `ils_cmac_elem` | binary32 | clean | `pnr UNIT=cmac_elem32` |

A clean run has every net routed, no router violation and no negative
setup or hold slack at the slow (WC) and fast (BC) corners. The clean runs
are listed below with their worst slack.

| Unit | Cells after layout | WC setup | WC hold | BC setup | BC hold | Make target |
|------|-------|----------|---------|----------|---------|-------------|
| `ils_debug` | 340 | +752.8 ps | +20.6 ps | +888.9 ps | +23.0 ps | `pnr UNIT=debug` |
| `ils_acc` | 1,879 | +503.8 ps | +52.4 ps | +738.0 ps | +37.7 ps | `pnr UNIT=acc` |
| `ils_lsu` | 2,252 | +1,093.1 ps | +13.0 ps | +1,447.2 ps | +17.2 ps | `pnr UNIT=lsu` |
| `ils_dmem` | 2,717 | +1,027.5 ps | +25.9 ps | +1,365.2 ps | +15.0 ps | `pnr UNIT=dmem` |
| `ils_bank_arb` (four lanes) | 1,671 | +460.4 ps | 0.0 ps | +764.7 ps | 0.0 ps | `pnr UNIT=bank_arb4` |
| `ils_pmem` | 9,999 | +217.3 ps | +56.6 ps | +345.2 ps | +26.5 ps | `pnr UNIT=pmem` |
| `ils_fetch` | 6,711 | +404.6 ps | +16.0 ps | +594.6 ps | +20.6 ps | `pnr UNIT=fetch` |
| `ils_csr` | 11,466 | +129.6 ps | +6.9 ps | +864.7 ps | +15.2 ps | `pnr UNIT=csr` |
| `ils_issue` | 25,138 | +150.9 ps | +25.5 ps | +603.2 ps | +24.3 ps | `pnr UNIT=issue` |
| `ils_axi_slave` | 30,165 | +502.5 ps | +30.8 ps | +768.4 ps | +24.7 ps | `pnr UNIT=axi_slave` |
| `ils_axi_slave` (four lanes, 128-bit data) | 10,364 | +578.3 ps | +20.8 ps | +806.0 ps | +20.4 ps | `pnr UNIT=axi_slave4` |
| `ils_vrf` | 26,730 | +168.6 ps | +104.6 ps | +511.1 ps | +51.9 ps | `pnr UNIT=vrf` |
| `ils_sfu` | 27,913 | +128.5 ps | +25.3 ps | +994.5 ps | +24.6 ps | `pnr UNIT=sfu` |
| `ils_permute` (four lanes) | 28,555 | +883.2 ps | +15.9 ps | +1,626.1 ps | +12.9 ps | `pnr UNIT=permute4` |
| `ils_fma` (binary32) | 9,489 | +39.3 ps | +14.3 ps | +952.4 ps | +16.5 ps | `pnr UNIT=fma` |
| `ils_cmac_elem` (binary16) | 14,123 | +370.5 ps | +19.8 ps | +1,115.7 ps | +20.9 ps | `pnr UNIT=cmac_elem16` |
| `ils_cmac_elem` (binary32) | 37,274 | +33.6 ps | +7.4 ps | +908.3 ps | +12.4 ps | `pnr UNIT=cmac_elem32` |

The zero hold slack of the sub-bank arbiter is a port-to-port path. Read
data from the lanes passes through the unit without a flop, so the 25 ps
minimum input delay meets the 25 ps output hold requirement exactly.

The program memory launches the enable, write enable, row and write data of
each macro from falling-edge flops. Clock tree synthesis places the macro
clock pins later on the tree than the flop clock pins, and the half cycle
covers the 50 ps macro hold without hold buffers (`pnr UNIT=pmem`).

Detailed routing is the memory peak of `make pnr`. The last runs peaked at
13.2 GB (`pnr UNIT=axi_slave`), 12.5 GB (`pnr UNIT=pmem`), 11.3 GB
(`pnr UNIT=cmac_elem32`), 9.8 GB (`pnr UNIT=vrf`), 9.1 GB
(`pnr UNIT=permute4`), 8.7 GB (`pnr UNIT=issue`), 8.6 GB (`pnr UNIT=sfu`) and about
5 GB for units under 15,000 cells (`pnr UNIT=axi_slave4`,
`pnr UNIT=cmac_elem16`). On a 23 GB machine two of the larger runs fit
beside each other only with nothing else running, and the two largest do
not fit together. `make pnr` therefore runs the units one after another.

## Ilsan-MMSE detector and precoder

Ilsan-MMSE (`ils_mmse`) is a fixed-function massive-MIMO block for 64
antennas and 1 to 16 layers, usable without the core. For each weight set it
forms the exact Gram matrix of a Q15 channel estimate, inverts the
regularized matrix in binary32 by LDL^H, and applies either the unbiased MMSE
detector or the column-normalized MMSE precoder to a packet of resource
elements through a 16 x 16 array of complex Q15 multipliers. Five sets are
in flight at once, one in each stage.

```
 s_axis_chan --> ils_mmse_chan --> ils_mmse_hbuf (4 slots) ----------------+
                      |                  |                                 |
                      v                  v                                 v
                 ils_mmse_gram --> ils_mmse_inv --> ils_mmse_weight --> ils_mmse_apply --> m_axis_out
                  (exact H^H H)    (LDL^H, 32 FMAs)  (fixed-point W)     (16 x 16 array)  m_axis_info
 s_axis_in ---------------------------------------------------------------------^
 AXI4-Lite <--> ils_mmse_csr (enable, errors, counters) --> irq
```

- Detection (four 512-bit beats per RE in, one out) and precoding (one in,
  four out) per set, in any order, with no idle cycle between sets.
- Descriptor, TLAST and sequence-number checks on both input streams, with
  an info record per set (status, saturation count, dropped layers,
  per-layer SINR or normalization, weight latency).
- AXI4-Lite registers with sticky errors, interrupt enables and eight
  counters, and a C register header (`include/ils_mmse_regs.h`).

The specification is the Ilsan-MMSE Interface Specification, the unit
structure and the inversion schedule are in the Ilsan-MMSE Architecture,
and the tests in Ilsan-MMSE Verification. The file lists are
`rtl/ils_mmse.f` and `rtl/ils_mmse_checkers.f`. `make lint`, `make elab`,
`make test` and `make mutants` cover the block with the core, and
`make synth-timing-mmse` synthesizes it.

### Measured results

The figures below come from the block's counters and info records in
simulation and name the make target that produced them. The targets are
those of the requirements.

| Figure | Result | Target | Make target |
|--------|--------|--------|-------------|
| Slot of 137 sets (136 of 288 REs, one of 144), 16 layers, detection | 159,669 cycles, 99.99 % apply utilization | 200,000 cycles, 95 % | `test-mmse-perf` |
| The same slot, precoding | 159,669 cycles, 99.99 % apply utilization | 200,000 cycles, 95 % | `test-mmse-perf` |
| Back-to-back sets of 256 REs, apply utilization | 99.96 % (detection), 99.96 % (precoding) | 90 % | `test-mmse-perf` |
| Weight latency of a set into an idle block | 2,342 cycles in both modes | 3,072 cycles | `test-mmse-perf` |
| Worst normwise output error against NumPy float64 with the weights of dropped layers at zero, condition number up to 1,000 (47 sets) | 1.29e-4 | 1e-3 for float64 outputs of RMS 1,000 LSB or more | `test-mmse-perf` |
| Worst relative SINR error of the kept layers (47 sets) | 2.55e-5 | 1e-3 | `test-mmse-perf` |
| Inversion, first A beat to last row of B, idle unit | 877 cycles | 950 cycles | `test-mmse-inv` |
| Inversion, sets back to back | 694 cycles per set | 1,024 | `test-mmse-inv` |
| Inversion, worst error of B and of the per-layer values against NumPy float64 (195 sets) | 2.9e-5 and 3.1e-5 | 1e-3 | `test-mmse-inv` |
| Gram and weight stages, sets back to back | 577 and 1,024 cycles per set | 1,024 | `test-mmse-gram`, `test-mmse-weight` |
| Outputs, info records and registers against the reference model | bit exact in all 21 tests | bit exact | `test-mmse-top` |
| Channel buffer slots: one owner at a time, only the owner addresses a slot, every slot taken passed to Gram once and free again after its release | proved, unbounded (1-induction, smtbmc yices), 4 s | proved | `formal-mmse-stream-slot` |
| AXI4-Lite register port: every request answered once, in order, with its OKAY, SLVERR or DECERR response, writes within 2 cycles and reads within 1 cycle of the master being ready | proved, unbounded (abc pdr), 3 s | proved | `formal-mmse-stream-csr` |
| Apply banks: writes and commits only into a free bank, swaps only onto a committed bank after the last weight read of the set, every read from its own set's bank | proved, unbounded (2-induction, smtbmc yices), one array row, well-framed sets of 1 to 3 REs | proved | `formal-mmse-apply-bank` |
| Apply beats: four input beats per output beat in detection, one per four in precoding, TLAST on each set's last beat, each record after its set's last beat and in set order, free TREADY | bounded, 24 cycles from reset (smtbmc bitwuzla), same configuration | proved | `formal-mmse-apply-beats` |
| Apply proof covers: precoding bank hand-over, sets back to back, full output FIFO, records held by backpressure | every cover reached within 40 cycles | reached | `formal-mmse-apply-cover` |
| Line and branch coverage of the block's RTL, unit and top-level tests (`COVERAGE=1`) | 99.70 % of lines (3,300 points), 98.96 % of branches (676 points), 195 of 198 test-plan bins (3 listed as known) | 90 % each, every bin hit or known | `coverage-mmse` |
| Planted faults of the block, rows m45 to m91 (m69 removed) | 44 killed, m67 and m85 proved equivalent with eqy | every row killed or proved equivalent | `mutants` |

### Synthesis

`make synth-timing-mmse` synthesizes the block with the flow, with four of
the 16 rows of the apply array (which keeps the array's logic depth and
every other unit at full size), and times the netlist at the slow corner
before placement against the 2.5 ns clock. Equal copies of a module (the
eight inversion lanes with their 32 FMAs and the four apply rows) are
pointed at one module before synthesis, so each is mapped once.
`make synth-timing-mmse-<unit>` does the same for one unit alone, with 30 %
of the cycle assumed outside the unit on every port.

Every unit meets the clock. The table below gives each unit's cells and
worst path from its own run, on a machine shared with other jobs. The
slowest run was the apply array (30 minutes). The inversion took 18 minutes
(2 minutes 45 seconds of canonicalization, 14 minutes of synthesis and
54 seconds of timing), and its cells include its 56 register-file macros
and its micro-op table (17,535 cells).

| Unit | Cells | Worst setup slack | Logic levels | Worst path | Make target |
|------|-------|-------------------|--------------|------------|-------------|
| Channel ingress | 5,132 | +740.6 ps | 6 | ENABLE input to the slot take output | `synth-timing-mmse-chan` |
| Channel buffer (four slots of 64 x 256 macros) | 8,044 | +977.9 ps | 1 | reset input to the free-slot output | `synth-timing-mmse-hbuf` |
| Gram | 198,525 | +791.9 ps | 35 | operand register to the product register | `synth-timing-mmse-gram` |
| Inversion (56 register-file macros of 64 x 64) | 462,677 | +542.4 ps | 40 | CMAC select of the outer FMA addend to its sum register | `synth-timing-mmse-inv` |
| Weight stage | 378,262 | +627.0 ps | 40 | product operand to the low half of the partial sum | `synth-timing-mmse-weight` |
| Apply array, four rows, three real products per complex product (four products: 922,867 cells, +388.8 ps) | 845,835 | +450.7 ps | 42 | shift amount to the rounded output | `synth-timing-mmse-apply` |
| Register block | 2,027 | +973.5 ps | 1 | reset input to the AXI4-Lite read-address ready | `synth-timing-mmse-csr` |

The worst paths of the ingress, channel buffer and register block run from
an input port to an output port, so each has 40 % of the cycle between the
two 30 % budgets. The worst paths inside these units have +1,369.8 ps,
+1,399.5 ps and +1,238.2 ps. The units add up to 1,900,502 cells.

The apply array forms each complex product from three real products. Both
forms were synthesized at four rows, and the three-product form is 77,032
cells smaller and meets the clock, so it is kept (Ilsan-MMSE Architecture,
section 4.3).

### Layout

`make pnr-mmse` lays out the MMSE units that fit one run, with the core's
configuration, SDC and clean rule (30 % of the cycle outside the unit on
every port). The runs so far are on the RTL before the inversion storage
and apply array changes, which neither unit below depends on. The larger
units are not yet laid out.

| Unit | Cells after layout | WC setup | WC hold | BC setup | BC hold | Result | Make target |
|------|-------|----------|---------|----------|---------|--------|-------------|
| `ils_mmse_csr` | 2,412 | +764.5 ps | +21.6 ps | +894.0 ps | +23.0 ps | clean | `pnr UNIT=mmse_csr` |
| `ils_mmse_chan` | 6,115 | +635.4 ps | +19.3 ps | +837.9 ps | +23.8 ps | clean | `pnr UNIT=mmse_chan` |
| `ils_mmse_hbuf` (eight 64 x 256 macros) | | | | | | clock tree synthesis stopped, hold -119.0 ps on macro write data after 2,666 hold buffers | `pnr UNIT=mmse_hbuf` |

## Release

The core in this tree is release 1.0. Every unit in the layout list above
is clean on its current RTL, and the synthesis, the gate-level run and the
full CI run pass on the current tree. The known issues of the core below
are open limits, and none is a missing feature, a known data corruption or
a hang.

The MMSE detector and precoder is not released. Every unit is in RTL, the
block runs end to end at the top level in both modes and meets its cycle,
latency, accuracy and coverage targets, but the layout of its larger units
and its gate-level run are not yet done, and its Gram unit, inversion and
weight stage have no formal proofs.

## Known issues

Each item is a failing test, a missed target, a limit of the verification
or a feature not yet built.

- Planted faults: the waivers of m02 and m06 rest on argument, because
  their eqy proofs did not close, and they are the two waivers the table
  allows.
- Layout and synthesis: each unit run assumes 30 % of the cycle outside
  the unit on every port (70 % on the fetch request to the program memory).
  Paths between units are timed only by `make synth-timing`, before
  placement.
- Reset: each reset copy reaches its unit's port over a net that no layout
  builds, so the 30 % reset budget at the unit ports is checked only before
  placement and without wires (`make synth-timing-reset`). The same holds
  for the recovery and removal of the lanes' control flops.
- Reset: `make synth-timing` and `make synth-timing-mmse` make every path
  from a reset copy false, because each unit's layout times its own reset
  tree. `ils_cmac` is laid out only as its FMA and its elements,
  `ils_permute` and `ils_bank_arb` only at four lanes, and of the MMSE
  units only the register block and the channel ingress are laid out, so
  the recovery and removal of the other flops of these units are timed by
  no run. For the same reason the MMSE path from the channel buffer's reset
  port through its free-slot output to `s_axis_chan_tready` is not timed
  whole (about 370 ps from the unit figures). The port reset is a false
  path, so the skew of its release between the first stage and the copies
  is not bounded by any run (Ilsan-VDSP Design Review, findings R3 to R5).
- The top-level testbench drives a falling edge on the port reset, but a
  reset copy that starts at zero in simulation gives its unit no falling
  edge, so the unit resets only at the first clock edge.
  The AXI4 slave checkers therefore skip the first clock of their reset
  checks.
- Formal: the AXI4 slave proofs are safety proofs on the two-lane build.
  They show that no write beat is lost, repeated or misplaced and that read
  data keeps request order, but not that every request is answered. The
  bounded wait at the sub-bank arbiter is proved separately
  (`formal-axi-arb_grant`).
- Area: one lane is about 219,000 cells after synthesis, 138,000 of them in
  the 24 FMAs of its two complex MAC slots.
- MMSE block: no layout of the larger units and no gate-level run yet,
  and no formal proofs of the Gram unit, the inversion or the weight
  stage. Synthesis and timing figures come from each unit synthesized
  alone. The whole-block run (`make synth-timing-mmse`), which also times
  the paths between units, has not finished. Its latest attempt was
  ended by the memory limit after 90 minutes in technology mapping, while
  a CI run shared the machine.
- MMSE layout: `ils_mmse_hbuf` stopped in clock tree synthesis with a hold
  slack of -119.0 ps on the write data of its 64 x 256 macros after 2,666
  hold buffers (`pnr UNIT=mmse_hbuf`, first attempt). The macro clock pins
  sit later on the clock tree than the flops and ports that drive them, as
  in design review findings 21 and M9, which is open for the inversion's
  56 register-file macros as well.
- MMSE inversion: the micro-op table is 652 bits per step (17,535 cells,
  inside the unit's 462,677), against 432 bits before the banked storage,
  because it now names the bank read ports. No field is derived from the
  step number yet. B leaves the unit at one row per three cycles.
- Formal, apply unit: the beat conservation proof is bounded at 24 cycles
  from reset, which spans two complete sets. An induction over the output
  FIFO, the array pipeline and the record queues was not decided by yices,
  bitwuzla or boolector within 400 s. Both apply proofs assume well-framed
  sample packets, so the beat counts under early or missing TLAST and older
  or newer packets are checked only by simulation, where the bank read and
  beat accounting of `ils_mmse_apply_flow_checker` also stops at the first
  framing error until the next reset. The proofs use one array row and
  sets of 1 to 3 REs. They are safety proofs:
  a commit ready held low while a set is active, which only slows the unit,
  passes the bank proof.
- CI time: the half-hour aim is missed. The best run of `bash .ci/run`
  took 2,317 s (the CI run of the previous tree), and the run on the
  current tree took 2,921 s on an idle eight-core machine (table above).
  The planted-fault step takes about 9,900 s of CPU time and the test step
  about 7,500 s, so the run cannot finish in much under 40 minutes on eight
  cores. Verilator does not write the members of a model's root header in
  a stable order, so most top-level planted-fault rows recompile their
  whole model. A two-core machine was not measured.
- MMSE coverage: 10 lines and 7 branches of the block are not hit and not
  excluded (`make coverage`, report in `build/coverage/merged_mmse`): a
  default arm of the inversion's output state, the register-file model's
  read of a word written at the same edge (which the schedule never
  makes), three compare arms of the layer logic, one return of the entry
  banks' word function, the subnormal alignment of the reciprocal
  rounding, and two binary16 branches of the reciprocal, which the
  inversion never selects. No exclusion was written for them yet. The three known bins are responses that the
  register map never gives (Ilsan-MMSE Verification, section 6.3).
- MMSE block: `s_axis_chan_tready` is decoded from the ingress state,
  ENABLE and the free-slot flag rather than driven by one flop. It has no
  path from an input port.
- MMSE block: the slot proof replaces Gram, the inversion and the weight
  stage by free inputs that keep the hand-over rules, and it cuts the slot
  RAM data, so the data in a slot and the stages' own reads are checked
  only in simulation.
- MMSE block: the top-level testbench checks the stall counters only for
  their sum against CYCLES, and APPLY_BUSY as four cycles per RE on clean
  traffic. The register test checks each counter against its events.
