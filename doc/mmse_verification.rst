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
``ils_mmse_inv_file_checker`` holds the inversion's bank rules of the
Ilsan-MMSE Architecture, section 3.3. The reset checks start at the second clock,
because a synchronized reset that is low at power-up gives the flops behind
it no edge in simulation.

3 Planted faults
================

Rows m45 to m91 of the planted-fault table are the block's 46 faults, drawn
by ``dv/mutants/draw_mutants.py`` in three draws. The first (m45 to m74) spans
the six units and has 15 control rows. The second (m75 to m82) was drawn with
``--module`` for the modules that had no row: the top level, the channel
buffer, the sample skid, the apply and weight unit tops and the Gram
conversion, and four of its rows are control rows. Rows m53 and m74 moved
unchanged with the conversion from ``ils_mmse_gram`` into
``ils_mmse_gram_convert``. m69 left the table because its line is gone from
``ils_mmse_inv_file`` after the inversion storage was moved into banked
register files. The third draw (m83 to m91) was drawn with ``--module`` for
the new storage and its address logic (``ils_mmse_inv_file``,
``ils_mmse_inv_bbuf``, ``ils_ram_rf`` and ``ils_mmse_inv``) and for the
inversion lane and layer, which had no row, and four of its rows are control
rows. ``ils_ram_rf`` belongs to the inversion unit in the draw, and only its
simulation model is drawn from, because the draw skips synthesis-only
branches. The generated schedule table is a unit of its own and has no rows.

The target column names the make target of the shortest test that kills the
row. A selection may follow it after ``@``, separated by commas, and the
target then runs only those tests (``MUTANT_TESTS``, with the commas as
spaces). ``test-mmse-top`` takes ``test:seed`` entries and
``test-mmse-gram`` and ``test-mmse-csr`` take seeds. Every Gram and
register row names the seed that fails first in simulated time, and of seeds
that fail at the same time the lowest is named. The other unit targets run one testbench sequence, so
their rows name the target alone. A planted-fault run skips the
lint that some unit targets run first and builds the unit testbenches past
warnings, because a lint failure is no kill. ``make mutants`` runs the rows
with the core's rows.

Of the 46 rows, 44 are killed and one is proved equivalent. Two of them (m46 and m49) stop a pipeline
valid and are caught by the run watchdogs of the weight and Gram
testbenches. m67 changes the reset value of the ingress row counter, which
is read only after a descriptor has cleared it, and the eqy proof
``dv/mutants/eqy/m67.eqy`` shows the changed unit equivalent at its ports.
m85 changes the write address of an entry bank in cycles when its write
enable is low, and the inversion testbench passes with it. The
register-file macro ignores the address then. The eqy proof
``dv/mutants/eqy/m85.eqy`` replaces the macro with a stand-in that registers
the address and data only while the enable is high, but it has not yet
closed, so m85 is an open survivor.

The inversion rows of the first draw that remain (m48, m55, m62, m72 and
m73) were run again on the banked storage. The runner found each text at
its new line in ``ils_mmse_inv``, and all five are killed, as listed below.

.. table:: Inversion rows of the first draw on the banked storage

   === ===== ======== =================================================
   Row Line  Time (s) Killed by
   === ===== ======== =================================================
   m48 79    103      set 0100, entry B(0,0) differs from the model
   m55 94    99       assertion ``a_sets_count``
   m62 73    95       set 0101, entry B(0,0) differs from the model
   m72 531   94       assertion ``a_out_dropped_status``
   m73 535   89       assertion ``a_sets_count``
   === ===== ======== =================================================

The rows of the second and third draws are listed below with the check that
killed each one. Times are wall-clock seconds on a shared machine. A unit
row's time covers the testbench build and the run, and a top-level row's
time covers the selected test alone on a testbench already built with the
fault (each of those builds took 458 to 768 s).

