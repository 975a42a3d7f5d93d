=====================================
Ilsan-VDSP Interface Specification
=====================================

1 Design
========

Ilsan-VDSP is a four-slot VLIW vector DSP core. One 128-bit bundle issues per
cycle from a 2,048-bundle program memory. Every vector operation executes in
all lanes at once. Each lane owns 32 vector registers of 64 bits, four
accumulators per compute slot, two complex multiply-accumulate units, a
special-function unit and its slice of data memory. Lanes exchange data only
through the permute unit. A host loads programs and data through an AXI4
slave and controls the core through AXI4-Lite registers.

Both builds come from one source and differ only in the top-level parameters
of ``ils_vdsp`` listed below.

.. table:: Build parameters

   ============== ============ ============ ============================
   Parameter      Large build  Small build  Meaning
   ============== ============ ============ ============================
   ``LANES``      16           4            Vector lanes
   ``DMEM_WORDS`` 1024         256          64-bit data words per lane
   ``AXI_DATA_W`` 512          128          AXI4 data width in bits
   ``DMEM_MACRO`` 1            0            Data memory in SRAM macros
   ============== ============ ============ ============================

A two-lane configuration (``LANES`` = 2, ``DMEM_WORDS`` = 256,
``AXI_DATA_W`` = 128) elaborates for formal work and is not delivered.

2 Ports, clock and reset
========================

2.1 Ports
---------

The core has one clock, one active-low asynchronous reset, an AXI4 slave, an
AXI4-Lite slave and one interrupt output, as listed below. All ports are
synchronous to ``clk``.

.. table:: Top-level ports

   =================== ====== ======================= ==========================================
   Port group          Dir    Width                   Notes
   =================== ====== ======================= ==========================================
   ``clk``             in     1                       Core clock, 400 MHz
   ``rst_n``           in     1                       Asynchronous reset, active low
   ``s_axi_aw*``       in/out id 4, addr 32           ``awid awaddr awlen awsize awburst awvalid awready``
   ``s_axi_w*``        in/out ``AXI_DATA_W``          ``wdata wstrb wlast wvalid wready``
   ``s_axi_b*``        in/out id 4                    ``bid bresp bvalid bready``
   ``s_axi_ar*``       in/out id 4, addr 32           ``arid araddr arlen arsize arburst arvalid arready``
   ``s_axi_r*``        in/out ``AXI_DATA_W``          ``rid rdata rresp rlast rvalid rready``
   ``s_axil_*``        in/out addr 12, data 32        AXI4-Lite ``aw w b ar r`` channels
   ``irq``             out    1                       Level interrupt
   =================== ====== ======================= ==========================================

The AXI4 slave has no lock, cache, protection, QoS, region or user signals.
AXI4-Lite protection signals are not present either.

2.2 Reset
---------

``rst_n`` is asserted asynchronously and released through a two-stage
synchronizer inside the core. While the synchronized reset is asserted every
ready and valid output of both host ports is low, so no transfer is accepted
or answered. The first cycle after the synchronized reset ends is a normal
cycle, and a transfer presented in it is accepted as usual. There is one
clock domain, so a reset always covers the whole core. ``rst_n`` must stay
low for at least two clock cycles with the clock running.

A reset drops the ready and valid outputs of both host ports without
completing a handshake. The host must therefore reset its AXI4 and AXI4-Lite
masters with the core, or stop them with no valid raised and nothing
outstanding, before it asserts ``rst_n``. Write beats that a master keeps
offering across the reset would be taken as the start of the next burst.

After any reset the run state is IDLE, the scalar, address and lane-offset
registers, semaphores, sticky flags, counters and interrupt state are zero,
and the contents of data memory, program memory, vector registers and
accumulators are undefined. A reset asserted while a memory write is under
way can corrupt an unrelated word, so the host must reload program memory and
all data memory that a program reads before the next start. AXI4
transactions outstanding at reset are lost and the host must not expect
their responses.

3 Programming model
===================

3.1 Architectural state
-----------------------

The state that programs see is listed below.

.. table:: Architectural state

   ====================== ====================================== ====================
   State                  Size                                   Cleared at start
   ====================== ====================================== ====================
   Vector registers       32 x 64 bits per lane (``v0``-``v31``) no
   Accumulators           4 x 64 bits per compute slot and lane  no
   Scalar registers       16 x 32 bits (``s0``-``s15``)          yes
   Address registers      8 (``a0``-``a7``), each pointer, step,  yes
                          modulo base and modulo length, 16 bits
   Lane offset            16 bits per lane                       yes
   Loop state             3 levels                               yes
   Sticky flags           5 bits per lane                        no
   Semaphores             4 x 16 bits                            no
   ====================== ====================================== ====================

A complex binary32 value occupies 64 bits with the real part in [31:0] and
the imaginary part in [63:32]. A packed binary16 register holds two complex
values, element 0 in [31:0] and element 1 in [63:32], each with the real part
in its low 16 bits. A Q15 complex value uses the layout of one binary16
element.

