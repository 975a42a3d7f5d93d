=======================================
Ilsan-MMSE Interface Specification
=======================================

1 Design
========

Ilsan-MMSE is a fixed-function massive-MIMO block for 64 antennas and 1 to 16
layers. For each weight set it takes a 64 x K channel estimate H and a noise
variance s2, computes MMSE weights and applies them to a packet of resource
elements (REs). A set is either a detection set (uplink) or a precoding set
(downlink), and sets of both modes follow each other in any order.

In detection the block computes the unbiased MMSE estimate
x = D^-1 (H^H H + s2 I)^-1 H^H y of the K layer symbols of each RE, where D
holds the per-layer gains mu_k = 1 - s2 [A^-1]_kk with A = H^H H + s2 I, and
reports each layer's post-equalization SINR. In precoding it computes
x = P s for the 64 antennas of each RE, where P = H A^-1 with every column
scaled to unit norm.

Five stages work on five sets at once: channel ingress, Gram, inversion,
weights and apply. The block is independent of the Ilsan-VDSP core and shares
only leaf modules with it.

2 Ports, clock and reset
========================

2.1 Ports
---------

The block has one clock, one active-low asynchronous reset, an AXI4-Lite
register port, two stream inputs, two stream outputs and one interrupt, as
listed below. Every port is synchronous to ``clk``.

.. table:: Top-level ports

   ======================== ====== ========= ====================================================
   Port                     Dir    Width     Notes
   ======================== ====== ========= ====================================================
   ``clk``                  in     1         Block clock, 400 MHz
   ``rst_n``                in     1         Asynchronous reset, active low
   ``s_axil_*``             in/out 12 / 32   AXI4-Lite ``aw w b ar r`` channels, address and data
   ``s_axis_chan_tdata``    in     512       Descriptor and channel beats
   ``s_axis_chan_tvalid``   in     1
   ``s_axis_chan_tready``   out    1
   ``s_axis_chan_tlast``    in     1         Last channel beat of a set
   ``s_axis_in_tdata``      in     512       Sample beats
   ``s_axis_in_tvalid``     in     1
   ``s_axis_in_tready``     out    1
   ``s_axis_in_tlast``      in     1         Last sample beat of a set
   ``s_axis_in_tuser``      in     16        Sequence number of the set
   ``m_axis_out_tdata``     out    512       Output beats
   ``m_axis_out_tvalid``    out    1
   ``m_axis_out_tready``    in     1
   ``m_axis_out_tlast``     out    1         Last output beat of a set
   ``m_axis_info_tdata``    out    512       Info record beats
   ``m_axis_info_tvalid``   out    1
   ``m_axis_info_tready``   in     1
   ``m_axis_info_tlast``    out    1         Second beat of a record
   ``irq``                  out    1         Level interrupt
   ======================== ====== ========= ====================================================

The AXI4-Lite port has no protection signals. Every stream follows the
AXI4-Stream rules: a beat transfers in a cycle where TVALID and TREADY are
both high, and once TVALID is raised it stays high, with TDATA, TLAST and
TUSER stable, until the beat transfers. The block keeps these rules on its
outputs and expects them on its inputs. TREADY of an input may rise and fall
at any time.

2.2 Samples
-----------

Every sample is complex Q15 in 32 bits, with the real part in bits [15:0] and
the imaginary part in bits [31:16], each in two's complement. A 512-bit beat
holds 16 samples, sample i in bits [32i+31:32i].

2.3 Reset
---------

``rst_n`` is asserted asynchronously and released through a two-stage
synchronizer inside the block. While the synchronized reset is asserted,
every TREADY and TVALID output and every AXI4-Lite ready and valid output is
low and ``irq`` is low, so no transfer is accepted or offered. The first
cycle after the synchronized reset ends is a normal cycle, and a transfer
presented in it is accepted as usual. The exception is ``s_axis_in_tready``.
It is driven by a flop that still holds its reset value in that cycle, so the
first sample beat can be accepted from the second cycle on. There is one
clock domain, so a reset always covers the whole block. ``rst_n`` must stay
low for at least two clock cycles with the clock running.

