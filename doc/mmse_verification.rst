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
   ``registers``     ID, reset values, W1C, IRQ_ENABLE and ``irq``, CLEAR, DECERR and SLVERR,
                     a write with a partial strobe to every register and to unmapped offsets
   ``long_sets``     A set of 4,096 REs in each mode, each followed by sets of 144 and 288 REs of
                     both modes whose weights are ready before the long set ends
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
and raises TREADY exactly when it has room and was open a cycle before. The reset checks start at the second clock,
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

4 Coverage
==========

4.1 Collection
--------------

``make test COVERAGE=1`` builds the unit testbenches and the top-level
testbench of the block with Verilator line, branch and user coverage, in
build folders of their own (suffix ``_coverage``). Each bench is built once,
as without coverage, and each run writes its own data file to
``$(BUILD)/coverage/``: one per unit run and seed, and one per top-level
test and seed, named after the test. The reference model check
(``test-mmse-model``) runs no RTL and is built without coverage, as are the
stream checker runs of ``test-mmse-csr``, which must stop on an assertion.

``make coverage`` checks the core and the block separately, each on the
data of its own runs. ``make coverage-mmse`` checks the block alone. It
merges the files of every expected MMSE run, prints the figures under
``coverage-mmse:`` and fails when an expected file is missing or cannot be
parsed, when a figure is below its minimum, or when a bin of the test plan
below is not hit and not listed as known. The report in
``$(BUILD)/coverage/merged_mmse/report.txt`` gives the figures of each file
and every line, branch and bin not hit.

Each MMSE target was timed once with and once without coverage, on the
shared eight-core machine at a load average between 3 and 20, with two
jobs per build and two top-level runs at a time. The times below include
the unit lint, the build and every run of the target. CPU time is user
plus system time.

.. table:: Time of the MMSE targets

   ==================== ============ ============ ============ ============
   Target               Wall, plain  Wall, cover  CPU, plain   CPU, cover
   ==================== ============ ============ ============ ============
   ``test-mmse-top``    309 s        516 s        571 s        853 s
   ``test-mmse-perf``   62 s         106 s        83 s         143 s
   ``test-mmse-chan``   29 s         35 s         54 s         65 s
   ``test-mmse-gram``   66 s         113 s        121 s        192 s
   ``test-mmse-weight`` 31 s         54 s         58 s         101 s
   ``test-mmse-apply``  59 s         71 s         97 s         118 s
   ``test-mmse-inv``    98 s         218 s        156 s        322 s
   ``test-mmse-csr``    27 s         41 s         50 s         62 s
   ==================== ============ ============ ============ ============

``test-mmse-perf`` reuses the build of ``test-mmse-top``, so its times are
those of its four runs. The top-level and apply builds compile their
run-once code (constructors, settle code and coverage point tables) without
optimization, as the core's builds do. At ``-O1`` that code of the
top-level coverage model had not finished compiling after 28 minutes, and
that of the apply coverage model after 17 minutes. At ``-O0`` they compiled
in 51 s and within the 71 s above. The plain apply time was taken before
this change, with every file at ``-O1``.

4.2 Code coverage
-----------------

The figures are taken over every file in ``rtl/`` that the MMSE runs
build, the shared leaf cells included, and merged over the unit and
top-level runs. Lines and branches are counted as for the core (Ilsan-VDSP
Verification, section 2.2). The minimums are given below.

.. table:: MMSE code coverage minimums

   ======== ======= ===========================
   Figure   Minimum Printed by
   ======== ======= ===========================
   Lines    90 %    ``coverage-mmse: lines``
   Branches 90 %    ``coverage-mmse: branches``
   ======== ======= ===========================

Code is left out of the figures only with a written reason, in the MMSE
exclusion list of the coverage folder (``dv/coverage/mmse_exclusions.txt``),
which has the format of the core's list. The exclusions are given below.

