==================================
Ilsan-VDSP Verification
==================================

1 Formal proofs
===============

The proofs run with SymbiYosys on the two-lane configuration and are started
with ``make formal``. Each proof is one make target that fails when ``sby``
is missing, when a property fails or stays undecided, and when the final
status of a task cannot be read from its log.

1.1 Issue interlock
-------------------

The proof shows that ``ils_issue`` with ``LANES`` = 2 never issues a bundle
while a source that the bundle reads still has a write in flight, and that
writes to one register land in program order and in different cycles. It
covers the rules of section 8 of the Interface Specification for vector
registers, the accumulators of each compute slot, the lane offset, and the
scalar and address registers.

The harness ``ils_issue_formal`` instantiates the issue unit and its bound
checker ``ils_issue_checker``, and leaves every input of the issue unit free.
The checker queues each entry accepted from fetch and removes it when the
issue unit reports an issue. It decodes the issued bundle from the bundle
encoding of sections 3 to 6 of the Interface Specification and keeps, for
every register, the landing of its newest write with the latencies of
section 8.1 written as constants. Nothing is taken from the design's decode
or scoreboard, so a latency that is wrong in the design package is caught.
A dependent read is legal exactly at the latency of its producer, because
results are forwarded. Scalar and address registers have a latency of one
cycle, so their checks hold in any unit that issues at most one bundle per
cycle. They are kept so that a change of that latency is checked. The same
checker runs bound in the unit and top-level
Verilator tests with the properties as concurrent assertions.

The properties are listed below. The last three keep the harness honest
about which bundle issued.

.. table:: Issue interlock properties

   ======================== ===========================================================
   Property                 Holds in every cycle after reset
   ======================== ===========================================================
   ``a_operand_in_flight``  An issued bundle reads no register, accumulator or lane
                            offset whose newest write lands after the issue cycle
   ``a_write_landing``      Each write of an issued bundle lands strictly after the
                            newest earlier write to the same register
   ``a_write_once``         No issued bundle writes one register twice
   ``a_issue_defined``      No issued bundle holds an undefined opcode in any slot
   ``a_issue_tracked``      Every issue has a delivered entry behind it
   ``a_queue_room``         The issue unit holds at most three entries
   ``a_head_pc``            The reported head address is that of the oldest entry
   ======================== ===========================================================

Fetch entries, with any legal or illegal bundle, the run-control inputs, the
memory withhold and the semaphore counts are free. Only the assumptions below
constrain them.

.. table:: Issue interlock assumptions

   ===================== =========================================================
   Assumption            Reason
   ===================== =========================================================
   ``m_reset_first``     The core starts from reset. Reset may assert again at any
                         later cycle, and then the tracker clears as well.
   ``m_start_stopped``   START is accepted only in IDLE, DONE or FAULTED, where
                         issue is not enabled and nothing is in flight
                         (``issue_debug_busy`` low)
   ===================== =========================================================

The proof is unbounded. It uses the ``abc pdr`` engine, which needs no
depth and no helper invariants. A cover task with ``smtbmc`` and yices to a
depth of 20 cycles shows that a vector register, an accumulator and the lane
offset are each read exactly at the forwarding point, so the assumptions do
not rule out the dependent issues that the proof is about.

.. table:: Issue interlock run

   ======= ================== ========= ===============
   Task    Engine             Bound     Run time
   ======= ================== ========= ===============
   prove   abc pdr            unbounded 230 s
   cover   smtbmc yices       20 cycles 100 s
   ======= ================== ========= ===============

The run times were measured on one core each, and ``make formal-issue`` runs
both tasks side by side. The prove task has a time limit of 420 s and the
cover task of 300 s, and a task that reaches its limit fails the target.