An output TVALID can fall at a reset without a transfer. The SoC must reset
the stream sinks and the AXI4-Lite master with the block, or stop them with
nothing outstanding, and a sink drops a partly received packet or record.

A reset loses every set in flight, including partly received channel and
sample packets and partly sent output packets and info records. After it the
registers hold their reset values, the counters are zero and every channel
buffer slot is free. The SoC must restart both stream sources at a set
boundary. After reset the sequence number of the first accepted descriptor
is taken as the start of the sample sequence.

3 Channel stream
================

3.1 Packet
----------

Each set arrives on ``s_axis_chan`` as one packet of 65 beats: a descriptor
beat, then 64 channel beats. Channel beat m holds row m of H, the 16 layer
coefficients of antenna m, with layer k in bits [32k+31:32k]. TLAST is set on
the 64th channel beat and on no other beat.

3.2 Descriptor
--------------

The descriptor beat holds the fields below. Every bit not listed is reserved
and must be zero.

.. table:: Descriptor beat

   =========== ======================= ===================================================
   Bits        Field                   Meaning
   =========== ======================= ===================================================
   [15:0]      ``SEQ``                 Sequence number of the set
   [31:16]     ``TAG``                 Returned in the info record
   [36:32]     ``K``                   Layers, 1 to 16
   [40]        ``MODE``                0 detection, 1 precoding
   [60:48]     ``RES``                 REs in the set, 1 to 4,096
   [95:64]     ``S2``                  Noise variance, binary32
   [100:96]    ``SHIFT``               Output shift, two's complement, -16 to 15
   =========== ======================= ===================================================

The descriptor is illegal when ``K`` is 0 or above 16, ``RES`` is 0 or above
4,096, ``S2`` is NaN, infinite, below zero or at least 2^60, or a reserved
bit is set. Section 8 gives the outcome. The bound on ``S2`` lies far above
any noise level of Q15 samples (the Gram diagonal is below 2^38), and it
keeps the squared entries of the precoding norm of section 6.3 clear of
underflow. An ``S2`` of -0 is legal and is taken as +0
everywhere, so a zero-forcing set reports an SINR of +infinity with either
sign.

The SoC numbers sets consecutively modulo 2^16 and gives each set's sample
packet the same number in TUSER. ``TAG`` is not interpreted.

3.3 Scaling
-----------

The block works on the raw integers of the Q15 samples. With h, y and s the
integer values of the channel coefficients, received samples and layer
symbols, ``S2`` is given in the same integer units as the entries of h^H h.
A noise variance sigma^2 on samples of full scale 1 is therefore
``S2`` = sigma^2 · 2^30.

4 Sample and output streams
===========================

4.1 Detection
-------------

A detection set of n REs takes 4n beats on ``s_axis_in``. Beat b of an RE
(b = 0 to 3) holds the received samples of antennas 16b to 16b+15, antenna
16b+i in sample i. It gives n beats on ``m_axis_out``, one per RE, holding
layers 0 to 15, layer k in sample k. Layers at or above K are zero.

4.2 Precoding
-------------

A precoding set of n REs takes n beats on ``s_axis_in``, one per RE, holding
the symbols of layers 0 to 15, layer k in sample k. Symbols of layers at or
above K are ignored. It gives 4n beats on ``m_axis_out``. Beat b of an RE
holds the samples of antennas 16b to 16b+15, antenna 16b+i in sample i.

4.3 Framing
-----------

TLAST marks the last beat of a set's sample packet, and TUSER carries the
set's sequence number on every beat. The block reads TUSER on the first beat
of each packet only. A packet is the run of beats from the first beat after
reset or after a beat with TLAST up to the next beat with TLAST.

On ``m_axis_out`` TLAST is set on the last output beat of a set that ends at
its RE count or at a sample TLAST at the end of an RE. A set that ends inside
an RE (section 8) leaves its last output beat without TLAST, and its info
record marks its end. A set with no RE has no output beat.

5 Info stream
=============