Data memory is addressed per lane in 32-bit units. Bit 0 of an address
selects the half of a 64-bit word, bits [2:1] select the sub-bank and the
bits above select the row. Address bits above the lane's memory size are
ignored, so addresses wrap.

3.2 Bundle
----------

A bundle has four 32-bit slots, as shown below. A slot whose 32 bits are all
zero is a no-operation.

.. table:: Bundle layout

   ========== ======== ==================
   Bits       Slot     Operations
   ========== ======== ==================
   [31:0]     0        Scalar and control
   [63:32]    1        Vector load-store
   [95:64]    2        Compute slot 0
   [127:96]   3        Compute slot 1
   ========== ======== ==================

Every slot has its opcode in bits [31:27]. All slots of a bundle read their
sources before any slot of the bundle writes, so a bundle never sees its own
results. Bits that an operation does not use must be zero, and a set bit in
such a field makes the bundle illegal. This includes ``rs`` when ``sreg`` is
0, ``ar`` when ``aren`` is 0, ``acc`` when ``acc_en`` is 0, ``acc_en`` on any
operation but ``MAC``, ``vd`` of ``LOFSV``, bits [18:15] of ``ADDI`` and every
bit of a slot whose opcode is ``NOP``.

4 Scalar and control slot
=========================

4.1 Encoding
------------

The scalar and control operations and their fields are listed below. ``rd``,
``rs``, ``rs1`` and ``rs2`` name scalar registers, ``ar`` names an address
register and immediates marked signed are two's complement.

.. table:: Scalar and control operations

   ====== ========== ================================================================ ==========================================
   Opcode Mnemonic   Fields                                                           Operation
   ====== ========== ================================================================ ==========================================
   0x00   ``NOP``    all zero                                                         none
   0x01   ``ALU``    rd [26:23], rs1 [22:19], rs2 [18:15], func [3:0]                 rd = rs1 func rs2
   0x02   ``ADDI``   rd [26:23], rs1 [22:19], imm [14:0] signed                       rd = rs1 + imm
   0x03   ``MOVI``   rd [26:23], imm [15:0] signed                                    rd = imm sign-extended
   0x04   ``MOVHI``  rd [26:23], imm [15:0]                                           rd[31:16] = imm, rd[15:0] kept
   0x05   ``SETA``   ar [26:24], field [23:22], sreg [21], rs [19:16], imm [15:0]     address register field = value
   0x06   ``LOOP``   end [26:16], creg [15], count [14:5], aren [4], ar [3:1]         loop setup
   0x07   ``SWAIT``  sem [26:25], count [7:0]                                         wait for and take semaphore
   0x08   ``SPOST``  sem [26:25], count [7:0]                                         post semaphore
   0x09   ``END``    none                                                             program end
   0x0A   ``LOFS``   sreg [21], rs [19:16], imm [15:0]                                lane offset = lane index x value
   ====== ========== ================================================================ ==========================================

Unused fields (for example bits [14:4] of ``ALU`` and bits [22:16] of
``MOVI``) must be zero. ``SETA`` and ``LOFS`` take their value from ``imm``
when ``sreg`` is 0 and from bits [15:0] of scalar register ``rs`` when it is
1, in which case ``imm`` must be zero. ``LOFS`` has ``ar`` and ``field`` zero.

4.2 Scalar ALU
--------------

The ALU functions are listed below. Shifts use bits [4:0] of ``rs2``.
Arithmetic wraps modulo 2^32.

.. table:: ALU functions

   ===== ======== =====================================
   func  Mnemonic Result
   ===== ======== =====================================
   0x0   ADD      rs1 + rs2
   0x1   SUB      rs1 - rs2
   0x2   AND      rs1 & rs2
   0x3   OR       rs1 | rs2
   0x4   XOR      rs1 ^ rs2
   0x5   SLL      rs1 << rs2[4:0]
   0x6   SRL      rs1 >> rs2[4:0], logical
   0x7   SRA      rs1 >> rs2[4:0], arithmetic
   0x8   SLT      1 if rs1 < rs2 signed, else 0
   0x9   SLTU     1 if rs1 < rs2 unsigned, else 0
   0xA   MIN      signed minimum
   0xB   MAX      signed maximum
   ===== ======== =====================================

Function codes 0xC to 0xF are illegal.

4.3 Address registers
---------------------

``SETA`` writes one field of an address register, selected as below. All
fields are 16 bits and the step is two's complement.

.. table:: Address register fields

   ===== =========== ===========================================
   field Name        Use
   ===== =========== ===========================================
   0     pointer     Current address in 32-bit units
   1     step        Post-increment and loop-end advance step
   2     modulo base First address of the ring
   3     modulo len  Ring length, zero disables the ring
   ===== =========== ===========================================

A bundle that sets a field of an address register with ``SETA`` and also
uses that register, through a load or store or through a loop-end advance
that applies to the bundle, is illegal.

4.4 Semaphores and program end
------------------------------

