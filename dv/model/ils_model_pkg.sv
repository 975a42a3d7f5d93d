// =============================================================================
// ils_model_pkg.sv : Instruction-level reference model of Ilsan-VDSP
// =============================================================================

package ils_model_pkg;

  // ===========================================================================
  // Record types
  // ===========================================================================

  typedef enum int {
    DST_VREG,
    DST_ACC0,
    DST_ACC1
  } dst_kind_e;

  typedef struct {
    int unsigned seq;
    bit [10:0]   pc;
  } issue_rec_t;

  typedef struct {
    int unsigned seq;
    int unsigned lane;
    dst_kind_e   kind;
    int unsigned index;
    bit [63:0]   value;
  } write_rec_t;

  typedef struct {
    int unsigned seq;
    int unsigned lane;
    int unsigned addr32;
    bit [1:0]    mask;
    bit [63:0]   data;
  } store_rec_t;

  typedef struct {
    int unsigned seq;
    int unsigned slot;
    int unsigned lane;
    bit [4:0]    flags;
  } flag_rec_t;

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam bit [4:0] FLAG_NV = 5'b10000;
  localparam bit [4:0] FLAG_DZ = 5'b01000;
  localparam bit [4:0] FLAG_OF = 5'b00100;
  localparam bit [4:0] FLAG_UF = 5'b00010;
  localparam bit [4:0] FLAG_NX = 5'b00001;

  localparam bit [31:0] FP32_CANONICAL_NAN = 32'h7FC0_0000;
  localparam bit [15:0] FP16_CANONICAL_NAN = 16'h7E00;
  localparam bit [31:0] FP32_ONE = 32'h3F80_0000;
  localparam bit [15:0] FP16_ONE = 16'h3C00;

  localparam int unsigned CAUSE_ILLEGAL = 1;
  localparam int unsigned CAUSE_LOOP_DEPTH = 2;
  localparam int unsigned CAUSE_LOOP_NEST = 3;
  localparam int unsigned CAUSE_FETCH_END = 4;

  localparam int STEP_ISSUED = 0;
  localparam int STEP_DONE = 1;
  localparam int STEP_FAULT = 2;
  localparam int STEP_BLOCKED = 3;

  localparam int unsigned MODEL_PMEM_DEPTH = 2048;
  localparam int unsigned MODEL_LOOP_LEVELS = 3;
  localparam int unsigned SEM_MAX = 32'hFFFF;

  // Scalar and control slot opcodes
  localparam bit [4:0] SOP_NOP = 5'h00;
  localparam bit [4:0] SOP_ALU = 5'h01;
  localparam bit [4:0] SOP_ADDI = 5'h02;
  localparam bit [4:0] SOP_MOVI = 5'h03;
  localparam bit [4:0] SOP_MOVHI = 5'h04;
  localparam bit [4:0] SOP_SETA = 5'h05;
  localparam bit [4:0] SOP_LOOP = 5'h06;
  localparam bit [4:0] SOP_SWAIT = 5'h07;
  localparam bit [4:0] SOP_SPOST = 5'h08;
  localparam bit [4:0] SOP_END = 5'h09;
  localparam bit [4:0] SOP_LOFS = 5'h0A;

  // Load-store slot opcodes
  localparam bit [4:0] LOP_NOP = 5'h00;
  localparam bit [4:0] LOP_LD64 = 5'h01;
  localparam bit [4:0] LOP_LD32 = 5'h02;
  localparam bit [4:0] LOP_ST64 = 5'h03;
  localparam bit [4:0] LOP_ST32 = 5'h04;
  localparam bit [4:0] LOP_VMOV = 5'h05;
  localparam bit [4:0] LOP_SPLAT = 5'h06;
  localparam bit [4:0] LOP_LOFSV = 5'h07;

  // Compute slot opcodes
  localparam bit [4:0] COP_NOP = 5'h00;
  localparam bit [4:0] COP_MUL = 5'h01;
  localparam bit [4:0] COP_MAC = 5'h02;
  localparam bit [4:0] COP_ADD = 5'h03;
  localparam bit [4:0] COP_SUB = 5'h04;
  localparam bit [4:0] COP_MOV = 5'h05;
  localparam bit [4:0] COP_RCP = 5'h08;
  localparam bit [4:0] COP_RSQ = 5'h09;
  localparam bit [4:0] COP_Q2F32 = 5'h0A;
  localparam bit [4:0] COP_Q2F16 = 5'h0B;
  localparam bit [4:0] COP_F2Q = 5'h0C;
  localparam bit [4:0] COP_BCAST = 5'h10;
  localparam bit [4:0] COP_BFLY = 5'h11;
  localparam bit [4:0] COP_RED = 5'h12;

  // An exact sum is held as an integer in units of the smallest product bit
  // (2^-298 for binary32, 2^-48 for binary16). The largest binary32 product
  // then needs 555 bits.
  localparam int FP_WIDE = 576;
  typedef bit [FP_WIDE-1:0] wide_t;

  // ===========================================================================
  // Floating-point formats
  // ===========================================================================
  // Every function takes a format select: 0 binary32, 1 binary16 in bits
  // [15:0] of a 32-bit container.

  function automatic int fp_exp_bits(bit half);
    return half ? 5 : 8;
  endfunction

  function automatic int fp_frac_bits(bit half);
    return half ? 10 : 23;
  endfunction

  function automatic int fp_bias(bit half);
    return half ? 15 : 127;
  endfunction

  function automatic bit [31:0] fp_qnan(bit half);
    return half ? 32'(FP16_CANONICAL_NAN) : FP32_CANONICAL_NAN;
  endfunction

  function automatic bit [31:0] fp_one(bit half);
    return half ? 32'(FP16_ONE) : FP32_ONE;
  endfunction

  function automatic bit [31:0] fp_pack(bit half, bit sign, int unsigned biased,
                                        longint unsigned frac);
    int fb = fp_frac_bits(half);
    int eb = fp_exp_bits(half);
    return (32'(sign) << (eb + fb)) | (32'(biased) << fb) | 32'(frac);
  endfunction

  function automatic bit [31:0] fp_inf(bit half, bit sign);
    return fp_pack(half, sign, (1 << fp_exp_bits(half)) - 1, 0);
  endfunction

  function automatic bit [31:0] fp_neg(bit half, bit [31:0] x);
    return x ^ (32'd1 << (fp_exp_bits(half) + fp_frac_bits(half)));
  endfunction

  typedef struct {
    bit              sign;
    bit              zero;
    bit infinite;
    bit              nan;
    bit              snan;
    longint unsigned sig;      // hidden bit included
    int              lsb_exp;  // value = sig * 2^lsb_exp
  } fp_parts_t;

  function automatic fp_parts_t fp_unpack(bit half, bit [31:0] x);
    /* verilator no_inline_task */
    fp_parts_t              p;
    int                     fb = fp_frac_bits(half);
    int                     eb = fp_exp_bits(half);
    int                     bias = fp_bias(half);
    int unsigned            exp_max = (1 << eb) - 1;
    int unsigned            biased = (x >> fb) & exp_max;
    bit              [31:0] field = x & ((32'd1 << fb) - 1);
    longint unsigned        frac = {32'b0, field};

    p.sign     = x[eb+fb];
    p.zero     = (biased == 0) && (frac == 0);
    p.infinite = (biased == exp_max) && (frac == 0);
    p.nan      = (biased == exp_max) && (frac != 0);
    p.snan     = p.nan && !frac[fb-1];
    p.sig      = (biased == 0) ? frac : (frac | (64'd1 << fb));
    p.lsb_exp  = ((biased == 0) ? 1 : int'(biased)) - bias - fb;
    return p;
  endfunction

  function automatic int wide_msb(wide_t m);
    /* verilator no_inline_task */
    for (int word = FP_WIDE / 32 - 1; word >= 0; word--) begin
      if (m[word*32+:32] != 0) begin
        for (int b = 31; b >= 0; b--) begin
          if (m[word*32+b]) return word * 32 + b;
        end
      end
    end
    return -1;
  endfunction

  // ===========================================================================
  // Rounding
  // ===========================================================================
  // Rounds sign * mag * 2^lsb_exp (mag nonzero) to nearest even. Tininess is
  // judged after rounding with an unbounded exponent range.

  function automatic bit [31:0] fp_round_pack(bit half, bit sign, wide_t mag, int lsb_exp,
                                              output bit [4:0] flags, output bit tiny);
    /* verilator no_inline_task */
    int              fb = fp_frac_bits(half);
    int              eb = fp_exp_bits(half);
    int              bias = fp_bias(half);
    int              emin = 1 - bias;
    int unsigned     exp_max = (1 << eb) - 1;
    int              msb = wide_msb(mag);
    int              lead = msb + lsb_exp;
    int              shift = msb - fb;
    bit              subnormal;
    longint unsigned sig;
    bit              round_bit;
    bit              sticky;
    int unsigned     biased;

    subnormal = (emin - fb - lsb_exp) > shift;
    if (subnormal) shift = emin - fb - lsb_exp;

    // Discard and round
    round_bit = 1'b0;
    sticky    = 1'b0;
    if (shift <= 0) begin
      sig = 64'(mag << (-shift));
    end else begin
      sig       = 64'(mag >> shift);
      round_bit = mag[shift-1];
      if (shift >= 2) sticky = (mag & ((wide_t'(1) << (shift - 1)) - 1)) != 0;
    end
    flags = (round_bit || sticky) ? FLAG_NX : 5'b0;
    if (round_bit && (sticky || sig[0])) sig++;

    // Tininess with an unbounded exponent
    tiny = 1'b0;
    if (lead < emin) begin
      tiny = 1'b1;
      if (lead == emin - 1 && msb - fb > 0) begin
        int              ushift = msb - fb;
        longint unsigned usig = 64'(mag >> ushift);
        bit              uround = mag[ushift-1];
        bit              usticky = 1'b0;
        if (ushift >= 2) usticky = (mag & ((wide_t'(1) << (ushift - 1)) - 1)) != 0;
        if (uround && (usticky || usig[0])) usig++;
        if (usig == (64'd1 << (fb + 1))) tiny = 1'b0;
      end
    end
    if (tiny && flags[0]) flags |= FLAG_UF;

    // Pack
    if (subnormal) begin
      biased = (sig >> fb) != 0 ? 1 : 0;
    end else begin
      biased = lead + bias;
      if (sig == (64'd1 << (fb + 1))) begin
        sig    = sig >> 1;
        biased = biased + 1;
      end
    end
    if (!subnormal && biased >= exp_max) begin
      flags = flags | FLAG_OF | FLAG_NX;
      return fp_inf(half, sign);
    end
    return fp_pack(half, sign, biased, sig & ((64'd1 << fb) - 1));
  endfunction

  // ===========================================================================
  // Fused multiply-add and addition
  // ===========================================================================

  function automatic bit [31:0] fp_fma(bit half, bit [31:0] a, bit [31:0] b, bit [31:0] c,
                                       output bit [4:0] flags);
    /* verilator no_inline_task */
    fp_parts_t pa = fp_unpack(half, a);
    fp_parts_t pb = fp_unpack(half, b);
    fp_parts_t pc = fp_unpack(half, c);
    bit        invalid;
    bit        sign_prod = pa.sign ^ pb.sign;
    int        base = half ? -48 : -298;
    wide_t     prod;
    wide_t     addend;
    wide_t     mag;
    bit        sign;
    bit        tiny;

    // Special operands
    invalid = pa.snan || pb.snan || pc.snan;
    if (!pa.nan && !pb.nan) begin
      if ((pa.infinite && pb.zero) || (pa.zero && pb.infinite)) invalid = 1'b1;
      else if ((pa.infinite || pb.infinite) && pc.infinite && sign_prod != pc.sign) invalid = 1'b1;
    end
    flags = invalid ? FLAG_NV : 5'b0;
    if (invalid || pa.nan || pb.nan || pc.nan) return fp_qnan(half);
    if (pa.infinite || pb.infinite) return fp_inf(half, sign_prod);
    if (pc.infinite) return fp_inf(half, pc.sign);

    // Exact sum
    prod = (pa.zero || pb.zero) ? '0 : wide_t'(pa.sig * pb.sig) << (pa.lsb_exp + pb.lsb_exp - base);
    addend = pc.zero ? '0 : wide_t'(pc.sig) << (pc.lsb_exp - base);
    if (sign_prod == pc.sign) begin
      mag  = prod + addend;
      sign = sign_prod;
    end else if (prod >= addend) begin
      mag  = prod - addend;
      sign = sign_prod;
    end else begin
      mag  = addend - prod;
      sign = pc.sign;
    end

    // Exact zero takes the sign rule of round to nearest
    if (mag == 0) begin
      sign = (prod == 0 && addend == 0) ? (sign_prod & pc.sign) : 1'b0;
      return fp_pack(half, sign, 0, 0);
    end
    return fp_round_pack(half, sign, mag, base, flags, tiny);
  endfunction

  function automatic bit [31:0] fp_add(bit half, bit [31:0] a, bit [31:0] b,
                                       output bit [4:0] flags);
    return fp_fma(half, a, fp_one(half), b, flags);
  endfunction

  function automatic bit [31:0] fp_sub(bit half, bit [31:0] a, bit [31:0] b,
                                       output bit [4:0] flags);
    return fp_fma(half, a, fp_one(half), fp_neg(half, b), flags);
  endfunction

  function automatic bit [31:0] f32_fma(bit [31:0] a, bit [31:0] b, bit [31:0] c,
                                        output bit [4:0] flags);
    return fp_fma(1'b0, a, b, c, flags);
  endfunction

  function automatic bit [15:0] f16_fma(bit [15:0] a, bit [15:0] b, bit [15:0] c,
                                        output bit [4:0] flags);
    return 16'(fp_fma(1'b1, 32'(a), 32'(b), 32'(c), flags));
  endfunction

  function automatic bit [31:0] f32_add(bit [31:0] a, bit [31:0] b, output bit [4:0] flags);
    return fp_add(1'b0, a, b, flags);
  endfunction

  function automatic bit [15:0] f16_add(bit [15:0] a, bit [15:0] b, output bit [4:0] flags);
    return 16'(fp_add(1'b1, 32'(a), 32'(b), flags));
  endfunction

  // ===========================================================================
  // Q15 conversions
  // ===========================================================================

  function automatic bit [31:0] q15_to_fp(bit half, bit [15:0] q, output bit [4:0] flags);
    /* verilator no_inline_task */
    bit        tiny;
    bit [16:0] magnitude = q[15] ? 17'(-$signed({q[15], q})) : {1'b0, q};
    flags = 5'b0;
    if (q == 0) return 32'b0;
    return fp_round_pack(half, q[15], {{(FP_WIDE - 17) {1'b0}}, magnitude}, -15, flags, tiny);
  endfunction

  function automatic bit [15:0] fp_to_q15(bit half, bit [31:0] x, output bit [4:0] flags);
    /* verilator no_inline_task */
    fp_parts_t       p = fp_unpack(half, x);
    int              shift = p.lsb_exp + 15;
    longint unsigned n;
    bit              round_bit = 1'b0;
    bit              sticky = 1'b0;
    bit              saturate = 1'b0;

    flags = 5'b0;
    if (p.nan) begin
      flags = FLAG_NV;
      return 16'h0000;
    end
    if (p.zero) return 16'h0000;

    // n = round(|x| * 2^15)
    if (p.infinite) begin
      saturate = 1'b1;
    end else if (shift >= 0) begin
      if (shift > 20) saturate = 1'b1;
      else n = p.sig << shift;
    end else if (-shift > 40) begin
      n      = 0;
      sticky = 1'b1;
    end else begin
      n         = p.sig >> (-shift);
      round_bit = p.sig[-shift-1];
      sticky    = (p.sig & ((64'd1 << (-shift - 1)) - 1)) != 0;
      if (round_bit && (sticky || n[0])) n++;
    end

    // Saturate on the rounded value
    if (!saturate) saturate = p.sign ? (n > 32768) : (n > 32767);
    if (saturate) begin
      flags = FLAG_NV;
      return p.sign ? 16'h8000 : 16'h7FFF;
    end
    if (round_bit || sticky) flags = FLAG_NX;
    return p.sign ? 16'(-n) : 16'(n);
  endfunction

  // ===========================================================================
  // Reciprocal and reciprocal square root
  // ===========================================================================

  // Seed table entry j of table seed, evaluated in binary64 as defined
  function automatic void sfu_seed(int seed, int j, output int unsigned c0_int,
                                   output int unsigned c1_int);
    /* verilator no_inline_task */
    real a, h, b, ga, gb, gt, c1, t, delta, c0;
    if (seed == 2) begin
      a = 2.0 + real'(j) / 64.0;
      h = 1.0 / 64.0;
    end else begin
      a = 1.0 + real'(j) / 128.0;
      h = 1.0 / 128.0;
    end
    b = a + h;
    if (seed == 0) begin
      ga = 1.0 / a;
      gb = 1.0 / b;
    end else begin
      ga = 1.0 / $sqrt(a);
      gb = 1.0 / $sqrt(b);
    end
    c1 = ga - gb;
    if (seed == 0) t = $sqrt(a * b);
    else t = $pow(2.0 * c1 / h, -2.0 / 3.0);
    gt     = (seed == 0) ? 1.0 / t : 1.0 / $sqrt(t);
    delta  = ga - c1 * (t - a) / h - gt;
    c0     = ga - delta / 2.0;
    c0_int = $rtoi($floor(c0 * 1048576.0 + 0.5));
    c1_int = $rtoi($floor(c1 * 4194304.0 + 0.5));
  endfunction

  function automatic bit [31:0] fp_sfu(bit half, bit rsq, bit [31:0] x, output bit [4:0] flags);
    /* verilator no_inline_task */
    fp_parts_t p = fp_unpack(half, x);
    int        msb;
    longint    m;
    int        e;
    int        j;
    longint    d;
    int        seed;
    int unsigned c0, c1;
    longint y0, s, t, h, prod, y1;
    int        r;
    bit [ 4:0] round_flags;
    bit        tiny;
    bit        inexact;
    bit [31:0] result;

    // Special inputs
    flags = 5'b0;
    if (p.nan) begin
      if (p.snan) flags = FLAG_NV;
      return fp_qnan(half);
    end
    if (p.zero) begin
      flags = FLAG_DZ;
      return fp_inf(half, p.sign);
    end
    if (rsq && p.sign) begin
      flags = FLAG_NV;
      return fp_qnan(half);
    end
    if (p.infinite) return fp_pack(half, p.sign, 0, 0);

    // Decomposition, M in [2^23, 2^24)
    msb = 63;
    while (!p.sig[msb]) msb--;
    m    = longint'(p.sig << (23 - msb));
    e    = p.lsb_exp + msb;
    j    = int'((m >> 16) & 127);
    d    = m & 64'hFFFF;
    seed = !rsq ? 0 : (e[0] ? 2 : 1);
    sfu_seed(seed, j, c0, c1);

    // Seed and one Newton-Raphson step
    y0 = ((longint'(c0) << 18) - longint'(c1) * d) >>> 20;
    s = (seed == 0) ? (y0 << 18) : y0 * y0;
    t = (seed == 2) ? 2 * m * s : m * s;
    h = ((64'sd1 <<< 59) - 1 - t) >>> 24;
    prod = y0 * h;
    y1 = (y0 << 14) + ((seed == 0) ? (prod >>> 21) : (prod >>> 22));

    // Exponent and rounding
    r = !rsq ? -e - 1 : -(e >>> 1) - 1;
    result = fp_round_pack(half, p.sign, wide_t'(y1), r - 31, round_flags, tiny);
    inexact = (round_flags & FLAG_OF) != 0 || !(m == (64'd1 << 23) && (!rsq || !e[0]));
    flags = (round_flags & FLAG_OF) | (inexact ? FLAG_NX : 5'b0) | ((tiny && inexact) ? FLAG_UF : 5'b0);
    return result;
  endfunction

  // ===========================================================================
  // Complex lane arithmetic
  // ===========================================================================
  // A 64-bit operand holds one binary32 complex value or two packed binary16
  // complex values. Each component is handled as a 32-bit container.

  function automatic bit [31:0] comp_get(bit half, bit [63:0] v, int element, bit imag);
    if (!half) return imag ? v[63:32] : v[31:0];
    return 32'(v[element*32+imag*16+:16]);
  endfunction

  function automatic void comp_set(bit half, ref bit [63:0] v, input int element, input bit imag,
                                   input bit [31:0] x);
    if (!half) begin
      if (imag) v[63:32] = x;
      else v[31:0] = x;
    end else begin
      v[element*32+imag*16+:16] = x[15:0];
    end
  endfunction

  // Operand modifiers: neg flips both signs, then conj flips the imaginary sign
  function automatic bit [63:0] cplx_modify(bit half, bit [63:0] v, bit neg, bit conj);
    bit [63:0] mask_re = half ? 64'h0000_8000_0000_8000 : 64'h0000_0000_8000_0000;
    bit [63:0] mask_im = half ? 64'h8000_0000_8000_0000 : 64'h8000_0000_0000_0000;
    if (neg) v = v ^ mask_re ^ mask_im;
    if (conj) v = v ^ mask_im;
    return v;
  endfunction

  // MUL and MAC: the accumulator input is already chosen (+0, -0 or acc)
  function automatic bit [63:0] cplx_mac(bit half, bit [63:0] a, bit [63:0] c, bit [63:0] acc,
                                         output bit [4:0] flags);
    /* verilator no_inline_task */
    bit [63:0] result = '0;
    flags = 5'b0;
    for (int element = 0; element < (half ? 2 : 1); element++) begin
      bit [31:0] a_re = comp_get(half, a, element, 0);
      bit [31:0] a_im = comp_get(half, a, element, 1);
      bit [31:0] c_re = comp_get(half, c, element, 0);
      bit [31:0] c_im = comp_get(half, c, element, 1);
      bit [31:0] inner;
      bit [ 4:0] f;

      inner = fp_fma(half, fp_neg(half, a_im), c_im, comp_get(half, acc, element, 0), f);
      flags |= f;
      comp_set(half, result, element, 0, fp_fma(half, a_re, c_re, inner, f));
      flags |= f;
      inner = fp_fma(half, a_im, c_re, comp_get(half, acc, element, 1), f);
      flags |= f;
      comp_set(half, result, element, 1, fp_fma(half, a_re, c_im, inner, f));
      flags |= f;
    end
    return result;
  endfunction

  function automatic bit [63:0] cplx_add(bit half, bit [63:0] a, bit [63:0] c, bit subtract,
                                         output bit [4:0] flags);
    /* verilator no_inline_task */
    bit [63:0] result = '0;
    flags = 5'b0;
    for (int element = 0; element < (half ? 2 : 1); element++) begin
      for (int imag = 0; imag < 2; imag++) begin
        bit [31:0] x = comp_get(half, a, element, imag[0]);
        bit [31:0] y = comp_get(half, c, element, imag[0]);
        bit [ 4:0] f;
        bit [31:0] sum;
        if (subtract) sum = fp_sub(half, x, y, f);
        else sum = fp_add(half, x, y, f);
        comp_set(half, result, element, imag[0], sum);
        flags |= f;
      end
    end
    return result;
  endfunction

  // RCP and RSQ of the real parts, imaginary results +0
  function automatic bit [63:0] cplx_sfu(bit half, bit rsq, bit [63:0] a, output bit [4:0] flags);
    /* verilator no_inline_task */
    bit [63:0] result = '0;
    flags = 5'b0;
    for (int element = 0; element < (half ? 2 : 1); element++) begin
      bit [4:0] f;
      comp_set(half, result, element, 0, fp_sfu(half, rsq, comp_get(half, a, element, 0), f));
      flags |= f;
    end
    return result;
  endfunction

  function automatic bit [63:0] cplx_q2f32(bit [63:0] a, bit element);
    /* verilator no_inline_task */
    bit [4:0] flags_re, flags_im;
    bit [31:0] q = element ? a[63:32] : a[31:0];
    bit [31:0] re = q15_to_fp(1'b0, q[15:0], flags_re);
    bit [31:0] im = q15_to_fp(1'b0, q[31:16], flags_im);
    return {im, re};
  endfunction

  function automatic bit [63:0] cplx_q2f16(bit [63:0] a, output bit [4:0] flags);
    /* verilator no_inline_task */
    bit [63:0] result;
    flags = 5'b0;
    for (int part = 0; part < 4; part++) begin
      bit [4:0] f;
      result[part*16+:16] = 16'(q15_to_fp(1'b1, a[part*16+:16], f));
      flags |= f;
    end
    return result;
  endfunction

  function automatic bit [63:0] cplx_f2q(bit half, bit [63:0] a, output bit [4:0] flags);
    /* verilator no_inline_task */
    bit [63:0] result = '0;
    bit [ 4:0] f;
    flags = 5'b0;
    if (!half) begin
      result[15:0] = fp_to_q15(1'b0, a[31:0], f);
      flags |= f;
      result[31:16] = fp_to_q15(1'b0, a[63:32], f);
      flags |= f;
    end else begin
      for (int part = 0; part < 4; part++) begin
        result[part*16+:16] = fp_to_q15(1'b1, 32'(a[part*16+:16]), f);
        flags |= f;
      end
    end
    return result;
  endfunction

  // ===========================================================================
  // Reference model
  // ===========================================================================

  typedef struct {
    int unsigned start;
    int unsigned last;
    int unsigned remaining;
    bit          advance;
    int unsigned ar;
  } loop_t;

  typedef struct {
    bit [15:0] pointer;
    bit [15:0] step;
    bit [15:0] base;
    bit [15:0] length;
  } areg_t;

  typedef enum int {
    MODEL_IDLE,
    MODEL_RUNNING,
    MODEL_DONE,
    MODEL_FAULTED
  } model_state_e;

  class ils_model;

    int unsigned lanes;
    int unsigned dmem_words;

    // Records
    issue_rec_t issues[$];
    write_rec_t writes[$];
    store_rec_t stores[$];
    flag_rec_t flag_contrib[$];

    // Architectural state
    bit [4:0] sticky[];
    int unsigned fault_cause;
    int unsigned fault_pc;
    bit [31:0] sreg[16];
    bit [63:0] vreg[][32];
    bit [63:0] acc[][2][4];
    bit [15:0] lane_offset[];
    areg_t areg[8];
    bit [15:0] sem[4];
    bit semaphore_error;
    int unsigned highest_access32;  // largest lane address loaded or stored since start
    bit [127:0] pmem[MODEL_PMEM_DEPTH];
    bit [31:0] dmem[][];

    // Sequencing
    model_state_e state;
    int unsigned pc;
    int unsigned seq;
    loop_t loops[$];

    function new(int unsigned lanes, int unsigned dmem_words);
      this.lanes      = lanes;
      this.dmem_words = dmem_words;
      sticky          = new[lanes];
      vreg            = new[lanes];
      acc             = new[lanes];
      lane_offset     = new[lanes];
      dmem            = new[lanes];
      foreach (dmem[lane]) dmem[lane] = new[dmem_words * 2];
      state = MODEL_IDLE;
    endfunction

    // =========================================================================
    // Host access
    // =========================================================================

    function void pmem_write(int unsigned index, bit [127:0] bundle);
      pmem[index%MODEL_PMEM_DEPTH] = bundle;
    endfunction

    function void dmem_write32(int unsigned lane, int unsigned addr32, bit [31:0] value);
      dmem[lane][addr32%(dmem_words*2)] = value;
    endfunction

    function bit [31:0] dmem_read32(int unsigned lane, int unsigned addr32);
      return dmem[lane][addr32%(dmem_words*2)];
    endfunction

    function void sem_update(int unsigned index, longint delta);
      longint value = longint'(sem[index]) + delta;
      if (value > longint'(SEM_MAX)) begin
        value           = longint'(SEM_MAX);
        semaphore_error = 1'b1;
      end else if (value < 0) begin
        value           = 0;
        semaphore_error = 1'b1;
      end
      sem[index] = 16'(value);
    endfunction

    function void sem_host_add(int unsigned sem, int unsigned value);
      sem_update(sem, longint'(value[15:0]));
    endfunction

    function void sem_host_sub(int unsigned sem, int unsigned value);
      sem_update(sem, -longint'(value[15:0]));
    endfunction

    function int unsigned sem_value(int unsigned sem);
      return 32'(this.sem[sem]);
    endfunction

    // Clears the records too, so sequence numbers restart at zero
    function void start(bit [10:0] pc);
      foreach (sreg[i]) sreg[i] = '0;
      foreach (areg[i]) areg[i] = '{default: '0};
      foreach (lane_offset[i]) lane_offset[i] = '0;
      loops.delete();
      issues.delete();
      writes.delete();
      stores.delete();
      flag_contrib.delete();
      fault_cause      = 0;
      fault_pc         = 0;
      highest_access32 = 0;
      seq              = 0;
      this.pc          = 32'(pc);
      state            = MODEL_RUNNING;
    endfunction

    function int run(int unsigned max_bundles);
      int code = STEP_ISSUED;
      for (int unsigned i = 0; i < max_bundles; i++) begin
        code = step();
        if (code != STEP_ISSUED) break;
      end
      return code;
    endfunction

    // =========================================================================
    // Decode checks
    // =========================================================================

    function bit scalar_legal(bit [31:0] op);
      case (op[31:27])
        SOP_NOP: return op == 0;
        SOP_ALU: return op[14:4] == 0 && op[3:0] <= 4'hB;
        SOP_ADDI: return op[18:15] == 0;
        SOP_MOVI, SOP_MOVHI: return op[22:16] == 0;
        SOP_SETA: return op[20] == 0 && (op[21] ? op[15:0] == 0 : op[19:16] == 0);
        SOP_LOOP: return op[0] == 0 && (!op[15] || op[14:9] == 0) && (op[4] || op[3:1] == 0);
        SOP_SWAIT, SOP_SPOST: return op[24:8] == 0;
        SOP_END: return op[26:0] == 0;
        SOP_LOFS: return op[26:22] == 0 && op[20] == 0 && (op[21] ? op[15:0] == 0 : op[19:16] == 0);
        default: return 1'b0;
      endcase
    endfunction

    function bit ls_legal(bit [31:0] op);
      case (op[31:27])
        LOP_NOP: return op == 0;
        LOP_LD64, LOP_LD32, LOP_ST64, LOP_ST32:
        return op[15] == 0 && op[18:17] != 2'd3 && (op[18:17] != 2'd2 || op[14:0] == 0);
        LOP_VMOV: return op[21:5] == 0;
        LOP_SPLAT: return op[21:8] == 0;
        LOP_LOFSV: return op[26:5] == 0;
        default: return 1'b0;
      endcase
    endfunction

    function bit compute_legal(bit [31:0] op, int unsigned slot);
      bit [4:0] opcode = op[31:27];
      bit       fmt = op[26];
      bit       dacc = op[25];
      bit [4:0] dst = op[24:20];
      bit       aacc = op[19];
      bit [4:0] a = op[18:14];
      bit [4:0] c = op[13:9];
      bit       acc_en = op[8];
      bit [1:0] acc_index = op[7:6];
      bit [2:0] modifiers = op[5:3];
      bit [2:0] sub = op[2:0];
      int       lane_bits = $clog2(lanes);

      if (opcode == COP_NOP) return op == 0;
      if (opcode >= COP_RCP && slot == 0) return 1'b0;
      if (dacc && dst[4:2] != 0) return 1'b0;
      if (aacc && a[4:2] != 0) return 1'b0;

      // Fields outside the operation's own must be zero
      case (opcode)
        COP_MUL, COP_ADD, COP_SUB: return !acc_en && acc_index == 0 && sub == 0;
        COP_MAC: return (acc_en || acc_index == 0) && sub == 0;
        COP_MOV: return !fmt && c == 0 && !acc_en && acc_index == 0 && modifiers == 0 && sub == 0;
        COP_RCP, COP_RSQ, COP_F2Q, COP_RED:
        return c == 0 && !acc_en && acc_index == 0 && modifiers == 0 && sub == 0;
        COP_Q2F16: return fmt && c == 0 && !acc_en && acc_index == 0 && modifiers == 0 && sub == 0;
        COP_Q2F32:
        return !fmt && c == 0 && !acc_en && acc_index == 0 && modifiers == 0 && sub[2:1] == 0;
        COP_BCAST:
        return !fmt && !c[4] && !acc_en && acc_index == 0 && modifiers == 0 && sub[2:1] == 0;
        COP_BFLY:
        return !fmt && c == 0 && !acc_en && acc_index == 0 && modifiers == 0 &&
                                          int'(sub) < lane_bits;
        default: return 1'b0;
      endcase
    endfunction

    // Vector register written by a slot, or -1
    function int ls_vreg_dst(bit [31:0] op);
      case (op[31:27])
        LOP_LD64, LOP_LD32, LOP_VMOV, LOP_SPLAT: return int'(op[26:22]);
        default:                                 return -1;
      endcase
    endfunction

    function int compute_vreg_dst(bit [31:0] op);
      if (op[31:27] == 0 || op[25]) return -1;
      return int'(op[24:20]);
    endfunction

    // =========================================================================
    // Address generation
    // =========================================================================

    function bit [15:0] ring(int unsigned ar, longint x);
      longint base = longint'(areg[ar].base);
      longint length = longint'(areg[ar].length);
      if (length != 0) begin
        if (x >= base + length) x = x - length;
        else if (x < base) x = x + length;
      end
      return 16'(x);
    endfunction

    function int unsigned lane_address(int unsigned lane, bit [15:0] addr, bit use_offset);
      bit [15:0] lane_addr = use_offset ? addr + lane_offset[lane] : addr;
      return 32'(lane_addr) % (dmem_words * 2);
    endfunction

    // =========================================================================
    // Loop evaluation
    // =========================================================================
    // Evaluates the loops that end at bundle last, innermost first, on a copy
    // of the loop loop_copy. Returns the next program counter and fills the list
    // of address registers advanced by the bundle.

    function int unsigned loop_end_evaluate(ref loop_t loop_copy[$], input int unsigned last,
                                            ref int unsigned advanced[$]);
      while (loop_copy.size() > 0 && loop_copy[$].last == last) begin
        if (loop_copy[$].advance) advanced.push_back(loop_copy[$].ar);
        loop_copy[$].remaining--;
        if (loop_copy[$].remaining > 0) return loop_copy[$].start;
        void'(loop_copy.pop_back());
      end
      return last + 1;
    endfunction

    // =========================================================================
    // Step
    // =========================================================================

    function int take_fault(int unsigned cause, int unsigned at);
      fault_cause = cause;
      fault_pc    = at;
      state       = MODEL_FAULTED;
      return STEP_FAULT;
    endfunction

    function int step();
      bit [127:0] bundle;
      bit [31:0] sc, ls, cop[2];
      bit [4:0] sc_op, ls_op;
      loop_t       loop_copy[$];
      int unsigned advanced [$];
      int unsigned next_pc;
      bit          branched;
      bit          legal;
      int dst_ls, dst_c0, dst_c1;
      bit     [31:0] sreg_next  [16];
      areg_t         areg_next  [ 8];
      bit     [15:0] offset_next[];
      longint        increment  [ 8];
      bit            incremented[ 8];
      bit     [63:0] ls_data    [];
      bit     [63:0] cop_result [ 2] [];
      bit     [ 4:0] cop_flags  [ 2] [];

      case (state)
        MODEL_RUNNING: ;
        MODEL_FAULTED: return STEP_FAULT;
        default:       return STEP_DONE;
      endcase

      if (pc >= MODEL_PMEM_DEPTH) return take_fault(CAUSE_FETCH_END, 32'h800);
      bundle = pmem[pc];
      sc = bundle[31:0];
      ls = bundle[63:32];
      cop[0] = bundle[95:64];
      cop[1] = bundle[127:96];
      sc_op = sc[31:27];
      ls_op = ls[31:27];

      // Encoding checks
      legal = scalar_legal(sc) && ls_legal(ls) && compute_legal(cop[0], 0) &&
        compute_legal(cop[1], 1);
      dst_ls = ls_vreg_dst(ls);
      dst_c0 = compute_vreg_dst(cop[0]);
      dst_c1 = compute_vreg_dst(cop[1]);
      if ((dst_ls >= 0 && (dst_ls == dst_c0 || dst_ls == dst_c1)) || (dst_c0 >= 0 && dst_c0 == dst_c1))
        legal = 0;
      if (sc_op == SOP_LOFS && ls_op == LOP_LOFSV) legal = 1'b0;
      if (!legal) return take_fault(CAUSE_ILLEGAL, pc);

      // Loop setup checks and loop-end evaluation
      loop_copy = loops;
      if (sc_op == SOP_LOOP) begin
        int unsigned last = 32'(sc[26:16]);
        if (loop_copy.size() >= MODEL_LOOP_LEVELS) return take_fault(CAUSE_LOOP_DEPTH, pc);
        if (last <= pc || (loop_copy.size() > 0 && last > loop_copy[$].last))
          return take_fault(CAUSE_LOOP_NEST, pc);
      end
      next_pc  = pc + 1;
      branched = 1'b0;
      if (sc_op == SOP_LOOP) begin
        int unsigned last = 32'(sc[26:16]);
        int unsigned count = sc[15] ? int'(sreg[sc[8:5]][15:0]) : int'(sc[14:5]);
        if (count == 0) begin
          next_pc  = loop_end_evaluate(loop_copy, last, advanced);
          branched = next_pc != last + 1;
        end else begin
          loop_copy.push_back('{start: pc + 1, last: last, remaining: count, advance: sc[4],
                              ar: 32'(sc[3:1])});
        end
      end else if (loop_copy.size() > 0 && loop_copy[$].last == pc) begin
        next_pc  = loop_end_evaluate(loop_copy, pc, advanced);
        branched = next_pc != pc + 1;
      end

      // An address register set in this bundle must not be used by it
      if (sc_op == SOP_SETA) begin
        int unsigned ar = 32'(sc[26:24]);
        bit uses = (ls_op inside {LOP_LD64, LOP_LD32, LOP_ST64, LOP_ST32}) && 32'(ls[21:19]) == ar;
        foreach (advanced[i]) if (advanced[i] == ar) uses = 1'b1;
        if (uses) return take_fault(CAUSE_ILLEGAL, pc);
      end

      // Semaphore wait
      if (sc_op == SOP_SWAIT && sem[sc[26:25]] < 16'(sc[7:0])) return STEP_BLOCKED;

      // Issue
      issues.push_back('{seq: seq, pc: 11'(pc)});
      sreg_next   = sreg;
      areg_next   = areg;
      offset_next = lane_offset;
      foreach (increment[i]) begin
        increment[i]   = 0;
        incremented[i] = 1'b0;
      end
      foreach (advanced[i]) begin
        increment[advanced[i]] += longint'($signed(areg[advanced[i]].step));
        incremented[advanced[i]] = 1'b1;
      end

      // Scalar and control slot
      case (sc_op)
        SOP_ALU:   sreg_next[sc[26:23]] = alu(sc[3:0], sreg[sc[22:19]], sreg[sc[18:15]]);
        SOP_ADDI:  sreg_next[sc[26:23]] = sreg[sc[22:19]] + 32'($signed(sc[14:0]));
        SOP_MOVI:  sreg_next[sc[26:23]] = 32'($signed(sc[15:0]));
        SOP_MOVHI: sreg_next[sc[26:23]] = {sc[15:0], sreg[sc[26:23]][15:0]};
        SOP_SETA: begin
          bit [15:0] value = sc[21] ? sreg[sc[19:16]][15:0] : sc[15:0];
          case (sc[23:22])
            2'd0: areg_next[sc[26:24]].pointer = value;
            2'd1: areg_next[sc[26:24]].step = value;
            2'd2: areg_next[sc[26:24]].base = value;
            2'd3: areg_next[sc[26:24]].length = value;
          endcase
        end
        SOP_SPOST: sem_update(32'(sc[26:25]), longint'(sc[7:0]));
        SOP_SWAIT: sem_update(32'(sc[26:25]), -longint'(sc[7:0]));
        SOP_LOFS: begin
          bit [15:0] value = sc[21] ? sreg[sc[19:16]][15:0] : sc[15:0];
          foreach (offset_next[lane]) offset_next[lane] = 16'(lane * value);
        end
        default:   ;
      endcase

      // Load-store slot
      ls_data = new[lanes];
      case (ls_op)
        LOP_LD64, LOP_LD32, LOP_ST64, LOP_ST32: begin
          int unsigned        ar = 32'(ls[21:19]);
          bit          [15:0] addr;
          case (ls[18:17])
            2'd0: addr = ring(ar, longint'(areg[ar].pointer) + longint'($signed(ls[14:0])));
            2'd1: begin
              addr = areg[ar].pointer;
              increment[ar] += longint'($signed(ls[14:0]));
              incremented[ar] = 1'b1;
            end
            default: begin
              addr = areg[ar].pointer;
              increment[ar] += longint'($signed(areg[ar].step));
              incremented[ar] = 1'b1;
            end
          endcase
          for (int unsigned lane = 0; lane < lanes; lane++) begin
            int unsigned a32 = lane_address(lane, addr, ls[16]);
            int unsigned even = a32 & ~1;
            int unsigned top = (ls_op == LOP_LD64 || ls_op == LOP_ST64) ? even + 1 : a32;
            if (top > highest_access32) highest_access32 = top;
            case (ls_op)
              LOP_LD64: ls_data[lane] = {dmem[lane][even+1], dmem[lane][even]};
              LOP_LD32: ls_data[lane] = {32'b0, dmem[lane][a32]};
              LOP_ST64: begin
                stores.push_back('{seq: seq, lane: lane, addr32: even, mask: 2'b11,
                                 data: vreg[lane][ls[26:22]]});
                dmem[lane][even]   = vreg[lane][ls[26:22]][31:0];
                dmem[lane][even+1] = vreg[lane][ls[26:22]][63:32];
              end
              default: begin
                bit [31:0] value = vreg[lane][ls[26:22]][31:0];
                stores.push_back('{seq: seq, lane: lane, addr32: a32,
                                 mask: a32[0] ? 2'b10 : 2'b01,
                                 data: a32[0] ? {value, 32'b0} : {32'b0, value}});
                dmem[lane][a32] = value;
              end
            endcase
          end
        end
        LOP_VMOV:  foreach (ls_data[lane]) ls_data[lane] = vreg[lane][ls[4:0]];
        LOP_SPLAT: foreach (ls_data[lane]) ls_data[lane] = {sreg[ls[7:4]], sreg[ls[3:0]]};
        LOP_LOFSV: foreach (offset_next[lane]) offset_next[lane] = vreg[lane][ls[4:0]][15:0];
        default:   ;
      endcase

      // Compute slots
      for (int slot = 0; slot < 2; slot++) begin
        cop_result[slot] = new[lanes];
        cop_flags[slot]  = new[lanes];
        if (cop[slot][31:27] != 0) compute(slot, cop[slot], cop_result[slot], cop_flags[slot]);
      end

      // Pointer updates, summed and wrapped once
      foreach (increment[ar]) begin
        if (incremented[ar])
          areg_next[ar].pointer = ring(ar, longint'(areg[ar].pointer) + increment[ar]);
      end

      // Commit in slot order
      sreg        = sreg_next;
      areg        = areg_next;
      lane_offset = offset_next;
      if (dst_ls >= 0) begin
        for (int unsigned lane = 0; lane < lanes; lane++) begin
          vreg[lane][dst_ls] = ls_data[lane];
          writes.push_back('{seq: seq, lane: lane, kind: DST_VREG, index: dst_ls,
                           value: ls_data[lane]});
        end
      end
      for (int slot = 0; slot < 2; slot++) begin
        if (cop[slot][31:27] != 0) begin
          bit        dacc = cop[slot][25];
          int        index = dacc ? int'(cop[slot][21:20]) : int'(cop[slot][24:20]);
          dst_kind_e kind = !dacc ? DST_VREG : (slot == 0 ? DST_ACC0 : DST_ACC1);
          for (int unsigned lane = 0; lane < lanes; lane++) begin
            if (dacc) acc[lane][slot][index] = cop_result[slot][lane];
            else vreg[lane][index] = cop_result[slot][lane];
            writes.push_back('{seq: seq, lane: lane, kind: kind, index: index,
                             value: cop_result[slot][lane]});
            flag_contrib.push_back('{seq: seq, slot: slot, lane: lane,
                                   flags: cop_flags[slot][lane]});
            sticky[lane] |= cop_flags[slot][lane];
          end
        end
      end
      loops = loop_copy;
      pc    = next_pc;
      seq++;

      if (sc_op == SOP_END && !branched) begin
        state = MODEL_DONE;
        return STEP_DONE;
      end
      return STEP_ISSUED;
    endfunction

    // =========================================================================
    // Scalar ALU
    // =========================================================================

    function bit [31:0] alu(bit [3:0] func, bit [31:0] x, bit [31:0] y);
      case (func)
        4'h0:    return x + y;
        4'h1:    return x - y;
        4'h2:    return x & y;
        4'h3:    return x | y;
        4'h4:    return x ^ y;
        4'h5:    return x << y[4:0];
        4'h6:    return x >> y[4:0];
        4'h7:    return 32'($signed(x) >>> y[4:0]);
        4'h8:    return {31'b0, $signed(x) < $signed(y)};
        4'h9:    return {31'b0, x < y};
        4'hA:    return ($signed(x) < $signed(y)) ? x : y;
        default: return ($signed(x) > $signed(y)) ? x : y;
      endcase
    endfunction

    // =========================================================================
    // Compute operation in every lane
    // =========================================================================

    function bit [63:0] operand_a(int unsigned lane, int slot, bit [31:0] op);
      return op[19] ? acc[lane][slot][op[15:14]] : vreg[lane][op[18:14]];
    endfunction

    function void compute(int slot, bit [31:0] op, ref bit [63:0] result[], ref bit [4:0] flags[]);
      bit [4:0] opcode = op[31:27];
      bit       half = op[26];

      for (int unsigned lane = 0; lane < lanes; lane++) flags[lane] = '0;
      case (opcode)
        COP_MUL, COP_MAC, COP_ADD, COP_SUB: begin
          for (int unsigned lane = 0; lane < lanes; lane++) begin
            bit [63:0] a = cplx_modify(half, operand_a(lane, slot, op), op[3], op[5]);
            bit [63:0] c = cplx_modify(half, vreg[lane][op[13:9]], 1'b0, op[4]);
            bit [63:0] acc_in;
            if (opcode == COP_MUL)
              acc_in = half ? 64'h8000_8000_8000_8000 : 64'h8000_0000_8000_0000;
            else acc_in = op[8] ? acc[lane][slot][op[7:6]] : 64'h0;
            if (opcode <= COP_MAC) result[lane] = cplx_mac(half, a, c, acc_in, flags[lane]);
            else result[lane] = cplx_add(half, a, c, opcode == COP_SUB, flags[lane]);
          end
        end
        COP_MOV: begin
          for (int unsigned lane = 0; lane < lanes; lane++)
          result[lane] = operand_a(lane, slot, op);
        end
        COP_RCP, COP_RSQ: begin
          for (int unsigned lane = 0; lane < lanes; lane++)
          result[lane] = cplx_sfu(half, opcode == COP_RSQ, operand_a(lane, slot, op), flags[lane]);
        end
        COP_Q2F32: begin
          for (int unsigned lane = 0; lane < lanes; lane++)
          result[lane] = cplx_q2f32(operand_a(lane, slot, op), op[0]);
        end
        COP_Q2F16: begin
          for (int unsigned lane = 0; lane < lanes; lane++)
          result[lane] = cplx_q2f16(operand_a(lane, slot, op), flags[lane]);
        end
        COP_F2Q: begin
          for (int unsigned lane = 0; lane < lanes; lane++)
          result[lane] = cplx_f2q(half, operand_a(lane, slot, op), flags[lane]);
        end
        COP_BCAST: begin
          int unsigned        source = op[0] ? int'(sreg[op[12:9]][3:0]) : int'(op[12:9]);
          bit          [63:0] value = operand_a(source % lanes, slot, op);
          for (int unsigned lane = 0; lane < lanes; lane++) result[lane] = value;
        end
        COP_BFLY: begin
          for (int unsigned lane = 0; lane < lanes; lane++)
          result[lane] = operand_a(lane ^ (1 << op[2:0]), slot, op);
        end
        COP_RED: reduce(slot, op, result, flags);
        default: ;
      endcase
    endfunction

    // Pairwise tree, lower lane on the left, the same sum in every lane
    function void reduce(int slot, bit [31:0] op, ref bit [63:0] result[], ref bit [4:0] flags[]);
      bit        half = op[26];
      bit [63:0] sum;
      bit [ 4:0] tree_flags = '0;
      bit [31:0] level           [$];

      sum = '0;
      for (int element = 0; element < (half ? 2 : 1); element++) begin
        for (int imag = 0; imag < 2; imag++) begin
          level.delete();
          for (int unsigned lane = 0; lane < lanes; lane++)
          level.push_back(comp_get(half, operand_a(lane, slot, op), element, imag[0]));
          while (level.size() > 1) begin
            bit [31:0] next[$];
            next.delete();
            for (int i = 0; i < level.size(); i += 2) begin
              bit [4:0] f;
              next.push_back(fp_add(half, level[i], level[i+1], f));
              tree_flags |= f;
            end
            level = next;
          end
          comp_set(half, sum, element, imag[0], level[0]);
        end
      end
      for (int unsigned lane = 0; lane < lanes; lane++) begin
        result[lane] = sum;
        flags[lane]  = tree_flags;
      end
    endfunction

  endclass

endpackage
