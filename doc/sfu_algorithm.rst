Special-Function Unit Arithmetic
================================

Each lane contains one special-function unit (``ils_sfu``). It computes the
reciprocal and the reciprocal square root of binary32 and binary16 values and
converts between Q15 and the two floating-point formats. The unit accepts one
operation per cycle in either format and never stalls.

The reciprocal and the reciprocal square root are computed by a seed table
with linear interpolation, one Newton-Raphson step in integer arithmetic and a
final rounding to nearest even. Every intermediate value is defined below as
an integer, so a model that follows this section reproduces every result bit
and every flag of the hardware. The results are within 1 ulp of the exact
value, and they are exact where the exact value is representable.

1 Operation
-----------

1.1 Functions
~~~~~~~~~~~~~

The functions, selected by ``sfu_ctrl_t.func``, are listed in the following
table. Operand ``a`` and the result are 64 bits wide. A binary32 complex value
holds its real part in bits [31:0] and its imaginary part in bits [63:32]. In
packed binary16, element e occupies bits [32e+31:32e] with its real part in the
low 16 bits. A Q15 complex value has the layout of one binary16 element.

.. list-table::
   :header-rows: 1
   :widths: 12 6 82

   * - Function
     - fmt
     - Result
   * - SFU_RCP
     - 0
     - Bits [31:0] hold 1/x for x = a[31:0]. Bits [63:32] are zero.
   * - SFU_RCP
     - 1
     - For each element e, the real part holds 1/x for the real part x of
       element e, and the imaginary part is zero.
   * - SFU_RSQ
     - 0, 1
     - As SFU_RCP with 1/sqrt(x).
   * - SFU_Q2F32
     - any
     - The Q15 element selected by ``elem`` (a[32·elem+31:32·elem]) as a
       binary32 complex value, converted exactly.
   * - SFU_Q2F16
     - any
     - Both Q15 elements as packed binary16, each of the four components
       rounded to nearest even.
   * - SFU_F2Q
     - 0
     - The binary32 complex value a[63:0] as one Q15 complex value in bits
       [31:0]. Bits [63:32] are zero.
   * - SFU_F2Q
     - 1
     - Each binary16 element as a Q15 complex value in the same element
       position.

The imaginary parts of the operand of SFU_RCP and SFU_RSQ are ignored and
raise no flags. The flags of an operation are the OR of the flags of all its
components.

1.2 Interface and timing
~~~~~~~~~~~~~~~~~~~~~~~~

The ports of ``ils_sfu`` are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 28 10 16 46

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``clk``
     - in
     - logic
     - Clock
   * - ``rst_n``
     - in
     - logic
     - Asynchronous reset, active low
   * - ``lane_sfu_valid_r``
     - in
     - logic
     - Operation present
   * - ``lane_sfu_ctrl_r``
     - in
     - ``sfu_ctrl_t``
     - Function, format and Q15 element
   * - ``lane_sfu_a_r``
     - in
     - [63:0]
     - Operand
   * - ``sfu_lane_valid_w``
     - out
     - logic
     - Result present
   * - ``sfu_lane_result_w``
     - out
     - [63:0]
     - Result
   * - ``sfu_lane_flags_w``
     - out
     - ``flags_t``
     - Flags of the result, meaningful while ``sfu_lane_valid_w`` is asserted

An operation sampled at the clock edge that ends cycle R is presented on the
outputs during cycle R+10 (``LAT_SFU``). All three outputs are driven directly
by registers. Only the valid and control pipeline is reset.

2 Operand Decomposition
-----------------------

A finite nonzero input x of either format is written as

   x = (−1)^s · M · 2^(E−23),   2^23 ≤ M < 2^24,

with integers M and E. For a binary16 input the significand is placed at the
top of M, so the low 13 bits of M are zero. The decomposition of each kind of
input is given in the following table, where f is the fraction field, e the
biased exponent field and n the number of leading zeros of f within the field
(n = 0 when the top fraction bit is set).

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Input
     - M
     - E
   * - binary32 normal
     - 2^23 + f
     - e − 127
   * - binary32 subnormal
     - f · 2^(n+1)
     - −127 − n
   * - binary16 normal
     - (2^10 + f) · 2^13
     - e − 15
   * - binary16 subnormal
     - f · 2^(n+14)
     - −15 − n

