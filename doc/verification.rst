================================
Ilsan-VDSP Verification
================================

1 Test structure
================

1.1 Unit testbenches
--------------------

Each unit has its own testbench that drives the unit's ports and compares
its outputs with an independent reference. The testbenches are listed below.

.. table:: Unit testbenches

   ================= ================ =====================================================================
   Make target       Unit             Reference and stimulus
   ================= ================ =====================================================================
   ``test-cmac``     Complex MAC      Vectors from SoftFloat in both formats, with special values
   ``test-sfu``      Special function Bit-exact Python model of the algorithm in the interface
                                      specification, every binary16 input and 10^6 random binary32 inputs
   ``test-permute``  Permute unit     Generated broadcast, butterfly and reduction vectors at 2, 4 and 16
                                      lanes, and one collision that the bound checker must report
   ``test-axi``      Host access      AXI4 master with a memory model against the slave, arbiter and data
                                      memory of every build, and the load-store datapath against a cycle
                                      model
   ``test-fetch``    Fetch and host   Bundle-sequence model of fetch and loops at both AXI4 widths, and the
                                      register block with run control at 4 and 16 lanes, and the meeting
                                      tests of section 3.5
   ``test-issue``    Decode and issue Directed and random bundles at 2, 4 and 16 lanes
   ================= ================ =====================================================================

Every bound checker of the RTL ends with the ``bind`` statement that places
it in its unit, so it runs in the unit testbench of that unit and in every
top-level test, and an assertion failure fails the run. The issue unit
carries two checkers. ``ils_issue_checker`` holds the landing tracker and the
interlock properties that the proof in 4.5 shares, and
``ils_issue_dist_checker`` holds the shadow landing model rebuilt from the
distribution bus with the fetch handshake, run-control and distribution
assertions. The complex MAC checker ``ils_cmac_checker`` binds to every
complex MAC unit of every lane.

1.2 Top-level testbench
-----------------------

The top-level testbench instantiates ``ils_vdsp`` in the small and the large
build and drives it only through its AXI4 and AXI4-Lite ports. A test loads
program and data memory through AXI4, starts the core through the
registers and waits for the interrupt. The same program runs on the
instruction-level reference model, which is written from the interface
specification and shares no code with the RTL.

Bound monitors record the issued bundles with their program counters, every
register-file and accumulator write, every flag contribution and every
data-memory access of the core. The scoreboard then compares the issue
order, each write value and its landing cycle against the issue cycle and
latency, the sticky flags, the semaphores, the counters, the final state and
the whole data memory with the model. Host port rules (responses held until
taken, quiet ports during reset) are checked by the bound checker
``ils_tb_host_checker``.

Section 2.2 of the Interface Specification releases reset through a
two-stage synchronizer and makes the first cycle after the synchronized
reset ends a normal cycle. With ``rst_n`` released between two rising edges,
the synchronized reset ends at the second rising edge after the release and
a request held from the release is taken at the third. The host checker
keeps its own copy of the synchronizer and requires, with
``a_axi_ready_after_reset`` and ``a_axil_ready_after_reset``, that AWREADY,
WREADY and ARREADY of both ports are high in that first cycle. A reset
leaves both ports idle, because transactions outstanding at reset are lost.

1.3 Tests
---------

Directed tests cover loops, address rings, lane offsets, special values,
faults, run control, breakpoints, semaphores, AXI4 contention, strobes and
reset under traffic. Random tests run programs from the constrained-random
generator with a chosen share of dependent bundles, with or without random
AXI4 traffic to the part of data memory that the program leaves alone.
The traffic mixes INCR, WRAP and FIXED bursts of every size and is checked
against the testbench's image of data memory. INCR bursts have 1 to 16
beats, except that one narrow INCR burst in ten is drawn with 17 to 256
beats, as far as its region and its 4 KiB page allow. The kernel test runs
the MMSE inversion kernel on 1,024 matrices and checks its accuracy. The
test lists are in the top-level testbench makefile, one run per test and
seed.

Section 9.1 of the Interface Specification gives an illegal encoding
priority over loop depth and loop nesting. ``fault_priority`` runs three
illegal ``LOOP`` bundles that would also fault on one of these, each after a
reset, and requires the illegal cause and the bundle address in ``FAULT``.

``reset_traffic`` and ``reset_burst`` present requests at the reset release
and count rising edges from it. The first handshake of each request channel
must fall exactly on the third edge, as given in 1.2. ``reset_traffic``
checks AXI4 AW, W and AR and the AXI4-Lite AR channel, and ``reset_burst``
checks AXI4 AW, W and AR and the AXI4-Lite AW and W channels, after a reset
that cut a write and a read burst part way through.

Before a release, the random tests and the seeded traffic tests are also
run on many more seeds than CI uses. ``make soak-top-small`` and
``make soak-top-large`` run them on the CI build of the testbench, with
assertions on, through the same run script. Each entry of ``SOAK_SEEDS``
names a test and a seed range (``random:201:500``), and the default ranges
are random seeds 5 to 200, random_quiet seeds 102 to 160 and seeds 2 to 20
of each traffic test on the small build, and random seeds 5 to 30 on the
large build. The traffic tests are axi_contention, axi_long_incr,
axi_strobes, rready_low, axi_decerr, pmem_running, reset_traffic,
reset_burst, semaphore_host, sem_order, sem_data, sem_race, interrupts and
stream.

The soak runs for this release are listed below, with the number of runs
at a time (``TB_JOBS``) on the shared machine. No run reported a mismatch
with the reference model, an assertion failure or a watchdog stop.

.. table:: Soak runs

   ====== ================================================= ==== ===== ====== ====== =======
   Build  ``SOAK_SEEDS``                                    Jobs Runs  Passed Failed Wall
   ====== ================================================= ==== ===== ====== ====== =======
   small  default                                           2    521   521    0      775 s
   small  random 201 to 500, random_quiet 161 to 300,       1    600   600    0      708 s
          eight traffic tests 21 to 40
   small  random 501 to 900, random_quiet 301 to 450,       1    660   660    0      1,117 s
          five traffic tests 21 to 40, stream 21 to 30
   small  random 901 to 1200, random_quiet 451 to 550       1    400   400    0      325 s
   small  random 1201 to 1700, random_quiet 551 to 700      2    650   650    0      707 s
   large  default                                           2    26    26     0      389 s
   large  random 31 to 60                                   2    30    30     0      130 s
   large  random 61 to 120                                  2    60    60     0      251 s
   ====== ================================================= ==== ===== ====== ====== =======

The second small run covers axi_contention, axi_long_incr, axi_strobes,
rready_low, reset_traffic, reset_burst, sem_race and interrupts, and the
third covers the other five traffic tests and stream. The wall times leave
out the builds, which took 242 s for the small testbench and 1,316 s for
the large one at ``TB_BUILD_JOBS=2``. The runs were made on RTL in which
the AXI4 slave held the host request register of program memory and the
AXI4 ready flags were low in the first cycle after reset.

1.4 Lint
--------

