==========================
Ilsan-VDSP Design Review
==========================

1 Findings
==========

The architecture was reviewed twice before the RTL was written, each time
from the requirements and the architecture alone, by working concrete cases
through it. Each finding below gives the failing case, its severity, the fix
taken into the specification and the test or run that covers it. A test
named here exists in the repository unless the entry says otherwise.
Findings 17 to 20 came from a later review of the RTL and finding 21 from the
layout of the program memory. They are handled the same way.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Reciprocal "within 1 ulp" allowed several results, so a model could not match the RTL bit for bit (1/3 as 0x3EAAAAAB or 0x3EAAAAAA).
     - high
     - The special-function algorithm is defined to the bit. Its accuracy is checked separately against float64.
     - ``test-sfu`` (bit exact, specials, 1 ulp), ``test-model``
   * - 2
     - A step onto the program-end bundle left the core halted with later bundles queued, and resume issued them. Halt in the cycle of program end did the same.
     - high
     - Program end and faults take priority, a pending halt or step is dropped, the fetch queue is discarded, and only START leaves DONE or FAULTED.
     - ``test-top-small`` halt_step, stalled_end, end_last
   * - 3
     - A reciprocal to v4 landing at cycle 10 and a later load to v4 also landing at cycle 10 passed the "lands before" rule.
     - high
     - A bundle stalls while its write would land at or before an earlier write to the same register. Load-store results have one fixed latency.
     - ``test-issue``, ``test-top-small`` random programs with dense write-after-write, scoreboarded per register
   * - 4
     - BRESP on acceptance let the host post a semaphore before its data reached the sub-bank. A post beside a store took effect first.
     - high
     - BRESP is sent after every beat is in the sub-banks. A core post waits ``SEM_POST_DELAY`` cycles, until its stores have landed.
     - ``test-axi`` BRESP ordering, ``test-issue`` post delay, ``test-top-small`` semaphore_host, sem_data, stream (host streaming with random delays)
   * - 5
     - Flags of operations with different latencies reach the sticky register out of bundle order.
     - medium
     - Flag contributions are compared per operation, tagged with the bundle, and the sticky register at completion.
     - ``test-top-small`` random programs
   * - 6
     - Add and move built from the multiply-accumulate with constants gave NaN for (1 + inf i) + (2 + 3i) and lost -0 and NaN payloads.
     - medium
     - Add and subtract skip the products, and moves are bit-exact copies at the result stage.
     - ``test-cmac`` directed specials, ``test-top-small`` fp_specials, f16_overflow
   * - 7
     - A full read buffer with RREADY low stalled the core or blocked write beats, breaking the 16-cycle bound.
     - medium
     - Only a beat that can proceed takes part in arbitration, and its wait counter runs only then.
     - ``test-axi`` and ``test-top-small`` rready_low, with the 16-cycle bound assertion
   * - 8
     - A lane-offset write followed by a load that uses it read the old offset.
     - medium
     - The lane offset is a scoreboarded source.
     - ``test-issue``, ``test-top-small`` lane_offset
   * - 9
     - Pointer 7 in a ring of 8 with a post-increment of 7 and a loop advance of 7 in one bundle gave 13.
     - medium
     - Steps are summed and wrapped once by one length.
     - ``test-issue`` ring edges, ``test-top-small`` modulo
   * - 10
     - Loop setup executed at issue cost cycles on every outer pass.
     - medium
     - Fetch predecodes loop setup, and an immediate count costs no cycle.
     - ``test-fetch`` zero-bubble checks, ``test-top-small`` nested_loops
   * - 11
     - The read-channel load, compute count, chain length and initiation interval were understated, and a reduced build for layout was not feasible.
     - low
     - Figures corrected, read buffer sized to the round trip, layout unit by unit.
     - ``test-top-small``, ``test-top-large`` stream (cycles per inversion, compute-slot and read-channel utilization from the counters)
   * - 12
     - A zero-count inner loop whose end is also the outer loop's end skipped the outer end event, losing passes and pointer advances.
     - medium
     - A zero-count skip evaluates every enclosing loop that ends on the skipped bundle, innermost first, with their advances on the setup bundle.
     - ``test-fetch``, ``test-top-small`` zero_inner
   * - 13
     - An illegal bundle after a stalled program end could cancel the program end and its last store.
     - high
     - A fault is a tag on its bundle, taken only when that bundle would issue, and dropped if an older program end stops first.
     - ``test-top-small`` stalled_end, end_last
   * - 14
     - A reset during a write can corrupt an unrelated memory word, while the architecture implied that memory was retained.
     - medium
     - Any reset leaves data and program memory undefined and the host must reload them. Simulation memory models scramble their contents on reset.
     - ``test-top-small`` reset_traffic (reloads memory before the next start)
   * - 15
     - A halted program could not be abandoned, and START while halted was undefined.
     - medium
     - ABORT leads from HALTED to IDLE, and START is ignored while halted or running.
     - ``test-fetch`` host tests, ``test-top-small`` halt_abort, start_ignored
   * - 16
     - The permute unit and the lane load-store datapath were missing from the layout list.
     - low
     - Both are laid out as units of their own, the permute unit at four lanes.
     - ``make pnr UNIT=permute4`` and ``make pnr UNIT=lsu``, with the results in the layout table of the project overview
   * - 17
     - The issue decision loaded about 1,500 distribution flops, and a register-count loop setup compared a scalar register for zero in the issue cycle, leaving +1.9 ps of slack before placement.
     - high
     - The distribution payload loads whenever a bundle is at the head, and each scalar register keeps a zero-count flag written with the register.
     - ``test-issue``, ``test-fetch``, ``test-top-small`` register_count, zero_inner. ``make synth-timing`` gives +188.1 ps in the issue stage before placement.
   * - 18
     - The model applied a post when its bundle issued and the core five cycles later, so a wait just after a post saw different values near saturation.
     - medium
     - Core updates of one semaphore take effect in program order. A wait also stalls while an earlier post to its semaphore is in flight.
     - ``test-issue`` post-then-wait case, ``test-model``, ``test-top-small`` sem_order and random programs that saturate semaphores
   * - 19
     - The fetch-end entry carried program counter 0, so a breakpoint at 0 halted before the fetch-end fault was reported.
     - medium
     - Only a bundle read from program memory matches a breakpoint.
     - ``test-issue`` fetch-end case, ``test-top-small`` break_fetch_end
   * - 20
     - AXI4-Lite writes ignored ``wstrb``, so a one-byte write changed the whole register.
     - medium
     - A write with any strobe other than all four bytes answers SLVERR and changes nothing.
     - ``test-fetch`` host strobes, ``test-top-small`` lite_strobes
   * - 21
     - In the ``ils_pmem`` layout the program memory macro clock pins sat about 200 ps later on the clock tree than the flops driving them, so an enable or row address launched at the rising edge fell inside the 50 ps macro hold window, and hold repair ran out of buffers in three runs.
     - high
     - The enable, write enable, row address and write data of every macro are launched from flops beside the macro on the falling edge, half a cycle before the macro samples them, which covers the clock skew of about 200 ps and the 50 ps hold without hold buffers. The request is still formed in the cycle before the macro samples it. The fetch unit must now deliver it within 30 % of the cycle, because the bank decode must settle in the 500 ps that remain before the falling edge.
     - ``test-fetch``, ``test-top-small`` pmem_strobes, pmem_running, reset_traffic, reset_burst, random programs, with ``a_macro_en``, ``a_macro_we``, ``a_macro_addr`` and ``a_macro_wdata`` in ``ils_fetch_pmem_checker``, which check that every macro samples the request of the cycle that ends at its clock edge. ``make pnr UNIT=pmem`` for the macro hold, clean with +56.6 ps hold and +217.3 ps setup slack at the slow corner.