After the last output beat of a set the block sends one info record of two
beats on ``m_axis_info``, with TLAST on the second. Every set that entered
the block through a descriptor gets exactly one record, in set order. The
first beat holds the header below, and unlisted bits are zero.

.. table:: Info record header beat

   =========== ================ ==========================================================
   Bits        Field            Meaning
   =========== ================ ==========================================================
   [15:0]      ``SEQ``          Sequence number from the descriptor
   [31:16]     ``TAG``          Tag from the descriptor
   [36:32]     ``K``            ``K`` field of the descriptor
   [40]        ``MODE``         Mode of the set
   [60:48]     ``RES``          REs produced (output completed for every one)
   [72:64]     ``STATUS``       Status bits, table below
   [127:96]    ``SATURATED``    Output components saturated in the set
   [143:128]   ``DROPPED``      Dropped-layer mask, layer k in bit k
   [191:160]   ``LATENCY``      Weight latency in cycles
   =========== ================ ==========================================================

The status bits of a set are listed below. The same bit positions are used
in the ERROR register.

.. table:: Status bits

   === ===================== =======================================================
   Bit Name                  Set when
   === ===================== =======================================================
   0   ``DESC_ILLEGAL``      the descriptor is illegal
   1   ``CHAN_EARLY``        channel TLAST came before the 64th channel beat
   2   ``CHAN_LONG``         the 64th channel beat had no TLAST
   3   ``SAMPLE_EARLY``      the sample packet ended before the set's last beat
   4   ``SAMPLE_LONG``       the set's last sample beat had no TLAST
   5   ``SAMPLE_MISSING``    a newer sample packet closed the set with no RE
   6   ``INV_FAILED``        the inversion failed (section 6.4)
   7   ``LAYER_DROPPED``     at least one layer was dropped
   8   ``SATURATED``         at least one output component saturated
   === ===================== =======================================================

The second beat holds 16 binary32 per-layer values, layer k in bits
[32k+31:32k]. In detection the value is the SINR of the layer, in precoding
the normalization 1/||w_k|| applied to its weights. Layers at or above K,
dropped layers and every layer of a set with ``DESC_ILLEGAL`` or
``INV_FAILED`` give +0.

``LATENCY`` counts the cycles from the cycle in which the set's channel packet
ends (its last accepted channel beat, or the last dropped beat of section 8)
to the cycle in which the set's last weight is written into the apply unit.
For a set entering an idle block this is the weight latency, and under load
it includes the wait for the sets ahead. It wraps modulo 2^32.

6 Arithmetic
============

6.1 Conventions
---------------

Binary32 operations are IEEE 754 with rounding to nearest even and
subnormals kept, and every NaN result is the canonical quiet NaN 0x7FC00000.
fma(a, b, c) is fusedMultiplyAdd with one rounding, a product a · b is
fma(a, b, -0), and a sum a + b is fma(a, 1, b). rcp(x) and rsq(x) are the
reciprocal and reciprocal square root of the special-function algorithm of
the Ilsan-VDSP Interface Specification, section 14, for binary32, bit for
bit, including rcp(+0) = +infinity. Flags are not kept.

The complex multiply-accumulate of two complex binary32 values a and c onto
an accumulator acc is, as in the Ilsan-VDSP Interface Specification,
section 7.1,

   cmac(acc, a, c).re = fma(a.re, c.re, fma(-a.im, c.im, acc.re))

   cmac(acc, a, c).im = fma(a.re, c.im, fma(a.im, c.re, acc.im))

where -v flips both signs of v and conj(v) flips the sign of its imaginary
part. Both are exact.

A binary32 value x that is finite and nonzero is written x = (-1)^s · m ·
2^(e-23) with the integer significand m below 2^24, where e is the unbiased
exponent of a normal number and -126 for a subnormal one.

rnd(v) of a real value v is v rounded to the nearest integer with ties away
from zero, and sat16(v) limits an integer to -32768 to 32767.

6.2 Gram
--------

With K' = K for ``K`` from 1 to 16 (also in an illegal descriptor),
K' = 0 for ``K`` = 0 and K' = 16 for ``K`` above 16, the matrix A is formed as follows, upper triangle only
(i <= j).

