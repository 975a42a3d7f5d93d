==============================
Ilsan-VDSP Architecture
==============================

1 Block diagram
===============

The core is a single clock domain. Fetch, decode and issue, the permute unit
and the host interface are shared by all lanes, and each lane holds its own
registers, arithmetic units and data memory, as drawn below.

.. code-block:: text

   AXI4-Lite --> ils_csr <--> ils_debug
                    |             |
                    v             v
   AXI4 --> ils_axi_slave --> ils_pmem --> ils_fetch --> ils_issue ---------+
                |                          (loops)     (decode, scoreboard, |
                v                                       AGU, scalar unit)   |
           ils_bank_arb                                                     | distribution
                |                                                           v
                |      +------------------------ ils_lane x LANES ---------------------+
                +----> | ils_dmem  ils_lsu  ils_vrf  ils_acc x2  ils_cmac x2  ils_sfu   |
                       +-------------------------------------------------------------+
                                  ^                  |
                                  +-- ils_permute <--+

2 Units
=======

The units and their modules are listed below.

.. table:: Units

   ================= ============================================= ==========================================================
   Unit              Modules                                       Contents
   ================= ============================================= ==========================================================
   Fetch             ``ils_fetch``, ``ils_pmem``, ``ils_loop_seq`` Program counter, program memory banks, fetch queue, loops
   Decode and issue  ``ils_issue``, ``ils_decode``,                Legality check, scoreboard, write-port reservation,
                     ``ils_scoreboard``, ``ils_agu``,              forwarding selects, address and scalar registers,
                     ``ils_scalar``                                distribution register
   Register files    ``ils_vrf``, ``ils_acc``                      32 x 64-bit registers with five read and three write
                                                                   ports, four accumulators per compute slot
   Complex MAC       ``ils_cmac``, ``ils_fma``                     Two chained fused multiply-adds per component
   Special function  ``ils_sfu``                                   Reciprocal, reciprocal square root, Q15 conversions
   Load-store        ``ils_lsu``, ``ils_dmem``, ``ils_bank_arb``   Lane offset, four sub-banks per lane, host arbitration
   Permute           ``ils_permute``                               Broadcast, butterfly, reduction tree
   Host interface    ``ils_axi_slave``, ``ils_csr``, ``ils_debug`` AXI4 slave, registers, run control, counters, semaphores
   ================= ============================================= ==========================================================

``ils_lane`` is a hierarchy boundary that synthesis keeps, so it is
synthesized once and instantiated per lane.

3 Pipeline
==========

Fetch takes two stages (program memory address, then data into the fetch
queue), and decode and issue take one stage each. A bundle issued in cycle t
drives the distribution register in t+1, and every lane registers it again
and reads its operands in t+2. A result of latency L is then held in its
path's result register during t+L+2 and written to the register file at the
end of that cycle. The three result paths are the load-store path and the two
compute slots. Compute slot 1 also carries the special-function and permute
results, so the issue stage reserves its write cycles.

.. table:: Stage timing relative to the issue cycle t

   ====== ==================================================================
   Cycle  Work
   ====== ==================================================================
   t      Scoreboard check, address generation, scalar ALU, issue
   t+1    Distribution register drives all lanes and the permute unit
   t+2    Operand read with forwarding, lane address, unit inputs
   t+3    Load-store address stage reports its sub-bank to the arbiter
   t+4    Sub-bank access (stores land here)
   t+6    Load-store results (latency 4)
   t+10   Complex MAC results (latency 8)
   t+12   Special-function results (latency 10)
   t+16   Reduction results (latency 14)
   ====== ==================================================================

Each fused multiply-add takes four stages (two multiply stages, an add with
leading-zero anticipation, and normalize with rounding). The outer
multiply-add of a complex component forms its product in parallel with the
inner one, so the complex MAC fits in the eight cycles from operand read to
result register.

