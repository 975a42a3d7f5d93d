=======================================
Ilsan-MMSE Architecture
=======================================

1 Units
=======

The block is built from the seven units below, which are listed with their
submodules. The package ``ils_mmse_pkg`` holds the shared types, and the top
level ``ils_mmse`` connects the units, synchronizes the reset and keeps a
free-running 32-bit cycle count used for the latency stamps.

.. table:: Units

   =================== ============================= =========================================================
   Module              Submodules                    Contents
   =================== ============================= =========================================================
   ``ils_mmse_chan``                                 descriptor check, channel beats into a free slot,
                                                     framing checks
   ``ils_mmse_hbuf``                                 four slots of 64 x 512 bits, one single-port RAM each,
                                                     free list
   ``ils_mmse_gram``   ``ils_mmse_gram_convert``     exact integer H^H H, S2 and unused layers, with the
                                                     rounding of each exact sum to binary32 in the submodule
   ``ils_mmse_inv``    ``ils_mmse_inv_file``,        LDL^H factorization, inverse, per-layer values and row
                       ``ils_mmse_inv_lane``,        scale
                       ``ils_mmse_inv_layer``,
                       ``ils_mmse_inv_table``
   ``ils_mmse_weight`` ``ils_mmse_weight_convert``,  row conversion, exact weight products, rounding, bank
                       ``ils_mmse_weight_product``,  writes
                       ``ils_mmse_weight_write``
   ``ils_mmse_apply``  ``ils_mmse_apply_bank``,      16 x 16 complex multiplier array, weight banks, output
                       ``ils_mmse_apply_row``,       and info
                       ``ils_mmse_apply_issue``,
                       ``ils_mmse_apply_info``,
                       ``ils_mmse_skid``
   ``ils_mmse_csr``                                  AXI4-Lite registers, sticky errors, interrupt and
                                                     counters
   =================== ============================= =========================================================

2 Hand-overs
============

2.1 Slots
---------

The channel buffer offers one free slot at a time (``hbuf_chan_free_valid``,
``hbuf_chan_free_slot``). Ingress takes it with a one-cycle
``chan_hbuf_take`` when it accepts a descriptor, writes rows 0 to 63 with
``chan_hbuf_we`` (a missing channel beat is written as a zero row) and then
offers the set to Gram. A slot passes from Gram through the inversion to the
weight stage inside the set record, and the weight stage returns it with a
one-cycle ``weight_hbuf_release`` after its last read. A read request
(``*_hbuf_re``) returns its row in the next cycle. Exactly one stage owns a
slot at a time, and only the owner addresses it.

2.2 Stage hand-overs
--------------------

Each hand-over is a valid/ready pair, and a beat transfers when both are
high. The record of the set (``set_t`` and its extensions) is stable on
every beat of a set.

.. table:: Hand-overs between stages

   ======================== ========== ==========================================================
   Hand-over                Beats      Contents
   ======================== ========== ==========================================================
   ingress to Gram          1          the set record, once every row of its slot is written
   Gram to inversion        136        entries of A, upper triangle row by row ((0,0), (0,1)
                                       to (0,15), (1,1) and so on), last on the 136th
   inversion to weights     16         row k of B per beat, entry j in bits [64j+63:64j],
                                       the set record with mask and per-layer values,
                                       last on row 15
   weights to apply         writes,    see section 2.3
                            then 1
   ======================== ========== ==========================================================

2.3 Weight banks
----------------

The apply unit holds two banks of four tiles of 16 x 16 complex Q15 weights
and 16 row exponents each. The weight stage writes the shadow bank with
``weight_apply_we``. A row write (``weight_apply_column`` low) sets row
``weight_apply_index`` of tile ``weight_apply_tile``, entry c from sample c of
the data. A column write sets column ``weight_apply_index`` of the tile,
row r from sample r. Detection writes rows (tile b, row k holds the weights
of layer k at antennas 16b to 16b+15), and precoding writes columns (tile b,
row r, column k holds the weight of antenna 16b+r and layer k).

``apply_weight_commit_ready`` is high while the shadow bank is free. The
weight stage writes only while it is high and then commits the bank with
``weight_apply_commit_valid`` and the set record, exponents and latency. The
commit takes the bank, so ready is low from the next cycle until the banks
swap, and the weight stage writes nothing in the cycle of its commit. When
no set is active, the banks swap at the commit itself and ready can stay
high.