``make lint`` runs Verilator (``--lint-only -Wall``) and slang (``-Werror``)
on the large, small and two-lane builds, first on the design alone and then
on the design with every bound checker. The checkers are linted inside the
design, so that their binds resolve, and the set is the checker file list
together with any ``rtl/*_checker.sv`` file left out of it. A warning from
either tool fails its target. The targets are listed below.

.. table:: Lint targets

   ==================================== ============================================
   Target                               Sources
   ==================================== ============================================
   ``lint-verilator-<build>``           Design file list
   ``lint-slang-<build>``               Design file list
   ``lint-checkers-verilator-<build>``  Design file list and bound checkers
   ``lint-checkers-slang-<build>``      Design file list and bound checkers
   ==================================== ============================================

The builds are ``large``, ``small`` and ``formal``. The checkers need no
waiver file at the top level. Their few inline waivers of unused signals
each carry a reason. The unit lint targets, which lint each unit alone,
keep their own waiver files.

On the shared eight-core machine at a load average near 20, ``make -j2
lint`` took 740 s of wall-clock time. The Verilator lint of the large build
with the checkers took 565 s of it, of which 144 s was CPU time.

2 Coverage
==========

2.1 Collection
--------------

``make test COVERAGE=1`` builds every unit testbench and the top-level
testbench of both builds with Verilator line, branch and user coverage, in
object folders of their own (suffix ``_coverage``), and each run writes its
own data file to ``$(BUILD)/coverage/``. The top-level test lists are the
same with and without coverage. ``make coverage`` merges the files of every
expected run with ``verilator_coverage`` and checks the figures below. When
the folder holds no data it first runs ``make test COVERAGE=1``. The target
fails when an expected data file is missing or cannot be parsed, when a
figure is below its minimum, or when a cover point of the test plan is not
hit and not listed as known. CI runs ``make test COVERAGE=1`` followed by
``make coverage``, so every test runs once.

The figures and bins in this document are those of the core's runs,
checked by ``make coverage-core``. The runs of the MMSE block are checked
separately by ``make coverage-mmse`` (Ilsan-MMSE Verification, section 5),
and ``make coverage`` runs both checks and fails when either fails.

Line points are kept out of testbench code, while covergroups in the
testbench are recorded. The reference model checks (``test-model``,
``test-kernel-model`` and ``test-stream-model``) run no RTL and are built
without coverage.

The coverage model of the large build is the largest C++ compile of the
project. Verilator emits separate evaluation code for each of the 16 lanes,
so the model holds 396 MB of C++ in 657 files. Nearly half of it (188 MB)
is settle code that runs once at time zero. The top-level builds use the options
below, with and without coverage.

.. table:: Top-level build options

   ================================ ================= ===========================================
   Option                           Value             Reason
   ================================ ================= ===========================================
   ``OPT_FAST``                     ``-O1``           Evaluation code, run every cycle
   ``OPT_SLOW``                     ``-O0``           Constructors, settle code and coverage
                                                      point tables, run once
   ``OPT_GLOBAL``                   ``-O1``           Verilator run-time library
   ``TB_BUILD_JOBS``                number of cores   Verilation threads and C++ jobs of one
                                                      model
   ``TB_BUILD_JOBS_large_coverage`` ``TB_BUILD_JOBS`` The same for the large coverage model
   ================================ ================= ===========================================

Compile times of single files of the large coverage model are given below.
They were measured with one compiler at a time on the shared eight-core
machine at a load average between 22 and 30, and are user plus system
CPU time. Verilating the model took 240 s of wall-clock time with four
threads under the same load.

.. table:: Compile time of one file

   ================================= ======= ========== ==========
   File                              Size    ``-O1``    ``-O0``
   ================================= ======= ========== ==========
   Lane evaluation code              1.6 MB  16 s       9 s
   Lane settle code                  1.8 MB  311 s      15 s
   ================================= ======= ========== ==========

The settle code compiles 20 times faster at ``-O0`` and runs only once,
so no optimization is asked for it. With these options a complete build of
the large coverage model took 919 s of wall-clock time with six jobs at a
load average near 13, of which 750 s was the C++ compile. Its 25 test runs
then took 8 minutes with four at a time.

2.2 Code coverage
-----------------

The figures are taken over every file in ``rtl/`` and merged over all unit
and top-level runs of both builds. A source line counts as hit when any
statement block that covers it ran. The branches are the arms of ``if`` and
``else`` and of the conditional operator that Verilator records, and case
items count as lines. The minimums are given below.

.. table:: Code coverage minimums

   ======== ======= ======================
   Figure   Minimum Printed by
   ======== ======= ======================
   Lines    90 %    ``coverage: lines``
   Branches 90 %    ``coverage: branches``
   ======== ======= ======================

Code is left out of the figures only with a reason. The exclusions below
are listed with their reasons in the coverage exclusion list of the
verification folder, which the check reads.

.. table:: Code exclusions

   ======================= ==================================================================
   Files                   Reason
   ======================= ==================================================================
   ``rtl/*_checker.sv``    Bound assertion checkers, not synthesized. Their failure arms run
                           only on a design fault.
   ``rtl/ils_sfu_seed.sv`` Generated constant table, compared entry by entry with its
                           generator by ``test-sfu``
   ======================= ==================================================================

Code that the runs show to be unreachable is removed from the RTL rather
than excluded.

3 Test plan
===========

3.1 Sampling
------------

The covergroups sit in a module bound to ``ils_vdsp`` in the coverage
builds of the top-level testbench. They sample only what the testbench
sees: the issued-bundle trace with its program counters, the program image
rebuilt from the AXI4 writes that were answered OKAY, the AXI4 ports, the
AXI4-Lite register accesses and the register writes recorded by the bound
monitors. No RTL signal is read.

Verilator returns zero from ``get_coverage()``, so ``make coverage`` reads
the bin counts from the merged data file. Every bin of every covergroup
named in the table below must be hit, except the bins listed as known with
their reason in the coverage exclusion list.

A distance is counted in issued bundles, where 0 is the same bundle. A
write lands with or before an earlier write to one register when its
distance plus its latency is equal to or less than the earlier write's
latency. The run state of a command is the state last read from STATUS,
advanced by the commands accepted since. After the interrupt rises, the
state is unknown until STATUS is read again, and commands are not sampled.
A stall is a gap of more than one cycle before an issued bundle with no
host command in it.

3.2 Cover points
----------------

The cover points and the covergroups that hit them are listed below.

.. table:: Cover points

   ========================================== ============================ ============================================================
   Cover point                                Covergroups                  Bins
   ========================================== ============================ ============================================================
   Every opcode in each slot where it is      ``cg_opcode``                11 scalar, 8 load-store, 6 compute slot 0 and 14 compute
   legal                                                                   slot 1 opcodes, NOP included
   Producer and consumer latency classes at   ``cg_hazard_load_store``,    Consumer class (load-store, compute, special function,
   issue distance 0 to the producer latency   ``cg_hazard_compute``,       exchange, reduction) x distance 0 to 4, 8, 10, 4 and 14
                                              ``cg_hazard_special``,
                                              ``cg_hazard_exchange``,
                                              ``cg_hazard_reduction``
   Write landing with or before an earlier    ``cg_write_order``           Same cycle or earlier x vector register or accumulator
   write to one register
   Fault causes                               ``cg_fault``                 Illegal, loop depth, loop nesting, fetch end, read from FAULT
   Loop nesting and counts                    ``cg_loop``                  Depth 1 to 3 x count 0, 1 and more
   Shared loop ends                           ``cg_loop_end``              Two or three loops ending on one bundle, and a zero count
                                                                           whose end is the enclosing loop's end
   Stalls at the end of loops and programs    ``cg_stall``                 Loop-end bundle, ``END`` bundle, bundle 2,047
   Address modes with modulo wrap             ``cg_address``               Offset, post-increment, step x no wrap, wrap past the end,
                                                                           wrap below the base
   AXI4 bursts                                ``cg_axi_read_incr``,        Size (byte, half, word, wider, full width) x length (1, 2 to
                                              ``cg_axi_read_fixed``,       4, 5 to 16, 17 to 256 beats) per direction and burst type.
                                              ``cg_axi_read_wrap``,        Writes start at word size, FIXED and WRAP stop at 16 beats
                                              ``cg_axi_write_incr``,       and WRAP starts at 2
                                              ``cg_axi_write_fixed``,
                                              ``cg_axi_write_wrap``
   AXI4 bursts meeting core accesses          ``cg_axi_contention``        Read or write x burst type, when the core accessed a
                                                                           sub-bank and lane of the burst while it was outstanding
   RREADY and BREADY backpressure             ``cg_backpressure``          R or B held x core issuing or not
   Special-function input classes             ``cg_special_input``         ``RCP`` or ``RSQ`` x binary32 or binary16 x +0, -0, +inf,
                                                                           -inf, subnormal, quiet NaN, signaling NaN
   Q15 saturation of ``F2Q``                  ``cg_q15_saturation``        Binary32 or binary16 x +inf, -inf, NaN, +1.0, above +1.0,
                                                                           -1.0, below -1.0, per operand component
   Binary16 overflow while accumulating       ``cg_f16_overflow``          Binary16 ``MAC`` with ``acc_en`` and overflow, per compute
                                                                           slot
   Run-control commands in each run state     ``cg_run_control``           START, HALT, RESUME, STEP, ABORT x IDLE, RUNNING, HALTED,
                                                                           DONE, FAULTED
   ========================================== ============================ ============================================================

3.3 Known bins
--------------

A bin that no program can hit is listed as known, with its reason, in the
coverage exclusion list. The known bins are given below.

.. table:: Known bins

   ============================================= ============================================
   Bins                                          Reason
   ============================================= ============================================
   Distance 0 between special function,          These operations all use compute slot 1,
   exchange and reduction of different classes   which holds one operation per bundle
   (six bins)
   ============================================= ============================================

The coverage figures merge the unit tests and the top-level tests of both
builds.

3.4 Tests for cover points
--------------------------

Four top-level tests exist for cover points that the other tests leave
open or hit only by chance. They are listed below. All four run in the
small build, and ``axi_long_incr`` also runs in the large build.

.. table:: Cover point tests

   ===================== =====================================================================
   Test                  Content
   ===================== =====================================================================
   ``cover_pairs``       Every producer and consumer class at every distance up to the
                         producer latency, writes that land with or before an earlier
                         write, and every address mode wrapping past the end and below the
                         base of a ring
   ``cover_run_control`` Every command in every run state, each ignored command checked on
                         STATUS
   ``cover_edges``       Loop nests of depth 1 to 3 with counts 0, 1 and more and shared
                         ends, ``RCP`` and ``RSQ`` of every special input class in both
                         formats, ``F2Q`` of every class of ``cg_q15_saturation`` in
                         both formats together with the largest finite values and values
                         one unit in the last place inside +1.0 and -1.0, binary16
                         ``MAC`` overflow in both compute slots, and FIXED bursts of eight
                         beats at every size
   ``axi_long_incr``     INCR reads at every size below the bus width and INCR writes from
                         word size up, two of each with 17 to 256 beats (the longest that fits
                         its region and page, and one of random length), while the core loads
                         on every sub-bank and stores on sub-bank 0 in other rows. Each burst
                         must meet a core access on one of its sub-banks while it is
                         outstanding, and every burst is checked against the image of data
                         memory as in the random traffic
   ===================== =====================================================================

3.5 Requests that meet
----------------------

For two of the meeting requests in section 13 of the Interface
Specification, the ports of the core do not show whether the requests fell
in one cycle, so the top-level tests accept the outcome of either order.
These are a host ``SEM_ADD`` or ``SEM_SUB`` in the cycle in which the core
updates the same semaphore, and HALT in the cycle in which an ``END``
bundle issues. The checkers bound to the register block and run control
check the outcome of the meeting cycle itself in ``make test-fetch`` and in
every top-level test, as listed below.

.. table:: Meeting assertions and cover properties

   ======================== ======================== ==========================================================
   Item                     Checker                  Rule
   ======================== ======================== ==========================================================
   ``a_sem_next``           ``ils_csr_checker``      Each semaphore holds the exact sum of its previous value,
                                                     the host write and the ``SPOST`` and ``SWAIT`` updates
                                                     applied in the previous cycle, saturated to the range 0
                                                     to 0xFFFF
   ``a_sem_saturate_error`` ``ils_csr_checker``      A saturation of that sum sets the semaphore error bit
   ``a_sem_error_cause``    ``ils_csr_checker``      The semaphore error bit is set only by a saturation
   ``c_sem_meet``           ``ils_csr_checker``      Host and core update one semaphore in one cycle
   ``c_sem_meet_above``     ``ils_csr_checker``      The same, with an exact sum above 0xFFFF
   ``c_sem_meet_below``     ``ils_csr_checker``      The same, with an exact sum below zero
   ``a_halt_end_done``      ``ils_csr_run_checker``  HALT in the cycle an ``END`` issues ends in DONE
   ``a_halt_end_dropped``   ``ils_csr_run_checker``  After that HALT, HALTED is not reached before a new HALT,
                                                     breakpoint or step stop, also across START
   ``a_halt_end_restart``   ``ils_csr_run_checker``  The next START enables issue in its first cycle, unless
                                                     a breakpoint matches
   ``c_halt_meets_end``     ``ils_csr_run_checker``  HALT in the cycle an ``END`` issues
   ``c_halt_end_restart``   ``ils_csr_run_checker``  START after such a HALT
   ======================== ======================== ==========================================================

``ils_csr_checker`` computes the exact sum from the ports of the register
block alone. A host write counts as applied in the cycle before BVALID
rises, with the address, data and strobes that the checker copied at the
last AW and W handshakes. Verilator records the cover properties in the
coverage data, but ``make coverage`` checks only the covergroups of 3.2.

The host testbench of ``test-fetch`` forces both meetings in the tests
below. Its stand-in issue stage drives the core update in the cycle in
which the register block applies the host write, and holds the ``END``
bundle until the HALT pulse. Each test counts the meetings at the unit
ports, with the cycle of a host write taken from the write enable of the
register block, and fails when a case did not meet. The expected semaphore
values and error bits are the exact sums of section 12 of the Interface
Specification, written into the test case by case.

.. table:: Meeting tests of the host testbench

   ===================== ===================================================================
   Test                  Content
   ===================== ===================================================================
   ``semaphore_meeting`` Nine cases on each semaphore, each a host write together with an
                         ``SWAIT`` take, an ``SPOST`` or both. Two cases saturate above
                         0xFFFF and two below zero, two end at exactly 0xFFFF and zero,
                         in two a core update keeps a sum in range that the host write
                         alone would saturate, and three have all three updates (the two
                         widest sums and one sum in range). A run must count 36 meetings,
                         eight above 0xFFFF and eight below zero.
   ``halt_meets_end``    Four runs in which HALT meets the ``END`` bundle, each after a
                         random drain, then a run to DONE that must see no HALTED cycle.
                         A run must count four meetings.
   ===================== ===================================================================

4 Formal proofs
===============

The proofs run with SymbiYosys on the two-lane build (``LANES`` = 2,
``DMEM_WORDS`` = 256, ``AXI_DATA_W`` = 128, ``DMEM_MACRO`` = 0) and are
started by ``make formal``. Each harness instantiates the product RTL
unchanged and states its properties as immediate assertions over harness
state, because ``read_slang`` accepts no SVA sequences.

Every property of the grant bound proof is also a concurrent assertion in
``ils_bank_arb_checker``. Every assertion of the slave proofs except the
helper invariants listed in 4.6 has a concurrent twin in the slave checkers
(``ils_axi_slave_wr_checker`` and ``ils_axi_slave_rd_checker``) or in
``ils_bank_arb_checker``. The twins are listed in 4.6 as well. The checkers
bind themselves to the design, so they run in the AXI4 unit testbench
(``make test-axi``) and in every top-level test.

A proof target fails when ``sby`` is missing, when a property fails, when the
engine returns no decision, when the run reaches its time limit of 900 s, or
when the status of the run cannot be read. Each target prints its engine, its
bound and its run time with its result. The proofs and their results are
listed below. Run times are wall-clock times of one run of
``make formal-axi``, which runs the proofs one after another, on a shared
eight-core machine with a load average of five to seven.

.. table:: AXI4 proofs

   ================================== ============ ================= =================== ========
   Target                             Property     Engine            Depth               Time
   ================================== ============ ================= =================== ========
   ``formal-axi-arb_grant``           Grant bound  abc pdr           unbounded           < 1 s
   ``formal-axi-slave_write``         Write beats  smtbmc bitwuzla   unbounded           100 s
                                                                     (1-induction)
   ``formal-axi-slave_write_flow``    Write flow   smtbmc boolector  unbounded           < 1 s
                                                                     (1-induction)
   ``formal-axi-slave_read``          Read order   smtbmc bitwuzla   unbounded           6 s
                                                                     (1-induction)
   ``formal-axi-slave_read_flow``     Read flow    smtbmc boolector  unbounded           4 s
                                                                     (1-induction)
   ================================== ============ ================= =================== ========

The write beat and read order proofs close by k-induction at depth 1 over
their invariants, so no reset depth limits the bursts they cover.

The three slave harnesses share ``ils_slave_formal_bench.svh``, which is
included in the body of each. It holds the slave, the arbiter, the burst
arithmetic and the assumptions of a legal master and core common to all
slave proofs. The burst arithmetic gives the region of an address, whether
a burst is legal, the address and byte lanes of each beat and the queue
slot of each entry.

4.1 Grant bound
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
   An offered beat stays offered and unchanged          Guaranteed by the slave and proved in 4.2 and 4.3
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

4.2 Write beats
---------------

Every write beat that strobes a whole 32-bit unit of data memory reaches the
sub-bank write port once, in the cycle after the slave takes it, at the row,
sub-bank and halves that its address and strobes give, and with its data.
Other beats do not reach the port. The BRESP of its burst carries the AWID,
follows the beat out of the writes in flight and merges AWLEN+1 entries. It
is DECERR for a burst outside the memory map and for no other burst. It is no
milder than the response of the beat (SLVERR for a partly strobed unit or a
program-memory beat taken while host access is off). Because any beat can be
chosen, the OKAY or SLVERR of section 11.2 of the Interface Specification
follows. BVALID is held with a stable payload until BREADY, no BRESP is sent
without an open write address, and a beat offered to the arbiter is held
until it is taken.

The harness ``ils_slave_wr_formal`` follows one chosen write beat. Free
inputs, sampled once, choose it in one of two ways. A beat that arrives after
its address is chosen at the AW handshake by ``pick_burst``, with
``pick_beat`` its index in the burst. A beat that arrives ahead of its
address is chosen at the W handshake by ``pick_lead`` and joins whichever
later address covers it. A counter of the beats owed on W (AWLEN+1 for each
accepted address, less the W beats accepted) decides which case applies, so
no ledger of bursts is needed and WLAST is free. Small counters hold the
number of items ahead of the chosen beat in each stage (write data queue,
head beat, writes in flight) and ahead of its burst (write address queue,
burst sequencer, response queue). Only the chosen beat carries data, a
distinct pattern in each 32-bit unit, so a lost, repeated or misplaced beat
shows up at the sub-bank port.

The assumptions of the slave proofs are listed below.

.. table:: Slave assumptions

   ==================================================== ================ ==========================================================
   Assumption                                           Proofs           Reason
   ==================================================== ================ ==========================================================
   Reset in the first cycle only                        all              Transactions outstanding at reset are lost (section 2.2)
   Bursts are legal: no reserved type, no wider than    all              AXI4 master rules. The proofs cover every length, size
   the bus, WRAP aligned with 2, 4, 8 or 16 beats,                       and type the slave accepts (section 11.2)
   FIXED up to 16 beats, INCR within 4 KiB
   Core claims as in the grant bound proof              all              Legal program
   VALID held until READY with a stable payload         read, both flows AXI4 master rule. The write proof does without it, which
                                                                         only widens the set of masters
   Write data other than the chosen beat is zero        write            The slave is taken to pass write data through without
                                                                         acting on its value. This data independence is argued,
                                                                         not proved
   Choice of read beat constant after reset             read             Stands in for ``anyconst``, which ``read_slang`` ignores
   Chosen read burst has a beat ``pick_beat``           read             Only a beat that exists can be chosen
   ==================================================== ================ ==========================================================

WLAST, RREADY, BREADY, the program-memory enable and all other AXI4 inputs
are free in every slave proof. Memory read data is free in the write proof
and in the flow proofs.

The write beat proof closes by one step of induction. Its invariants restate
the write flow invariants below and add invariants that tie the counters of
the chosen beat to the queues. The beats owed equal the beats that the
active and queued bursts have still to build, less the beats in the write
data queue, and at each stage the slave's copy of the chosen beat (address,
id, halves, response, data) holds what the harness expects. Planted faults
in a copy of the RTL that make the proof fail are listed in 4.4.

The proof has these limits.

* It is a safety proof, so a slave that never answers passes.
* Only the two-lane build is proved.
* The owed-beat sums, the chain of ids and DECERR within a burst and the
  stage invariants of the writes in flight have no concurrent twin.

The proof ``formal-axi-slave_write_flow`` runs the harness
``ils_slave_formal`` with ``WRITE_FLOW`` defined. The harness holds the same
slave and arbiter without a chosen beat. The proof holds for every reachable
state and shows that BVALID is held with a stable payload until BREADY, that
no BRESP is sent without an open write address, and that a write beat
offered to the arbiter is held until it is taken. It closes by one step of
induction over the invariants below.

.. table:: Write flow invariants

   ============================================= ====================================================
   Invariant                                     Meaning
   ============================================= ====================================================
   Queue soundness                               The write address and write data queues, the
                                                 writes in flight and the response queue each have
                                                 a count no larger than their depth, with pointers
                                                 and flags matching the count
   Response credit                               Credits, the bursts started and not yet answered
                                                 and the response queue add up to the response
                                                 queue depth
   Open bursts                                   The last beats in flight and at the head, the burst
                                                 in the sequencer, the queued responses and the
                                                 queued addresses add up to the open write bursts
   Open tail                                     A burst with beats built but not its last beat is
                                                 in the sequencer
   ============================================= ====================================================

The concurrent twins of these invariants are listed in 4.6.

4.3 Read order
--------------

Read data returns in request order. A chosen read beat appears on R exactly
when every earlier burst and every earlier beat of its own burst has been
returned. It carries the burst's ARID, RLAST only when it is the last beat,
and no RLAST of its burst is sent before it. A data memory beat answers OKAY
with the data of its own address in the byte lanes that the beat carries. A
program memory beat answers OKAY and the data of its bundles when host
access was on as the slave took the beat, and SLVERR with zero data when it
was off. An unmapped beat answers DECERR with zero data. RVALID is held with
a stable payload until RREADY, no read data is sent without an open read,
and a read beat offered to the arbiter is held unchanged until it is taken.

The harness ``ils_slave_rd_formal`` follows one chosen beat. Two free inputs,
held constant by assumption from the first cycle after reset, choose a burst
by its count of AR handshakes since reset (``pick_burst``, 64 bits) and a
beat within it (``pick_beat``). On R the harness counts the earlier bursts
still open and the beats of the chosen burst already returned. Through the
slave it keeps the stage of the chosen beat (read address queue, burst
sequencer, head beat, reads in flight, read buffer, returned) and the number
of entries ahead of it in that stage. The data memory stand-in returns, one
cycle after each read, a word naming its lane, row and sub-bank. The program
memory stand-in returns a pattern naming each bundle two cycles after the
request. Because RREADY is free and the stand-ins return data in a fixed
cycle, a read beat offered without a place in the read buffer would lose
data and fail the proof.

The read order proof closes by one step of induction. Its invariants
restate the read flow invariants below and add invariants of the chosen
beat. The last beats ahead of the chosen beat count the earlier open bursts,
and the beats of its burst ahead of it plus those returned give its beat
number. At each stage the slave's copy of the chosen beat holds what the
harness expects. In the burst sequencer this is the sequencer state (id,
next address, beats remaining, size, type and wrap mask), and at the head it
is the whole head beat. Planted faults in a copy of the RTL that make the
proof fail are listed in 4.4.

The proof has these limits.

* It is a safety proof, so a slave that hangs passes.
* The stand-in memories return fixed read-only patterns.
* Only bursts among the first 2^64 after reset can be chosen.
* Only the two-lane build is proved.
* The sequencer state and head beat invariants have no concurrent twin.

The proof ``formal-axi-slave_read_flow`` runs the harness
``ils_slave_formal`` with ``READ_FLOW`` defined and holds for every reachable
state. It shows that RVALID is held with a stable payload until RREADY, that
no read data is sent without an open read, and that a read beat offered to
the arbiter is held until it is taken. It closes by one step of induction
over the invariants below, which are stated over harness and slave state.

.. table:: Read flow invariants

   ============================================= ====================================================
   Invariant                                     Meaning
   ============================================= ====================================================
   Queue soundness                               The read address queue, the reads in flight and the
                                                 read buffer each have a count no larger than their
                                                 depth, with the write pointer at the read pointer
                                                 plus the count and their flags matching the count
   Read buffer credit                            Credits, the head beat, the reads in flight and the
                                                 read buffer add up to the read buffer depth
   Flight order                                  At most two reads are in flight. Their data memory
                                                 and program memory entries match the stages of
                                                 those memories, the older of two at its data stage
   Open bursts                                   The last beats held in the read buffer, in flight
                                                 and at the head, the burst in the sequencer and the
                                                 queued addresses add up to the open read bursts
   Open tail                                     A burst with beats built but not its last beat is
                                                 in the sequencer
   Legal queued bursts                           Every queued read address is a legal burst
   ============================================= ====================================================

The concurrent twins of these invariants are listed in 4.6. The rule that
program-memory and data-memory read data arrive for the head entry is a
further concurrent assertion with no formal counterpart.

4.4 Planted faults in the AXI4 proofs
-------------------------------------

Each proof was run against a copy of the RTL with one planted fault and
failed as expected. Every fault is a one-line edit in the copy, which is
selected with ``FORMAL_AXI_RTL``. The write beat and flow faults are edits
in ``ils_axi_slave``. The read order fault is placed in the M-stage read
registers of ``ils_bank_arb``, because the slave holds no earlier read whose
data could be returned instead.

The faults and their results are listed below. Steps count from the reset
cycle as step 0.

.. table:: Planted faults

   ============ ============================================================== ============================================
   Proof        Fault                                                          Result
   ============ ============================================================== ============================================
   Grant bound  Package wait limit of 9 instead of 8                           Withhold assertion fails, step 9
   Write beats  Data memory beats to row 0, sub-bank 1 not marked as data      Chosen beat invariants fail in the
                memory, so they skip the arbiter and complete as if written    induction step. From reset they fail at
                                                                               step 5 with the sub-bank write assertions
                                                                               (mask, row, sub-bank, data), and the write
                                                                               count at BRESP fails at step 6
   Read order   Row and sub-bank of a read of row 3 not loaded into the        Chosen beat contents invariant fails in the
                M-stage registers of the arbiter, so the read returns the      induction step, and from reset at step 5.
                data of the previous read                                      The read data assertion fails from reset at
                                                                               step 7
   Write flow   Response credit tied to 1, so write bursts start without a     Response credit invariant fails in the
                response credit                                                induction step, and from reset at step 7
   Read flow    Read buffer credit tied to 1, so read beats are built without  Read buffer credit invariant fails in the
                a read buffer credit                                           induction step, and from reset at step 9
   ============ ============================================================== ============================================

The faults were run in the two ways listed below.

* With its proof target. The grant bound proof runs abc pdr, which returns a
  trace from reset. The base case of the slave proofs covers the reset cycle
  only, and each slave fault failed in the induction step, whose trace need
  not start from reset.
* From reset, for the slave faults only, on a copy of the proof script with
  ``mode bmc``, a depth of 14 and the solver of the proof. These runs give
  the steps in the table. The two flow faults fail at the same steps with
  abc bmc3.

The port assertions behind the first failing invariant in the write beat
and read order rows come from runs with ``--keep-going``, and the write beat
run with it ends in step 8. Each fault run was paired with a passing run of
its proof on the unmodified RTL.

4.5 Issue interlock
-------------------

The proof shows that ``ils_issue`` with ``LANES`` = 2 never issues a bundle
while a source that the bundle reads still has a write in flight, and that
writes to one register land in program order and in different cycles. It
covers the rules of section 8 of the Interface Specification for vector
registers, the accumulators of each compute slot, the lane offset, and the
scalar and address registers.

The harness ``ils_issue_formal`` instantiates the issue unit and the checker
``ils_issue_checker``, and leaves every input of the issue unit free. The
checker's ``bind`` statement is left out of the formal build, so the harness
holds its only instance.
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
checker is bound to the issue unit in the unit and top-level Verilator tests
with the properties as concurrent assertions.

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
   prove   abc pdr            unbounded 364 s
   cover   smtbmc yices       20 cycles 100 s
   ======= ================== ========= ===============

Each run time is that of one task on one core, the prove time on a lightly
loaded machine, and ``make formal-issue`` runs both tasks side by side. The
prove task has a time limit of 1,200 s, because abc pdr slows down sharply
when the machine is busy, and the cover task has a limit of 300 s. A task
that reaches its limit fails the target.

The simulation-only assertions sit in ``ils_issue_dist_checker``, which the
formal build does not read, and Yosys elaborates the harness to 12 checks.

4.6 Concurrent twins of the slave proofs
----------------------------------------

Each assertion of the slave harnesses ``ils_slave_wr_formal``,
``ils_slave_rd_formal`` and ``ils_slave_formal`` is paired below with the
concurrent assertion that checks the same rule in simulation. The harnesses
state their rules over one chosen write or read beat and over their own
counters. The checkers keep their own counters and a record of every open
burst, every accepted write beat that the slave has not taken, and the data
memory read data not yet sent, so each twin applies to every beat and burst
of a test. Twins named with the arbiter are in ``ils_bank_arb_checker``. The
others are in ``ils_axi_slave_wr_checker`` (write address, write data, write
response and the sub-bank writes) or in ``ils_axi_slave_rd_checker`` (read
address, read data, the sub-bank reads and the program memory port).
``a_reset_quiet``, ``a_reset_idle``, ``a_order_room`` and the queue twins
appear in both, and each copy checks the signals and queues of its own side.

.. table:: Slave proof assertions and their concurrent twins

   ============================================== ================= ==========================================
   Formal assertion                               Proofs            Concurrent twin
   ============================================== ================= ==========================================
   Ready, valid and memory requests low in reset  all               ``a_reset_quiet``
   Open write bursts within the harness counter   write flow        ``a_order_room``
   BVALID held with stable BID and BRESP          write, write flow ``a_b_hold``
   No BVALID without an open write address        write, write flow ``a_b_request``
   Offered write beat held until taken            write, write flow ``a_arb_write_hold``
   Chosen beat written once, in the cycle after   write             ``a_write_beat_granted``,
   the slave takes it                                               ``a_write_beat_once``, arbiter ``a_write_m``
   Chosen beat at its row, sub-bank and halves,   write             ``a_write_beat_place``,
   with its own data                                                arbiter ``a_write_m``
   Chosen beat taken with its burst's id and its  write             ``a_write_beat_id``,
   own response                                                     ``a_write_beat_resp``
   BRESP of the chosen burst after the beat has   write             ``a_b_order``,
   left the writes in flight, with its BID                          ``a_write_b_after_beats``
   BRESP of the chosen burst the merge of AWLEN+1 write             ``a_write_b_resp``,
   entries, DECERR exactly when unmapped, never                     ``a_write_b_after_beats``
   milder than the chosen beat's response
   At most two writes in flight                   write             ``a_write_flight_depth``
   Open read bursts within the harness counter    read flow         ``a_order_room``
   RVALID held with a stable payload              read, read flow   ``a_r_hold``
   No RVALID without an open read                 read, read flow   ``a_r_request``
   Offered read beat held until taken             read, read flow   ``a_arb_read_hold``
   Chosen beat on R at its turn, with RID, RLAST  read              ``a_r_order``
   only on its last beat and none of its burst
   before it
   RRESP and data of a chosen data memory beat    read              ``a_read_beat_place``,
                                                                    ``a_read_beat_data``,
                                                                    arbiter ``a_read_m``
   RRESP and data of a chosen program memory      read              ``a_read_pmem_granted``,
   beat, host access on or off                                      ``a_read_beat_pmem``,
                                                                    ``a_read_beat_bundle``,
                                                                    ``a_read_beat_data``
   DECERR and zero data of an unmapped beat       read              ``a_read_beat_data``
   No open bursts, sequencers idle and memory     all               ``a_reset_idle``,
   stages empty in the first cycle after reset                      arbiter ``a_reset_idle``
   Queue soundness                                all               ``a_fifo_flags``, ``a_fifo_bound``
   Read buffer credit                             read, read flow   ``a_read_credit``
   Response credit                                write, write flow ``a_write_credit``
   Flight order                                   read, read flow   ``a_read_flight_order``,
                                                                    arbiter ``a_read_stage``
   Open tail                                      all               ``a_read_open_tail``,
                                                                    ``a_write_open_tail``
   Legal queued read bursts                       read, read flow   ``a_read_queue_legal``
   Open read bursts                               read, read flow   ``a_read_open_bursts``
   Open write bursts                              write, write flow ``a_write_open_bursts``
   ============================================== ================= ==========================================

The helper invariants that place the chosen beat in the slave are stated
over harness counters and have no twin. The helper invariants below have no
twin either.

* In the write proof, the owed-beat sums, the chain of ids and DECERR within
  a write burst, and the data and memory stage invariants of the writes in
  flight.
* In the read proof, the sequencer state and head beat invariants.

The twins differ from the formal assertions in the following ways.

* The write beat record pairs each accepted write beat with its burst
  address by burst count and checks it when the slave takes the beat. The
  slave-side check covers the beat handed to the arbiter, and the arbiter
  twin ``a_write_m`` carries it to the sub-bank write port one cycle later.
  The beats must also be taken in order, which the formal assertions do not
  require.
* ``a_write_b_after_beats`` requires the write done of every data memory beat
  of the burst before BVALID, one cycle later than the sub-bank write that
  the formal assertion observes.
* The read twins compare read data with the data the sub-banks or the
  program memory returned for the beat, where the harness compares with its
  stand-in memories.
* The queue soundness twins compare the flags with an occupancy counted from
  the handshakes, from the second cycle after reset. The pointer relation of
  the formal invariant and the low ready flags in the first cycle after reset
  have no twin.
* ``a_read_queue_legal`` checks the head of the read address queue, which
  every queued burst reaches. In simulation it also fails on an illegal
  burst from the testbench, which the proofs exclude by assumption.
* The open-tail twins follow the youngest beat built, also after it has
  left the slave, and so state the rule for a drained pipeline as well.
* The twins of the harness counter bounds bound the checker's own record of
  open bursts at 16, below the 31 of the harness counters.
* ``a_ledger_room`` bounds how many bursts the write address and write data
  channels may be apart in the checker's own record. The proofs need no such
  bound, because the write proof counts owed beats instead.

5 Planted faults
================

The planted faults are deliberate test bugs. Each one is a single-line
change to a copy of the RTL, never to the product RTL, and it measures
whether the tests catch a fault on that line. The table
``dv/mutants/mutants.tsv`` holds every fault with its old text, new text,
unit, kind, target and operator.

5.1 Drawing
-----------

``draw_mutants.py`` lists the candidate lines of each unit, splits them into
control lines (conditions, handshakes, enables, counters, pointers and
addresses) and datapath lines, and draws the lines with ``shuf`` from a fixed
random source. A second ``shuf`` pass picks one fault per line from the
operators that apply to it. Half of all rows in the table are control rows,
and every unit of a draw has at least the minimum number of rows given to
the script. A draw given ``--module`` takes the named modules only and
counts the minimum and the quotas per module. The table is committed before
any of its rows is run. A later draw only adds rows, and a row leaves the
table only when it does not build or its line is gone.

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
counters, run control, the lane and the structural top. The first draw was
made without the cond and tie operators, which serve the accumulator file
and the structural top, because those have no other candidate lines. Rows
m45 to m91 belong to the MMSE block and are described in Ilsan-MMSE
Verification, section 3.

5.2 Targets and runs
--------------------

``make mutants`` runs every row against its target in a copy of the tree,
and CI runs it on the whole table. A row is killed when its target fails
through a check, an assertion or the cycle watchdog of a testbench. A build
error or a wall-clock time-out is never a kill.

The target column holds a make target, optionally followed by ``@`` and a
comma-separated selection of its tests, for example ``test-issue@lanes2``
or ``test-top-mutant@smoke:1``. The runner passes the selection to make as
``MUTANT_TESTS``, with the commas turned into spaces, and a target that a
row names with a selection then runs only those tests. A killed row names
the shortest test that was found to kill it. A row that is waived or proved
equivalent names the whole target, because only the whole target shows that
no test kills it.

Each distinct target string, selection included, is run once without a
fault first. When that run fails or runs no test, the rows of that string
are reported as skipped and fail the campaign. Runs of one make target with
different selections build the same simulators, so they run one after
another and each starts from the build of the first one that passed.

A row whose old text has left its recorded line is applied at the line that
holds the text now. When the text occurs more than once, the runner takes
the occurrence of the same rank as at the draw, which it finds in the file
as of the commit that added the row, and otherwise the occurrence nearest
the recorded line. The result line names the line used. A row is stale only
when its text is gone from the file. For example, m41 was drawn on the
clear of the fault flag on a start (line 165, the second of two equal
lines), and it is applied to that line where it stands now (line 168), not
to the reset branch above it.

The targets and the test names that a selection can hold are listed below.
A unit target drops a name it does not know, and the top-level testbench
fails a test it does not know, so a selection of unknown names never passes
its fault-free run.

.. table:: Mutant targets

   =============== ============================================ ====================================
   Target          Rows                                         Selection names
   =============== ============================================ ====================================
   test-cmac       complex multiply-accumulate                  none, one run
   test-sfu        special-function unit                        ``lint``, ``sim``, ``accuracy``
   test-permute    exchange and reduction tree                  ``lanes16``, ``lanes4``, ``lanes2``
   test-axi        host access, data memory and load-store unit ``axi_large``, ``axi_small``,
                                                                ``axi_formal``, ``lsu_large``,
                                                                ``lsu_small``, ``starve``
   test-fetch      fetch, loop sequencer and program memory     ``w512``, ``w128``, ``host16``,
                                                                ``host4``
   test-issue      decode, scoreboard and issue                 ``lanes16``, ``lanes4``, ``lanes2``
   test-top-mutant register file, accumulators, host registers, test:seed, as in its own list
                   run control, lane and structural top
   =============== ============================================ ====================================

``test-top-mutant`` builds the small top-level testbench and runs 28
directed and random top-level tests, two at a time, with a limit of 300 s
per test. It starts no further test once one has failed, except when that
test ran out of time. The short tests that catch the most rows (smoke,
fault_record, selfcheck, random seed 1, axi_strobes) run first.

The campaign is kept short in these ways:

* A killed row runs only its selection, which for a unit bench is one
  build of one configuration.
* The runner compiles every build with ``-O1`` for the fast paths of the
  generated model and ``-O0`` for its slow paths. The model of
  ``test-top-mutant`` is compiled at ``-O0`` throughout, with the Verilator
  run-time library at ``-O1``. A unit bench build and the complex MAC build
  take two jobs, because rows run side by side.
* Each copy starts from the build of its target's fault-free run, with the
  file times kept. Verilator rewrites every file it generates, so it starts
  make through ``dv/mutants/baseline_make.py``, which first gives each
  generated file that is the same as in the fault-free build that build's
  file time. The model is written file by file (``--output-groups 0``), and
  make then compiles only the files that the fault changed and the files
  that include them.
* A top-level row stops at its first failing test.
* Work that takes longest starts first. The fault-free runs of the targets
  with a proof row start first, then those of the targets with the most
  rows. A proof row starts ahead of every other row, and a row that runs a
  whole target ahead of a row with a selection.

``MUTANTS_JOBS`` sets how many runs go side by side (one per core when not
given). ``MUTANTS_MEMORY`` sets a memory budget in MB, 0 for none. Under a
budget, a run is charged the largest peak RSS seen so far in runs of its
make target (1,500 MB before the first has finished), and it waits until
its charge fits, unless nothing else runs. An eqy proof takes two jobs.

Each result line gives the wall-clock time, the CPU time (user and
system, of make and everything it started) and the peak RSS of the largest
single process of the row, and the last lines give the same for the whole
campaign. ``results.tsv`` in the campaign folder holds all three for every
row.

5.3 Results
-----------

Every row of the table is run by ``make mutants``. The outcome of each
group of rows is listed below. The rows of the core that are not killed are
given in 5.5, and those of the MMSE block in Ilsan-MMSE Verification,
section 3.

.. table:: Planted-fault results

   ============= ===== ====== ========== ======
   Rows          Count Killed Equivalent Waived
   ============= ===== ====== ========== ======
   m01 to m30    30    28     0          2
   m31 to m44    14    13     1          0
   m45 to m91    46    44     2          0
   ============= ===== ====== ========== ======

The whole-table figures below were measured with ``make mutants
MUTANTS_JOBS=4`` on a fresh clone, with no other step of this tree beside
it, on an eight-core machine shared with other work (load average 10 to
26). The CPU time is that of the whole step from ``/usr/bin/time``. The
largest process is the peak RSS of one process, which was the compile of
the MMSE top-level model.

.. table:: Whole-table run

   =========== ========= ================ ==============================
   Wall clock  CPU       Largest process  Rows
   =========== ========= ================ ==============================
   2,920 s     12,799 s  787 MB           88 killed or proved, 2 waived
   =========== ========= ================ ==============================

In that run the median CPU time of a unit row was 20 s. A unit row whose
fault changes a header that most of the model includes recompiles most of it
(m62, m73, m86, m90 and m91 on the inversion unit took 190 s to 210 s). The
time of a top-level row is nearly all the build of its testbench, because
the first or second test fails within seconds. A top-level row whose fault
leaves the model's headers unchanged took 60 s to 90 s (m33, m34). Verilator
does not write the members of the model's root header in a stable order, so
most top-level rows of the core and the MMSE block find that header changed
and recompile the whole model. m31, m35 and m38 to m44 took 450 s to 503 s
of CPU, and the three MMSE top-level rows 547 s to 587 s. A model compiled
file by file repeats the header work of each file, so the fault-free runs
take slightly more CPU than with a model compiled in groups.

The rows of the second draw are applied at the lines below. A line differs
from the one recorded in the table where the RTL has moved since the draw
(5.2).

.. table:: Lines of the second draw

   ===== ====================
   Row   Line
   ===== ====================
   m31   ``ils_csr`` 333
   m32   ``ils_lsu`` 88
   m33   ``ils_vdsp`` 440
   m34   ``ils_lane`` 234
   m35   ``ils_csr`` 593
   m36   ``ils_debug`` 223
   m37   ``ils_lsu`` 176
   m38   ``ils_vdsp`` 478
   m39   ``ils_lane`` 137
   m40   ``ils_vrf`` 42
   m41   ``ils_debug`` 168
   m42   ``ils_vrf`` 50
   m43   ``ils_acc`` 39
   m44   ``ils_acc`` 28
   ===== ====================

5.4 Test selections
-------------------

The selection of each killed row of the core is the cheapest run of its
target that was expected to reach the fault and that killed the row. The
rows with a unit target are listed below. Their times were measured with
the runner at ``-j 1`` and ``-j 2``, without the start from the fault-free
objects of 5.2, on an eight-core machine shared with other work (load
average 15 to 28), where wall-clock times are longer than on an idle
machine. The ``test-issue@lanes2`` rows are the exception. They were
measured with the start from the fault-free objects, by the runner at
``-j 2`` with ``--target test-issue`` (fault-free run 108 s, 187 s of CPU),
beside a layout and two syntheses (load average 5 to 7). The CPU time is
that of the row alone.

.. table:: Selections of the core rows

   ===== ==================================== ====== ====== ==========================================
   Row   Target                               Time   CPU    Killed by
   ===== ==================================== ====== ====== ==========================================
   m01   ``test-issue@lanes2``                36 s   38 s   issue checks (bundle never issued)
   m03   ``test-permute@lanes2``              23 s   18 s   reduction result
   m04   ``test-issue@lanes2``                35 s   38 s   issue checks (21 of 116 failed)
   m05   ``test-axi@lsu_small``               24 s   18 s   load-store bench (load data)
   m07   ``test-issue@lanes2``                39 s   44 s   issue checks (bundle never issued)
   m09   ``test-fetch@w128``                  133 s  98 s   fetch bench (queue entry)
   m10   ``test-sfu@sim``                     34 s   24 s   bound checker assertion
   m11   ``test-issue@lanes2``                35 s   36 s   issue checks (bundle never issued)
   m12   ``test-issue@lanes2``                38 s   38 s   issue checks (bundle never issued)
   m14   ``test-fetch@w128``                  146 s  105 s  fetch bench watchdog (no entry)
   m15   ``test-issue@lanes2``                46 s   45 s   issue checks (bundle never issued)
   m16   ``test-issue@lanes2``                43 s   43 s   issue checks (all 116 failed)
   m17   ``test-axi@axi_small``               165 s  126 s  host bench (transfer in reset)
   m18   ``test-issue@lanes2``                91 s   152 s  issue bench cycle watchdog (400 cycles)
   m19   ``test-issue@lanes2``                21 s   21 s   issue checks (1 of 116 failed)
   m20   ``test-sfu@sim``                     50 s   36 s   reciprocal results
   m22   ``test-axi@axi_small``               158 s  123 s  arbiter checker assertion
   m23   ``test-sfu@sim``                     41 s   30 s   reciprocal results
   m24   ``test-axi@axi_small``               160 s  120 s  read checker assertion
   m25   ``test-fetch@w128``                  120 s  105 s  fetch checker assertion
   m26   ``test-sfu@sim``                     35 s   27 s   conversion results
   m27   ``test-sfu@sim``                     37 s   28 s   reciprocal results
   m28   ``test-axi@axi_small``               160 s  119 s  read checker assertion
   m29   ``test-permute@lanes2``              29 s   22 s   reduction result
   m32   ``test-axi@lsu_small``               23 s   18 s   load-store bench (sub-bank claim)
   m37   ``test-axi@lsu_small``               22 s   19 s   load-store bench (store mask)
   ===== ==================================== ====== ====== ==========================================

The top-level rows are listed below. Their cost with the current build is
given in 5.3.

.. table:: Selections of the core's top-level rows

   ===== ==================================== ==========================================
   Row   Target                               Killed by
   ===== ==================================== ==========================================
   m31   ``test-top-mutant@fault_record:1``   fault_record (FAULT held a cause)
   m33   ``test-top-mutant@smoke:1``          smoke (register write values)
   m34   ``test-top-mutant@random:1``         random seed 1 (accumulator values)
   m35   ``test-top-mutant@smoke:1``          smoke (stopped with status 1)
   m38   ``test-top-mutant@random:1``         random seed 1 (host read data)
   m39   ``test-top-mutant@smoke:1``          smoke (register write values)
   m40   ``test-top-mutant@smoke:1``          smoke (register write values)
   m41   ``test-top-mutant@smoke:1``          smoke (STATUS after the run)
   m42   ``test-top-mutant@smoke:1``          smoke (register write values)
   m43   ``test-top-mutant@random:1``         random seed 1 (accumulator values)
   m44   ``test-top-mutant@random:1``         random seed 1 (accumulator values)
   ===== ==================================== ==========================================

The fault of m39 changes 45 generated files, nearly all of the lane code,
which costs more to compile file by file than in groups. The fault of m40
changes 46 files, those of m34, m43 and m44 change 13 and that of m42 four.
Through the runner at ``-j 2`` on the machine of the unit rows above, the
fault-free run of ``test-top-mutant@smoke:1`` took 429 s of CPU.

The rows of the complex MAC keep their target, which is one run. The
selections of the MMSE rows are given in Ilsan-MMSE Verification,
section 3.

5.5 Survivors and waivers
-------------------------

A survivor gets a new test that kills it, or an equivalence proof with eqy.
At most two rows carry a waiver. A waiver that starts with ``eqy:`` names a
proof, which the runner runs on every survivor of that row, and only a
closed proof accepts the row. Such rows do not count against the two
waivers.

The rows of the core that are not killed are listed below.

.. table:: Rows not killed

   ===== ===================================================================
   Row   Outcome
   ===== ===================================================================
   m02   Waived. The parked loop setup is read only while fetch waits for a
         register count, and every path that sets the wait flag parks a
         setup, so its reset value is never read. The eqy proof with PDR
         on the fetch unit has not closed.
   m06   Waived. The f32 stage-2 register of a reduction node also loads in
         idle and f16 cycles, but the next stage reads it only after a valid
         f32 operation has reloaded it. The eqy proof on the permute unit
         did not close before it was stopped.
   m36   Proved equivalent with eqy and PDR on run control, through the
         runner. The state register never holds the unused encoding 7, so
         the default item is unreachable. A changed reachable item (DONE
         read as IDLE) fails the same proof.
   ===== ===================================================================

Each partition of an eqy proof runs through its own sby, so a proof with
many small partitions spends most of its time starting them. The proof of
m67 joins the bits of each net into one partition and keeps the fill flag
and the row write strobe matched, so that the beat register is proved apart
from the ingress state machine. It closed in 120 s (95 s of CPU) through
the runner on the machine of the unit rows in 5.4. The proof of m85 leaves
the port nets of the register-file wrappers and of the macro stand-ins
unmatched, because they only rename nets of the level above, and their
logic goes into the partitions that read them. It runs 223 partitions, and
its eqy run took 510 s of CPU on a shared machine.

6 Gate-level simulation
=======================

6.1 Netlist
-----------

``make test-gates`` synthesizes the small build with Yosys and runs one
top-level test on the gate netlist in Icarus Verilog. The RTL is read with
the slang front end and ``SYNTHESIS`` defined, as for elaboration, and the
design is flattened. The coarse steps of the generic ``synth`` script run
unchanged, and the fine steps follow the same script with two differences.
Flops with an enable or a synchronous reset are unmapped with ``dffunmap``
into plain flops behind a multiplexer, as a library without enable flops
would need, so an unknown enable makes the flop unknown. The flops are also
kept as words instead of being split into bits. The rest of the logic is
mapped by ABC to Yosys's internal gate library, and the script asserts that
nothing but these gates, plain flops and the memory macros is left. No
technology library is used. The data memory wrappers of the small build are
behavioural and become flops. Program memory uses the ``fakeram_256x128``
macro in both builds, so its eight instances stay black boxes read from
their Liberty files. Internal vectors are split into single-bit wires, and
the netlist is written with expressions to ``gates/ils_vdsp_small.v`` in the
build folder. Every gate is then a continuous assignment and every flop word
one clocked process. ``make synth-gates`` runs this step alone.

The netlist form avoids two costs of Icarus elaboration. Icarus links every
clocked process into the clock net and every bit select into the net of its
vector, and each link walks the net, so elaboration time grows with the
square of the flop processes and with the square of the bit selects of one
vector.
The bit-flop netlist has 129,859 flop processes, and one lane bus of the
word-flop netlist is read bit by bit 65,286 times before it is split. The
measurements that set the form are listed below. Apart from the first row
they were taken on generated netlists of two-input gates written the way
Yosys writes them.

.. table:: Icarus compile time by netlist form

   ======================================================= ================= =========
   Netlist                                                 Compile           Peak
   ======================================================= ================= =========
   Small build, bit flops, flat                            not done, 15 min  n/a
   25,000 gates, 3,571 flop processes                      8.8 s             95 MB
   50,000 gates, 7,142 flop processes                      72 s              183 MB
   100,000 gates, 14,285 flop processes                    319 s             357 MB
   50,000 gates, no flops                                  4.8 s             152 MB
   200,000 gates, no flops                                 14.7 s            587 MB
   50,000 gates, 7,142 flop cells, gates as expressions    29.5 s            218 MB
   50,000 gates, 7,142 flop cells, gates as cells          31.2 s            435 MB
   10 modules of 10,000 gates and 1,428 flop processes     28.7 s            368 MB
   20 modules of 10,000 gates and 1,428 flop processes     138 s             729 MB
   50,000 gates on single-bit wires                        5.5 s             218 MB
   50,000 gates on bits of 256-bit vectors                 17.3 s            253 MB
   50,000 gates on bits of 4,096-bit vectors               288 s             254 MB
   ======================================================= ================= =========

Gate count costs little, and splitting the design into modules does not
help, because every flop of every module joins the one clock net. Keeping
the hierarchy would not shrink the netlist text either. The slang front end
with ``--keep-hierarchy`` makes a separate module for each of the 484
instances of the small build, so the four lanes share no definition. Gates
written as cell instances cost twice the memory of expressions for the same
time.

The testbench replaces the macro with its own model. The model writes
without touching the read data, holds the read data while idle and
corrupts the whole array on an unknown control input. The model that comes
with the platform cannot be used, because it ORs write data into the old
word and drives unknown read data while idle.

6.2 Testbench
-------------

The testbench is plain SystemVerilog that Icarus accepts, and it is compiled
with Yosys's ``simcells.v`` and ``simlib.v``, although the netlist uses none
of their cells. No flop or memory of the netlist or the macro model has an
initial value, so simulation starts with every state bit unknown. ``rst_n``
is held low for 10 cycles.

The control ports are the valid, ready, response, ID and last outputs of
both host ports and ``irq``. The read data of both ports is checked against
expected values by the test instead. Every control port is sampled at the
falling clock edge of the last reset cycle and again four cycles after the
release of ``rst_n``, when the synchronized reset has ended. Each port with
an unknown or floating bit at either point is listed by name and fails the
test. From the release to the end of the test the ports are also sampled at
every falling edge as shown below.

.. table:: Control ports

   ============================================================== ================== ==================
   Ports                                                          At reset           While running
   ============================================================== ================== ==================
   ``s_axi_awready wready bvalid bresp arready rvalid rresp``     checked            every cycle
   ``s_axil_awready wready bvalid bresp arready rvalid rresp``    checked            every cycle
   ``irq``                                                        checked            every cycle
   ``s_axi_bid``                                                  checked            while ``bvalid``
   ``s_axi_rid rlast``                                            checked            while ``rvalid``
   ============================================================== ================== ==================

The test reads ID, CONFIG and STATUS, writes the program to program memory
and the input image to data memory in INCR bursts of 16 beats, enables both
interrupts and writes START. The last program burst is filled with zero
bundles. After the done interrupt it checks STATUS, FAULT, IRQ_STATUS, the
BUNDLES counter after a SNAPSHOT, the sticky flags of each lane and the four
semaphores. It then reads the data image back through AXI4, compares every
beat with the expected image and clears IRQ_STATUS. A response other than
OKAY, an unexpected ID or last flag, a mismatch, 20,000 cycles without the
interrupt or 200,000 cycles in all fail the test.

6.3 Case
--------

The case is one program from the constrained-random generator (seed 3, 40
body items) for 4 lanes and 256 words per lane. It runs on the reference
model, and the generator harness ``ils_gates_case.sv`` writes the files
below. The harness refuses a program that faults or issues no loop, load,
store, operation in either compute slot or special-function operation. This
program has 130 bundles and issues 156 of them, among them 5 loop setups,
14 loads, 17 stores, 64 operations in each compute slot and 24
special-function operations.

.. table:: Case files

   ====================== =================================================================
   File                   Contents
   ====================== =================================================================
   ``gates_program.hex``  One bundle per line from address 0
   ``gates_input.hex``    Data memory image as AXI4 beats from address 0, 384 beats
   ``gates_expected.hex`` Data memory image after the run, same layout
   ``gates_status.hex``   STATUS, BUNDLES, the FLAGS of lanes 0 to 3 and SEM 0 to 3
   ====================== =================================================================

``make gates-cases`` rewrites the files in ``dv/tests/cases``. Before each
run ``make test-gates`` generates them again in the build folder, and it
fails when they differ from the committed files.

6.4 Results
-----------

Synthesis runs as one Yosys process, and the whole target should be started
detached. The figures below are from one run of ``make test-gates`` on a
clone of the current tree, on the eight-core machine while a layout, a
synthesis and planted-fault runs shared it.

.. table:: Gate-level run of the small build

   ============================================ ====================
   Quantity                                     Value
   ============================================ ====================
   Cells, without the program memory macros     1,056,441
   Flop words (processes) among them            8,314
   Netlist size                                 144 MB
   Synthesis wall time                          34 min 47 s
   Synthesis peak resident memory               4.1 GB
   Icarus compile wall time                     21 min 9 s
   Icarus compile peak resident memory          4.4 GB
   Simulation wall time, 1,787 cycles           2 min 44 s
   Simulation peak resident memory              1.2 GB
   Whole target wall time                       about 59 min
   ============================================ ====================

Icarus spends most of its compile time in code generation, where every
signal that a clocked process reads or writes is found by a linear search of
the signals of its scope. A hierarchical netlist would keep each search
within one instance and has not been tried.

The verdict of this run is PASS. Every register read matched, the done
interrupt came 404 cycles after START and all 384 result beats matched the
expected image. No control port was unknown at either reset sample or at
any falling edge at which 6.2 checks it.

Most flops hold data memory, which takes 65,536 bits in the small build.
``make test-gates`` prints the wall time and peak memory of each step and
the verdict. The target is not part of CI.