- For i <= j < K': G_ij = sum over m of conj(h_mi) · h_mj, computed exactly
  in integers (38 bits plus sign for each component), then each component
  converted to binary32 once, rounded to nearest even. Diagonal entries have
  an imaginary part of exactly zero.
- A_ii = G_ii.re + S2 (binary32 sum) for i < K', with imaginary part +0.
  A_ij = G_ij for i < j < K'.
- For i >= K': A_ii = 1.0 and A_ij = 0 for j > i. For i < K' <= j: A_ij = 0.
  Zeros are +0 in both components.

6.3 Inversion
-------------

The inversion works on the 16 x 16 Hermitian matrix A with A_ji = conj(A_ij)
and computes A^-1 = L^-H D^-1 L^-1 from A = L D L^H, where L is unit lower
triangular and D real diagonal. Every result below is defined by the
operations and the order given, so a model reproduces every bit.

Factorization. Start with c_ij = A_ij for i >= j (c_ij = conj(A_ji) for
i > j, and c_jj = A_jj). For l = 0 to 15 in order:

1. d_l = c_ll.re, r_l = rcp(d_l). The pivot fails when d_l is not a positive
   normal number (zero, subnormal, negative, infinite or NaN).
2. For i > l: L_il.re = c_il.re · r_l and L_il.im = c_il.im · r_l.
3. For every k with l < k <= 15 and every i with k <= i <= 15:
   c_ik = cmac(c_ik, -c_il, conj(L_kl)).

Each c_ik therefore receives its updates in increasing l.

Inverse of L. M = L^-1 is unit lower triangular. For every j < i, start with
acc = -L_ij, apply acc = cmac(acc, -L_il, M_lj) for l = j+1 to i-1 in
increasing order, and set M_ij = acc.

Scaled columns. For l > k: N_lk.re = r_l · M_lk.re and N_lk.im = r_l · M_lk.im.
N_kk = r_k with imaginary part +0. M_kk = 1.0 with imaginary part +0.

Inverse. For every i <= k, start with acc = +0 in both components and apply
acc = cmac(acc, conj(M_li), N_lk) for l = k to 15 in increasing order. Then
X_ik = acc is the upper triangle of A^-1, except that the imaginary part of
every diagonal entry X_kk is set to +0. The lower triangle is
X_ki = conj(X_ik).

Per-layer values of detection, for k < K:

- t_k = S2 · X_kk.re, mu_k = fma(-S2, X_kk.re, 1.0), value_k =
  rcp(t_k) + (-1.0), s_k = rcp(mu_k).
- The layer is dropped when mu_k <= 2^-8 (0x3B800000) or mu_k is NaN.

Per-layer values of precoding, for k < K:

- q_k,p = ((+0 + ``|X_k,p|^2``) + ``|X_k,p+4|^2`` + ``|X_k,p+8|^2``) + ``|X_k,p+12|^2`` for
  p = 0 to 3, each step q = fma(x.re, x.re, fma(x.im, x.im, q)) with x the
  entry X_kj of row k (j < k taken from the lower triangle), in the order
  written.
- q_k = (q_k,0 + q_k,1) + (q_k,2 + q_k,3).
- n_k = fma(-S2, q_k, X_kk.re), the squared norm ||w_k||^2.
- The layer is dropped when n_k <= 2^-8 · X_kk.re (the product rounded to
  binary32) or n_k is NaN. Otherwise s_k = rsq(n_k) and value_k = s_k.

A dropped layer and every layer k >= K has s_k = +0 and value_k = +0, and its
bit is set in ``DROPPED`` only for k < K.

Scaled inverse. For every row k and column j, B_kj.re = s_k · X_kj.re and
B_kj.im = s_k · X_kj.im.

Failure. The inversion fails when any pivot fails or any entry of X or B is
infinite or NaN. A failed inversion and a set with ``DESC_ILLEGAL`` give B = 0
(+0 in every component), every value_k = +0 and ``DROPPED`` = 0, and the
failure sets ``INV_FAILED``. A set with ``DESC_ILLEGAL`` does not set
``INV_FAILED``.

6.4 Weights
-----------