2.4 Events
----------

The apply unit reports each cycle's condition of the interface specification
section 9.3 (busy, stalled for weights, input or output), each RE taken and
sent, each info record sent with the set's status, and each older sample
packet dropped. Ingress reports each accepted descriptor.

2.5 Sample slice
----------------

The sample stream enters the apply unit through ``ils_mmse_skid``, a
register slice of two entries that each hold TDATA, TLAST and TUSER (529
bits). The framing and issue logic reads the older entry and pops it when it
takes the beat. ``s_axis_in_tready`` is a flop that is high while the younger
entry is free and the issue logic held the slice open in the cycle before,
so it does not depend on TVALID, TLAST or TUSER. The slice is open while the
active bank is loaded or a packet is being dropped. A set's first beat is
therefore accepted only once its weights are in the bank, so the apply
utilization window of the Ilsan-MMSE Interface Specification, section 11,
starts where the array can start. A beat reaches the issue logic in the cycle
after it is accepted, and the slice passes one beat per cycle with no bubble.

3 Inversion
===========

3.1 Datapath
------------

``ils_mmse_inv`` runs one static schedule for every set. A table of 693
steps (``ils_mmse_inv_table``, written by
``rtl/tables/gen_ils_mmse_inv_table.py``) issues in each step up to one
operation to each of eight complex lanes and one to the special-function
pipeline (``ils_sfu_newton``), and names the bank words that the step reads.
A lane holds four ``ils_fma``, two inner and two outer as in the core's
complex multiply-accumulate, so the unit has 32 FMAs. The schedule is the
same for both modes and every ``K``. Both modes' per-layer values are
computed, and the mode selects one set of them.

The operations are listed below. The operands a, c and acc are read from
the banks, and a read can flip the signs of a (negate), of a.im
(conjugate), of c.im and of acc.

.. table:: Inversion operations

   ========== ======================================================== ============================
   Operation  Result                                                   Used for
   ========== ======================================================== ============================
   CMAC       cmac(acc, a, c) of the interface specification           updates of c, M, X, norms
   FMA        fma(a.re, c.re, acc.re) and fma(a.im, c.re, acc.im)      scales, sums, layer values
   RCP, RSQ   rcp or rsq of the real part of an entry                  r_l, rcp(t_k), rcp(mu_k),
                                                                       rsq(n_k)
   ========== ======================================================== ============================

A norm step is a CMAC with c = conj(a), whose real part is
fma(x.re, x.re, fma(x.im, x.im, q)). A scale by r_l or s_k is an FMA with
acc = -0 in both parts. M_ij = -L_ij for i = j+1 is an FMA of -0 times 1.0
plus -L_ij.

A step's bank addresses leave the table register in the step's own cycle
(p1), and the banks return the words in the next cycle (p2), when the
operand network selects and modifies them into the first lane stage. A
lane result is written eight cycles after issue and a special-function
result eleven. The latencies that the schedule obeys are given below,
counted from the step in which the operands are read.

.. table:: Schedule latencies

   =============================================== ======
   Path                                            Cycles
   =============================================== ======
   lane result readable by a later step            9
   accumulator forwarded from the own lane result  4
   special-function result readable                12
   row scale s_k after its inputs are readable     1
   =============================================== ======

A CMAC that continues a sum in the same lane exactly four steps later takes
its accumulator from the lane's result register at the inner add stage and
reads no bank for it. Every other operand is read from the banks.

3.2 Banks
---------

The storage is listed below. Nothing is reused within a set. The lane banks,
r, the layer copies and the operand network are in ``ils_mmse_inv_file``,
and the B banks in ``ils_mmse_inv_bbuf``. The register
files are ASAP7 ``fakeregfile_64x64`` macros (64 words of 64 bits, one
write port and one registered read port) behind ``ils_ram_rf``, which
places one macro per read port and writes the copies together. A word
holds one complex binary32 entry, or a per-layer entry in its real part.
The imaginary part of a per-layer entry is whatever its operation gives
(a norm step can leave a few ulp there) and is never read.

