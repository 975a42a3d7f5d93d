=======================================
Ilsan-MMSE Verification
=======================================

1 Reference model
=================

The block has one transaction-level reference model, the class
``ils_mmse_model`` in ``dv/mmse/model/ils_mmse_model_pkg.sv``. It was written
from the Ilsan-MMSE Interface Specification without reading the RTL. It takes
every beat that the block accepts on the channel and sample streams, in
order, and gives every output beat and info record that the block must send,
bit for bit, together with the ERROR bits and the SETS, RES_IN and RES_OUT
counts. Only the ``LATENCY`` field of the info record is not predicted. The
binary32 operations use the fused multiply-add and the reciprocal functions of
the core's reference model, which follow the Ilsan-VDSP Interface
Specification, sections 7.1 and 14.

The stage functions of the model (Gram, inversion, weights and the apply of
one RE) also serve the inversion testbench. ``test-mmse-model`` checks the
model against an independent Python implementation of the exact integer
stages, against NumPy float64 for the inverse and the per-layer values, and
on hand-computed cases (identity channel, K = 1, S2 = 0 with an SINR of
+infinity, every coefficient 0x80008000).

2 Testbenches
=============

2.1 Unit testbenches
--------------------

Every unit except the top level has a testbench of its own, listed below.
Each compares the unit bit for bit with a reference written from the
specification, either the model or one written in the bench.

.. table:: Unit testbenches

   ===================== ======================= ===========================================================
   Make target           Unit                    Reference and stimulus
   ===================== ======================= ===========================================================
   ``test-mmse-chan``    Ingress, channel buffer Stream reference in the bench. Every TLAST position from 0
                                                 to 67 beats, each illegal descriptor field, ENABLE during a
                                                 packet, Gram backpressure, slot release, resets in mid-packet
   ``test-mmse-gram``    Gram                    Integer Gram and conversion in the bench. Every K, illegal K,
                                                 special S2 values, every coefficient 0x80008000 with K = 1
                                                 and K = 16, rounding ties, backpressure
   ``test-mmse-inv``     Inversion               The model. 275 sets: condition numbers from 1 past pivot
                                                 failure, every K, both modes, S2 = 0, weak and zero layers,
                                                 illegal descriptors, non-finite inputs, gaps and back to back
   ``test-mmse-weight``  Weight stage            Integer reference in the bench. Wide exponent spread, zero
                                                 and subnormal rows, ties, saturation, commit timing
   ``test-mmse-apply``   Apply unit              Integer reference in the bench. Ties, saturation, SHIFT
                                                 extremes, every framing case, bank swap with the next set
                                                 ready early, backpressure, a 4,096-RE set
   ``test-mmse-csr``     Registers               Register model in the bench. Reset values, strobes, DECERR,
                                                 W1C and CLEAR meetings, counter wrap, resets in mid-access,
                                                 and six faults that the stream checker must stop on
   ===================== ======================= ===========================================================

``test-mmse-inv`` also prints the cycles per set and checks the accuracy of
B and the per-layer values against NumPy float64 with
``dv/mmse/inv/inv_accuracy.py``.

2.2 Top-level testbench
-----------------------

The top-level testbench in ``dv/mmse/tb/`` drives every port of ``ils_mmse``
with plain classes: an AXI4-Lite master, channel and sample packet sources
with random gaps, and output and info sinks with random backpressure.
Monitors give every accepted beat to the model, and a scoreboard compares
every output beat and info record and, at quiescence, the registers. A cycle
watchdog ends a run that stops making progress, and the design starts from
random state. ``test-mmse-top`` runs the tests below, and ``test-mmse-perf``
runs the target measurements.

