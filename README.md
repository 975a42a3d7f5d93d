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
