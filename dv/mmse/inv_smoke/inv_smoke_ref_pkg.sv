// =============================================================================
// inv_smoke_ref_pkg.sv : Inversion reference for the smoke testbench
// =============================================================================

package inv_smoke_ref_pkg;

  import ils_model_pkg::f32_fma;
  import ils_model_pkg::fp_sfu;

  typedef bit [63:0] cplx_t;

  typedef struct {
    cplx_t    b[16][16];
    bit [31:0] value[16];
    bit [15:0] dropped;
    bit        failed;
  } inv_result_t;

  localparam bit [31:0] F_ONE = 32'h3F80_0000;
  localparam bit [31:0] F_NEG_ONE = 32'hBF80_0000;
  localparam bit [31:0] F_NZERO = 32'h8000_0000;
  localparam bit [31:0] F_WEAK = 32'h3B80_0000;

  // ===========================================================================
  // Arithmetic of the specification
  // ===========================================================================

  function automatic bit [31:0] fma(bit [31:0] a, bit [31:0] b, bit [31:0] c);
    bit [4:0] flags;
    return f32_fma(a, b, c, flags);
  endfunction

  function automatic bit [31:0] mul(bit [31:0] a, bit [31:0] b);
    return fma(a, b, F_NZERO);
  endfunction

  function automatic bit [31:0] add(bit [31:0] a, bit [31:0] b);
    return fma(a, F_ONE, b);
  endfunction

  function automatic bit [31:0] rcp(bit [31:0] x);
    bit [4:0] flags;
    return fp_sfu(1'b0, 1'b0, x, flags);
  endfunction

  function automatic bit [31:0] rsq(bit [31:0] x);
    bit [4:0] flags;
    return fp_sfu(1'b0, 1'b1, x, flags);
  endfunction

  function automatic bit [31:0] re(cplx_t v);
    return v[31:0];
  endfunction

  function automatic bit [31:0] im(cplx_t v);
    return v[63:32];
  endfunction

  function automatic cplx_t make(bit [31:0] real_part, bit [31:0] imag_part);
    return {imag_part, real_part};
  endfunction

  function automatic cplx_t neg(cplx_t v);
    return v ^ 64'h8000_0000_8000_0000;
  endfunction

  function automatic cplx_t conj(cplx_t v);
    return v ^ 64'h8000_0000_0000_0000;
  endfunction

  function automatic cplx_t cmac(cplx_t acc, cplx_t a, cplx_t c);
    bit [31:0] result_re;
    bit [31:0] result_im;
    result_re = fma(re(a), re(c), fma(im(a) ^ 32'h8000_0000, im(c), re(acc)));
    result_im = fma(re(a), im(c), fma(im(a), re(c), im(acc)));
    return make(result_re, result_im);
  endfunction

  function automatic bit is_nan(bit [31:0] x);
    return x[30:23] == 8'hFF && x[22:0] != 0;
  endfunction

  function automatic bit is_finite(bit [31:0] x);
    return x[30:23] != 8'hFF;
  endfunction

  function automatic bit positive_normal(bit [31:0] x);
    return !x[31] && x[30:23] != 0 && x[30:23] != 8'hFF;
  endfunction

  // signed magnitude as a monotonic integer, -0 and +0 alike
  function automatic longint order_key(bit [31:0] x);
    longint magnitude = longint'(x[30:0]);
    return x[31] ? -magnitude : magnitude;
  endfunction

  // x <= y, false when either is NaN
  function automatic bit le(bit [31:0] x, bit [31:0] y);
    if (is_nan(x) || is_nan(y)) return 0;
    return order_key(x) <= order_key(y);
  endfunction

  // ===========================================================================
  // Section 6.3 for the upper triangle a[i][j], i <= j
  // ===========================================================================

  function automatic inv_result_t invert(cplx_t a[16][16], bit [31:0] s2, bit precode, int k_count,
                                         bit illegal);
    inv_result_t result;
    cplx_t c[16][16];
    cplx_t l_mat[16][16];
    cplx_t m_mat[16][16];
    cplx_t n_mat[16][16];
    cplx_t x_mat[16][16];
    bit [31:0] r[16];
    bit [31:0] s[16];
    bit [31:0] value[16];
    bit drop[16];
    bit failed;
    bit [31:0] neg_s2;

    failed = 0;
    neg_s2 = s2 ^ 32'h8000_0000;
    for (int i = 0; i < 16; i++) begin
      for (int j = 0; j <= i; j++) begin
        c[i][j] = (i == j) ? a[j][j] : conj(a[j][i]);
      end
    end

    // factorization
    for (int l = 0; l < 16; l++) begin
      bit [31:0] d = re(c[l][l]);
      if (!positive_normal(d)) failed = 1;
      r[l] = rcp(d);
      for (int i = l + 1; i < 16; i++) begin
        l_mat[i][l] = make(mul(re(c[i][l]), r[l]), mul(im(c[i][l]), r[l]));
      end
      for (int k = l + 1; k < 16; k++) begin
        for (int i = k; i < 16; i++) begin
          c[i][k] = cmac(c[i][k], neg(c[i][l]), conj(l_mat[k][l]));
        end
      end
    end

    // inverse of L
    for (int i = 0; i < 16; i++) begin
      m_mat[i][i] = make(F_ONE, 0);
      for (int j = 0; j < i; j++) begin
        cplx_t acc = neg(l_mat[i][j]);
        for (int l = j + 1; l < i; l++) begin
          acc = cmac(acc, neg(l_mat[i][l]), m_mat[l][j]);
        end
        m_mat[i][j] = acc;
      end
    end

    // scaled columns
    for (int k = 0; k < 16; k++) begin
      n_mat[k][k] = make(r[k], 0);
      for (int l = k + 1; l < 16; l++) begin
        n_mat[l][k] = make(mul(r[l], re(m_mat[l][k])), mul(r[l], im(m_mat[l][k])));
      end
    end

    // inverse
    for (int k = 0; k < 16; k++) begin
      for (int i = 0; i <= k; i++) begin
        cplx_t acc = 0;
        for (int l = k; l < 16; l++) begin
          acc = cmac(acc, conj(m_mat[l][i]), n_mat[l][k]);
        end
        if (i == k) acc = make(re(acc), 0);
        x_mat[i][k] = acc;
        if (i != k) x_mat[k][i] = conj(acc);
        if (!is_finite(re(acc)) || !is_finite(im(acc))) failed = 1;
      end
    end

    // per-layer values
    for (int k = 0; k < 16; k++) begin
      bit [31:0] xkk = re(x_mat[k][k]);
      s[k] = 0;
      value[k] = 0;
      drop[k] = 0;
      if (k >= k_count) continue;
      if (!precode) begin
        bit [31:0] t = mul(s2, xkk);
        bit [31:0] mu = fma(neg_s2, xkk, F_ONE);
        drop[k] = is_nan(mu) || le(mu, F_WEAK);
        if (!drop[k]) begin
          value[k] = add(rcp(t), F_NEG_ONE);
          s[k] = rcp(mu);
        end
      end else begin
        bit [31:0] q[4];
        bit [31:0] qk;
        bit [31:0] nk;
        for (int p = 0; p < 4; p++) begin
          q[p] = 0;
          for (int j = p; j < 16; j += 4) begin
            cplx_t x = x_mat[k][j];
            q[p] = fma(re(x), re(x), fma(im(x), im(x), q[p]));
          end
        end
        qk = add(add(q[0], q[1]), add(q[2], q[3]));
        nk = fma(neg_s2, qk, xkk);
        drop[k] = is_nan(nk) || le(nk, mul(F_WEAK, xkk));
        if (!drop[k]) begin
          s[k] = rsq(nk);
          value[k] = s[k];
        end
      end
    end

    // scaled inverse
    for (int k = 0; k < 16; k++) begin
      for (int j = 0; j < 16; j++) begin
        result.b[k][j] = make(mul(s[k], re(x_mat[k][j])), mul(s[k], im(x_mat[k][j])));
        if (!is_finite(re(result.b[k][j])) || !is_finite(im(result.b[k][j]))) failed = 1;
      end
    end

    result.failed = failed && !illegal;
    result.dropped = 0;
    for (int k = 0; k < 16; k++) begin
      result.value[k] = value[k];
      if (drop[k]) result.dropped[k] = 1;
    end
    if (failed || illegal) begin
      result.dropped = 0;
      for (int k = 0; k < 16; k++) begin
        result.value[k] = 0;
        for (int j = 0; j < 16; j++) result.b[k][j] = 0;
      end
    end
    return result;
  endfunction

endpackage