.. table:: Rows of the second and third draws

   === ========================= ======== =============================== ======== ==============================================
   Row Module                    Kind     Target                          Time (s) Killed by
   === ========================= ======== =============================== ======== ==============================================
   m75 ``ils_mmse_skid``         control  ``test-mmse-apply``             134      apply testbench watchdog, output beats missing
   m76 ``ils_mmse``              control  ``test-mmse-top@random:3``      16       no transfer for 30,000 cycles
   m77 ``ils_mmse_weight``       control  ``test-mmse-weight``            89       assertion ``a_commit_record``
   m78 ``ils_mmse``              control  ``test-mmse-top@first_cycle:1`` 6        scoreboard, first output beat differs
   m79 ``ils_mmse_hbuf``         datapath ``test-mmse-chan``              65       slot read returned wrong data
   m80 ``ils_mmse_gram_convert`` datapath ``test-mmse-gram@1``            164      first entry differs from the model
   m81 ``ils_mmse_apply``        datapath ``test-mmse-apply``             115      output beat differs from the reference
   m82 ``ils_mmse``              datapath ``test-mmse-top@random:4``      4        no transfer for 30,000 cycles
   m83 ``ils_mmse_inv_lane``     datapath ``test-mmse-inv``               122      set 0100, entry B(0,0) differs from the model
   m84 ``ils_mmse_inv``          control  ``test-mmse-inv``               88       assertion ``a_out_zero_failed``
   m85 ``ils_mmse_inv_file``     datapath ``test-mmse-inv``               89       survives, eqy proof not closed
   m86 ``ils_mmse_inv``          datapath ``test-mmse-inv``               90       set 0100, entry B(0,0) differs from the model
   m87 ``ils_mmse_inv_lane``     control  ``test-mmse-inv``               105      assertion ``a_read_write_apart``
   m88 ``ils_mmse_inv``          datapath ``test-mmse-inv``               125      set 0100, entry B(0,0) differs from the model
   m89 ``ils_ram_rf``            control  ``test-mmse-inv``               122      set 0100, entry B(0,0) differs from the model
   m90 ``ils_mmse_inv_bbuf``     control  ``test-mmse-inv``               133      set 0100, entry B(0,0) differs from the model
   m91 ``ils_mmse_inv_layer``    datapath ``test-mmse-inv``               100      set 0100, set record differs from the model
   === ========================= ======== =============================== ======== ==============================================

4 Formal proofs
===============

The proofs run with SymbiYosys and are started by ``make formal`` through
the target ``formal-mmse-stream``. Each harness instantiates the product RTL
unchanged and states its properties as immediate assertions over harness
state. Every property is also a concurrent assertion in a bound checker, so
it runs in the unit testbench of its unit and in every top-level test. Reset
is asserted in the first cycle and may be asserted again in any later cycle.

A proof target fails when ``sby`` is missing, when a property fails, when the
engine returns no decision, when the run reaches its time limit of 600 s, or
when the status of the run cannot be read. Each target prints its engine, its
bound and its run time with its result. The proofs are listed below. Run
times are wall-clock times of one run of ``make formal-mmse-stream`` on a
shared eight-core machine with a load average of about 20.

.. table:: MMSE proofs

   ============================== ===================== ============== ============== ======
   Target                         Property              Engine         Depth          Time
   ============================== ===================== ============== ============== ======
   ``formal-mmse-stream-slot``    Slot ownership        smtbmc yices   unbounded      4 s
                                                                       (1-induction)
   ``formal-mmse-stream-csr``     Register responses    abc pdr        unbounded      3 s
   ============================== ===================== ============== ============== ======

Both proofs run at the full size of the block: four slots, 64 rows and the
full register map.

4.1 Slot ownership
------------------

The harness ``ils_mmse_slot_formal`` holds ``ils_mmse_chan`` and
``ils_mmse_hbuf``. The channel stream, ``ENABLE``, the time stamp and Gram's
ready are free inputs, and the stream need not follow the AXI4-Stream rules.
Gram, the inversion and the weight stage are replaced by free inputs. They
take set records, pass sets on, read slots and release them at any time and
in any order, constrained only by the hand-over rules of the Ilsan-MMSE
Architecture, section 2: a slot travels with its set, and a stage passes on,
reads and releases only the slots of the sets it holds. The harness keeps
the owner of each slot (free, ingress, Gram, inversion or weight stage) from
the take, the record hand-over to Gram, the two stage hand-overs and the
release, and a list of the slots taken and not yet handed to Gram, oldest
first. The proof therefore covers ingress and buffer for every legal
behaviour of the stages behind them.