``SWAIT`` stalls its bundle until semaphore ``sem`` holds at least ``count``
and subtracts ``count`` when the bundle issues. ``SPOST`` adds ``count`` to
the semaphore after the stores of its own and all earlier bundles are in the
sub-banks, which is ``SEM_POST_DELAY`` (5) cycles after it issues. A core
update that would take a semaphore above 0xFFFF saturates it at 0xFFFF and
sets the semaphore error bit in ``STATUS``.

Core updates of one semaphore take effect in program order. A ``SWAIT``
therefore also stalls while an earlier ``SPOST`` to the same semaphore has
not yet taken effect, even when the count is already available. It sees the
post from the sixth cycle after the ``SPOST`` issues, so a ``SWAIT`` in the
next bundle stalls 5 cycles. A count of zero has no effect in ``SWAIT`` or
``SPOST``, so such a ``SWAIT`` never stalls and such an ``SPOST`` never holds
a ``SWAIT``. A program that posts and waits on one semaphore sees the same
values, saturation included, as if every post took effect when its bundle
issued.

``END`` stops issue when its bundle issues, unless a loop branches back at
that bundle, in which case it has no effect on that pass. After it the core
waits for every operation in flight to complete and enters DONE.

5 Load-store slot
=================

5.1 Encoding
------------

The load-store operations are listed below. Loads, moves and splats write a
vector register in every lane, and stores write every lane's data memory.

.. table:: Load-store operations

   ====== ========= ======================================================================== ===============================
   Opcode Mnemonic  Fields                                                                   Operation
   ====== ========= ======================================================================== ===============================
   0x00   ``NOP``   all zero                                                                 none
   0x01   ``LD64``  vd [26:22], ar [21:19], mode [18:17], lofs [16], imm [14:0] signed         vd = mem64[address]
   0x02   ``LD32``  vd [26:22], ar [21:19], mode [18:17], lofs [16], imm [14:0] signed         vd = {0, mem32[address]}
   0x03   ``ST64``  vs [26:22], ar [21:19], mode [18:17], lofs [16], imm [14:0] signed         mem64[address] = vs
   0x04   ``ST32``  vs [26:22], ar [21:19], mode [18:17], lofs [16], imm [14:0] signed         mem32[address] = vs[31:0]
   0x05   ``VMOV``  vd [26:22], vs [4:0]                                                     vd = vs
   0x06   ``SPLAT`` vd [26:22], rs_hi [7:4], rs_lo [3:0]                                     vd = {s[rs_hi], s[rs_lo]}
   0x07   ``LOFSV`` vs [4:0]                                                                 lane offset = vs[15:0]
   ====== ========= ======================================================================== ===============================

Bit 15 of the memory operations is zero. A 64-bit access ignores bit 0 of its
lane address. A 32-bit access uses bit 0 to select the low (0) or high (1)
half of the 64-bit word. ``LD32`` writes zero into bits [63:32]. Loads and
stores access data memory in program order, so a load sees the stores of
every earlier bundle.

5.2 Address generation
----------------------

Addresses are computed when the bundle issues, in program order, from the
address register values before the bundle. With pointer P, step S, modulo
base B and modulo length L, the ring function is applied to the exact
integer x as follows: if L is zero the result is x modulo 2^16, otherwise
x - L if x >= B + L, x + L if x < B, and x in all other cases, each taken
modulo 2^16.

.. table:: Addressing modes

   ==== ================ ==================== ==========================
   mode Name             Address              Pointer increment
   ==== ================ ==================== ==========================
   0    offset           ring(P + imm)        none
   1    post-increment   P                    imm
   2    step             P                    S (imm must be zero)
   3    illegal
   ==== ================ ==================== ==========================

The pointer increments of one bundle for one address register are its
post-increment and the step S of every loop-end advance of that register that
applies to the bundle. They are summed and the new pointer is ring(P + sum),
so a ring wraps once by one length. In offset mode the ring function is
applied to P + imm even when P lies outside the ring (pointer 13 with ring
[0, 8) gives address 5). The ring function is applied to the pointer whenever
any increment applies, even when the increments sum to zero, and a pointer
with no increment is left unchanged. Programs keep the summed step within one
ring length. With ``lofs`` set, each lane adds its lane offset to the address
modulo 2^16.

5.3 Lane offset
---------------

``LOFS`` sets lane i's offset to i times the value and ``LOFSV`` sets each
lane's offset from bits [15:0] of its own vector register ``vs``, both modulo
2^16. A bundle that has both is illegal. Lane-offset writes are load-store
results with the load-store latency, and a load or store that reads the lane
offset is interlocked against them.

6 Compute slots
===============

6.1 Encoding
------------

Both compute slots use the field layout below. Compute slot 0 sits in bundle
bits [95:64] and compute slot 1 in [127:96].