.. table:: MMSE code exclusions

   ======================= ==================================================================
   Files                   Reason
   ======================= ==================================================================
   ``rtl/*_checker.sv``    Bound assertion checkers, not synthesized. Their failure arms run
                           only on a design fault.
   ``rtl/ils_sfu_seed.sv`` Generated constant table, compared entry by entry with its
                           generator by the core's ``test-sfu``
   ``ils_mmse_gram.sv``    Constant function that builds the entry table parameter. It is
   lines 75 to 88          evaluated at elaboration and never runs in simulation.
   ``ils_mmse_chan.sv``    Default arms of the case statements on the two-bit ingress state,
   lines 79 and 127        whose four values all have arms of their own
   ``ils_sfu_unpack.sv``   Binary16 arm of the operand unpack. The inversion unit ties the
   lines 32 to 38          binary16 select of its reciprocal unit low.
   ======================= ==================================================================

No exclusion is placed in the inversion files (``ils_mmse_inv*``) or in the
apply array, because their storage and multipliers are being rewritten and
their figures will be measured again.

4.3 Figures
-----------

The figures below were measured with ``make coverage-mmse`` on the data of
``make test-mmse-chan test-mmse-gram test-mmse-weight test-mmse-apply
test-mmse-inv test-mmse-csr test-mmse-top test-mmse-perf COVERAGE=1``.

.. table:: MMSE code coverage

   ======== ============ ========= ========
   Figure   Points       Hit       Result
   ======== ============ ========= ========
   Lines    2,443        2,402     98.32 %
   Branches 662          651       98.34 %
   ======== ============ ========= ========

Every file reaches 100 % of its lines and branches except the four below.

.. table:: Code not hit

   ========================= ============ ============= ==============================================
   File                      Lines hit    Branches hit  Code not hit
   ========================= ============ ============= ==============================================
   ``ils_mmse_inv_file.sv``  77 of 112    16 of 22      Constant functions that build the ownership
                                                        tables, evaluated at elaboration only (lines 50
                                                        to 100)
   ``ils_mmse_inv_layer.sv`` 27 of 30     7 of 10       Three arms of the ordered compare: both values
                                                        zero, signs that differ, both values negative
   ``ils_sfu_round.sv``      49 of 52     14 of 14      Subnormal alignment of a reciprocal result
   ``ils_sfu_newton.sv``     119 of 119   36 of 38      Binary16 arms of the infinity and NaN results
   ========================= ============ ============= ==============================================

The inversion files are left as they are until their rewrite is
integrated. The reciprocal results of the block may well never be
subnormal, because the pivots stay below 2^61, but this was not shown for
every reciprocal operand, so those lines stay in the figures.

5 Test plan
===========

5.1 Sampling
------------

The covergroups sit in ``ils_mmse_tb_coverage``, a module of the top-level
testbench that is built only with coverage. They sample what the testbench
sees: the info records as the scoreboard receives them, together with the
set that the test sent, the AXI4-Lite ports, and counts kept by the
reference model (sample packets by pairing outcome, and saturated output
components before the limit is applied). No RTL signal is read. As for
the core, ``make coverage`` reads the bin counts from the merged data file,
because Verilator returns zero from ``get_coverage()``.

A pair of consecutive sets is sampled when both end with REs and without a
framing error or illegal descriptor, and no reset falls between them. The
next set's weights are taken as written in the cycle given by the end of
its channel packet plus its ``LATENCY``. They are early when that cycle is
no later than the acceptance of the last sample beat of the set ahead, and
late when it follows that set's info record, which comes after its last
weight read. Pairs in between are not sampled. An apply stall kind is hit
when a read of its counter returns a value above zero, and every
quiescence check reads the three stall counters.

5.2 Cover points
----------------

The cover points and the covergroups that hit them are listed below.

.. table:: MMSE cover points

   ============================ ======================== ==========================================================
   Cover point                  Covergroup               Bins
   ============================ ======================== ==========================================================
   Mode and layers              ``cg_mmse_layers``       Detection or precoding x K of 1 to 16, legal descriptors
   RE counts                    ``cg_mmse_res``          Mode x REs produced: 1, 2 to 143, 144, 145 to 287, 288 and
                                                         4,096, sets without framing errors
   Consecutive sets             ``cg_mmse_pair``         Mode of a set x mode of the next x next weights early or
                                                         late
   Error cases                  ``cg_mmse_error``        ``DESC_ILLEGAL``, ``CHAN_EARLY``, ``CHAN_LONG``,
                                                         ``SAMPLE_EARLY``, ``SAMPLE_LONG``, ``SAMPLE_MISSING``,
                                                         ``INV_FAILED``, ``LAYER_DROPPED``, ``SATURATED`` and
                                                         ``SAMPLE_OLD``
   Sample pairing               ``cg_mmse_pairing``      Packet in order, older packet dropped, newer packet
                                                         closing the expected set
   Apply stalls                 ``cg_mmse_stall``        Weights, input, output
   Output saturation            ``cg_mmse_saturation``   Mode x real or imaginary component x 0x7FFF or 0x8000
   Dropped layers               ``cg_mmse_dropped``      A set with a dropped layer, in each mode
   S2 = 0                       ``cg_mmse_s2_zero``      Mode x ``S2`` of +0 or -0
   Register accesses            ``cg_mmse_register``     Each of the 13 registers and an unmapped offset x read,
                                                         write with every strobe, write with a partial strobe
   Register responses           ``cg_mmse_response``     Read, write and partial-strobe write x OKAY, SLVERR,
                                                         DECERR
   ============================ ======================== ==========================================================

5.3 Known bins
--------------

Three bins of ``cg_mmse_response`` cannot be hit, because the register map
of the Ilsan-MMSE Interface Specification, section 9.1, never gives the
response. They are listed as known in the MMSE exclusion list, as given
below.

.. table:: MMSE known bins

   ===================================== ======================================================
   Bin                                   Reason
   ===================================== ======================================================
   Read x SLVERR                         SLVERR is given only to a write with a partial strobe
   Write x SLVERR                        A write with every strobe set answers OKAY or DECERR
   Partial-strobe write x OKAY           A partial strobe answers SLVERR, or DECERR at an
                                         unmapped offset
   ===================================== ======================================================

With the runs of 4.3, 195 of the 198 bins of the eleven covergroups were
hit, and the other three are the known bins above.

5.4 Tests for cover points
--------------------------

``long_sets`` was added for the RE count of 4,096, and it is the only test
that hits an early pair of a detection set followed by a precoding set.
``registers`` writes every register with a partial strobe and unmapped
offsets with both kinds of strobe. The other bins are also hit by the tests
of section 2.2. The late pairs are hit by ``random`` and most other tests,
the early precoding pairs also by ``m1_precode`` and ``perf_slot``, an older
and a newer sample packet by ``sample_seq``, every saturated component by
``saturation`` and ``m5_extremes``, and dropped layers in both modes by
``random`` and ``weak_layer``, among others.

6 Not yet run
=============

The formal proofs and a gate-level run of the block are not yet in place.
The inversion smoke testbench
(``test-mmse-inv-smoke``) runs by hand only, because ``test-mmse-inv`` covers
the same cases against the model. ``make lint`` checks that the committed
micro-op table matches its generator.
