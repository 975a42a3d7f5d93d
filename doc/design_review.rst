==========================
Ilsan-VDSP Design Review
==========================

1 Findings
==========

The plan was reviewed twice before the RTL was written, by reviewers who had
only the requirements and the plan. Each finding below gives the failing
case, its severity, the fix taken into the specification and the test or run
that covers it. A test named here exists in the repository unless the entry
says otherwise.

.. table:: Review findings

   == ================================================================ ======== ================================================================ ==============================================
   #  Failing case                                                     Severity Fix                                                              Covered by
   == ================================================================ ======== ================================================================ ==============================================
   1  Reciprocal "within 1 ulp" allowed several results, so a model    high     The special-function algorithm is defined to the bit. Accuracy   ``test-sfu`` (bit exact, specials, 1 ulp)
      could not match the RTL bit for bit (1/3 as 0x3EAAAAAB or                 is checked separately against float64.
      0x3EAAAAAA).
   2  A step onto the program-end bundle left the core halted with     high     Program end and faults take priority, pending halt or step is   Not built yet: run-control directed tests
      later bundles queued, and resume issued them. Halt in the cycle           dropped, the fetch queue is discarded, only START leaves DONE
      of program end did the same.                                              or FAULTED.
   3  A reciprocal to v4 landing at cycle 10 and a later load to v4    high     A bundle stalls while its write would land at or before an      ``test-top-small`` random programs with dense
      also landing at cycle 10 passed the "lands before" rule.                  earlier write to the same register. Load-store results have one  write-after-write, scoreboarded per register
                                                                                fixed latency.
   4  BRESP on acceptance let the host post a semaphore before its     high     BRESP after every beat is in the sub-banks. A core post waits   ``test-axi`` BRESP ordering; semaphore tests
      data reached the sub-bank. A post beside a store took effect              ``SEM_POST_DELAY`` cycles, until its stores have landed.         not built yet
      first.
   5  Flags of operations with different latencies reach the sticky   medium   Flag contributions are compared per operation, tagged with its  ``test-top-small`` random programs
      register out of bundle order.                                             bundle, and the sticky register at completion.
   6  Add and move built from the multiply-accumulate with constants  medium   Add and subtract skip the products, and moves are bit-exact      ``test-cmac`` directed specials
      gave NaN for (1 + inf i) + (2 + 3i) and lost -0 and NaN payloads.         copies at the result stage.
   7  A full read buffer with RREADY low stalled the core or blocked  medium   Only a beat that can proceed takes part in arbitration and its  ``test-axi`` RREADY-low run with the 16-cycle
      write beats, breaking the 16-cycle bound.                                 wait counter runs only then.                                     assertion
   8  A lane-offset write followed by a load that uses it read the    medium   The lane offset is a scoreboarded source.                        ``test-top-small`` lane-offset directed test
      old offset.
   9  Pointer 7 in a ring of 8 with a post-increment of 7 and a loop  medium   Steps are summed and wrapped once by one length.                 ``test-top-small`` ring-edge directed test
      advance of 7 in one bundle gave 13.
   10 Loop setup executed at issue cost cycles on every outer pass.    medium   Fetch predecodes loop setup, and an immediate count costs no    ``test-fetch`` and ``test-top-small`` nested
                                                                                cycle.                                                           loop cycle count
   11 The read-channel load, compute count, chain length and           low      Figures corrected, read buffer sized to the round trip, layout  Not built yet: kernel throughput run
      initiation interval were understated, and a reduced build for             unit by unit.
      layout was not feasible.
   12 A zero-count inner loop whose end is also the outer loop's end   medium   A zero-count skip evaluates every enclosing loop that ends on    ``test-fetch``, ``test-top-small`` zero-count
      skipped the outer end event, losing passes and advances.                  the skipped bundle, innermost first, with their advances on the  shared-end test
                                                                                setup bundle.
   13 An illegal bundle after a stalled program end could cancel the  high     A fault is a tag on its bundle, taken only when that bundle      ``test-top-small`` stalled-end directed test
      program end and its last store.                                           would issue, and dropped if an older program end stops first.
   14 Reset in mid-write can corrupt an unrelated memory word, while   medium   Any reset leaves data and program memory undefined, and the host ``test-top-small`` reset test reloads memory;
      the plan implied that memory was retained.                                must reload them. Simulation models scramble memory on reset.    memory models scramble on reset
   15 A halted program could not be abandoned, and START while halted  medium   ABORT leads from HALTED to IDLE, and START is ignored while      ``test-top-small`` halt and abort test
      was undefined.                                                            halted or running.
   16 The permute unit and the lane load-store datapath were missing   low      Both are added to the layout list of the physical plan.          Not built yet: layout runs
      from the layout list.
   == ================================================================ ======== ================================================================ ==============================================