.. table:: Compute slot fields

   ========= ========= ===================================================
   Bits      Field     Meaning
   ========= ========= ===================================================
   [31:27]   op        Opcode
   [26]      fmt       0 binary32, 1 packed binary16
   [25]      dacc      Destination is accumulator ``dst[1:0]`` of the slot
   [24:20]   dst       Destination register
   [19]      aacc      Operand a is accumulator ``a[1:0]`` of the slot
   [18:14]   a         Operand a register
   [13:9]    c         Operand c register
   [8]       acc_en    Accumulator input from accumulator ``acc``, else +0
   [7:6]     acc       Accumulator input index
   [5]       conj_a    Conjugate operand a
   [4]       conj_c    Conjugate operand c
   [3]       neg       Negate operand a
   [2:0]     sub       Operation-specific
   ========= ========= ===================================================

With ``dacc`` or ``aacc`` set, bits [4:2] of the register field must be zero.
Both are legal for every compute operation. A permute operation with
``aacc`` reads the slot 1 accumulator of each source lane.
The operations are listed below. Operations from 0x08 on are legal only in
compute slot 1, which sends them to the special-function and permute units
through its own result path.

.. table:: Compute operations

   ====== ========= ====== ======================= ====================================================
   Opcode Mnemonic  fmt    Fields used             Result
   ====== ========= ====== ======================= ====================================================
   0x00   ``NOP``   0      none                    none
   0x01   ``MUL``   0, 1   dst a c modifiers       a x c with a negative-zero accumulator
   0x02   ``MAC``   0, 1   dst a c acc modifiers   acc + a x c
   0x03   ``ADD``   0, 1   dst a c modifiers       a + c
   0x04   ``SUB``   0, 1   dst a c modifiers       a - c
   0x05   ``MOV``   0      dst a                   a, bit for bit
   0x08   ``RCP``   0, 1   dst a                   reciprocal of the real part
   0x09   ``RSQ``   0, 1   dst a                   reciprocal square root of the real part
   0x0A   ``Q2F32`` 0      dst a sub[0]            Q15 element ``sub[0]`` of a to binary32
   0x0B   ``Q2F16`` 1      dst a                   both Q15 elements of a to binary16
   0x0C   ``F2Q``   0, 1   dst a                   binary32 or binary16 to Q15
   0x10   ``BCAST`` 0      dst a c sub[0]          every lane gets a of one lane
   0x11   ``BFLY``  0      dst a sub[2:0]          lane i gets a of lane i XOR 2^sub
   0x12   ``RED``   0, 1   dst a                   sum of a over all lanes, in every lane
   ====== ========= ====== ======================= ====================================================

For ``BCAST`` the lane is ``c[3:0]`` when ``sub[0]`` is 0 and bits [3:0] of
scalar register ``c[3:0]`` when it is 1, in both cases taken modulo
``LANES``, and ``c[4]`` is zero. ``BFLY`` requires ``sub`` < log2(``LANES``).
Any other opcode, and a format that the ``fmt`` column does not list for the
operation, make the bundle illegal.

6.2 Operands and destinations
-----------------------------

Operand a is a vector register or, with ``aacc``, one of the slot's own
accumulators. Operand c is always a vector register. The result goes to a
vector register or, with ``dacc``, to one of the slot's own accumulators.
Accumulators of compute slot 0 are reachable only from compute slot 0, and
likewise for slot 1.

7 Arithmetic
============

7.1 Complex multiply-accumulate
-------------------------------

Each fused multiply-add below is IEEE 754 fusedMultiplyAdd with one rounding
to nearest even. Subnormal inputs and results are kept. The modifiers act
first: a' is a with both signs flipped when ``neg`` is set, a'' is a' with
the imaginary sign flipped when ``conj_a`` is set, and c' is c with the
imaginary sign flipped when ``conj_c`` is set.

- ``MAC``: re = fma(a''.re, c'.re, fma(-a''.im, c'.im, acc.re)) and
  im = fma(a''.re, c'.im, fma(a''.im, c'.re, acc.im)). The accumulator input
  is accumulator ``acc`` when ``acc_en`` is set and +0 in both components
  otherwise.
- ``MUL``: the same with an accumulator input of -0 in both components, so
  that the result has the exact IEEE product sign.
- ``ADD`` and ``SUB``: re = a''.re + c'.re (or minus) and likewise for the
  imaginary part, each one rounded addition with the flags of an IEEE
  addition. No product is formed.
- ``MOV``: a bit-exact copy with no flags.

In binary16 mode each operation works on both elements independently. The
inner fused multiply-add is rounded to the format before it feeds the outer
one.

7.2 Results and flags
---------------------

Every NaN result is the canonical quiet NaN, 0x7FC00000 in binary32 and
0x7E00 in binary16. Tininess is detected after rounding, and underflow is
raised only when the result is also inexact. Invalid is raised for a
signaling NaN input, for infinity times zero (also when the addend is a
quiet NaN) and for the sum of opposite infinities. Overflow rounds to
infinity with overflow and inexact.

Each lane keeps five sticky flags, shown below. An operation's flag
contribution is the OR of the flags of every rounding step it performs in
that lane, and it is ORed into the sticky flags when the operation writes
its result. Contributions of operations with different latencies can
therefore arrive out of bundle order.