The properties and their concurrent twins in ``ils_mmse_slot_checker`` are
listed below.

.. table:: Slot properties

   ========================================== ==========================================================
   Concurrent twin                            Property
   ========================================== ==========================================================
   ``a_offer_free``                           The offered slot is free
   ``a_offer_any``                            A slot is offered whenever one is free
   ``a_take_offered``, ``a_take_free``        A slot is taken only while it is offered
   ``a_write_owned``                          Ingress writes only the slot of the set it is receiving,
                                              and only while it owns it
   ``a_record_taken``                         A set record is offered to Gram only for a slot taken and
                                              not yet handed over
   ``a_handover_order``, ``a_handover_owned`` Records reach Gram in the order their slots were taken,
                                              each once, while ingress owns the slot
   ``a_handover_written``                     Every row of the slot is written when its record reaches
                                              Gram
   ``a_record_hold``                          A record offered to Gram is held with its slot until taken
   ``a_slot_count``, ``a_queue_room``         No slot is taken while four sets wait for Gram
   ========================================== ==========================================================

Together these give the ownership rules of the Ilsan-MMSE Architecture,
section 2.1. A slot has one owner at a time, because it is taken only when
free and changes owner only through the hand-overs. No unit addresses a slot
it does not own, because ingress writes only the slot it took for the set
under way, and every record carries the slot of its own set, so a stage
that reads the slot of the record it holds reads its own slot. Every slot
taken is handed to Gram exactly once. Once the weight stage releases it, the
buffer counts it as free again, because a slot is offered whenever one is
free, so no released slot is lost. The written-row check follows one row, chosen by
a free input held constant after reset (``pick_row``), so it holds for every
row.

Two abstractions are made, because no property depends on channel data.
TDATA is free, and the read data of the four slot RAMs is cut to a free
value (``cutpoint`` in ``slot.sby``), so the RAM arrays drop out of the
model.

The proof closes by one step of induction over the helper invariants below.
They refer to design state and have no concurrent twin.

.. table:: Slot helper invariants

   ============================== ==================================================================
   Invariant                      Meaning
   ============================== ==================================================================
   Free list                      The allocation flags of the buffer match the harness owners, and
                                  the offered slot is the lowest free one
   Record queue                   Count, pointers and flags of the ingress record queue agree, and
                                  its entries carry the slots of the harness list in order
   Set under way                  The harness list holds the queued records and, while a packet is
                                  received or its last row is written, the slot of the set under way
   Row counter                    The row counter is zero between packets and while dropping, and a
                                  pending row write is for the row before the counter
   Written rows                   The chosen row is written in every queued slot, and in the slot of
                                  the set under way exactly when the row counter has passed it and
                                  its write is not pending
   ============================== ==================================================================

The proof has these limits.

* The reads of Gram and the weight stage are assumed to follow the rules.
  ``a_gram_read_owned``, ``a_weight_read_owned`` and ``a_readers_apart``
  check them in the top-level tests.
* The data stored in a slot and the read return path of the buffer are not
  covered. ``test-mmse-chan`` checks them.

4.2 Register port
-----------------

The harness ``ils_mmse_csr_formal`` holds ``ils_mmse_csr`` with every input
free. The master need not hold VALID or its payload, and BREADY and RREADY
may stay low for any time. The harness keeps, for each write address and
each write data beat taken, whether the offset is listed in the register map
and whether all four strobes are set, oldest first and popped by the B
handshake, and for the read taken its expected response and the bits that
must read as zero. The expected values come from the register map of the
Ilsan-MMSE Interface Specification, section 9.1.

The properties and their concurrent twins in ``ils_mmse_csr_checker`` are
listed below.