.. table:: Inversion storage

   ================ ===== ====== ===== ====== ============================================
   Bank             Count Words  Reads Macros Contents
   ================ ===== ====== ===== ====== ============================================
   entry (cb)       8     64     2     16     rows p and 15-p of C in two halves of 17
                                              words, 30 per-layer entries
   L and X (lx)     8     32     2     16     columns p and 15-p of X (17), rows p and
                                              15-p of L (15)
   M and N (mn)     8     30     2     16     rows p and 15-p of M and N (15 each)
   B                8     64     1     8      columns j and j+8 of B, both halves
   r                1     16     2     flops  rcp(d_l), real part only (512 bits)
   layer copies     6     16     any   flops  mu, SINR scale, SINR, n, threshold and
                                              rsq(n) of every layer (3,072 bits)
   ================ ===== ====== ===== ====== ============================================

Lane p owns rows p and 15-p of C, L, M and N, columns p and 15-p of X and
the per-layer entries of layers p and 15-p, and its three banks hold
exactly these. Every operation runs in the lane that owns its result, so a
lane writes only its own banks, and the entry banks are also written by the
special-function pipeline. B is banked by column instead, so that one row
can leave in two reads, and a lane writes B through a crossbar.

The A receive buffer is the idle half of the entry banks. Beat n holds A_ji
for j <= i and is written as c_ij = conj(A_ji) (c_jj = A_jj) straight into
word j of row i in the entry bank of row i's lane, and the set that starts
takes the half as its C. No copy is made, and the two halves alternate per
set. A beat shares the bank's write port with the running set, so
``inv_gram_ready`` is low for a cycle in which the next beat's bank is
written by its lane or by the special-function pipeline. Both are known a
cycle ahead from the issue pipeline. ``inv_gram_ready`` is also low from
the last beat of a set until that set starts, so a full receive half is
never written.

A set starts when its receive half is full, no set is running and the B
half it will write holds no rows still to be sent, that is when the weight
stage has taken the last row of the set that used the half before. The
halves of C and of B each alternate per set from half 0 after reset. After
the last step the set record, with its 16 per-layer values and its drop
mask, is stored in flops beside its B half, so
the record offered with every row stays that of the set, however long the
weight stage holds the rows.

The L and X and the M and N banks fill half of their macros. They are
macros all the same, because their 32,768 bits as flops behind two 32-way
read multiplexers per bank are estimated at 130,000 cells, which the
specification's limit of 500,000 cells for the unit does not leave room for
beside the FMAs.
r and the layer copies are flops. r is 512 bits and is read by every
lane as the column operand, so a macro would hold it at one eighth of its
words. The layer copies are read all at once by the drop decisions and row
scales, which no register file offers, and are written together with the
per-layer entries. The row scales are registered from the copies and the
constants +0, -0, 1.0, -1.0, S2, -S2 and 2^-8 come from the operand
network, so neither is stored in a bank.

3.3 Read ports and operand network
----------------------------------

Each bank port reads one word per step. Every lane sees every L and X and
M and N port, so an entry that several lanes need in one step (a column of
L, M or N, or an M or X entry of another lane) is read once and broadcast.
The reach of each operand is listed below.

.. table:: Operand reach

   ================= ========================================================
   Operand           Sources
   ================= ========================================================
   a                 every lx and mn port, own cb ports, constants
   c                 every lx and mn port, r ports, own row scales, constants
   acc               own cb, lx and mn ports, constants
   special function  every cb port
   ================= ========================================================

The three banks per lane keep every operation within two reads of one
bank. An update of c reads its own C twice (a and acc), an update of M its
own L or M and the M column of another lane, which may be its own bank, and
a term of X reads M and N of row l and accumulates in its own X.

The bank rules are given below. The generator keeps them, and
``ils_mmse_inv_file_checker`` and ``ils_mmse_inv_checker`` assert them in
simulation.

.. table:: Bank rules

   ========================================================== =======================
   Rule                                                       Asserted by
   ========================================================== =======================
   at most one write per bank and cycle (lane, special        a_cb_one_write,
   function, beat of A)                                       a_write_clash
   no port reads the word written at the same edge            a_read_write_apart
   acc reads only its own lane's banks                        a_acc_own
   ========================================================== =======================

3.4 Schedule
------------

The generator lists the operations in the order of the interface
specification, section 6.3, and derives each read's producer from that
order. It then places the operations step by step, highest first by the
longest latency path to the end of the set, where an operation fits if its
operands' producers are readable, its lane is free, each bank it reads has
a port left or already reads the same word, its write cycle finds the
bank's write port free, and no read meets a write of the same word in one
cycle. Each c_ik therefore still receives its updates in increasing l, and
each sum of M, X and the norms keeps its order.

