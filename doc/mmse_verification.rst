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
   ``test-mmse-inv``     Inversion               The model. 287 sets: condition numbers from 1 past pivot
                                                 failure, every K, both modes, S2 = 0, weak and zero layers,
                                                 illegal descriptors, non-finite inputs, gaps, back to back,
                                                 and B held for up to 3,000 cycles at a time
   ``test-mmse-weight``  Weight stage            Integer reference in the bench. Wide exponent spread, zero
                                                 and subnormal rows, ties, saturation, commit timing
   ``test-mmse-apply``   Apply unit              Integer reference in the bench. Ties, saturation, SHIFT
                                                 extremes, every framing case, bank swap with the next set
                                                 ready early, backpressure, a 4,096-RE set, output held
                                                 from reset while one-RE sets fill the output path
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
   ``out_held``      ``m_axis_out_tready`` low from reset until no beat has moved for 3,000 cycles, with
                     three detection sets and a precoding set, then eight precoding sets, all of one RE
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
last weight read of a set, that the sample slice holds at most two beats
and raises TREADY exactly when it has room and was open a cycle before, and
that the operand sums of the three-product array agree with the weights and
samples beside them. ``ils_mmse_apply_flow_checker`` holds the concurrent
forms of the apply proofs of section 4.4, and ``ils_mmse_inv_file_checker``
the inversion's bank rules of the Ilsan-MMSE Architecture, section 3.3. The
reset checks start at the second clock, because a synchronized reset that is
low at power-up gives the flops behind it no edge in simulation.

3 Planted faults
================

Rows m45 to m91 of the planted-fault table are the block's 46 faults, drawn by
``dv/mutants/draw_mutants.py`` in three draws. The first (m45 to m74) spans
the six units and has 15 control rows. The second (m75 to m82) was drawn with
``--module`` for the modules that had no row: the top level, the channel
buffer, the sample skid, the apply and weight unit tops and the Gram
conversion, and four of its rows are control rows. Rows m53 and m74 of the
first draw lie in the Gram conversion, ``ils_mmse_gram_convert``. There is no
row m69, because its line is gone from ``ils_mmse_inv_file``, which holds the
inversion storage in banked register files. The third draw (m83 to m91) was
drawn with ``--module`` for the banked storage and its address logic
(``ils_mmse_inv_file``, ``ils_mmse_inv_bbuf``, ``ils_ram_rf`` and
``ils_mmse_inv``) and for the inversion lane and layer, which had no row, and
four of its rows are control rows. ``ils_ram_rf`` belongs to the inversion
unit in the draw, and only its simulation model is drawn from, because the
draw skips synthesis-only branches. The generated schedule table is a unit of
its own and has no rows.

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

Of the 46 rows, 44 are killed and two are proved equivalent. Two of the killed
rows (m46 and m49) stop a pipeline valid and are caught by the run watchdogs
of the weight and Gram testbenches. m67 changes the reset value of the ingress
row counter, which is read only after a descriptor has cleared it, and the eqy
proof ``dv/mutants/eqy/m67.eqy`` shows the changed unit equivalent at its
ports. m85 changes the write address of an entry bank in cycles when its write
enable is low, and the inversion testbench passes with it. The register-file
macro ignores the address then. The eqy proof ``dv/mutants/eqy/m85.eqy``
replaces the macro with a stand-in that registers the address and data only
while the enable is high, and leaves the enables and write addresses unmatched
so that each stand-in register is proved with its enable and address logic.
The proof closes, and its cost through the runner is given in Ilsan-VDSP
Verification, section 5.5.

Times in the two tables below are wall-clock seconds on a shared machine,
measured without the start from the fault-free objects of Ilsan-VDSP
Verification, section 5.2. A unit row's time covers the testbench build and
the run, and a top-level row's time covers the selected test alone on a
testbench already built with the fault. The cost of a top-level row with
its build is given in Ilsan-VDSP Verification, section 5.3.

The inversion rows of the first draw (m48, m55, m62, m72 and m73) are
applied at the lines of ``ils_mmse_inv`` that hold their text, and all five
are killed, as listed below.