Row conversion. For each row k of B, E_k is the largest e over the nonzero
components of the row (32 values, real and imaginary parts of B_k0 to
B_k15). Each component x with sign s, significand m and exponent e becomes
the integer q = (-1)^s · rnd(m · 2^(e - E_k)), so ``|q| < 2^24``. A zero component
gives q = 0, and a row of zeros gives E_k = 0 and q = 0 throughout.

Exact products. For every row k and antenna m,

   W_km = sum over j of q_kj · conj(h_mj)   (j = 0 to 15)

in exact integers (45 bits plus sign per component). The weight of layer k
at antenna m is W_km · 2^(E_k - 23).

Detection. For each row k, p_k is the index of the most significant set bit
over the magnitudes of all 128 components of W_k0 to W_k63. Each component
w becomes sat16(rnd(w · 2^(14 - p_k))). The row exponent is
e_k = p_k + E_k - 22, limited to -64 to 63. A row of zeros gives zero
weights and e_k = 0.

Precoding. Each weight is conj(W_km) · 2^(E_k - 8) rounded component by
component, sat16(rnd(W_km.re · 2^(E_k - 8))) for the real part and
sat16(rnd(-W_km.im · 2^(E_k - 8))) for the imaginary part. Every row exponent
is -15.

The limit on e_k never changes an output, because a detection sum is below
2^39 in magnitude and ``SHIFT`` is between -16 and 15.

6.5 Apply
---------

Let Q_km be the 16-bit complex detection weight of layer k at antenna m,
and P_mk the precoding weight of antenna m and layer k (the conjugated
value above). For each RE the block computes the exact complex sums

- detection, layer k: S_k = sum over m = 0 to 63 of Q_km · y_m,
- precoding, antenna m: S_m = sum over k = 0 to 15 of P_mk · s_k,

with 16-bit by 16-bit products. Detection sums fit in 38 bits plus sign. With
H, y and s read as Q15 fractions, a detection output is the layer estimate
and a precoding output the antenna sample, each in Q15 scaled by 2^SHIFT. The
output component is sat16(rnd(S · 2^(e + SHIFT))), where e is e_k of the
layer in detection and -15 in precoding, applied to the real and imaginary
parts separately. In precoding the symbols of layers at or above K meet zero
weights. Each output component that sat16 limits counts once in
``SATURATED``.

7 Set pipeline and stream depth
===============================

A set passes through the stages in order. Channel ingress writes the channel
beats into a free slot of the four-slot channel buffer. Gram forms A, the
inversion computes B and the per-layer values, the weight stage writes the
weights into the shadow bank of the apply unit and frees the slot, and the
apply unit runs the set's REs with the active bank. The banks swap after the
last weight read of the active set, which in precoding is the fourth tile
pass of the last RE.

The channel stream can run ahead of the sample stream only by the depth of
the pipeline. While the apply unit holds set n, the block accepts every
channel beat of sets up to n+5 once the stages ahead have taken them. A
channel beat of set n+6 or later may wait until the last sample beat of set n
has been accepted and its last weight read done. An SoC must therefore send
set n's sample packet in full without waiting for the acceptance of any
channel beat of set n+6 or later, and must take output beats and info records
without waiting for channel or sample acceptance. Breaking this rule can
deadlock the SoC and the block together.

Sample beats enter a two-beat buffer in front of the apply unit.
``s_axis_in_tready`` is driven by a flop, so it has no path from an input
port. It is high while the buffer has a free entry and, one cycle before,
the apply unit had a set's weights or was dropping a packet. Sample beats
therefore wait at the port while no set has weights, except that up to two
beats offered as a set closes can be taken into the buffer ahead of the next
set. A beat reaches the apply unit in the cycle after it is accepted and
waits in the buffer until the apply unit takes it. The buffer passes one
beat per cycle and adds no idle cycle to the apply unit.

The apply unit stalls only when the next set's weights are not ready, when no
sample beat waits in the buffer or when the output or info path is full. A
set whose weights are complete by the last weight read of the set before it
follows with no idle cycle in either mode.

8 Errors
========