The generator then replays the table. Each operand is read through the
emitted select and port word and must name the entry's bank and word, each
read must see its program-order producer, and each bank write must be the
only one in its cycle and meet no read of the same word. The phases
overlap as shown below.

.. table:: Schedule phases

   ============================== =============================== ===========
   Phase                          Operations                      Steps
   ============================== =============================== ===========
   Pivots and L                   16 RCP, 120 FMA                 0 to 451
   Updates of c                   680 CMAC                        21 to 442
   Inverse of L                   560 CMAC, 15 FMA                30 to 518
   Scaled columns N               120 FMA                         43 to 561
   X = M^H N                      816 CMAC                        13 to 601
   Per-layer values, both modes   256 CMAC, 128 FMA, 48 RCP/RSQ   483 to 650
   Row scale B = S X              256 FMA                         629 to 683
   Drain                                                          684 to 692
   ============================== =============================== ===========

The pivot chain sets the length. One pivot step is the reciprocal of d_l
(12 cycles), the scale L_(l+1)l (9) and the update of c_(l+1)(l+1) (9), so
the pivots issue every 30 steps or a little more and the last at step 451.
The lanes carry 2,951 operations in 693 steps, 53 % of their issue slots.

3.5 Cycle counts
----------------

The counts below were measured with ``make test-mmse-inv`` on streams that
never stall.

.. table:: Inversion cycle counts

   ====================================================== ======
   Quantity                                               Cycles
   ====================================================== ======
   A beats                                                136
   start                                                  1
   schedule, 693 steps                                    693
   B rows, three cycles each, to the last row offered     47
   first A beat taken to last B row offered, idle unit    877
   interval between sets, inversion saturated             694
   ====================================================== ======

A row of B is read as columns 0 to 7 and then 8 to 15 from all eight B
banks. The second read stays on the bank outputs while the row is offered,
so no row register is needed for it, and the next row is read once the
row is taken.

3.6 Failure and layer values
----------------------------

The pivot test (a positive normal d_l) is made on the operand of each pivot
reciprocal. Each final X entry (with the imaginary part of a diagonal entry
set to +0) and each B entry is tested for infinity and NaN as it is
written. The drop decisions, values and row scales are combinational in the
layer copies, and the scales are registered for the row-scale reads.
After the last step the set record is stored with its B half, with
``INV_FAILED`` set on a failure of a set whose descriptor is legal and
``LAYER_DROPPED`` set when the dropped mask is nonzero. A set that failed
or has ``DESC_ILLEGAL`` has its rows sent as zeros and its values and mask
cleared.

4 Apply
=======

4.1 Array pipeline
------------------

The apply array takes one tile pass per cycle, which is one sample beat times
one weight tile of the active bank. Each of its 16 rows (``ils_mmse_apply_row``)
forms one output sample from the 16 complex products of its weight row. An
emitting pass writes its output beat into the output FIFO seven cycles after
it is issued. The registers of a pass are listed below.

.. table:: Apply stages

   ===== ================================ ===================================================
   Stage Registers                        Contents
   ===== ================================ ===================================================
   p1    ``sample_p1``, ``weight_p1``     sample beat and weight tile, each with its sums
   p2    ``product_*_p2``                 three real products per weight, 16 x 17 bits each
   p3    ``cproduct_*_p3``                complex products, 33 bits per part
   p4    ``quad_*_p4``                    sums of four complex products
   p5    ``row_sum_*_p5``                 row sums of 16 complex products
   p6    ``acc_*_p6``                     row sums accumulated over the tiles of an RE
   p7    ``row_out_*_p7``                 shifted, rounded and saturated output sample
   ===== ================================ ===================================================

4.2 Complex products
--------------------

A complex product of the weight a + jb and the sample c + jd is formed from
three real products. The real part is c(a + b) - b(c + d) and the imaginary
part is c(a + b) + a(d - c). The sample sums c + d and d - c are formed once
per column as the beat enters p1 and are shared by every row. The weight sum
a + b is formed as the tile is read from the active bank, in the same cycle
as the bank read. The banks therefore hold only the 16-bit weights of
section 2.3, and the weight writes carry no sums.

The product c(a + b) reaches 2^31 when a, b and c are all -32768, so the
products are 33 bits wide. Each part of a complex product fits 33 bits, so the
two sums that form it wrap at 33 bits and are still exact. Every product and
sum is exact, so the outputs are the same bit for bit as with four real
products per complex product.