.. table:: Register port properties

   ============================================== ==========================================================
   Concurrent twin                                Property
   ============================================== ==========================================================
   ``a_open_bound``                               At most two write addresses, two write data beats and one
                                                  read are taken and not yet answered
   ``a_b_requested``                              BVALID only with a write whose address and data are taken
   ``a_bresp_expected``                           BRESP of the oldest write is DECERR for an offset not
                                                  listed, otherwise SLVERR for a strobe other than all four
                                                  bytes, otherwise OKAY
   ``a_r_requested``                              RVALID only with a read taken
   ``a_rresp_expected``                           RRESP is OKAY for a listed offset and DECERR otherwise
   ``a_rdata_unused``, ``a_rdata_id``             Unused bits and the data of a DECERR read are zero, and ID
                                                  reads 0x0100_1040
   ``a_b_hold``, ``a_r_hold``                     BVALID and RVALID are held, with a stable response, until
                                                  taken
   ``a_b_answered``                               A write has BVALID by the second cycle after the later of
                                                  its address and data handshakes, or after the B handshake
                                                  of the response ahead of it
   ``a_r_answered``                               A read has RVALID in the cycle after its address handshake
   ============================================== ==========================================================

Each B handshake retires the oldest write and each R handshake the read, and
every response is checked against the oldest request open, so every request
is answered once and in order. The bound adds that every request is
answered. Once the master is ready, a write is answered within two cycles
and a read within one. The Interface Specification gives no response time
for the register port, so the bounds are those of the block as built, in
which a write waits only for the response ahead of it to leave. A change that
adds a cycle to either channel fails the proof.

Only response codes and fixed data are proved. The values held by the
registers (``ENABLE``, the sticky errors, ``IRQ_ENABLE`` and the counters)
are checked by ``test-mmse-csr``. The proof needs no helper invariant.

4.3 Planted faults in the proofs
--------------------------------

Each proof was run against a copy of the RTL with one planted fault and
failed as expected. Every fault is a one-line edit in the copy, which is
selected with ``FORMAL_MMSE_STREAM_RTL``. Each faulty copy was also run from
reset by bounded model checking with the helper invariants left out, to
show which property of the specification fails and when. The slot runs used
abc bmc3 to a depth of 80 steps (90 for the release fault) and the register
runs smtbmc yices to 20 steps. Steps count from the reset cycle as step 0.

.. table:: Planted faults

   ======== ================================================ ================ ============================================
   Proof    Fault                                            Proof result     From reset, properties only
   ======== ================================================ ================ ============================================
   Slot     Buffer ignores the take (``take_mask`` bit held  Fails in the     The offered slot is owned by ingress, step 2
            at 0)                                            induction step
   Slot     Buffer picks the lowest free slot from the       Fails in the     The offered slot is owned by ingress, step 2
            current allocation instead of the next one       induction step
   Slot     Ingress writes the offered slot instead of its   Fails in the     Write to a slot other than the set's and
            own                                              induction step   not owned by ingress, step 3
   Slot     Ingress pushes the record in the cycle of the    Fails in the     Record reaches Gram before its last row is
            last row rather than after it                    induction step   written, step 66
   Slot     Buffer ignores the release                       Fails in the     Not reached in 90 steps, because the lost
                                                             induction step   slot shows only once all four slots are in
                                                                              use. With the helper invariants kept, the
                                                                              allocation invariant fails at step 71, after
                                                                              the first release
   Register Strobe test inverted, so a whole write answers   Fails at step 3  BRESP code, step 3
            SLVERR
   Register Write fires while the response ahead of it       Fails at step 5  BRESP code and B hold, step 5
            waits
   Register STATUS decoded as an unlisted offset             Fails at step 2  RRESP code, step 2
   Register Write waits for RVALID to be low                 Fails at step 3  Write bound, step 3
   Register RVALID dropped without RREADY                    Fails at step 3  R hold and read bound, step 3
   ======== ================================================ ================ ============================================

Two of the faults were also run against the unit testbenches, to show that
the concurrent twins added for these proofs fire in simulation. With the
record pushed in the cycle of the last row, ``test-mmse-chan`` stops on
``a_handover_written``. With the strobe test inverted, ``test-mmse-csr``
stops on ``a_bresp_expected``.

5 Not yet run
=============

Code coverage and a gate-level run of the block are not yet in place, and
only the channel buffer slots and the register port have formal proofs. The
inversion smoke testbench (``test-mmse-inv-smoke``) runs by hand only,
because ``test-mmse-inv`` covers the same cases against the model. ``make
lint`` checks that the committed micro-op table matches its generator.