M is split into the table index j = ⌊M / 2^16⌋ mod 128 (bits 22:16) and the
interpolation offset D = M mod 2^16 (bits 15:0).

3 Seed Table
------------

3.1 Tables
~~~~~~~~~~

The seed comes from one of three tables of 128 entries each. The table is
chosen by the function and, for the reciprocal square root, by the parity of
E. The argument u of the approximated function g lies in [1, 2) or [2, 4) and
is u = a + h · D / 2^16, where a and h are the start and width of segment j as
given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 8 30 22 16 12 12

   * - Table
     - Used for
     - u
     - a
     - h
     - g(u)
   * - T0
     - SFU_RCP
     - M / 2^23
     - 1 + j/128
     - 1/128
     - 1/u
   * - T1
     - SFU_RSQ, E even
     - M / 2^23
     - 1 + j/128
     - 1/128
     - 1/√u
   * - T2
     - SFU_RSQ, E odd
     - M / 2^22
     - 2 + j/64
     - 1/64
     - 1/√u

3.2 Entries
~~~~~~~~~~~

Each entry holds the minimax straight line over its segment, in terms of
d = D / 2^16. With b = a + h, the slope c1 and the base c0 are

   c1 = g(a) − g(b)

   t = √(a·b) for T0,   t = (2·c1/h)^(−2/3) for T1 and T2

   δ = g(a) − c1 · (t − a)/h − g(t)

   c0 = g(a) − δ/2

where t is the point at which the slope of g equals the slope of the chord and
δ is the largest distance between the chord and g. The stored integers are

   C0 = ⌊c0 · 2^20 + 1/2⌋,   C1 = ⌊c1 · 2^22 + 1/2⌋.

C0 is a 20-bit and C1 a 15-bit unsigned integer. The values are evaluated in
binary64. No product c0 · 2^20 or c1 · 2^22 lies within 10^−4 of a rounding
boundary, so every correct binary64 evaluation of these formulas gives the
same table.

The following table gives the first and last entry of each table as a check.
Over all 384 entries, C0 sums to 283,369,683 and C1 to 4,194,303.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Table
     - C0 at j = 0
     - C1 at j = 0
     - C0 at j = 127
     - C1 at j = 127
   * - T0
     - 1,048,568
     - 32,514
     - 526,343
     - 8,224
   * - T1
     - 1,048,573
     - 16,289
     - 742,907
     - 5,810
   * - T2
     - 741,453
     - 11,518
     - 525,315
     - 4,108

4 Newton-Raphson Step
---------------------

The seed and one Newton-Raphson step are computed with the integers of the
following table, in the order given. ⌊ ⌋ rounds toward minus infinity, also
for negative values. Each quantity represents the value in the last column.

.. list-table::
   :header-rows: 1
   :widths: 8 50 14 28

   * - Name
     - Definition
     - Range
     - Represents
   * - Y0
     - ⌊(C0 · 2^18 − C1 · D) / 2^20⌋
     - [2^16, 2^18)
     - seed y0 = Y0 / 2^18
   * - S
     - Y0 · 2^18 for T0, Y0² for T1 and T2
     - [0, 2^36)
     - y0 or y0²
   * - T
     - M · S for T0 and T1, 2 · M · S for T2
     - [0, 2^61)
     - u · S, as T / 2^59
   * - H
     - ⌊(2^59 − 1 − T) / 2^24⌋
     - [−2^20, 2^20)
     - residual 1 − u·S, as H / 2^35
   * - P
     - Y0 · H
     - [−2^38, 2^38)
     - y0 times the residual, as P / 2^53
   * - Y1
     - Y0 · 2^14 + ⌊P / 2^21⌋ for T0, Y0 · 2^14 + ⌊P / 2^22⌋ for T1 and T2
     - [2^31, 2^32)
     - approximation y1 = Y1 / 2^32 of g(u)

H is a 21-bit two's complement number and equals the bitwise complement of
bits 44:24 of T. The ranges in the table hold for every M, which has been
checked over all 2^23 values of M for each table. The approximation satisfies
g(u) − 1.6 · 2^−32 < y1 < g(u), so y1 always lies below g(u).

5 Result Exponent and Rounding
------------------------------

5.1 Rounding
~~~~~~~~~~~~

The approximation of the result magnitude is (Y1 / 2^31) · 2^R, where the
exponent R is

   R = −E − 1 for the reciprocal,   R = −⌊E/2⌋ − 1 for the reciprocal square
   root.

