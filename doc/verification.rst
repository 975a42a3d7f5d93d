===============================
Ilsan-VDSP Verification
===============================

1 Formal proofs
===============

The proofs run with SymbiYosys on the two-lane build (``LANES`` = 2,
``DMEM_WORDS`` = 256, ``AXI_DATA_W`` = 128, ``DMEM_MACRO`` = 0) and are
started by ``make formal``. Each harness instantiates the product RTL
unchanged and states its properties as immediate assertions over harness
state, because ``read_slang`` accepts no SVA sequences.

Every property of the grant bound proof is also a concurrent assertion in
``ils_bank_arb_checker``. Of the slave proofs, the handshake holds, the
response order by id and length and the rule that no response comes without
its request are concurrent assertions in ``ils_axi_slave_checker``. The
per-beat properties (one write of the tagged beat at its place before its
BRESP, read data of the right address) exist only in the formal harness, and
the AXI4 unit testbench checks memory contents through its own model. Both
checkers are bound in the AXI4 unit testbench (``make test-axi``) only, and
not in the top-level testbench.

A proof target fails when ``sby`` is missing, when a property fails, when the
engine returns no decision, or when the status of the run cannot be read. The
proofs and their results are listed below. Run times are wall-clock times of
one run of ``make -j3 formal-axi`` on a shared, heavily loaded machine.

.. table:: AXI4 proofs

   ========================== ============ ============ =================== ========
   Target                     Property     Engine       Depth               Time
   ========================== ============ ============ =================== ========
   ``formal-axi-arb_grant``   Grant bound  abc pdr      unbounded           21 s
   ``formal-axi-slave_write`` Write beats  abc bmc3     10 cycles (bounded) 97 s
   ``formal-axi-slave_read``  Read order   abc bmc3     12 cycles (bounded) 86 s
   ========================== ============ ============ =================== ========

The three proofs ran in parallel in 101 s of wall-clock time with a load
average near 70 on eight cores. One further run at depths 11 and 13 also
passed and took 9 minutes under the same load, which is over the budget.

1.1 Grant bound
---------------

A host beat that waits at the sub-bank arbiter is granted no later than its
sixteenth waiting cycle. The proof also shows that the issue withhold is
raised exactly while a beat has waited 8 cycles or more, that a beat is never
granted on a sub-bank that the core claims in a lane the beat covers, that a
read and a write beat are never granted on one sub-bank of one lane, and that
each sub-bank port serves one access per cycle.

The harness ``ils_arb_formal`` holds ``ils_bank_arb`` and one ``ils_dmem``
per lane. The head write and read beats of the slave and the core claims of
each lane are free inputs, so any beat stream and any legal program are
covered. The harness counts the waiting cycles of each beat itself.

.. table:: Grant bound assumptions

   ==================================================== ===================================================================
   Assumption                                           Reason
   ==================================================== ===================================================================
   Reset in the first cycle only                        Transactions outstanding at reset are lost (section 2.2)
   An offered beat stays offered and unchanged          Guaranteed by the slave and proved in 1.2 and 1.3
   At most one sub-bank claim per lane and cycle        One bundle issues per cycle with one load-store operation
   No claim three cycles after a cycle with withhold    A bundle issued in cycle t claims its sub-bank in t+3 (architecture
                                                        section 3), and a memory bundle does not issue while a beat has
                                                        waited 8 cycles or more (sections 8.2 and 11.3)
   ==================================================== ===================================================================

Only a beat that can proceed takes part in arbitration. The slave offers a
read beat only with a place in the read buffer and a write beat only with its
data present, so a beat held back by RREADY or by missing write data is not
a waiting beat at the arbiter. That side of the rule is covered by the slave
proofs, where RREADY is free and no read data may be lost.

The engine is abc pdr, so the bound holds in every reachable state. The
longest wait found when the bound is tightened is 12 cycles: 8 cycles before
the withhold, 3 cycles of claims from bundles already issued, and one cycle
lost to a read and write contest.

1.2 Write beats
---------------