.. table:: Top-level tests

   ================= ===================================================================================
   Test              Contents
   ================= ===================================================================================
   ``random``        Random sets of both modes and every K, mode changes, S2 = 0, gaps and backpressure
                     (seeds 1 to 6)
   ``desc_illegal``  Each illegal descriptor field in turn, including S2 of 2^60 and above
   ``chan_tlast``    Early and missing channel TLAST
   ``sample_tlast``  Early and missing sample TLAST, in detection inside an RE
   ``sample_seq``    Older packets (by 1, by 32,768 and random) and newer packets
   ``inv_fail``      Equal channel columns with S2 = 0
   ``weak_layer``    A zero or weak channel column with S2 above zero
   ``saturation``    Large SHIFT values
   ``disable``       ENABLE cleared with sets in flight
   ``reset_traffic`` Reset in mid-traffic with the channel stream ahead (seeds 1 and 2)
   ``first_cycle``   An access on every port in the first cycle after reset
   ``m1_precode``    Back-to-back precoding sets and precoding then detection, next weights ready early
   ``m5_extremes``   Every channel coefficient 0x80008000 with K = 1 and K = 16, extreme samples
   ``registers``     ID, reset values, W1C, IRQ_ENABLE and ``irq``, CLEAR, DECERR and SLVERR
   ``perf_slot``     The slot of 137 sets with streams that never stall, in each mode
   ``perf_b2b``      Back-to-back sets of 256 REs, in each mode
   ``perf_latency``  One set into an idle block, in each mode and at several K
   ``accuracy``      Sets up to condition number 1,000 against NumPy float64
                     (``dv/mmse/scripts/mmse_accuracy.py``)
   ================= ===================================================================================

Every error case is followed by at least five good sets that must match the
model.

2.3 Bound checkers
------------------

Every checker binds itself and runs in the unit testbench of its unit and in
every top-level test. ``ils_mmse_stream_checker`` holds the AXI4-Stream rules
of the four streams, ``ils_mmse_slot_checker`` the slot ownership of the
channel buffer, and ``ils_mmse_gram_checker``, ``ils_mmse_inv_checker``,
``ils_mmse_weight_checker``, ``ils_mmse_apply_checker`` and
``ils_mmse_csr_checker`` the hand-overs, buffer ownership and invariants of
their units. The apply checker asserts that the banks swap only after the
last weight read of a set, and that the sample slice holds at most two beats
and raises TREADY exactly when it has room and was open a cycle before.
``ils_mmse_apply_flow_checker`` holds the concurrent forms of the apply
proofs of section 4.1. The reset checks start at the second clock,
because a synchronized reset that is low at power-up gives the flops behind
it no edge in simulation.

3 Planted faults
================

Rows m45 to m74 of the planted-fault table are the block's 30 faults, drawn
once by ``dv/mutants/draw_mutants.py`` across the six units, 15 of them in
control logic. Each row runs against the unit testbench of its unit, the
shortest test that reaches it. A planted-fault run skips the lint that some
unit targets run first, because a lint failure is no kill. ``make mutants``
runs them with the core's rows.

Of the 30 rows, 29 are killed. Two of them (m46 and m49) stop a pipeline
valid and are caught by the run watchdogs of the weight and Gram
testbenches. m67 changes the reset value of the ingress row counter, which
is read only after a descriptor has cleared it, and the eqy proof
``dv/mutants/eqy/m67.eqy`` shows the changed unit equivalent at its ports.

4 Formal proofs
===============

4.1 Apply unit
--------------

The apply proofs run with SymbiYosys on ``ils_mmse_apply`` with one array
row (``ARRAY_ROWS`` = 1) and are started by ``make formal`` through
``make formal-mmse-apply``. The harness
``dv/formal/mmse_apply/ils_mmse_apply_formal.sv`` holds the unit unchanged.
The array rows are read as black boxes (``--blackboxed-module
ils_mmse_apply_row``) and cut (``cutpoint -blackbox``), so their outputs are
free and the proofs do not depend on how a row forms its products. Weights
and sample data reach only the rows, so the harness ties
``weight_apply_data`` and ``s_axis_in_tdata`` to zero. The properties read
control signals, the bank state of the unit and the ``SEQ`` and ``RES``
fields of the info header. Each property is an immediate assertion over
harness state and has a concurrent twin in a bound checker, as listed below.

