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
swap, and the weight stage writes nothing in the cycle of its commit.

2.4 Events
----------

The apply unit reports each cycle's condition of the interface specification
section 9.3 (busy, stalled for weights, input or output), each RE taken and
sent, each info record sent with the set's status, and each older sample
packet dropped. Ingress reports each accepted descriptor.