The AXI4 slave presents a program memory beat in the cycle in which it grants
it. ``ils_pmem`` takes the beat only while host access is on, registers it
beside the program memory macros and applies it in the next cycle, ahead of
any fetch read. Read data follows one cycle later. The enable, write enable,
row and write data of each macro are launched on the falling clock edge in the
middle of the cycle in which a beat or fetch read is applied, and the macro
samples them at the end of that cycle. The macro clock pins sit later on the
clock tree than the flop clock pins, and the half cycle covers the macro hold
time without hold buffers. The bank decode of a fetch address, which drives
the macro enables, must settle within 500 ps (half a cycle less the 30 %
input budget). The row flops load on every access, which keeps the decode
off their path. A beat presented while host access is off is ignored, so it
writes nothing and reads zero. Run control keeps fetch reads out of every
cycle in which host access is on and out of the cycle after it, so a
registered beat never meets a fetch read.

4 Physical plan
===============

The clock period is 2.5 ns at the slow ASAP7 corner. Each data-memory half
sub-bank of the large build is one 256 x 32 macro (128 macros in all), and
program memory is eight 256 x 128 macros. The small build builds its data
memory from flops. Layout runs unit by unit from one flow configuration and
one SDC. The units and the size at which each is laid out are listed in the
layout table of the project overview.

5 Reset distribution
====================

``ils_rst_sync`` releases ``rst_n`` through two stages and builds the second
stage once per unit instance. Every copy is cleared by the port reset and
loads the first stage, so all copies leave reset on the same clock edge.
Each copy drives the ``rst_n`` port of one unit instance (``ils_csr``,
``ils_debug``, ``ils_pmem``, ``ils_fetch``, ``ils_issue``, ``ils_permute``,
``ils_bank_arb``, ``ils_axi_slave``, and in each lane ``ils_lsu``,
``ils_dmem``, ``ils_sfu`` and both ``ils_cmac``). Each lane takes one more
copy for its own control flops, so the large build has 104 copies. The
register file and accumulators (``ils_vrf``, ``ils_acc``) have no reset, and
the top level has no flops of its own.

A unit is laid out with its reset arriving at the port 30 % of the cycle
after the clock edge, like every other input, and its layout times the reset
tree from the port to its flops and through its own gate to its ready
outputs. A copy must therefore deliver its reset to the unit port within the
same 30 % and no earlier than the 25 ps minimum input delay. The control
flops of a lane must meet recovery and removal from the lane's copy. The
reset paths and the runs that time them are listed below.

.. table:: Reset paths

   ========================================= ============================== ============================
   Path                                      Checks                         Timed by
   ========================================= ============================== ============================
   Port reset to the synchronizer            none                           false path
   First stage to each copy                  setup, hold                    ``make synth-timing-reset``,
                                                                            ``make synth-timing``
   Copy to a unit's ``rst_n`` port           arrival window                 ``make synth-timing-reset``
   Lane copy to the lane's control flops     recovery, removal              ``make synth-timing-reset``
   Unit port to its flops and ready outputs  recovery, removal, setup, hold unit layout (``make pnr``)
   ========================================= ============================== ============================

The port reset is asserted asynchronously, and at its release the copies
cannot change because their inputs, from the first stage, are still low.
``make synth-timing-reset`` synthesizes the top level and the lanes with every
unit as a black box and times the synchronizer, the copies, the top-level glue
and the lane glue at the slow (WC) and fast (BC) corners before placement.
The run fails unless every unit instance takes a copy of its own and every
control flop of a lane takes the one copy of that lane. ``make synth-timing``
treats every path from a copy as false, because before placement a copy
drives every reset pin of its unit over one unbuffered net. The lane copy
reaches the lane's 182 control flops over one unbuffered net too, and meets
recovery and removal without a buffer tree. The wires from the copies to
the unit ports and flops are built only when the whole core is laid out,
which no run does yet.
