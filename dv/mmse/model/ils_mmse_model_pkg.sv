// =============================================================================
// ils_mmse_model_pkg.sv : MMSE block transaction-level reference model
// =============================================================================

package ils_mmse_model_pkg;

  // ===========================================================================
  // Types and constants
  // ===========================================================================

  // complex binary32, imaginary part in [63:32]
  typedef bit [63:0] cf_t;

  // complex Q15, imaginary part in [31:16]
  typedef bit [31:0] cq_t;

  typedef bit [511:0] beat_bits_t;

  localparam bit [31:0] FP_ZERO = 32'h0000_0000;
  localparam bit [31:0] FP_NEG_ZERO = 32'h8000_0000;
  localparam bit [31:0] FP_ONE = 32'h3F80_0000;
  localparam bit [31:0] FP_NEG_ONE = 32'hBF80_0000;
  localparam bit [31:0] FP_WEAK = 32'h3B80_0000;
  localparam bit [31:0] FP_QNAN = 32'h7FC0_0000;

  localparam int NANT = 64;
  localparam int NLAYER = 16;
  localparam int NUPPER = 136;
  localparam int RE_LIMIT = 4096;

  // status and ERROR bits
  localparam int ST_DESC_ILLEGAL = 0;
  localparam int ST_CHAN_EARLY = 1;
  localparam int ST_CHAN_LONG = 2;
  localparam int ST_SAMPLE_EARLY = 3;
  localparam int ST_SAMPLE_LONG = 4;
  localparam int ST_SAMPLE_MISSING = 5;
  localparam int ST_INV_FAILED = 6;
  localparam int ST_LAYER_DROPPED = 7;
  localparam int ST_SATURATED = 8;
  localparam int ST_SAMPLE_OLD = 9;

  // ===========================================================================
  // Binary32 primitives
  // ===========================================================================

  function automatic bit [31:0] f_fma(bit [31:0] a, bit [31:0] b, bit [31:0] c);
    /* verilator no_inline_task */
    bit [4:0] flags;
    return ils_model_pkg::f32_fma(a, b, c, flags);
  endfunction

  function automatic bit [31:0] f_mul(bit [31:0] a, bit [31:0] b);
    /* verilator no_inline_task */
    return f_fma(a, b, FP_NEG_ZERO);
  endfunction

  function automatic bit [31:0] f_add(bit [31:0] a, bit [31:0] b);
    /* verilator no_inline_task */
    return f_fma(a, FP_ONE, b);
  endfunction

  function automatic bit [31:0] f_neg(bit [31:0] a);
    /* verilator no_inline_task */
    return a ^ 32'h8000_0000;
  endfunction

  function automatic bit [31:0] f_rcp(bit [31:0] a);
    /* verilator no_inline_task */
    bit [4:0] flags;
    return ils_model_pkg::fp_sfu(1'b0, 1'b0, a, flags);
  endfunction

  function automatic bit [31:0] f_rsq(bit [31:0] a);
    /* verilator no_inline_task */
    bit [4:0] flags;
    return ils_model_pkg::fp_sfu(1'b0, 1'b1, a, flags);
  endfunction

  function automatic bit f_is_nan(bit [31:0] a);
    /* verilator no_inline_task */
    return a[30:23] == 8'hFF && a[22:0] != 0;
  endfunction

  function automatic bit f_is_finite(bit [31:0] a);
    /* verilator no_inline_task */
    return a[30:23] != 8'hFF;
  endfunction

  function automatic bit f_is_pos_normal(bit [31:0] a);
    /* verilator no_inline_task */
    return !a[31] && a[30:23] != 8'h00 && a[30:23] != 8'hFF;
  endfunction

  // a <= b, false when either is NaN
  function automatic bit f_le(bit [31:0] a, bit [31:0] b);
    /* verilator no_inline_task */
    longint ka;
    longint kb;
    if (f_is_nan(a) || f_is_nan(b)) return 1'b0;
    ka = a[31] ? -longint'(a[30:0]) : longint'(a[30:0]);
    kb = b[31] ? -longint'(b[30:0]) : longint'(b[30:0]);
    return ka <= kb;
  endfunction

  // signed integer to binary32, nearest even
  function automatic bit [31:0] f_from_int(longint value);
    /* verilator no_inline_task */
    longint unsigned mag;
    longint unsigned sig;
    longint unsigned rest;
    longint unsigned half;
    bit              sign;
    int              msb;
    int              shift;
    if (value == 0) return FP_ZERO;
    sign = value < 0;
    mag  = sign ? longint'(-value) : longint'(value);
    msb  = 63;
    while (!mag[msb]) msb--;
    if (msb <= 23) begin
      sig = mag << (23 - msb);
    end else begin
      shift = msb - 23;
      sig   = mag >> shift;
      rest  = mag & ((64'd1 << shift) - 1);
      half  = 64'd1 << (shift - 1);
      if (rest > half || (rest == half && sig[0])) sig++;
      if (sig == (64'd1 << 24)) begin
        sig = sig >> 1;
        msb++;
      end
    end
    return {sign, 8'(msb + 127), sig[22:0]};
  endfunction

  // ===========================================================================
  // Complex binary32
  // ===========================================================================

  function automatic cf_t c_make(bit [31:0] re, bit [31:0] im);
    /* verilator no_inline_task */
    return {im, re};
  endfunction

  function automatic cf_t c_neg(cf_t v);
    /* verilator no_inline_task */
    return v ^ 64'h8000_0000_8000_0000;
  endfunction

  function automatic cf_t c_conj(cf_t v);
    /* verilator no_inline_task */
    return v ^ 64'h8000_0000_0000_0000;
  endfunction

  function automatic cf_t c_mac(cf_t acc, cf_t a, cf_t c);
    /* verilator no_inline_task */
    bit [31:0] re;
    bit [31:0] im;
    re = f_fma(a[31:0], c[31:0], f_fma(f_neg(a[63:32]), c[63:32], acc[31:0]));
    im = f_fma(a[31:0], c[63:32], f_fma(a[63:32], c[31:0], acc[63:32]));
    return {im, re};
  endfunction

  function automatic cf_t c_scale(bit [31:0] s, cf_t v);
    /* verilator no_inline_task */
    return {f_mul(s, v[63:32]), f_mul(s, v[31:0])};
  endfunction

  function automatic bit c_is_finite(cf_t v);
    /* verilator no_inline_task */
    return f_is_finite(v[31:0]) && f_is_finite(v[63:32]);
  endfunction

  // ===========================================================================
  // Integer helpers
  // ===========================================================================

  function automatic longint q_re(cq_t v);
    /* verilator no_inline_task */
    return longint'($signed(v[15:0]));
  endfunction

  function automatic longint q_im(cq_t v);
    /* verilator no_inline_task */
    return longint'($signed(v[31:16]));
  endfunction

  function automatic cq_t beat_sample(beat_bits_t beat, int index);
    /* verilator no_inline_task */
    return beat[32*index+:32];
  endfunction

  // rnd(v * 2^shift), ties away from zero, limited to +-2^50
  function automatic longint round_shift(longint value, int shift);
    /* verilator no_inline_task */
    longint unsigned mag;
    longint          result;
    bit              sign;
    if (value == 0) return 0;
    sign = value < 0;
    mag  = sign ? longint'(-value) : longint'(value);
    if (shift >= 0) begin
      if (shift > 50 || (mag >> (50 - shift)) != 0) result = longint'(64'd1 << 50);
      else result = longint'(mag << shift);
    end else if (-shift > 62) begin
      result = 0;
    end else begin
      result = longint'((mag + (64'd1 << (-shift - 1))) >> (-shift));
    end
    return sign ? -result : result;
  endfunction

  // side of the Q15 range that a value leaves, -1 inside it
  function automatic int limit_side(longint value);
    /* verilator no_inline_task */
    if (value > 32767) return 0;
    if (value < -32768) return 1;
    return -1;
  endfunction

  function automatic bit [15:0] sat16(longint value, ref int unsigned saturated);
    /* verilator no_inline_task */
    if (value > 32767) begin
      saturated++;
      return 16'h7FFF;
    end
    if (value < -32768) begin
      saturated++;
      return 16'h8000;
    end
    return 16'(value);
  endfunction

  // ===========================================================================
  // Descriptor
  // ===========================================================================

  localparam beat_bits_t DESC_FIELDS = {
    {(512 - 128) {1'b0}}, 32'h0000_001F, 32'hFFFF_FFFF, 32'h1FFF_011F, 32'hFFFF_FFFF
  };

  function automatic bit desc_illegal(beat_bits_t desc);
    /* verilator no_inline_task */
    bit [ 4:0] k = desc[36:32];
    bit [12:0] res = desc[60:48];
    bit [31:0] s2 = desc[95:64];
    if (k == 0 || k > 16) return 1'b1;
    if (res == 0 || res > 4096) return 1'b1;
    if (!f_is_finite(s2)) return 1'b1;
    if (s2[30:23] >= 8'd187) return 1'b1;
    if (s2[31] && s2[30:0] != 0) return 1'b1;
    return (desc & ~DESC_FIELDS) != 0;
  endfunction

  // K' of the Gram stage
  function automatic int gram_layers(bit [4:0] k_field);
    /* verilator no_inline_task */
    if (k_field > 16) return 16;
    return int'(k_field);
  endfunction

  // position of (row, column) in the 136-entry upper triangle
  function automatic int upper_index(int row, int column);
    /* verilator no_inline_task */
    return row * 16 - (row * (row - 1)) / 2 + (column - row);
  endfunction

  // ===========================================================================
  // Gram
  // ===========================================================================
  // Fills the upper triangle of a; the lower triangle is left zero.

  function automatic void gram(input beat_bits_t h[64], input bit [4:0] k_field,
                               input bit [31:0] s2, output cf_t a[16][16]);
    /* verilator no_inline_task */
    int layers = gram_layers(k_field);
    for (int i = 0; i < 16; i++) begin
      for (int j = 0; j < 16; j++) a[i][j] = '0;
    end
    for (int i = 0; i < 16; i++) begin
      for (int j = i; j < 16; j++) begin
        if (j < layers) begin
          longint sum_re = 0;
          longint sum_im = 0;
          for (int m = 0; m < 64; m++) begin
            cq_t hi = beat_sample(h[m], i);
            cq_t hj = beat_sample(h[m], j);
            sum_re += q_re(hi) * q_re(hj) + q_im(hi) * q_im(hj);
            sum_im += q_re(hi) * q_im(hj) - q_im(hi) * q_re(hj);
          end
          if (i == j) a[i][j] = c_make(f_add(f_from_int(sum_re), s2), FP_ZERO);
          else a[i][j] = c_make(f_from_int(sum_re), f_from_int(sum_im));
        end else if (i == j) begin
          a[i][j] = c_make(FP_ONE, FP_ZERO);
        end
      end
    end
  endfunction

  // ===========================================================================
  // Inversion
  // ===========================================================================

  function automatic void invert(input cf_t a[16][16], input bit [31:0] s2, input bit mode,
                                 input bit [4:0] k_field, input bit illegal, output cf_t b[16][16],
                                 output bit [31:0] value[16], output bit [15:0] dropped,
                                 output bit inv_failed, output bit layer_dropped);
    /* verilator no_inline_task */
    cf_t        c         [16] [16];
    cf_t        l         [16] [16];
    cf_t        m         [16] [16];
    cf_t        n         [16] [16];
    cf_t        x         [16] [16];
    bit  [31:0] r         [16];
    bit  [31:0] s         [16];
    bit         pivot_bad;
    bit         failed;

    for (int i = 0; i < 16; i++) begin
      value[i] = FP_ZERO;
      s[i]     = FP_ZERO;
      for (int j = 0; j < 16; j++) begin
        b[i][j] = '0;
        c[i][j] = '0;
        l[i][j] = '0;
        m[i][j] = '0;
        n[i][j] = '0;
        x[i][j] = '0;
      end
    end
    dropped       = '0;
    inv_failed    = 1'b0;
    layer_dropped = 1'b0;
    if (illegal) return;

    // factorization
    for (int i = 0; i < 16; i++) begin
      for (int j = 0; j <= i; j++) c[i][j] = (i == j) ? a[i][i] : c_conj(a[j][i]);
    end
    pivot_bad = 1'b0;
    for (int p = 0; p < 16; p++) begin
      bit [31:0] d = c[p][p][31:0];
      r[p] = f_rcp(d);
      if (!f_is_pos_normal(d)) pivot_bad = 1'b1;
      for (int i = p + 1; i < 16; i++) l[i][p] = c_scale(r[p], c[i][p]);
      for (int k = p + 1; k < 16; k++) begin
        for (int i = k; i < 16; i++) c[i][k] = c_mac(c[i][k], c_neg(c[i][p]), c_conj(l[k][p]));
      end
    end

    // inverse of L
    for (int j = 0; j < 16; j++) begin
      for (int i = j + 1; i < 16; i++) begin
        cf_t acc = c_neg(l[i][j]);
        for (int p = j + 1; p < i; p++) acc = c_mac(acc, c_neg(l[i][p]), m[p][j]);
        m[i][j] = acc;
      end
    end

    // scaled columns
    for (int k = 0; k < 16; k++) begin
      for (int p = k + 1; p < 16; p++) n[p][k] = c_scale(r[p], m[p][k]);
      n[k][k] = c_make(r[k], FP_ZERO);
      m[k][k] = c_make(FP_ONE, FP_ZERO);
    end

    // inverse, upper triangle then mirror
    for (int k = 0; k < 16; k++) begin
      for (int i = 0; i <= k; i++) begin
        cf_t acc = '0;
        for (int p = k; p < 16; p++) acc = c_mac(acc, c_conj(m[p][i]), n[p][k]);
        if (i == k) acc[63:32] = FP_ZERO;
        x[i][k] = acc;
      end
    end
    for (int k = 0; k < 16; k++) begin
      for (int i = k + 1; i < 16; i++) x[i][k] = c_conj(x[k][i]);
    end

    // per-layer values
    for (int k = 0; k < 16 && k < int'(k_field); k++) begin
      bit [31:0] xkk = x[k][k][31:0];
      if (!mode) begin
        bit [31:0] t = f_mul(s2, xkk);
        bit [31:0] mu = f_fma(f_neg(s2), xkk, FP_ONE);
        if (f_is_nan(mu) || f_le(mu, FP_WEAK)) begin
          dropped[k] = 1'b1;
        end else begin
          value[k] = f_add(f_rcp(t), FP_NEG_ONE);
          s[k]     = f_rcp(mu);
        end
      end else begin
        bit [31:0] q     [4];
        bit [31:0] total;
        bit [31:0] norm;
        for (int p = 0; p < 4; p++) begin
          q[p] = FP_ZERO;
          for (int step = 0; step < 4; step++) begin
            cf_t v = x[k][p+4*step];
            q[p] = f_fma(v[31:0], v[31:0], f_fma(v[63:32], v[63:32], q[p]));
          end
        end
        total = f_add(f_add(q[0], q[1]), f_add(q[2], q[3]));
        norm  = f_fma(f_neg(s2), total, xkk);
        if (f_is_nan(norm) || f_le(norm, f_mul(FP_WEAK, xkk))) begin
          dropped[k] = 1'b1;
        end else begin
          s[k]     = f_rsq(norm);
          value[k] = s[k];
        end
      end
    end

    // scaled inverse
    for (int k = 0; k < 16; k++) begin
      for (int j = 0; j < 16; j++) b[k][j] = c_scale(s[k], x[k][j]);
    end

    // failure
    failed = pivot_bad;
    for (int i = 0; i < 16; i++) begin
      for (int j = 0; j < 16; j++) begin
        if (!c_is_finite(x[i][j]) || !c_is_finite(b[i][j])) failed = 1'b1;
      end
    end
    if (failed) begin
      for (int i = 0; i < 16; i++) begin
        value[i] = FP_ZERO;
        for (int j = 0; j < 16; j++) b[i][j] = '0;
      end
      dropped    = '0;
      inv_failed = 1'b1;
    end
    layer_dropped = dropped != 0;
  endfunction

  // ===========================================================================
  // Weights
  // ===========================================================================
  // bank[tile][row][column] as the apply unit holds it.

  function automatic void weights(input cf_t b[16][16], input beat_bits_t h[64], input bit mode,
                                  output cq_t bank[4][16][16], output bit [7:0] exponent[16]);
    /* verilator no_inline_task */
    for (int k = 0; k < 16; k++) begin
      longint q_row_re[16];
      longint q_row_im[16];
      longint w_re    [64];
      longint w_im    [64];
      int     row_exp;
      bit     any;

      // row conversion
      any     = 1'b0;
      row_exp = -1000;
      for (int j = 0; j < 16; j++) begin
        for (int part = 0; part < 2; part++) begin
          bit [31:0] v = (part != 0) ? b[k][j][63:32] : b[k][j][31:0];
          if (v[30:0] != 0) begin
            int e = (v[30:23] == 0) ? -126 : int'(v[30:23]) - 127;
            any = 1'b1;
            if (e > row_exp) row_exp = e;
          end
        end
      end
      if (!any) row_exp = 0;
      for (int j = 0; j < 16; j++) begin
        for (int part = 0; part < 2; part++) begin
          bit     [31:0] v = (part != 0) ? b[k][j][63:32] : b[k][j][31:0];
          longint        q = 0;
          if (v[30:0] != 0) begin
            int     e = (v[30:23] == 0) ? -126 : int'(v[30:23]) - 127;
            longint sig = (v[30:23] == 0) ? longint'(v[22:0]) : longint'({1'b1, v[22:0]});
            q = round_shift(sig, e - row_exp);
            if (v[31]) q = -q;
          end
          if (part != 0) q_row_im[j] = q;
          else q_row_re[j] = q;
        end
      end

      // exact products, W = q conj(h)
      for (int ant = 0; ant < 64; ant++) begin
        w_re[ant] = 0;
        w_im[ant] = 0;
        for (int j = 0; j < 16; j++) begin
          cq_t hv = beat_sample(h[ant], j);
          w_re[ant] += q_row_re[j] * q_re(hv) + q_row_im[j] * q_im(hv);
          w_im[ant] += q_row_im[j] * q_re(hv) - q_row_re[j] * q_im(hv);
        end
      end

      if (!mode) begin
        longint unsigned peak = 0;
        int              msb;
        int              e;
        int unsigned     unused = 0;
        for (int ant = 0; ant < 64; ant++) begin
          longint unsigned mr = w_re[ant] < 0 ? longint'(-w_re[ant]) : longint'(w_re[ant]);
          longint unsigned mi = w_im[ant] < 0 ? longint'(-w_im[ant]) : longint'(w_im[ant]);
          peak |= mr | mi;
        end
        if (peak == 0) begin
          exponent[k] = 8'sd0;
          for (int ant = 0; ant < 64; ant++) bank[ant/16][k][ant%16] = '0;
        end else begin
          msb = 63;
          while (!peak[msb]) msb--;
          for (int ant = 0; ant < 64; ant++) begin
            bit [15:0] re = sat16(round_shift(w_re[ant], 14 - msb), unused);
            bit [15:0] im = sat16(round_shift(w_im[ant], 14 - msb), unused);
            bank[ant/16][k][ant%16] = {im, re};
          end
          e = msb + row_exp - 22;
          if (e < -64) e = -64;
          if (e > 63) e = 63;
          exponent[k] = 8'(e);
        end
      end else begin
        int unsigned unused = 0;
        for (int ant = 0; ant < 64; ant++) begin
          bit [15:0] re = sat16(round_shift(w_re[ant], row_exp - 8), unused);
          bit [15:0] im = sat16(round_shift(-w_im[ant], row_exp - 8), unused);
          bank[ant/16][ant%16][k] = {im, re};
        end
        exponent[k] = -8'sd15;
      end
    end
  endfunction

  // ===========================================================================
  // Apply
  // ===========================================================================
  // Detection reads in_beats[0:3] and writes out_beats[0]; precoding reads
  // in_beats[0] and writes out_beats[0:3]. Unused beats are zero.

  function automatic void apply_re(
    input cq_t bank[4][16][16], input bit [7:0] exponent[16], input bit mode, input bit [4:0] shift,
    input beat_bits_t in_beats[4], output beat_bits_t out_beats[4], output int unsigned saturated);
    /* verilator no_inline_task */
    int unsigned limited[2][2];
    apply_re_limits(bank, exponent, mode, shift, in_beats, out_beats, saturated, limited);
  endfunction

  // The same, with the saturations counted by component (real, imaginary)
  // and side (0x7FFF, 0x8000) for the testbench covergroups.
  function automatic void apply_re_limits(
    input cq_t bank[4][16][16], input bit [7:0] exponent[16], input bit mode, input bit [4:0] shift,
    input beat_bits_t in_beats[4], output beat_bits_t out_beats[4], output int unsigned saturated,
    output int unsigned limited[2][2]);
    /* verilator no_inline_task */
    int shift_value = int'($signed(shift));
    saturated = 0;
    limited   = '{default: '{default: 0}};
    for (int b = 0; b < 4; b++) out_beats[b] = '0;
    if (!mode) begin
      for (int k = 0; k < 16; k++) begin
        longint        sum_re = 0;
        longint        sum_im = 0;
        longint        value_re;
        longint        value_im;
        bit     [15:0] re;
        bit     [15:0] im;
        for (int ant = 0; ant < 64; ant++) begin
          cq_t wv = bank[ant/16][k][ant%16];
          cq_t yv = beat_sample(in_beats[ant/16], ant % 16);
          sum_re += q_re(wv) * q_re(yv) - q_im(wv) * q_im(yv);
          sum_im += q_re(wv) * q_im(yv) + q_im(wv) * q_re(yv);
        end
        value_re = round_shift(sum_re, int'($signed(exponent[k])) + shift_value);
        value_im = round_shift(sum_im, int'($signed(exponent[k])) + shift_value);
        if (limit_side(value_re) >= 0) limited[0][limit_side(value_re)]++;
        if (limit_side(value_im) >= 0) limited[1][limit_side(value_im)]++;
        re                     = sat16(value_re, saturated);
        im                     = sat16(value_im, saturated);
        out_beats[0][32*k+:32] = {im, re};
      end
    end else begin
      for (int ant = 0; ant < 64; ant++) begin
        longint        sum_re = 0;
        longint        sum_im = 0;
        longint        value_re;
        longint        value_im;
        bit     [15:0] re;
        bit     [15:0] im;
        for (int k = 0; k < 16; k++) begin
          cq_t wv = bank[ant/16][ant%16][k];
          cq_t sv = beat_sample(in_beats[0], k);
          sum_re += q_re(wv) * q_re(sv) - q_im(wv) * q_im(sv);
          sum_im += q_re(wv) * q_im(sv) + q_im(wv) * q_re(sv);
        end
        value_re = round_shift(sum_re, -15 + shift_value);
        value_im = round_shift(sum_im, -15 + shift_value);
        if (limit_side(value_re) >= 0) limited[0][limit_side(value_re)]++;
        if (limit_side(value_im) >= 0) limited[1][limit_side(value_im)]++;
        re                                 = sat16(value_re, saturated);
        im                                 = sat16(value_im, saturated);
        out_beats[ant/16][32*(ant%16)+:32] = {im, re};
      end
    end
  endfunction

  // ===========================================================================
  // One set
  // ===========================================================================

  // Counts read by the testbench covergroups: sample packets by pairing
  // outcome, and saturations by mode, component and side.
  localparam int PAIR_IN_ORDER = 0;
  localparam int PAIR_OLDER = 1;
  localparam int PAIR_NEWER = 2;

  class ils_mmse_model_cover;
    static int unsigned pairing   [3];
    static int unsigned saturation[2] [2][2];
  endclass

  class ils_mmse_model_set;
    beat_bits_t         desc;
    bit          [15:0] seq;
    bit          [15:0] tag;
    bit          [ 4:0] k_field;
    bit                 mode;
    bit          [31:0] s2;
    bit          [ 4:0] shift;
    int                 re_limit;
    bit          [ 8:0] status;
    beat_bits_t         h         [64];
    int                 rows;
    bit                 chan_done;

    // stage results
    cf_t                a         [16] [16];
    cf_t                b         [16] [16];
    bit          [31:0] value     [16];
    bit          [15:0] dropped;
    cq_t                bank      [ 4] [16] [16];
    bit          [ 7:0] exponent  [16];

    // sample side
    int                 re_done;
    int unsigned        saturated;
    beat_bits_t         re_in     [ $];
    beat_bits_t         re_out    [ $];

    function new(beat_bits_t descriptor);
      desc    = descriptor;
      seq     = descriptor[15:0];
      tag     = descriptor[31:16];
      k_field = descriptor[36:32];
      mode    = descriptor[40];
      s2      = descriptor[95:64];
      if (s2 == 32'h8000_0000) s2 = 32'h0;
      shift    = descriptor[100:96];
      status   = '0;
      re_limit = int'(descriptor[60:48]);
      if (desc_illegal(descriptor)) begin
        status[ST_DESC_ILLEGAL] = 1'b1;
        if (re_limit == 0 || re_limit > RE_LIMIT) re_limit = RE_LIMIT;
      end
      for (int row = 0; row < 64; row++) h[row] = '0;
      rows      = 0;
      chan_done = 1'b0;
      re_done   = 0;
      saturated = 0;
    endfunction

    function int beats_per_re();
      return mode ? 1 : 4;
    endfunction

    function void compute();
      bit inv_failed;
      bit layer_dropped;
      gram(h, k_field, s2, a);
      invert(a, s2, mode, k_field, status[ST_DESC_ILLEGAL], b, value, dropped, inv_failed,
             layer_dropped);
      weights(b, h, mode, bank, exponent);
      status[ST_INV_FAILED]    = inv_failed;
      status[ST_LAYER_DROPPED] = layer_dropped;
      chan_done                = 1'b1;
    endfunction
  endclass

  // ===========================================================================
  // Block model
  // ===========================================================================

  class ils_mmse_model;

    typedef enum int {
      CHAN_DESC,
      CHAN_ROWS,
      CHAN_DROP
    } chan_state_e;

    typedef enum int {
      SAMPLE_FIRST,
      SAMPLE_TAKE,
      SAMPLE_DROP
    } sample_state_e;

    typedef struct {
      beat_bits_t data;
      bit         last;
      bit [15:0]  user;
    } sample_t;

    chan_state_e             chan_state;
    ils_mmse_model_set       chan_set;
    ils_mmse_model_set       sets         [$];
    sample_state_e           sample_state;
    ils_mmse_model_set       long_set;
    bit                      held;
    sample_t                 pending      [$];
    beat_bits_t              out_data     [$];
    bit                      out_last     [$];
    beat_bits_t              info_data    [$];
    bit                      info_last    [$];
    bit                [9:0] errors;
    int unsigned             done_count;
    int unsigned             re_in_count;
    int unsigned             re_out_count;
    int                      dump_fd;

    function new();
      dump_fd = 0;
      reset();
    endfunction

    function void reset();
      chan_state   = CHAN_DESC;
      chan_set     = null;
      sample_state = SAMPLE_FIRST;
      long_set     = null;
      held         = 1'b0;
      sets.delete();
      pending.delete();
      out_data.delete();
      out_last.delete();
      info_data.delete();
      info_last.delete();
      errors       = '0;
      done_count   = 0;
      re_in_count  = 0;
      re_out_count = 0;
    endfunction

    function void set_dump(int fd);
      dump_fd = fd;
    endfunction

    // -------------------------------------------------------------------------
    // Channel stream
    // -------------------------------------------------------------------------

    function void chan_beat(bit [511:0] data, bit last);
      case (chan_state)
        CHAN_DESC: begin
          chan_set = new(data);
          sets.push_back(chan_set);
          if (last) begin
            chan_set.status[ST_CHAN_EARLY] = 1'b1;
            chan_finish();
          end else begin
            chan_state = CHAN_ROWS;
          end
        end
        CHAN_ROWS: begin
          chan_set.h[chan_set.rows] = data;
          chan_set.rows++;
          if (chan_set.rows == 64) begin
            if (!last) chan_set.status[ST_CHAN_LONG] = 1'b1;
            chan_finish();
            chan_state = last ? CHAN_DESC : CHAN_DROP;
          end else if (last) begin
            chan_set.status[ST_CHAN_EARLY] = 1'b1;
            chan_finish();
          end
        end
        default: begin
          if (last) chan_state = CHAN_DESC;
        end
      endcase
      run_samples();
    endfunction

    function void chan_finish();
      chan_set.compute();
      chan_set   = null;
      chan_state = CHAN_DESC;
    endfunction

    // -------------------------------------------------------------------------
    // Sample stream
    // -------------------------------------------------------------------------

    function void sample_beat(bit [511:0] data, bit last, bit [15:0] user);
      sample_t beat;
      beat.data = data;
      beat.last = last;
      beat.user = user;
      // The input buffer can take two beats past the end of the last set.
      if (sample_state == SAMPLE_FIRST && pending.size() >= 2 && sets.size() == 0 && !held)
        $error("ils_mmse_model: sample beat (TUSER %0d) with no set in the model", user);
      pending.push_back(beat);
      run_samples();
    endfunction

    function void run_samples();
      while (pending.size() > 0) begin
        sample_t beat = pending[0];
        case (sample_state)
          SAMPLE_DROP: begin
            void'(pending.pop_front());
            if (beat.last) begin
              sample_state = SAMPLE_FIRST;
              if (long_set != null) begin
                close_set(long_set);
                long_set = null;
              end
            end
          end
          SAMPLE_FIRST: begin
            shortint difference;
            if (sets.size() == 0 || !sets[0].chan_done) return;
            difference = shortint'(beat.user - sets[0].seq);
            if (difference < 0) begin
              ils_mmse_model_cover::pairing[PAIR_OLDER]++;
              errors[ST_SAMPLE_OLD] = 1'b1;
              sample_state          = SAMPLE_DROP;
            end else if (difference > 0) begin
              ils_mmse_model_cover::pairing[PAIR_NEWER]++;
              sets[0].status[ST_SAMPLE_MISSING] = 1'b1;
              close_set(sets[0]);
              held = 1'b1;
            end else begin
              ils_mmse_model_cover::pairing[PAIR_IN_ORDER]++;
              held         = 1'b0;
              sample_state = SAMPLE_TAKE;
              sets[0].re_in.delete();
            end
          end
          default: begin
            ils_mmse_model_set set = sets[0];
            void'(pending.pop_front());
            set.re_in.push_back(beat.data);
            if (set.re_in.size() == set.beats_per_re()) begin
              bit end_of_set;
              set_re(set, beat.last);
              end_of_set = set.re_done == set.re_limit;
              if (end_of_set && beat.last) begin
                sample_state = SAMPLE_FIRST;
                close_set(set);
              end else if (end_of_set) begin
                set.status[ST_SAMPLE_LONG] = 1'b1;
                long_set                   = set;
                sample_state               = SAMPLE_DROP;
                void'(sets.pop_front());
              end else if (beat.last) begin
                set.status[ST_SAMPLE_EARLY] = 1'b1;
                sample_state                = SAMPLE_FIRST;
                close_set(set);
              end
            end else if (beat.last) begin
              set.status[ST_SAMPLE_EARLY] = 1'b1;
              sample_state                = SAMPLE_FIRST;
              close_set(set);
            end
          end
        endcase
      end
    endfunction

    // One RE, its input complete
    function void set_re(ils_mmse_model_set set, bit sample_last);
      beat_bits_t  in_beats  [4];
      beat_bits_t  out_beats [4];
      int unsigned saturated;
      int unsigned limited   [2] [2];
      int          out_count;
      bit          tlast;
      for (int b = 0; b < 4; b++) in_beats[b] = (b < set.re_in.size()) ? set.re_in[b] : '0;
      apply_re_limits(set.bank, set.exponent, set.mode, set.shift, in_beats, out_beats, saturated,
                      limited);
      for (int component = 0; component < 2; component++)
      for (int side = 0; side < 2; side++)
      ils_mmse_model_cover::saturation[set.mode][component][side] += limited[component][side];
      set.re_done++;
      set.saturated += saturated;
      re_in_count++;
      re_out_count++;
      tlast     = set.re_done == set.re_limit || sample_last;
      out_count = set.mode ? 4 : 1;
      for (int b = 0; b < out_count; b++) begin
        out_data.push_back(out_beats[b]);
        out_last.push_back(tlast && b == out_count - 1);
      end
      if (dump_fd != 0) begin
        dump_words("i", in_beats, set.mode ? 1 : 4);
        dump_words("o", out_beats, out_count);
      end
      set.re_in.delete();
    endfunction

    function void dump_words(string tag, beat_bits_t beats[4], int count);
      $fwrite(dump_fd, "%s", tag);
      for (int b = 0; b < count; b++) begin
        for (int i = 0; i < 16; i++) $fwrite(dump_fd, " %08h", beats[b][32*i+:32]);
      end
      $fwrite(dump_fd, "\n");
    endfunction

    // Info record of a set whose samples are complete
    function void close_set(ils_mmse_model_set set);
      beat_bits_t header = '0;
      beat_bits_t values = '0;
      if (sets.size() > 0 && sets[0] == set) void'(sets.pop_front());
      if (set.saturated != 0) set.status[ST_SATURATED] = 1'b1;
      header[15:0]    = set.seq;
      header[31:16]   = set.tag;
      header[36:32]   = set.k_field;
      header[40]      = set.mode;
      header[60:48]   = 13'(set.re_done);
      header[72:64]   = set.status;
      header[127:96]  = set.saturated;
      header[143:128] = set.dropped;
      for (int k = 0; k < 16; k++) values[32*k+:32] = set.value[k];
      info_data.push_back(header);
      info_last.push_back(1'b0);
      info_data.push_back(values);
      info_last.push_back(1'b1);
      errors |= {1'b0, set.status};
      done_count++;
      if (dump_fd != 0) dump_set(set);
    endfunction

    // RE lines come first, then the set line closes the group
    function void dump_set(ils_mmse_model_set set);
      $fwrite(dump_fd, "set %04h %0d %0d %08h %0d %03h %04h %0d\n", set.seq, set.mode, set.k_field,
              set.s2, int'($signed(set.shift)), set.status, set.dropped, set.re_done);
      $fwrite(dump_fd, "v");
      for (int k = 0; k < 16; k++) $fwrite(dump_fd, " %08h", set.value[k]);
      $fwrite(dump_fd, "\nh");
      for (int m = 0; m < 64; m++) begin
        for (int j = 0; j < 16; j++) $fwrite(dump_fd, " %08h", set.h[m][32*j+:32]);
      end
      $fwrite(dump_fd, "\nend\n");
    endfunction

    // -------------------------------------------------------------------------
    // Expected outputs
    // -------------------------------------------------------------------------

    function bit next_out(output bit [511:0] data, output bit last);
      data = '0;
      last = 1'b0;
      if (out_data.size() == 0) return 1'b0;
      data = out_data.pop_front();
      last = out_last.pop_front();
      return 1'b1;
    endfunction

    function bit next_info(output bit [511:0] data, output bit last);
      data = '0;
      last = 1'b0;
      if (info_data.size() == 0) return 1'b0;
      data = info_data.pop_front();
      last = info_last.pop_front();
      return 1'b1;
    endfunction

    function bit [511:0] info_compare_mask(int beat);
      bit [511:0] mask = '1;
      if (beat == 0) mask[191:160] = '0;
      return mask;
    endfunction

    function bit [9:0] error_bits();
      return errors;
    endfunction

    function void clear_errors(bit [9:0] mask);
      errors &= ~mask;
    endfunction

    function int unsigned sets_done();
      return done_count;
    endfunction

    function int unsigned res_in();
      return re_in_count;
    endfunction

    function int unsigned res_out();
      return re_out_count;
    endfunction

  endclass

endpackage
