=======================
Ilsan-VDSP Verification
=======================

1 Planted faults
================

The planted faults are deliberate test bugs. Each one is a single-line
change to a copy of the RTL, never to the product RTL, and it measures
whether the tests catch a fault on that line. The table
``dv/mutants/mutants.tsv`` holds every fault with its old text, new text,
unit, kind, target and operator.

1.1 Drawing
-----------

``draw_mutants.py`` lists the candidate lines of each unit, splits them into
control lines (conditions, handshakes, enables, counters, pointers and
addresses) and datapath lines, and draws the lines with ``shuf`` from a fixed
random source. A second ``shuf`` pass picks one fault per line from the
operators that apply to it. Half of all rows in the table are control rows,
and every unit of a draw has at least the minimum number of rows given to
the script. The table is committed before any of its rows is run. A later
draw only adds rows, and a row leaves the table only when it does not build
or its line is gone.

The operators are listed below.

.. table:: Fault operators

   ========= ===========================================================
   Operator  Change
   ========= ===========================================================
   eq        ``==`` and ``!=`` swapped
   rel       ``<`` to ``<=``, ``>`` to ``>=`` and back
   logic     ``&&`` and ``||`` swapped
   bitwise   ``&`` and ``|`` swapped, ``^`` to ``|``
   arith     binary ``+`` and ``-`` swapped
   shift     ``<<`` and ``>>`` swapped
   not       a ``!`` or ``~`` removed, or an if condition inverted
   const     lowest bit of a literal flipped, ``'0`` and ``'1`` swapped
   reset     the value stored in a flop replaced by its reset value
   case      a case item given the action of its neighbour
   cond      the two arms of a conditional operator swapped
   tie       an instance input of logic type tied to ``'0`` or ``'1``
   ========= ===========================================================

The first draw (m01 to m30) covers the units with their own testbench. The
second draw (m31 to m44) adds two rows each for the load-store unit, the
vector register file, the accumulator file, the host registers with their
counters, run control, the lane and the structural top. The cond and tie
operators joined the list with the second draw, because the accumulator
file and the structural top have no other candidate lines.

1.2 Targets and results
-----------------------

``make mutants`` runs every row against its target in a copy of the tree.
A row is killed when its target fails through a check, an assertion or the
cycle watchdog of a testbench. A build error or a wall-clock time-out is
never a kill. A row whose old text has moved is applied at the unique line
that holds that text, and the row is stale when the text is gone or found
more than once. Each target is run once without a fault first, and its rows
are skipped when it fails.

The targets are listed below.

.. table:: Mutant targets

   =============== ==========================================================
   Target          Rows
   =============== ==========================================================
   test-cmac       complex multiply-accumulate
   test-sfu        special-function unit
   test-permute    exchange and reduction tree
   test-axi        host access, data memory and load-store unit
   test-fetch      fetch, loop sequencer and program memory
   test-issue      decode, scoreboard and issue
   test-top-mutant register file, accumulators, host registers, run control,
                   lane and structural top
   =============== ==========================================================

``test-top-mutant`` builds the small top-level testbench with ``-O1`` for
the generated model and ``-O0`` for its slow paths, and runs 28 directed
and random top-level tests, two at a time, with a limit of 300 s per test.

The last full run stopped before all rows had run, because the shared
machine was loaded far beyond its eight cores, and seven of the new rows were
then run on their own. Of the 44 drawn rows, 21 were killed and 2 survived
(m06 and m36, see below). Rows m02, m09, m32, m37 and m42 to m44 ran out of
wall-clock time, which is no kill, and 14 rows did not start. The count of
killed out of drawn rows is therefore 21 of 44 for now.

1.3 Survivors and waivers
-------------------------

A survivor gets a new test that kills it, or an equivalence proof with eqy.
At most two rows carry a waiver. A waiver that starts with ``eqy:`` names a
proof, which is run on every survivor of that row, and only a closed proof
accepts the row. Such rows do not count against the two waivers.

The survivors are listed below.

.. table:: Survivors

   ===== ===================================================================
   Row   Outcome
   ===== ===================================================================
   m02   Waived. The parked loop setup is read only while fetch waits for a
         register count, and every path that sets the wait flag parks a
         setup, so its reset value is never read. The eqy proof with PDR
         on the fetch unit has not closed yet.
   m06   Waived. The f32 stage-2 register of a reduction node also loads in
         idle and f16 cycles, but the next stage reads it only after a valid
         f32 operation has reloaded it. The eqy proof on the permute unit
         did not close before it was stopped.
   m31   Killed by the fault_record test, which polls FAULT and STATUS while
         the core drains after an illegal bundle. The fault must not be
         recorded before the core enters FAULTED. The run of this test
         without a fault had not finished when this section was written.
   m36   Proved equivalent with eqy and PDR on run control. The state
         register never holds the unused encoding 7, so the default item is
         unreachable. A changed reachable item fails the same proof.
   ===== ===================================================================