2 MMSE detector and precoder
============================

The plan of the MMSE detector and precoder was reviewed before its RTL in
the same way, from the requirements and the plan alone. Its findings are
numbered M1 to M5.

.. list-table:: Review findings of the MMSE detector and precoder
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - The precoding bank swap corrupted the last RE of every precoding set. The last RE's one input beat meets tiles 0 to 3 in four consecutive cycles, but the banks swapped when that beat was taken, so antennas 16 to 63 of the last RE used the next set's weights.
     - high
     - The swap follows the array's last weight read of the set (the fourth tile pass of the last RE in precoding). The stream depth rule is stated from the same event.
     - ``test-mmse-top`` m1_precode (back-to-back precoding sets and precoding followed by detection with the next weights committed early, every output beat compared with the model), ``test-mmse-apply`` bank swap cases, and the swap assertion of ``ils_mmse_apply_checker``
   * - M2
     - A lost TLAST misaligned the two input streams for good. A channel packet whose TLAST was missing dropped the next set's descriptor and channel beats, and from then on every sample packet was computed with the following set's weights, unflagged, and the stream ended in a hang. A lost sample TLAST did the mirror image.
     - medium
     - Sets carry a consecutive 16-bit sequence number in the descriptor and in TUSER of every sample beat. An older sample packet is dropped, and a newer one closes the expected set with no RE and a flagged record. A reset loses every set in flight and the SoC restarts both streams.
     - ``test-mmse-top`` chan_tlast, sample_tlast, sample_seq and reset_traffic, each followed by good sets that must match the model, ``test-mmse-chan`` and ``test-mmse-apply`` framing cases
   * - M3
     - The inversion budget was off by a factor of two. 2,100 complex multiply-adds are 8,400 FMA operations (9,400 with the norms and the row scale), so 16 FMAs at 50 % use need about 1,180 cycles per set, which misses the 1,024-cycle cadence and the 90 % target for 256-RE sets.
     - medium
     - The inversion has 32 binary32 FMAs in eight complex lanes and a static schedule of 693 steps, given in the Ilsan-MMSE Architecture, section 3.
     - ``test-mmse-inv`` (cycles per set with sets back to back), ``test-mmse-perf`` perf_b2b (256-RE sets at 90 % apply utilization)
   * - M4
     - The 4,096-cycle latency target failed in the plan's own throughput test. With 288-RE sets a set queues behind four apply periods, so its weights are ready about 4,500 cycles after its last channel beat, and nothing measured the figure.
     - medium
     - The target is for a set entering an idle block, at most 3,072 cycles, read from the ``LATENCY`` field of the info record. The wait under load is stated and is not a target.
     - ``test-mmse-perf`` perf_latency, in each mode
   * - M5
     - The Gram accumulator was one bit short. With every channel coefficient 0x80008000 and K = 1 the diagonal sum is 2^37, which wrapped a 37-bit-plus-sign accumulator to a negative pivot, and a well-conditioned set was zeroed.
     - low
     - Gram sums are 38 bits plus sign, and the detection sums of the apply unit have the same width.
     - ``test-mmse-gram`` (every coefficient 0x80008000 with K = 1 and K = 16), ``test-mmse-top`` m5_extremes, ``test-mmse-model``