The weight stage and the sample source are free inputs, limited by the
assumptions below. TREADY of ``m_axis_out`` and of ``m_axis_info`` is free.

.. table:: Apply proof assumptions

   ============== ==========================================================================
   Assumption     Statement and source
   ============== ==========================================================================
   Reset          Reset in the first cycle, and at any later cycle (Ilsan-MMSE Interface
                  Specification, section 2.3)
   Weight writes  Only while ``apply_weight_commit_ready`` is high, and none in the cycle of
                  a commit (Ilsan-MMSE Architecture, section 2.3)
   Sample beats   An offered beat stays until it is taken (Ilsan-MMSE Interface
                  Specification, section 2.1)
   Framing        Well-framed sets of 1 to 3 REs: 4n sample beats in detection and n in
                  precoding, TLAST on the last beat only, TUSER equal to the set's ``SEQ``,
                  sets numbered consecutively (Ilsan-MMSE Interface Specification, sections
                  3.2, 4.3 and 8)
   ============== ==========================================================================

A set's mode and RE count are fixed by its commit or by the first beat of its
sample packet, whichever comes first, and the other must agree. Sample beats
can therefore arrive before their set's commit, and commits before the
beats. Framing errors (early or missing TLAST, older or newer packets, RES
out of range) are outside the environment, so the changed beat counts of
section 8 of the interface specification are not proved. Sets are limited to
three REs because the issue logic ends a set on one compare of its RE count
with the set's last RE, which three REs already exercise at the first, a
middle and the last RE.

The properties are listed below. The twins in ``ils_mmse_apply_checker``
and ``ils_mmse_apply_flow_checker`` follow the same sets in simulation. The
flow checker has no environment to limit, so it stops at the first sample
packet whose TUSER, length or TLAST disagrees with its set, at an RES out
of range, or when sample packets run further ahead of the commits than a
well-framed stream can, and starts again at the next reset.

.. table:: Apply proof properties

   ================================ =============================================================== ========================
   Assertion                        Property                                                        Concurrent twin
   ================================ =============================================================== ========================
   ``a_write_free``                 A weight write never reaches a bank that holds a set            ``a_write_shadow``
   ``a_commit_free``                A commit never reaches a bank that holds a set                  ``a_commit_free``
   ``a_swap_loaded``                The banks swap only onto a bank that holds a committed set      ``a_swap_loaded``
   ``a_swap_time``                  The banks swap only in the cycle after the last weight read     ``a_swap_after_read``
                                    of the active set, or when no set is active
   ``a_read_committed``             Every weight read belongs to a committed set                    ``a_read_committed``
   ``a_read_bank``                  Every weight read comes from the bank that its set was          ``a_read_bank``
                                    committed to
   ``a_read_loaded``                That bank still holds the set at the read                       ``a_read_bank``
   ``a_read_tile``                  Tiles are read 0 to 3 in turn, four reads per RE                ``a_read_tile``
   ``a_out_input``                  Output beat i of a set follows input beat 4i+3 of its packet    ``a_out_input``
                                    in detection and input beat i/4 in precoding
   ``a_out_owed``                   No output beat leaves without input beats that owe it           ``a_out_input``
   ``a_out_index``, ``a_out_last``  TLAST is on exactly the set's last output beat, beat n in       ``a_out_last``
                                    detection and 4n in precoding
   ``a_info_after``                 A set's info record follows its last output beat                ``a_info_after``
   ``a_info_seq``, ``a_info_res``   Records leave in set order, one per set, with the set's         ``a_info_fields``
                                    ``SEQ`` and ``RES`` = n
   ``a_info_last``                  TLAST is on the second beat of a record                         ``a_info_pair``
   ``a_out_hold``, ``a_info_hold``  An offered output or info beat stays, with its TLAST, until     ``a_out_hold``,
                                    it is taken                                                     ``a_info_hold``
   ================================ =============================================================== ========================