Every error is reported in the set's info record and in a sticky bit of the
ERROR register, and raises ``irq`` when its interrupt is enabled. A set with
an error still passes through the pipeline and gets its info record. The
cases are listed below.

.. table:: Error cases

   ========================================= ==================================================================
   Case                                      Outcome
   ========================================= ==================================================================
   Illegal descriptor                        ``DESC_ILLEGAL``. The set runs with zero weights, so its outputs
                                             are zero. With ``RES`` out of range the set takes 4,096 REs, so
                                             in practice it ends at its sample TLAST with ``SAMPLE_EARLY``.
   Channel TLAST before the 64th beat        ``CHAN_EARLY``. The missing channel beats are zero. TLAST on the
                                             descriptor beat gives a set with every channel beat zero.
   No channel TLAST on the 64th beat         ``CHAN_LONG``. Later beats are dropped up to and including the
                                             next TLAST. A descriptor among them is dropped, and its set
                                             never exists inside the block.
   Sample TLAST before the set's last beat   ``SAMPLE_EARLY``. The set ends there. In detection a partial RE
                                             is dropped. ``RES`` of the record gives the REs produced.
   No sample TLAST on the set's last beat    ``SAMPLE_LONG``. Later beats are dropped up to and including the
                                             next TLAST, and the info record follows that TLAST.
   Sample packet older than the set expected The packet is dropped up to and including its TLAST, and ERROR
                                             bit 9 (``SAMPLE_OLD``) is set. No info record is sent for it.
   Sample packet newer than the set expected The expected set ends with no RE and ``SAMPLE_MISSING``, and the
                                             packet is compared with the next set.
   Pivot failure or non-finite inverse       ``INV_FAILED``. Zero weights and zero per-layer values.
   Weak layer                                ``LAYER_DROPPED``. The layer's weights and value are zero and its
                                             ``DROPPED`` bit is set.
   Output saturation                         ``SATURATED``. The component is limited to 0x7FFF or 0x8000 and
                                             counted in ``SATURATED`` of the record.
   S2 = 0                                    Legal, zero forcing. A perfectly separated layer reports an SINR
                                             of +infinity.
   ========================================= ==================================================================

Sample packets are paired with sets by sequence number. When the apply unit
has a set's weights and the first beat of a packet waits in the input buffer
of section 7, the difference
d = (TUSER - SEQ) modulo 2^16 is taken as a signed 16-bit number. A packet
with d = 0 belongs to the set, d < 0 is older and d > 0 is newer. A packet
whose first beat arrives while no set has weights waits for one. A set
closed by a newer packet sends its info record without waiting for that
packet's first beat to be taken.

9 Registers
===========

9.1 Map
-------

The AXI4-Lite registers are 32 bits wide at the offsets below, and address
bits [1:0] are ignored. A write must set all four bits of ``wstrb``. A write
with any other strobe answers SLVERR and changes nothing. A write to a
read-only register answers OKAY and changes nothing. An access to an offset
not listed answers DECERR whatever its strobes, and such a read returns zero.
Unused bits read as zero.

.. table:: AXI4-Lite registers

   ====== ================ ====== =========== ======================================================
   Offset Name             Access Reset       Fields
   ====== ================ ====== =========== ======================================================
   0x000  ``ID``           RO     0x0100_1040 [7:0] antennas (64), [15:8] layers (16), [31:16] version
   0x004  ``CONTROL``      RW     0           [0] ``ENABLE``, [1] ``CLEAR`` (write 1 clears every counter,
                                              reads 0)
   0x008  ``STATUS``       RO     0           [0] ``BUSY``, a set in flight; [1] ``IRQ``, the ``irq`` output
   0x00C  ``ERROR``        RW1C   0           [8:0] status bits of section 5, [9] ``SAMPLE_OLD``
   0x010  ``IRQ_ENABLE``   RW     0           [9:0] interrupt enable of each ``ERROR`` bit
   0x020  ``CYCLES``       RO     0           Clock cycles since the last reset or clear
   0x024  ``SETS``         RO     0           Info records sent
   0x028  ``RES_IN``       RO     0           REs taken from ``s_axis_in`` for a set
   0x02C  ``RES_OUT``      RO     0           REs whose last output beat was sent
   0x030  ``APPLY_BUSY``   RO     0           Cycles with a tile pass
   0x034  ``STALL_WEIGHT`` RO     0           Cycles stalled for weights
   0x038  ``STALL_INPUT``  RO     0           Cycles stalled for input
   0x03C  ``STALL_OUTPUT`` RO     0           Cycles stalled for output
   ====== ================ ====== =========== ======================================================