.. table:: Inversion rows of the first draw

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
killed each one.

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
   m85 ``ils_mmse_inv_file``     datapath ``test-mmse-inv``               89       survives, proved equivalent by eqy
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
the targets ``formal-mmse-stream`` and ``formal-mmse-apply`` (section 4.4). Each harness instantiates the product RTL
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
and a read within one, the response times of the Ilsan-MMSE Interface
Specification, section 9.1. A change that adds a cycle to either channel
fails the proof.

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

4.4 Apply unit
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
packet whose TUSER, length or TLAST disagrees with its set or at an RES out
of range, and starts again at the next reset.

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

The flow checker keeps 16 sets in its tables and asserts how far apart its
set counts can run, as listed below. These spans have no proof twin.

.. table:: Flow checker set spans

   ======================= ============ ========================================================
   Assertion               Span (sets)  Limit
   ======================= ============ ========================================================
   ``a_commit_span``       2            Completed sample packets ahead of the commits, held in
                                        the two-entry sample slice
   ``a_commit_span``       2            Commits ahead of the completed sample packets, held in
                                        the two weight banks
   ``a_out_span``          4            Completed sample packets ahead of the last set sent
                                        in full, two in the slice and two closed sets still
                                        sending, which each hold one of the two record credits
   ======================= ============ ========================================================

Each span is reached by ``test-mmse-apply``.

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
longer runs. The beat proof has no induction. With helper invariants over
the output FIFO, the array pipeline and the record queues, none of yices,
bitwuzla and boolector decided the induction step within 400 s, so the
harness holds no such helpers.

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

5 Coverage
==========

5.1 Collection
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
top-level coverage model did not finish compiling within 28 minutes, nor
that of the apply coverage model within 17 minutes. At ``-O0`` they compiled
in 51 s and within the 71 s above. The plain apply time was measured with
every file at ``-O1``.

5.2 Code coverage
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
apply array.

5.3 Figures
-----------

The figures below were measured by ``.ci/run`` (``make test COVERAGE=1``
and then ``make coverage``) on a clean clone of the tree with the banked
inversion storage and the three-product apply array.

.. table:: MMSE code coverage

   ======== ============ ========= ========
   Figure   Points       Hit       Result
   ======== ============ ========= ========
   Lines    3,300        3,290     99.70 %
   Branches 676          669       98.96 %
   ======== ============ ========= ========

Every file reaches 100 % of its lines and branches except the six below.

.. table:: Code not hit

   ========================= ============ ============= ==============================================
   File                      Lines hit    Branches hit  Code not hit
   ========================= ============ ============= ==============================================
   ``ils_mmse_inv.sv``       198 of 199   78 of 78      Default arm of the output state
   ``ils_mmse_inv_file.sv``  75 of 76     11 of 12      One return of the entry banks' word function
                                                        (line 60)
   ``ils_mmse_inv_layer.sv`` 27 of 30     7 of 10       Three arms of the ordered compare: both values
                                                        zero, signs that differ, both values negative
   ``ils_ram_rf.sv``         17 of 19     5 of 6        Read of a word written at the same edge, which
                                                        the schedule never makes
   ``ils_sfu_round.sv``      49 of 52     14 of 14      Subnormal alignment of a reciprocal result
   ``ils_sfu_newton.sv``     119 of 119   36 of 38      Binary16 arms of the infinity and NaN results
   ========================= ============ ============= ==============================================

No exclusion is written for these lines yet. The reciprocal results of the
block may well never be subnormal, because the pivots stay below 2^61, but
this was not shown for every reciprocal operand, so those lines stay in the
figures.

6 Test plan
===========

6.1 Sampling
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

6.2 Cover points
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

6.3 Known bins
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

With the runs of 5.3, 195 of the 198 bins of the eleven covergroups were
hit, and the other three are the known bins above.

6.4 Tests for cover points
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

7 Not yet run
=============

A gate-level run of the block is not yet in place, and of its units the
Gram unit, the inversion and the weight stage have no formal proofs. The
inversion smoke testbench (``test-mmse-inv-smoke``) runs by hand only,
because ``test-mmse-inv`` covers the same cases against the model.
``make lint`` checks that the committed micro-op table matches its
generator.