.. table:: Flag bits

   === ==== ================
   Bit Name Meaning
   === ==== ================
   4   NV   Invalid
   3   DZ   Divide by zero
   2   OF   Overflow
   1   UF   Underflow
   0   NX   Inexact
   === ==== ================

7.3 Special functions
---------------------

``RCP`` and ``RSQ`` compute the reciprocal and reciprocal square root of the
real part of a, with an imaginary result of +0. In binary16 mode both
elements are computed and both imaginary halves are +0. The algorithm is defined to the bit in section 7.5.
Special inputs give the IEEE results and flags.

.. table:: Special inputs

   ================ ====================== ======================
   Input            ``RCP``                ``RSQ``
   ================ ====================== ======================
   +0               +inf, DZ               +inf, DZ
   -0               -inf, DZ               -inf, DZ
   +inf             +0                     +0
   -inf             -0                     NaN, NV
   negative         reciprocal             NaN, NV
   quiet NaN        NaN                    NaN
   signaling NaN    NaN, NV                NaN, NV
   ================ ====================== ======================

7.4 Conversions
---------------

``Q2F32`` converts Q15 element ``sub[0]`` of a exactly into a binary32
complex value (each component is the signed 16-bit integer divided by
32,768). ``Q2F16`` converts both Q15 elements into binary16 with rounding to
nearest even and raises inexact when a value was rounded. ``F2Q`` converts
each component x to round(x x 32,768), rounded to nearest even and
saturated to 0x7FFF and 0x8000, and NaN gives zero. Saturation, including
infinities, and NaN raise invalid and not inexact, and otherwise inexact is
raised when rounding changed the value. In binary32 mode the Q15 result is
placed in bits [31:0] and bits [63:32] are zero. In binary16 mode each
element converts in place.

7.5 Reciprocal and reciprocal square root algorithm
---------------------------------------------------

The bit-exact algorithm of the special-function unit is given in section 14.
Every intermediate value is defined there as an integer, so a model that
follows it reproduces every result bit and flag. The results are within
1 ulp of the exact value and exact where the exact value is representable.

7.6 Permute and reduction
-------------------------

``BCAST`` and ``BFLY`` move whole 64-bit registers between lanes and raise
no flags. ``RED`` adds the same component across all lanes in a fixed
pairwise tree: the first level adds lanes (0, 1), (2, 3) and so on, the next
level adds the pairs in the same order, and the lower lanes are always the
left operand. Each node is one IEEE addition rounded to nearest even, with
canonical NaN results. The sum is written to every lane, and every lane's
sticky flags receive the OR of the flags of every node of the tree.

8 Pipeline and hazards
======================

8.1 Latencies
-------------

A dependent bundle can issue exactly the latency below after its producer,
because results are forwarded.

.. table:: Issue-to-use latencies

   ======================================================= =========
   Operation class                                         Latency
   ======================================================= =========
   Scalar ALU, ``SETA``, ``LOOP``, semaphore operations    1
   Load-store slot results and lane-offset writes          4
   ``MUL``, ``MAC``, ``ADD``, ``SUB``, ``MOV``             8
   ``RCP``, ``RSQ``, ``Q2F32``, ``Q2F16``, ``F2Q``         10
   ``BCAST``, ``BFLY``                                     4
   ``RED``                                                 14
   ======================================================= =========

8.2 Issue rules
---------------

A bundle issues whole or stalls whole, and there are no delay slots. It
stalls in each of the cases below.

- A source it reads (vector register, accumulator or lane offset) has a
  write in flight that has not reached its latency.
- One of its writes would land at or before an earlier write to the same
  register. Writes to one register land in program order and in different
  cycles, and no write is ever suppressed.
- Its compute slot 1 result would land in a cycle already taken by an
  earlier compute slot 1 result of another latency.
- It waits on a semaphore that holds less than its count.
- It accesses data memory while an AXI4 beat has waited 8 cycles or more.

Once a bundle issues, every operation in it runs to completion. A bundle in
which two slots name the same destination is illegal. The destinations
compared are vector registers, the lane offset and scalar registers.

9 Program flow
==============

9.1 Loops
---------

``LOOP`` names the last bundle of the body (``end``), a count and optionally
an address register whose step is added at each pass through the loop end
(``aren``, ``ar``). The body starts at the next bundle. The count is the
10-bit immediate when ``creg`` is 0, and bits [15:0] of scalar register
``count[3:0]`` when ``creg`` is 1 (then ``count[9:4]`` is zero).

- A count of N >= 1 runs the body N times. Iterations cost no cycle, and a
  setup with an immediate count costs no cycle, also when an inner loop is
  set up on every pass of an outer one.
- A count of zero skips the body. Every enclosing loop whose end is the same
  bundle is then evaluated as if the skipped loop had fallen through,
  innermost first, and their pointer advances apply to the ``LOOP`` bundle.
  The skipped loop's own advance does not apply. An immediate zero count
  costs at most 2 cycles.