``irq`` is high while any ``ERROR`` bit and its ``IRQ_ENABLE`` bit are both
set. ``BUSY`` is set from the acceptance of a descriptor until the last info
record of the sets accepted so far has been sent.

Requests are answered in the order they are accepted, each exactly once. A
read answers in the cycle after its address is taken. A write answers at
most two cycles after both its address and its data have been taken, or
after the response ahead of it has been taken if that is later. A response
stays offered until the master takes it.

9.2 Enable
----------

After reset ``ENABLE`` is clear and ``s_axis_chan`` accepts no descriptor
beat. Every write to ``CONTROL`` loads ``ENABLE`` from bit 0, so a write that
clears the counters of a running block sets both bits. While ``ENABLE`` is clear the channel stream accepts no new descriptor,
and sets in flight, including a channel packet under way, finish. The sample
stream is not gated by ``ENABLE``.

9.3 Counters
------------

Counters are 32 bits and wrap. Each cycle the apply unit is in exactly one of
the conditions below, and only the first four are counted.

.. table:: Apply cycle conditions

   ================ ==========================================================================
   Counter          Condition
   ================ ==========================================================================
   ``APPLY_BUSY``   a tile pass (one sample beat times one weight tile) enters the array
   ``STALL_OUTPUT`` not busy, weights and a sample beat are ready, and the output or info path
                    has no room
   ``STALL_INPUT``  not busy, the active set has weights and room, and no sample beat waits
                    in the input buffer of section 7
   ``STALL_WEIGHT`` not busy, a sample beat is offered or waits in the input buffer, and no set
                    has weights
   (not counted)    every other cycle, for example a dropped beat or an idle block
   ================ ==========================================================================

``RES_IN`` counts an RE when its last sample beat is taken for a set, and
``RES_OUT`` when its last output beat is sent.

10 Requests that meet
=====================

The outcome of every case in which requests meet on one register or
resource is given below.

.. table:: Meeting requests

   ================================================ =========================================================
   Case                                             Outcome
   ================================================ =========================================================
   ``ERROR`` clear and a new error on the same bit  The bit stays set
   ``CLEAR`` and a counter increment                The counter reads zero after the cycle
   Write and read of one register in one cycle      The read returns the value before the write
   ``ENABLE`` cleared while a descriptor is offered The descriptor is taken if TREADY was high in that
                                                    cycle, and its set finishes
   Channel and sample beats of one set at once      Independent. Sample beats wait for the weights.
   ================================================ =========================================================

11 Targets
==========

The targets below are measured in simulation with the block's counters and
its info records.

- Throughput. A slot of 137 sets (136 of 288 REs and one of 144), 16 layers,
  with streams that never stall, finishes within 200,000 cycles in each mode,
  and apply utilization (``APPLY_BUSY`` over the cycles from the first
  accepted sample beat to the last output beat) is at least 95 %.
  Back-to-back sets of 256 REs keep it at least 90 %.
- Latency. A set entering an idle block reports ``LATENCY`` of at most 3,072
  cycles in each mode.
- Accuracy. The reference is a float64 unbiased MMSE detector and
  normalized precoder on the same Q15 inputs and ``S2``, with the weights of
  the layers that section 6.3 drops set to zero. For every set whose
  regularized Gram matrix has a condition number up to 1,000 and whose
  float64 outputs have an RMS of at least 1,000 LSB, the normwise relative
  error of the unsaturated outputs is at most 1e-3, and the SINR of each kept
  layer is within a relative 1e-3.
- Clock. 400 MHz on ASAP7 at the slow and fast corners.