``a_read_tile`` and ``a_swap_time`` together place the last weight read of
a precoding set at the fourth tile pass of its last RE, the case of
finding M1 of the Ilsan-VDSP Design Review, section 2. Three further assertions
(``a_owed_max``, ``a_sets_open`` and ``a_sets_unsent``) only bound the
harness counts and have no twin.

The bank proof closes by k-induction at depth 2. Helper invariants tie the
harness counts to the unit's state: the sets held between the read and the
commit counts match the loaded banks, each bank holds its set's mode, RE
count and ``SEQ``, the issue tile and RE count follow the reads, and the
sample slice holds the oldest beats not yet taken. The helpers are proved
with the properties.

The beat proof is bounded at depth 24 from reset. Within that bound the
cover task reaches two records held by backpressure (step 19) and the
record of a detection set sent after a precoding set (step 23), so the
bound spans two complete sets of different modes. A full output FIFO first
appears at step 24, just past the bound, and the proof says nothing about
longer runs. An
induction over the output FIFO, the array pipeline and the record queues
was tried with helper invariants, and none of yices, bitwuzla and boolector
decided its induction step within 400 s, so those helpers were not kept.

The cover task reaches, within depth 40, a precoding set handing the banks
over to a set committed early, two sets back to back with no idle cycle,
two beats taken into the slice before the next set's weights, a full output
FIFO, two records waiting behind backpressure on both streams, and the
record of a detection set that follows a precoding set.

The results are listed below. Run times are wall-clock times of one run of
``make formal-mmse-apply`` on the shared eight-core machine, which runs the
three tasks on two cores.

.. table:: Apply proofs

   ============================== ================ ================= ====================== ========
   Target                         Properties       Engine            Depth                  Time
   ============================== ================ ================= ====================== ========
   ``formal-mmse-apply-bank``     Weight banks     smtbmc yices      unbounded              17 s
                                                                     (2-induction)
   ``formal-mmse-apply-beats``    Beat             smtbmc bitwuzla   bounded, 24 cycles     103 s
                                  conservation
   ``formal-mmse-apply-cover``    Covers           smtbmc yices      40 cycles, every       27 s
                                                                     cover reached
   ============================== ================ ================= ====================== ========

Each proof was shown to fail on a planted fault in a copy of the RTL under
``build/``, run with ``FORMAL_MMSE_APPLY_RTL`` pointing at the copy. The
bank proof's base case spans two cycles from reset, too few to reach its
faults, so the proof ends undecided with its induction step failing on a
helper, and the target reports a failure. The bounded runs that name the failed
property ran the bank task as a 20-cycle bounded check on a scratch copy of
the harness with the helpers removed. The faults and results are listed
below. A fault that holds commit ready low while a set is active passes
the bank proof, because it only slows the unit and the proof is a safety
proof.

.. table:: Apply proof faults

   ====== ========================================================== ==========================================
   Task   Fault                                                      Result
   ====== ========================================================== ==========================================
   bank   A precoding set closes at the first tile pass of its last  Induction fails (``h_issue_tile``), the
          RE, finding M1 brought back                                bounded run fails ``a_swap_time`` at
          (``ils_mmse_apply_issue``)                                 step 6
   bank   Commit ready taken from the current bank state instead of  Induction fails (``h_commit_ready``), the
          the next (``ils_mmse_apply_bank``)                         bounded run fails ``a_write_free`` at
                                                                     step 4
   beats  Every pass emits an output beat, detection included        ``a_out_last`` fails at step 13
          (``ils_mmse_apply_issue``)
   beats  A record leaves without waiting for its set's output       ``a_info_after`` fails at step 18
          beats (``ils_mmse_apply_info``)
   ====== ========================================================== ==========================================

5 Not yet run
=============

Code coverage and a gate-level run of the block are not yet in place, and
of its units only the apply unit has formal proofs. The inversion smoke testbench
(``test-mmse-inv-smoke``) runs by hand only, because ``test-mmse-inv`` covers
the same cases against the model. ``make lint`` checks that the committed
micro-op table matches its generator.