- A register count stalls the bundle after the setup for at most 4 cycles.
- Three loops can be active. A setup while three are active faults with
  cause loop depth. A setup whose end is not after its own bundle, or lies
  beyond the end of the innermost active loop, faults with cause loop
  nesting. The checks apply to every setup, including one with a count of
  zero. The checks use the loops active before the setup bundle's own
  loop-end evaluation, so a setup on the last bundle of the innermost loop
  faults with cause loop nesting. A fetch-end fault takes priority over an
  illegal encoding, an illegal encoding over loop depth, and loop depth over
  loop nesting.
- At a bundle that ends several loops, the innermost is evaluated first, and
  an outer loop's end is evaluated only when the inner loop falls through.
  Every evaluated loop with ``aren`` advances its pointer by the step, on
  every pass including the last.
- A load or store on the loop-end bundle uses the old pointer, and the next
  bundle uses the new one.

9.2 Faults
----------

A fault is tied to the bundle that causes it. It is taken only when that
bundle would otherwise issue, after every older bundle has issued, and it is
dropped when an older ``END`` stops the program first. The faulting bundle
does not issue, and an illegal bundle faults without waiting on a semaphore
it names. The core then waits for the operations in flight, enters
FAULTED and records the cause and program counter below.

.. table:: Fault causes

   ===== ============= ============================================== ===============
   Cause Name          Condition                                      Fault PC
   ===== ============= ============================================== ===============
   1     illegal       Any illegal encoding or combination            Bundle address
   2     loop depth    ``LOOP`` with three loops active               Bundle address
   3     loop nesting  ``LOOP`` body not nested                       Bundle address
   4     fetch end     Sequential fetch past address 2,047            0x800
   ===== ============= ============================================== ===============

10 Run control and debug
========================

The run states and the commands written to ``CONTROL`` are listed below. A
command that is not listed for the current state is ignored, and so is a
write with more than one command bit set.

.. table:: Run control commands

   ======== ============================= ========================================================
   Command  Accepted in                   Effect
   ======== ============================= ========================================================
   START    IDLE, DONE, FAULTED           Clear counters, scalar, address, lane-offset and loop
                                          state, then run from ``START_PC``
   HALT     RUNNING                       Stop issue at the next bundle boundary, drain, HALTED
   RESUME   HALTED                        Continue issue from the kept fetch queue
   STEP     HALTED                        Issue exactly one bundle, drain, HALTED
   ABORT    HALTED                        Discard the fetch queue and loop state, IDLE
   ======== ============================= ========================================================

``STATUS`` reads RUNNING from a START, RESUME or STEP until the core has
stopped and every operation in flight has completed. A breakpoint halts
before the bundle at the breakpoint address issues, also when that bundle is
an ``END`` or faults, and leaves PC at the bundle and FAULT at zero. The
first bundle issued after a RESUME or STEP never triggers it. Only a bundle
read from program memory can trigger a breakpoint, so a fetch past the last
address never matches it and reports its fault. An ``END`` that has issued
and a fault that has been taken take priority over halt, step and
breakpoint. After either, no further bundle issues, a pending halt or step
is dropped and the state becomes DONE or FAULTED. A RESUME or STEP with an
``END`` bundle next therefore ends in DONE, and one with a faulting bundle
next in FAULTED, also when a breakpoint has halted in front of that bundle.
The fetch queue is kept across HALT and RESUME, so loop state survives.

11 Data memory and AXI4
=======================

11.1 Memory map
---------------

The AXI4 slave maps data memory row by row. Byte address bits [2:0] select
the byte in a 64-bit word, the next log2(``LANES``) bits select the lane and
the bits above select the word, so one full beat covers half the lanes of
one row.

.. table:: AXI4 memory map

   ================ ======================= ======================= ==========
   Region           Large build             Small build             Response
   ================ ======================= ======================= ==========
   Data memory      0x00000 to 0x1FFFF      0x00000 to 0x01FFF      OKAY
   Program memory   0x20000 to 0x27FFF      0x20000 to 0x27FFF      see below
   Anything else                                                    DECERR
   ================ ======================= ======================= ==========

Bundle i of program memory is at 0x20000 + 16 x i, with slot 0 in the lowest
bytes. Program memory can be accessed only while the core is IDLE, DONE or
FAULTED. Host access ends in the cycle in which RUNNING starts and returns
one cycle after the core enters IDLE, DONE or FAULTED. Otherwise the access answers SLVERR, writes nothing and returns
zero data. Host access is checked for each beat when the slave takes it, so
in a burst that spans the end of host access the beats taken before the end
are written or read and the later beats answer SLVERR. DECERR reads return
zero data.

11.2 Transfers
--------------

The slave accepts INCR, WRAP and FIXED bursts and narrow transfers. It keeps
several reads and several writes outstanding and returns responses in order
on each channel. Write strobes must cover whole 32-bit words of data memory
and whole bundles of program memory. A beat whose strobes cover part of such
a unit writes its whole units only, and the burst answers SLVERR. A write
burst answers with the most severe response of its beats (DECERR over SLVERR
over OKAY). Each read beat carries its own response.

