=======================================
Ilsan-MMSE Architecture
=======================================

1 Units
=======

The block is built from the seven units below. The package ``ils_mmse_pkg``
holds the shared types, and the top level ``ils_mmse`` connects the units,
synchronizes the reset and keeps a free-running 32-bit cycle count used for
the latency stamps.

.. table:: Units

   =================== ==================================================================
   Module              Contents
   =================== ==================================================================
   ``ils_mmse_chan``   descriptor check, channel beats into a free slot, framing checks
   ``ils_mmse_hbuf``   four slots of 64 x 512 bits, one single-port RAM each, free list
   ``ils_mmse_gram``   exact integer H^H H, conversion to binary32, S2 and unused layers
   ``ils_mmse_inv``    LDL^H factorization, inverse, per-layer values and row scale
   ``ils_mmse_weight`` row conversion, exact weight products, rounding, bank writes
   ``ils_mmse_apply``  16 x 16 complex multiplier array, weight banks, output and info
   ``ils_mmse_csr``    AXI4-Lite registers, sticky errors, interrupt and counters
   =================== ==================================================================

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

``ils_mmse_inv`` runs one static schedule for every set. A table of 571
steps (``ils_mmse_inv_table``, written by
``rtl/tables/gen_ils_mmse_inv_table.py``) issues in each step up to one
operation to each of eight complex lanes and one to the special-function
pipeline (``ils_sfu_newton``). A lane holds four ``ils_fma``, two inner and
two outer as in the core's complex multiply-accumulate, so the unit has 32
FMAs. The schedule is the same for both modes and every ``K``. Both modes'
per-layer values are computed, and the mode selects one set of them.

The operations are listed below. The operands a, c and acc are read from
the entries, and a read can flip the signs of a (negate), of a.im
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

The latencies that the schedule obeys are given below, counted from the
step in which the operands are read.

.. table:: Schedule latencies

   =============================================== ======
   Path                                            Cycles
   =============================================== ======
   lane result readable by a later step            8
   accumulator forwarded from the own lane result  4
   special-function result readable                11
   row scale s_k after its inputs are readable     1
   =============================================== ======

A CMAC that continues a sum in the same lane exactly four steps later takes
its accumulator from the lane's result register at the inner add stage.
Every other operand is read from the entries.

3.2 Entries and buffers
-----------------------

Every entry is a flop in ``ils_mmse_inv_file``, and nothing is reused
within a set. The entries and buffers are listed below.

.. table:: Inversion storage

   ====================== ======= ====== =============================================
   Region                 Entries Bits   Contents
   ====================== ======= ====== =============================================
   A receive half         136     64     beats of A in arrival order
   C                      136     64     c_ik, i >= k, updated in place
   L, M, N                120     64     strictly lower entries each
   X                      136     64     upper triangle, sums kept in place
   r                      16      64     rcp(d_l) with imaginary part +0
   per-layer              240     32     t, mu, rcp(t), SINR, rcp(mu), four partial
                                         norms, three sums, n, 2^-8 X_kk, rsq(n)
   B halves               2 x 256 64     rows of B and the set record per half
   ====================== ======= ====== =============================================

The entries are distributed over the lanes. Lane p owns rows p and 15-p of
C, L, M and N, columns p and 15-p of X and the per-layer entries of layers
p and 15-p, 109 entries per lane. Every operation runs in the lane that owns
its result, so each entry is written by one lane, and r and the per-layer
entries also by the special-function pipeline. A sum continues in the lane
that holds it, so the accumulator is always an own entry.

Each lane has three read ports (a, c, acc) and the special-function
pipeline one, 25 in all. Each port is its own multiplexer, so reads never
conflict, and it reaches only the entries its operations use, as listed
below. A port's address comes from the table register, and the read data
is registered before the first lane stage. A norm step takes c from the a
read.

.. table:: Read port reach

   ================= ===== ================================================ =======
   Port              Count Stored entries reached                           Entries
   ================= ===== ================================================ =======
   a                 8     own C, L and per-layer, all of M and X           318
   acc               8     own C, L, M, X and per-layer                     94
   c                 8     L, M, N and r                                    376
   special function  1     C and per-layer                                  376
   ================= ===== ================================================ =======

The a, c and acc ports also reach the constants +0, -0, 1.0, -1.0, S2, -S2
and 2^-8, and the c port the 16 row scales. The generator checks every
read and write against this reach, and the bound checker asserts that no
two lanes write one entry in one cycle.

The A receive half is copied into C in the cycle in which a set starts,
which frees it at once, so the receive half and C act as the two halves of
the A buffer. A set starts when the receive half is full and the B half it
will write is free. The B half is offered to the weight stage from the
cycle after the last step, one row per beat, and is freed by the beat with
``inv_weight_last``. At most three sets are inside the unit: one in the
receive half and two owning the B halves, one of them possibly running.

3.3 Schedule
------------

The generator lists the operations in the order of the interface
specification, section 6.3, and derives each read's producer from that
order. It then places the operations step by step, highest first by the
longest latency path to the end of the set, and replays the result to check
that every read sees its producer. Each c_ik therefore still receives its
updates in increasing l, and each sum of M, X and the norms keeps its
order. The phases overlap as shown below.

.. table:: Schedule phases

   ============================== =============================== ===========
   Phase                          Operations                      Steps
   ============================== =============================== ===========
   Pivots and L                   16 RCP, 120 FMA                 0 to 405
   Updates of c                   680 CMAC                        19 to 397
   Inverse of L                   560 CMAC, 15 FMA                34 to 412
   Scaled columns N               120 FMA                         42 to 430
   X = M^H N                      816 CMAC                        12 to 471
   Per-layer values, both modes   256 CMAC, 128 FMA, 48 RCP/RSQ   433 to 527
   Row scale B = S X              256 FMA                         524 to 562
   Drain                                                          563 to 570
   ============================== =============================== ===========

The pivot chain sets the length. One pivot step is the reciprocal of d_l
(11 cycles), the scale L_(l+1)l (8) and the update of c_(l+1)(l+1) (8), so
the pivots issue every 27 steps and the last at step 405. X_ik then needs
its last term with N_15,k, and precoding adds the norms, n_k and rsq(n_k)
before the row scale. The lanes carry 2,951 operations in 571 steps, 65 %
of their issue slots. Placing each operation in the lane that owns its
result costs 13 steps against a free choice of lane.

3.4 Cycle counts
----------------

The counts below were measured with the smoke testbench and streams that
never stall.

.. table:: Inversion cycle counts

   ====================================================== ======
   Quantity                                               Cycles
   ====================================================== ======
   A beats                                                136
   start, copy of A into C                                1
   schedule                                               571
   B rows                                                 16
   first A beat taken to last B row offered, idle unit    723
   interval between sets, inversion saturated             572
   ====================================================== ======

3.5 Failure and layer values
----------------------------

The pivot test (a positive normal d_l) is made on the operand of each pivot
reciprocal. Each final X entry (with the imaginary part of a diagonal entry
set to +0) and each B entry is tested for infinity and NaN as it is
written. The drop decisions, values and row scales are combinational in the
per-layer entries, and the scales are registered for the row-scale reads.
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
