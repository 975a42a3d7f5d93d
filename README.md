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

## Layout

| Folder     | Contents                                               |
|------------|--------------------------------------------------------|
| `rtl/`     | RTL, file lists `ils_vdsp.f` and `ils_vdsp_checkers.f` |
| `dv/`      | Reference model, testbenches, test inputs, scripts     |
| `doc/`     | Interface specification, architecture, design review   |
| `include/` | C register header                                      |
| `syn/`     | Synthesis configuration and constraints                |

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Python 3
with NumPy and softfloatpy, and the ASAP7 platform of the OpenROAD flow
scripts for the memory macro libraries.

```
make lint    # Verilator -Wall and slang on the large, small and two-lane builds
make elab    # Yosys elaboration with latch, loop and driver checks
make test    # unit and top-level tests
```

The CI test command is `bash .ci/run`, which installs the Python packages
and runs the three targets above.

## Measured results

The figures below come from simulation and name the make target that
produced them. The targets are those of the customer requirements.

| Figure | Result | Target | Make target |
|--------|--------|--------|-------------|
| Complex MAC against SoftFloat (both formats, specials) | 285,680 vectors bit exact | bit exact | `test-cmac` |
| Reciprocal, worst error over all binary16 inputs | 0.4998 ulp | 1 ulp | `test-sfu` |
| Reciprocal square root, worst error over all binary16 inputs | 0.4996 ulp | 1 ulp | `test-sfu` |
| Reciprocal, worst error over 10^6 random binary32 inputs | 0.5051 ulp | 1 ulp | `test-sfu` |
| Reciprocal square root, worst error over 10^6 random binary32 inputs | 0.5049 ulp | 1 ulp | `test-sfu` |
| Inversion kernel, worst normwise relative error (1,024 matrices, condition number up to 100) | 1.05e-5 | 1e-4 | `test-top-small`, `test-top-large` |
| Cycles per inversion, large build, batch kernel | 15.14 | 3.5 | `test-top-large` |
| Cycles per inversion, small build, batch kernel | 60.72 | 13 | `test-top-small` |
| Compute-slot utilization, batch kernel | 11.6 % (large), 11.5 % (small) | 70 % | `test-top-large`, `test-top-small` |

The batch kernel runs one matrix per lane per loop pass with no overlap
between matrices, so it misses the throughput targets. The software-pipelined
streaming kernel reaches an initiation interval of 33 bundles per matrix in
its schedule (`test-stream-model`, on the reference model only). It has not
run on the RTL yet, so no throughput figure is claimed for it.

## Known issues

Each line is a failing test, a missed target or a feature not yet built.

- Throughput: the batch kernel misses the cycles-per-inversion and
  utilization targets (table above). The streaming kernel, which is scheduled
  to meet them, has not run on the RTL with the host streaming through AXI4
  and the semaphores.
- Read-channel utilization under the streaming kernel is not measured.
- Coverage, formal proofs (SymbiYosys on the two-lane build), the full
  planted-fault set across every unit, layout (`make pnr`) and the gate-level
  run are not built yet. The planted-fault table covers the units with their
  own testbenches. `ils_lsu`, `ils_vrf`, `ils_acc`, `ils_csr`, `ils_debug`,
  `ils_lane` and `ils_vdsp` have no rows yet.
- A breakpoint at address 0 halts before a fetch-end fault, because the
  fetch-end entry carries program counter 0. RESUME then takes the fault.
- The reference model applies `SPOST` when its bundle issues, while the core
  applies it `SEM_POST_DELAY` cycles later. Random programs keep semaphores
  away from saturation, and saturation is covered by a directed test only.
- Timing closure of the issue stage is not shown. Its issue decision fans out
  to about 1,500 flop enables.
- Area: each complex MAC slot is about 57,000 generic cells, so a lane is
  likely above the expected 120,000 cells.