Every write beat accepted on the W channel reaches the sub-bank write port
exactly once, at the row, sub-bank and 32-bit halves that its address and
strobes give, and before the BRESP of its burst is presented. Its BRESP
carries the burst's AWID, DECERR outside the memory map, and SLVERR when a
32-bit unit of the beat is only partly strobed. BVALID is held with a stable
payload until BREADY, no response is sent before the address and the last
data beat of its burst, and a beat offered to the arbiter is held unchanged
until it is taken.

The harness ``ils_slave_formal`` holds ``ils_axi_slave`` and
``ils_bank_arb``, with a stand-in for data memory that returns, one cycle
after each read, a word naming its lane, row and sub-bank. One write beat per
run is tagged by a free choice at its W handshake. The tagged beat carries a
distinct pattern in each 32-bit unit and every other beat carries zero, so a
lost, repeated or misplaced beat shows up at the sub-bank port. A counter of
finished write bursts that are still unanswered finds the BRESP of the tagged
burst, because responses come in request order.

.. table:: Slave assumptions

   ==================================================== ===================================================================
   Assumption                                           Reason
   ==================================================== ===================================================================
   Reset in the first cycle only                        Transactions outstanding at reset are lost (section 2.2)
   VALID held until READY with a stable payload         AXI4 master rule
   Bursts are legal: no reserved type, no wider than    AXI4 master rules. The proof covers every length, size and type
   the bus, WRAP aligned with 2, 4, 8 or 16 beats,      the slave accepts (section 11.2)
   FIXED up to 16 beats, INCR within 4 KiB
   WLAST on beat AWLEN, with write data allowed ahead   AXI4 master rule. A ledger of open bursts ties each data burst to
   of its address                                       its address in either order
   Tagged strobes only on the beat's byte lanes         AXI4 master rule
   Write data other than the tagged beat is zero        The slave is taken to pass write data through without acting on
                                                        its value. This data independence is not proved here
   Core claims as in the grant bound proof              Legal program
   ==================================================== ===================================================================

RREADY, BREADY, the program-memory enable, the program-memory read data and
all other AXI4 inputs are free.

The engine is abc bmc3 from reset. abc pdr did not close on the whole slave
within the run-time budget, so the proof is bounded at the depth in the
table above. Within it, a single-beat burst completes from address to
response with room for earlier bursts, but long bursts are covered only in
part.

1.3 Read order
--------------

Read data returns in request order. Each beat of a read burst carries the
burst's ARID, RLAST exactly on beat ARLEN, the data of its own address in the
byte lanes that the beat carries, OKAY in data memory, and DECERR with zero
data outside the memory map. RVALID is held with a stable payload until
RREADY, no read data is sent without an open read, and a read beat offered to
the arbiter is held unchanged until it is taken.

The harness and assumptions are those of 1.2. One read burst per run is
tagged by a free choice at its AR handshake, and the number of read bursts
accepted before it and not yet ended with RLAST is counted down to find its
beats. Because RREADY is free and the stand-in memory returns data in a
fixed cycle, a read beat offered without a place in the read buffer would
lose data and fail the proof.

The engine is abc bmc3 from reset, bounded at the depth in the table above,
for the reason given in 1.2.

1.4 Planted faults
------------------

Each proof was run once against a copy of the RTL with one planted fault, as
listed below, and failed as expected. The slave faults sit in a wrapper
around a renamed copy of ``ils_axi_slave`` at its arbiter ports. abc bmc3
reports the failing frame, and the failing assertion was named by a rerun
with smtbmc, because the witness conversion of this tool version fails on
the abc trace.

.. table:: Planted faults

   ======================== ============================================================ ====================================
   Proof                    Fault                                                        Result
   ======================== ============================================================ ====================================
   Grant bound              Package wait limit of 9 instead of 8                         Withhold assertion fails, step 9
   Write beats              Write beats to row 0, sub-bank 1 dropped before the arbiter  Write count at BRESP fails, step 8
                            while the slave is told they were written
   Read order               Read data of row 3 replaced by the previous read's data      Read data assertion fails, step 8
   ======================== ============================================================ ====================================