The write response of a burst is sent only after every beat of it is in the
sub-banks, so a host that waits for BRESP before it posts a semaphore knows
that a program waiting on that semaphore reads the new data. RREADY
backpressure never stalls the core.

11.3 Sub-bank sharing
---------------------

Each sub-bank serves one access per cycle, and the core goes first. An AXI4
beat uses its sub-bank only in a cycle in which none of the lanes it covers
has a core access to the same sub-bank. Read and write beats alternate when
they need the same sub-bank. A read beat competes only once it has a place
in the read buffer, and a write beat only once its data is present. While a
beat has waited 8 cycles or more the core withholds bundles that access data
memory, so a waiting beat is granted within 16 cycles.

12 Register map
===============

The AXI4-Lite registers are 32 bits wide at the offsets below, and address
bits [1:0] are ignored. A write must set all four bits of ``wstrb``. A write
with any other strobe answers SLVERR and changes nothing, whatever the
register, so a command, a semaphore update or a W1C clear never acts on part
of a word. A write to a read-only register answers OKAY and changes nothing, and a
write-only register reads as zero. An access to an offset not listed answers
SLVERR, and such a read returns zero. Unused bits read as zero.

.. table:: AXI4-Lite registers

   ================ =============== ======= ================================================================
   Offset           Name            Access  Fields
   ================ =============== ======= ================================================================
   0x000            ID              RO      0x494C5356
   0x004            CONFIG          RO      [7:0] lanes, [15:8] log2 words per lane, [23:16] log2 AXI4 bytes
   0x008            CONTROL         WO      [0] START, [1] HALT, [2] RESUME, [3] STEP, [4] ABORT
   0x00C            START_PC        RW      [10:0] start address
   0x010            STATUS          RO, W1C [2:0] state, [8] semaphore error (write 1 to clear)
   0x014            FAULT           RO      [2:0] cause, [27:16] fault program counter
   0x018            PC              RO      [10:0] address of the next bundle to issue
   0x01C            BREAK           RW      [10:0] breakpoint address, [31] enable
   0x020            IRQ_STATUS      W1C     [0] done, [1] fault
   0x024            IRQ_ENABLE      RW      [0] done, [1] fault
   0x030            SNAPSHOT        WO      Any write copies every counter into its read registers
   0x040 + 4 x lane FLAGS           W1C     [4:0] sticky flags of the lane (NV DZ OF UF NX)
   0x080 + 16 x sem SEM             RO      [15:0] semaphore value
   0x084 + 16 x sem SEM_ADD         WO      Add wdata[15:0]
   0x088 + 16 x sem SEM_SUB         WO      Subtract wdata[15:0]
   0x100            CYCLES          RO      Cycles running, low word (high word at +4, likewise below)
   0x108            BUNDLES         RO      Bundles issued
   0x110            STALL_EMPTY     RO      Cycles with no bundle ready to issue
   0x118            STALL_OPERAND   RO      Cycles stalled on an operand in flight
   0x120            STALL_ORDER     RO      Cycles stalled on write order or the slot 1 result path
   0x128            STALL_MEMORY    RO      Cycles withheld for an AXI4 beat
   0x130            STALL_SEMAPHORE RO      Cycles waiting on a semaphore
   0x138            COMPUTE_OPS     RO      Compute-slot operations issued
   0x140            READ_BEATS      RO      AXI4 read beats sent (RVALID and RREADY)
   0x148            WRITE_BEATS     RO      AXI4 write beats accepted (WVALID and WREADY)
   ================ =============== ======= ================================================================

FLAGS is listed for lanes 0 to ``LANES`` - 1 only, so the offsets of other
lanes (0x050 to 0x07C in the small build) are unlisted.

STATE reads 0 IDLE, 1 RUNNING, 2 HALTED, 3 DONE and 4 FAULTED. Reset
leaves the state IDLE, and START_PC, BREAK (disabled, address 0), FAULT,
IRQ_STATUS, IRQ_ENABLE, the flags, the semaphores, the semaphore error bit
and the counters at zero. PC holds no defined address until the first
START. The interrupt
output is high while any bit of IRQ_STATUS is set together with its enable
bit. IRQ_STATUS.done is set on entry to DONE and IRQ_STATUS.fault on entry
to FAULTED.

Counters clear at START and count while the state is RUNNING. FAULT clears at
START. CYCLES counts cycles, BUNDLES bundles issued and COMPUTE_OPS the
compute-slot operations issued (zero, one or two per bundle). READ_BEATS and
WRITE_BEATS count the handshakes of the AXI4 R and W channels, so READ_BEATS
divided by CYCLES is the read-channel utilization of a run. In a cycle in
which no bundle issues, exactly one stall counter counts, the first that
applies in the order EMPTY, OPERAND, ORDER, MEMORY, SEMAPHORE, until issue
stops at an ``END``, a fault, a HALT, a breakpoint or the bundle of a STEP.
The cycle in which a fault is taken or a breakpoint halts, and the cycles in
which the core drains after any of these, count in CYCLES and in no stall
counter. Counters are read from the registers loaded by the last SNAPSHOT
write, so a 64-bit value and all counters together are consistent.