Of the two arrangements of the three-product form, the one with one weight
sum and two sample sums is used, because a sample sum serves all 16 rows and
a weight sum serves one weight. The weight sum could also be kept in the
bank beside each weight, either written by the weight stage or formed by the
apply unit as a weight enters the shadow bank. The costs at 16 rows are
compared below. The sample sums are the same in every case and are not
counted.

.. table:: Cost of the weight sum at 16 rows

   ===================================== =========== ====== ==================================
   Weight sum formed                     Added flops Adders Weight write interface
   ===================================== =========== ====== ==================================
   by the weight stage, kept in the bank 34,816      16     272 bits wider, 784 bits a write
   at the shadow bank write, kept        34,816      16     unchanged
   at the tile read (used)               4,352       256    unchanged
   ===================================== =========== ====== ==================================

The two banks hold 2,048 weights, so a kept sum costs 17 flops for each of
them, while the read needs the sums of only the 256 weights of one tile. The
bank read had 1,321.8 ps of slack in the four-product netlist, so the 17-bit
adder fits in its cycle and the latency stays at seven cycles.

4.3 Product form and size
-------------------------

Both product forms were synthesized with four of the 16 rows by
``make synth-timing-mmse-apply`` and timed at the slow corner before
placement against the 2.5 ns clock. The four-product form takes the real
products ac, bd, ad and bc of 16 x 16 bits in p2 and forms ac - bd and
ad + bc in p3. The results are listed below.

.. table:: Apply array at four rows by product form

   =================== ======= ======= ========= ================= =====================================
   Product form        Cells   One row Top level Worst setup slack Worst path
   =================== ======= ======= ========= ================= =====================================
   four real products  922,867 124,913 9,274     +388.8 ps         row accumulator, low to high half
   three real products 845,835 102,691 21,133    +450.7 ps         shift amount to the rounded output
   =================== ======= ======= ========= ================= =====================================

A row of the three-product form is 22,222 cells smaller, and the operand sums
and wider operand registers add 11,859 cells at the top level of the unit.
The banks are 368,180 cells in both forms, because they are synthesized at
full size even with four rows. A weight sum kept in the banks would
therefore add its 34,816 flops to the four-row figure as well. The three-product form is smaller
by 77,032 cells (8.3 %) and meets the clock, so it is the form used.

5 Reset distribution
====================

``ils_rst_sync`` releases ``rst_n`` through two stages and builds the second
stage once per unit instance and once for the cycle count of the top level.
Every copy is cleared by the port reset and loads the first stage, so all
copies leave reset on the same clock edge. Each of the seven units listed in
section 1 takes its ``rst_n`` from a copy of its own.

Each unit assumes its reset at the port 30 % of the cycle after the clock
edge, like every other input. The unit's own run (layout, or
``make synth-timing-mmse-<unit>`` before placement) times the reset tree from
the port to its flops and through its own gate to its ready outputs. A copy
must therefore deliver its reset to the unit port within the same 30 % and no
earlier than the 25 ps minimum input delay. The reset paths and the runs that
time them are listed below.

.. table:: Reset paths

   =================================== ========================= ================================
   Path                                Checks                    Timed by
   =================================== ========================= ================================
   Port reset to the synchronizer      none                      false path
   First stage to each copy            setup, hold               ``make synth-timing-reset``,
                                                                 ``make synth-timing-mmse``
   Copy to the unit's ``rst_n`` port   arrival window            ``make synth-timing-reset``
   Copy to the cycle count flops       recovery, removal         ``make synth-timing-reset``
   Unit port to the unit's flops and   recovery, removal, setup, unit layout (``make pnr-mmse``)
   through its ready gate to the       hold                      and the unit's own synthesis run
   block port
   =================================== ========================= ================================

The port reset is asserted asynchronously, and at its release the copies
cannot change because their inputs, from the first stage, are still low.
``make synth-timing-reset`` times the synchronizer, the copies and the cycle
count at the slow (WC) and fast (BC) corners with every unit as a black box.
``make synth-timing-mmse`` treats every path from a copy as false, because
before placement a copy drives every reset pin of its unit over one unbuffered
net. ``make synth-timing-reset`` covers the copy up to the unit port, and the
unit's own runs cover the rest.