The change of the inversion storage from flops to banked register-file
macros was reviewed in the same way, from the requirements, the plan and
the Ilsan-MMSE Architecture, section 3. Its findings are numbered M6 to
M10. M6 to M8 and M10 were faults of the document, not of the RTL, which
already held the rules that the review asked for. The document now states
them.

.. list-table:: Review findings of the inversion storage
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M6
     - The plan gave no rule for when the A stream may write a receive half. With A offered every cycle and B taken at once, the beats of set n+2 were taken while set n+1 waited complete in the idle half, and would overwrite either set n+1 or the C that set n still updates, with no status bit.
     - high
     - ``inv_gram_ready`` is low from the last beat of a set until that set starts, so a full receive half is never written (Ilsan-MMSE Architecture, section 3.2).
     - ``test-mmse-inv`` back-to-back and held-output phases, every B row compared with the model, and ``a_abuf_write_free`` and ``a_abuf_start_full`` of ``ils_mmse_inv_checker``
   * - M7
     - The plan gave no start condition that looked at B. With the weight stage holding its ready low for 2,000 cycles, set n+1 would start 694 cycles after set n and write its row scale into the B half whose rows set n-1 had not yet sent.
     - high
     - A set starts only when the B half it will write holds no rows still to be sent (Ilsan-MMSE Architecture, section 3.2).
     - ``test-mmse-inv`` held-output phase (output held up to 3,000 cycles at a time), ``a_bbuf_start_free`` and ``a_bbuf_write_free``
   * - M8
     - The per-layer values and the drop mask were described as combinational in the layer copies, which the next set rewrites from step 483, so a record held by a slow weight stage would carry the next set's values.
     - medium
     - The record, with its values and mask, is stored in flops beside its B half after the last step (Ilsan-MMSE Architecture, section 3.2).
     - ``test-mmse-inv`` held-output phase, record compared on every row, and ``a_out_set_stable``
   * - M9
     - The macro inputs are launched at the rising edge, while in the program memory layout the macro clock pins arrived about 200 ps after the driving flops (finding 21). With the 50 ps hold of ``fakeregfile_64x64`` the hold slack on the address, data and enable pins of the 56 macros could be near -200 ps.
     - medium
     - Open. The layout of the inversion storage shows whether clock tree synthesis balances the macro clock pins. If it does not, the wrapper launches the macro inputs from falling-edge flops beside each macro, as in finding 21.
     - ``make pnr`` of the inversion storage, not yet run
   * - M10
     - The plan stated that a per-layer word has an imaginary part of +0. A norm step of x = 0x3F800001 in both parts leaves -2^-46 there.
     - low
     - The imaginary part of a per-layer word is not defined and is never read (Ilsan-MMSE Architecture, section 3.2).
     - none needed, no result depends on it