A host ``SEM_ADD`` or ``SEM_SUB`` and core updates in the same cycle all
take effect. The exact sum is saturated to 0 to 0xFFFF, and saturation sets
the semaphore error bit, so a host subtract below zero leaves zero. START
keeps the semaphores, the semaphore error bit and the sticky flags.

13 Requests that meet
=====================

The outcome of every case in which requests meet on one address or resource
is given below.

.. table:: Meeting requests

   ========================================================== ==========================================================
   Case                                                       Outcome
   ========================================================== ==========================================================
   Core and AXI4 on one word in one cycle                     The core goes first. A core load sees the memory before
                                                              the AXI4 write, and an AXI4 read sees the core's store.
   AXI4 read and write to one address, both outstanding       Order is free. The host waits for BRESP first.
   Two AXI4 write bursts to one address                       Written in the order their addresses were accepted
   Host and core update one semaphore in one cycle            Both take effect, then saturation
   START while RUNNING or HALTED                              Ignored
   HALT in the cycle an ``END`` bundle issues                 DONE
   Breakpoint on the bundle after an issued ``END``           Never triggers
   Program-memory write while RUNNING or HALTED               SLVERR, nothing written
   START during a program-memory write burst                  Beats before the state leaves IDLE, DONE or FAULTED are
                                                              written, later beats answer SLVERR
   Flag or IRQ_STATUS clear in the cycle a new bit is set     The bit stays set
   SNAPSHOT while RUNNING                                     All counters captured in one cycle
   SNAPSHOT and START                                         Never in one cycle, because AXI4-Lite takes one write at
                                                              a time. A SNAPSHOT after the START response captures
                                                              the new run.
   BREAK written while RUNNING or HALTED                      Compared from the cycle in which BVALID rises, so a
                                                              later bundle at the new address halts before it issues
   START_PC written while RUNNING or HALTED                   Written, and read only by the next START
   ``SWAIT`` after an ``SPOST`` to one semaphore, in flight   The wait stalls until the post has taken effect
   Breakpoint at the address of a fetch past the end          Never triggers, the fault is reported
   AXI4-Lite write with a partial ``wstrb``                   SLVERR, nothing changes
   AXI4-Lite read and write of one register in one cycle      The read returns the value before the write
   Two slots naming one destination                           Illegal bundle
   ``SETA`` and a use of the same address register            Illegal bundle
   ``LOFS`` and ``LOFSV`` in one bundle                       Illegal bundle
   Loop-end advance and post-increment on one register        Steps summed, one ring wrap
   ========================================================== ==========================================================

14 Special-function algorithm
=============================

14.1 Operand Decomposition
--------------------------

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

14.2 Seed Table
---------------

14.2.1 Tables
~~~~~~~~~~~~~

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

14.2.2 Entries
~~~~~~~~~~~~~~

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

14.3 Newton-Raphson Step
------------------------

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

14.4 Result Exponent and Rounding
---------------------------------

14.4.1 Rounding
~~~~~~~~~~~~~~~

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
format with the sign given in section 14.5. emin − R never exceeds 2, so only the
reciprocal of the largest inputs of each format gives subnormal results, and
the reciprocal square root never does.

14.4.2 Overflow, underflow and inexact
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A reciprocal whose rounded magnitude is 2^(emax+1) or more returns infinity of
the input sign and raises overflow and inexact. The reciprocal square root
never overflows.

The result is tiny when R < emin − 1, or when R = emin − 1 and the rounding of
section 14.4.1 with k = 32 − p (an unbounded exponent range) gives N' < 2^p.
Underflow is raised when the result is tiny and inexact.

The inexact flag is set by the input alone. It is clear in the following
cases and set for every other finite nonzero input.

- SFU_RCP with M = 2^23 (x is a power of two) and no overflow.
- SFU_RSQ with M = 2^23 and E even (x is an even power of two).

In these cases Y1 = 2^32 − 1, and the rounding of section 14.4.1 returns the
exact power of two. Every other finite nonzero input has a
reciprocal or reciprocal square root that is not representable, so the flag
agrees with the IEEE 754 definition.

14.5 Special Inputs
-------------------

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
     - section 14.4, positive
     - of, uf, nx
     - section 14.4, positive
     - nx
   * - finite, x < 0
     - section 14.4, negative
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

Subnormal inputs are decomposed as in section 14.1 and never flushed.

14.6 Q15 Conversions
--------------------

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

14.7 Accuracy
-------------

For normal results the rounded result differs from the exact value by less
than 0.51 ulp, because y1 is within 0.0063 ulp of g(u) before rounding. A
subnormal reciprocal is rounded at a coarser position and has the same bound.
The results are correctly rounded except when the exact value lies less than
0.0063 ulp above a rounding midpoint.