The result is rounded to the format of the input, whose parameters are given in
the following table.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Format
     - p
     - emin
     - emax
   * - binary32
     - 24
     - −126
     - 127
   * - binary16
     - 11
     - −14
     - 15

The number of discarded bits of Y1 is k = 32 − p + max(0, emin − R). With
N = ⌊Y1 / 2^k⌋ and the remainder r = Y1 − N · 2^k, the value is rounded up
(N' = N + 1) when r > 2^(k−1), or when r = 2^(k−1) and N is odd. Otherwise
N' = N. The result magnitude is N' · 2^(R + k − 31), encoded in the input
format with the sign given in section 6. emin − R never exceeds 2, so only the
reciprocal of the largest inputs of each format gives subnormal results, and
the reciprocal square root never does.

5.2 Overflow, underflow and inexact
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A reciprocal whose rounded magnitude is 2^(emax+1) or more returns infinity of
the input sign and raises overflow and inexact. The reciprocal square root
never overflows.

The result is tiny when R < emin − 1, or when R = emin − 1 and the rounding of
section 5.1 with k = 32 − p (an unbounded exponent range) gives N' < 2^p.
Underflow is raised when the result is tiny and inexact.

The inexact flag is set by the input alone. It is clear in the following
cases and set for every other finite nonzero input.

- SFU_RCP with M = 2^23 (x is a power of two) and no overflow.
- SFU_RSQ with M = 2^23 and E even (x is an even power of two).

In these cases Y1 = 2^32 − 1, and the rounding of section 5.1 returns the
exact power of two. Every other finite nonzero input has a
reciprocal or reciprocal square root that is not representable, so the flag
agrees with the IEEE 754 definition.

6 Special Inputs
----------------

The results and flags of each kind of input are given in the following table.
The canonical quiet NaN is 0x7FC00000 in binary32 and 0x7E00 in binary16. A
signaling NaN has the top fraction bit clear.

.. list-table::
   :header-rows: 1
   :widths: 28 24 12 24 12

   * - Input x
     - SFU_RCP
     - Flags
     - SFU_RSQ
     - Flags
   * - finite, x > 0
     - section 5, positive
     - of, uf, nx
     - section 5, positive
     - nx
   * - finite, x < 0
     - section 5, negative
     - of, uf, nx
     - quiet NaN
     - nv
   * - +0
     - +∞
     - dz
     - +∞
     - dz
   * - −0
     - −∞
     - dz
     - −∞
     - dz
   * - +∞
     - +0
     - none
     - +0
     - none
   * - −∞
     - −0
     - none
     - quiet NaN
     - nv
   * - quiet NaN
     - quiet NaN
     - none
     - quiet NaN
     - none
   * - signaling NaN
     - quiet NaN
     - nv
     - quiet NaN
     - nv

Subnormal inputs are decomposed as in section 2 and never flushed.

7 Q15 Conversions
-----------------

A Q15 component q is a 16-bit two's complement integer with the value q/2^15.

SFU_Q2F32 converts each component of the selected element to binary32. Every
Q15 value is representable, so the conversion is exact and raises no flags.
Zero gives +0.

SFU_Q2F16 converts each of the four components to binary16, rounded to nearest
even. The inexact flag is raised when a component is not representable, which
can only happen when the magnitude of q has more than 11 significant bits. The
conversion never overflows. The smallest values (q = ±1, that is ±2^−15) are
exact subnormals, so it never underflows. Zero gives +0.

SFU_F2Q converts each component x to n = round(x · 2^15), rounded to nearest
even, and saturates it as given in the following table. A result of zero is
always 0x0000, also for −0 and for negative values that round to zero.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Component x
     - Result
     - Flags
   * - NaN
     - 0x0000
     - nv
   * - n > 32767, including +∞
     - 0x7FFF
     - nv
   * - n < −32768, including −∞
     - 0x8000
     - nv
   * - −32768 ≤ n ≤ 32767
     - n
     - nx when n ≠ x · 2^15

8 Accuracy
----------

For normal results the rounded result differs from the exact value by less
than 0.51 ulp, because y1 is within 0.0063 ulp of g(u) before rounding. A
subnormal reciprocal is rounded at a coarser position and has the same bound.
The results are correctly rounded except when the exact value lies less than
0.0063 ulp above a rounding midpoint.