3 Reset distribution
====================

The reset distribution of both blocks (one synchronizer copy per unit
instance) was reviewed from the requirements, both interface specifications,
the reset sections of both architecture documents and the port lists. Its
findings are numbered R1 to R5 and listed below.

.. list-table:: Review findings of the reset distribution
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - The core is reset alone while the AXI4 master keeps running. A four-beat write burst has its address and beats 0 and 1 taken, then ``rst_n`` falls. A master that keeps WVALID high with beat 2 has beats 2 and 3 taken after the reset as the first beats of the next burst, with the last-beat flag in the wrong place.
     - medium
     - The host resets its AXI4 and AXI4-Lite masters with the core, or stops them with no valid raised and nothing outstanding, before it asserts ``rst_n`` (Ilsan-VDSP Interface Specification, section 2.2).
     - ``test-top-small`` reset_traffic and reset_burst, whose host drops its traffic and bursts at the reset. No assertion checks the rule.
   * - R2
     - The MMSE block is reset while beat 0 of a two-beat info record has been taken. The record's TVALID falls without a transfer, and a sink that keeps beat 0 joins it to the next record.
     - low
     - Stream sinks and the AXI4-Lite master are reset with the block or stopped first, and an output TVALID may fall at a reset without a transfer (Ilsan-MMSE Interface Specification, section 2.3).
     - ``test-mmse-top`` reset_traffic, whose sources are flushed and whose scoreboard is reset with the block
   * - R3
     - The port reset clears the first stage and every copy directly. A pulse too short to clear all of them could reset one unit alone, and a copy whose clear is released more than a cycle after the first stage's leaves reset one edge late. The port reset is a false path in every run.
     - low
     - ``rst_n`` must stay low for at least two clock cycles with the clock running (both interface specifications, reset sections). The release skew of the port reset net is not bounded by any run (README, known issues).
     - none, a limit of the timing runs
   * - R4
     - ``make synth-timing`` makes every path from a copy false because each unit's layout times its own reset tree, but ``ils_cmac`` is laid out only as its FMA and elements, ``ils_permute`` and ``ils_bank_arb`` only at four lanes, and the MMSE units other than the register block and the channel ingress are not laid out. Recovery and removal of those units' flops are timed by no run.
     - medium
     - Open. A timing run of each of these units at full size with its reset at the 30 % port budget, or a whole-core layout, would cover it (README, known issues).
     - none yet
   * - R5
     - In the MMSE block, the channel buffer's reset port reaches ``s_axis_chan_tready`` through the buffer's free-slot output and the channel ingress. The path starts at a copy, so ``make synth-timing-mmse`` makes it false, and ``make synth-timing-reset`` treats both units as black boxes. From the unit figures it arrives at about 370 ps.
     - low
     - Open. The path meets the cycle by the unit figures, but no run checks it whole (README, known issues).
     - none yet
