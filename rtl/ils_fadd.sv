// =============================================================================
// ils_fadd.sv : Three-stage IEEE 754 adder
// =============================================================================

module ils_fadd
  import ils_pkg::*;
#(
  parameter  int unsigned EXP_W = 8,
  parameter  int unsigned MAN_W = 23,
  localparam int unsigned WIDTH = 1 + EXP_W + MAN_W
) (
  input  logic               clk,
  input  logic               node_fadd_en_s0,
  input  logic               node_fadd_en_s1,
  input  logic               node_fadd_en_s2,
  input  logic   [WIDTH-1:0] node_fadd_a_s0,
  input  logic   [WIDTH-1:0] node_fadd_b_s0,
  output logic   [WIDTH-1:0] fadd_node_sum_s3,
  output flags_t             fadd_node_flags_s3
);

  // Significand with hidden bit, fraction, guard, round and sticky
  localparam int unsigned SIG_W = MAN_W + 4;
  localparam int unsigned SUM_W = SIG_W + 1;
  localparam int unsigned SHIFT_W = $clog2(SUM_W + 1);
  localparam int unsigned MAG_W = EXP_W + MAN_W;

  localparam logic [EXP_W-1:0] EXP_MAX = '1;
  localparam logic [EXP_W-1:0] EXP_ONE = EXP_W'(1);
  localparam logic [EXP_W-1:0] SHIFT_CAP = EXP_W'(SIG_W);

  localparam logic [WIDTH-1:0] QNAN = {1'b0, EXP_MAX, 1'b1, {(MAN_W - 1) {1'b0}}};

  // NaN and infinity results bypass the datapath
  typedef struct packed {
    logic special;
    logic nan;
    logic invalid;
    logic sign;
    logic subtract;
  } kind_t;

  typedef struct packed {
    kind_t              kind;
    logic [EXP_W-1:0]   exponent;
    logic [SIG_W-1:0]   big_sig;
    logic [SIG_W-1:0]   small_sig;
    logic [SHIFT_W-1:0] shift;
  } order_t;

  typedef struct packed {
    kind_t              kind;
    logic [EXP_W-1:0]   exponent;
    logic [SUM_W-1:0]   magnitude;
    logic [SHIFT_W-1:0] zeros;
  } sum_t;

  function automatic logic [SHIFT_W-1:0] leading_zeros(input logic [SIG_W-1:0] value);
    leading_zeros = SHIFT_W'(SIG_W);
    for (int bit_index = 0; bit_index < SIG_W; bit_index++) begin
      if (value[bit_index]) begin
        leading_zeros = SHIFT_W'(SIG_W - 1 - bit_index);
      end
    end
  endfunction

  // ===========================================================================
  // Stage 0: classify and order
  // ===========================================================================

  logic   [EXP_W-1:0] a_exp_s0;
  logic   [EXP_W-1:0] b_exp_s0;
  logic               a_nan_s0;
  logic               b_nan_s0;
  logic               a_inf_s0;
  logic               b_inf_s0;
  logic   [SIG_W-1:0] a_sig_s0;
  logic   [SIG_W-1:0] b_sig_s0;
  logic               inf_clash_s0;
  logic               swap_s0;
  logic   [EXP_W-1:0] exp_diff_s0;
  order_t             order_s0;

  always_comb begin
    // subnormals take exponent one without the hidden bit
    a_exp_s0     = node_fadd_a_s0[MAG_W-1-:EXP_W] | EXP_W'(node_fadd_a_s0[MAG_W-1-:EXP_W] == '0);
    b_exp_s0     = node_fadd_b_s0[MAG_W-1-:EXP_W] | EXP_W'(node_fadd_b_s0[MAG_W-1-:EXP_W] == '0);
    a_sig_s0     = {node_fadd_a_s0[MAG_W-1-:EXP_W] != '0, node_fadd_a_s0[MAN_W-1:0], 3'b000};
    b_sig_s0     = {node_fadd_b_s0[MAG_W-1-:EXP_W] != '0, node_fadd_b_s0[MAN_W-1:0], 3'b000};

    a_nan_s0     = a_exp_s0 == EXP_MAX && node_fadd_a_s0[MAN_W-1:0] != '0;
    b_nan_s0     = b_exp_s0 == EXP_MAX && node_fadd_b_s0[MAN_W-1:0] != '0;
    a_inf_s0     = a_exp_s0 == EXP_MAX && node_fadd_a_s0[MAN_W-1:0] == '0;
    b_inf_s0     = b_exp_s0 == EXP_MAX && node_fadd_b_s0[MAN_W-1:0] == '0;
    inf_clash_s0 = a_inf_s0 && b_inf_s0 && (node_fadd_a_s0[WIDTH-1] != node_fadd_b_s0[WIDTH-1]);

    // larger magnitude first
    swap_s0      = node_fadd_b_s0[MAG_W-1:0] > node_fadd_a_s0[MAG_W-1:0];
    if (swap_s0) begin
      exp_diff_s0        = b_exp_s0 - a_exp_s0;
      order_s0.exponent  = b_exp_s0;
      order_s0.big_sig   = b_sig_s0;
      order_s0.small_sig = a_sig_s0;
    end else begin
      exp_diff_s0        = a_exp_s0 - b_exp_s0;
      order_s0.exponent  = a_exp_s0;
      order_s0.big_sig   = a_sig_s0;
      order_s0.small_sig = b_sig_s0;
    end
    order_s0.shift = (exp_diff_s0 > SHIFT_CAP) ? SHIFT_W'(SIG_W) : SHIFT_W'(exp_diff_s0);

    order_s0.kind.sign = swap_s0 ? node_fadd_b_s0[WIDTH-1] : node_fadd_a_s0[WIDTH-1];
    order_s0.kind.subtract = node_fadd_a_s0[WIDTH-1] ^ node_fadd_b_s0[WIDTH-1];
    order_s0.kind.special = a_nan_s0 || b_nan_s0 || a_inf_s0 || b_inf_s0;
    order_s0.kind.nan = a_nan_s0 || b_nan_s0 || inf_clash_s0;
    order_s0.kind.invalid  = (a_nan_s0 && !node_fadd_a_s0[MAN_W-1])
                          || (b_nan_s0 && !node_fadd_b_s0[MAN_W-1])
                          || inf_clash_s0;
  end

  order_t order_s1;

  always_ff @(posedge clk) begin
    if (node_fadd_en_s0) begin
      order_s1 <= order_s0;
    end
  end

  // ===========================================================================
  // Stage 1: align, add and count leading zeros
  // ===========================================================================

  logic [SIG_W-1:0] aligned_sig_s1;
  logic [SIG_W-1:0] shift_mask_s1;
  sum_t             sum_s1;

  always_comb begin
    // shifted-out bits jam into the sticky bit
    shift_mask_s1     = ~({SIG_W{1'b1}} << order_s1.shift);
    aligned_sig_s1    = order_s1.small_sig >> order_s1.shift;
    aligned_sig_s1[0] = aligned_sig_s1[0] | (|(order_s1.small_sig & shift_mask_s1));

    sum_s1.kind       = order_s1.kind;
    sum_s1.exponent   = order_s1.exponent;
    if (order_s1.kind.subtract) begin
      sum_s1.magnitude = {1'b0, order_s1.big_sig} - {1'b0, aligned_sig_s1};
    end else begin
      sum_s1.magnitude = {1'b0, order_s1.big_sig} + {1'b0, aligned_sig_s1};
    end
    sum_s1.zeros = leading_zeros(sum_s1.magnitude[SIG_W-1:0]);
  end

  sum_t sum_s2;

  always_ff @(posedge clk) begin
    if (node_fadd_en_s1) begin
      sum_s2 <= sum_s1;
    end
  end

  // ===========================================================================
  // Stage 2: normalize, round and pack
  // ===========================================================================

  logic   [EXP_W-1:0] left_shift_s2;
  logic   [SIG_W-1:0] norm_sig_s2;
  logic   [EXP_W-1:0] norm_exp_s2;
  logic   [EXP_W-1:0] pack_exp_s2;
  logic               round_up_s2;
  logic               inexact_s2;
  logic   [  MAG_W:0] rounded_s2;
  logic               overflow_s2;
  logic               sign_s2;
  logic   [WIDTH-1:0] result_s2;
  flags_t             flags_s2;

  always_comb begin
    // Left shifts stop at exponent one, which leaves a subnormal or zero result.
    if (EXP_W'(sum_s2.zeros) < sum_s2.exponent) begin
      left_shift_s2 = EXP_W'(sum_s2.zeros);
    end else begin
      left_shift_s2 = sum_s2.exponent - EXP_ONE;
    end

    if (sum_s2.magnitude[SUM_W-1]) begin
      norm_sig_s2 = {sum_s2.magnitude[SUM_W-1:2], sum_s2.magnitude[1] | sum_s2.magnitude[0]};
      norm_exp_s2 = sum_s2.exponent + EXP_ONE;
    end else begin
      norm_sig_s2 = sum_s2.magnitude[SIG_W-1:0] << left_shift_s2;
      norm_exp_s2 = sum_s2.exponent - left_shift_s2;
    end

    // round to nearest even
    inexact_s2  = norm_sig_s2[2] || norm_sig_s2[1] || norm_sig_s2[0];
    round_up_s2 = norm_sig_s2[2] && (norm_sig_s2[3] || norm_sig_s2[1] || norm_sig_s2[0]);

    // A carry out of the fraction moves into the exponent field.
    pack_exp_s2 = norm_sig_s2[SIG_W-1] ? norm_exp_s2 : '0;
    rounded_s2  = {1'b0, pack_exp_s2, norm_sig_s2[SIG_W-2:3]} + (MAG_W + 1)'(round_up_s2);
    overflow_s2 = rounded_s2[MAG_W:MAN_W] >= {1'b0, EXP_MAX};

    // An exact cancellation gives +0.
    sign_s2     = sum_s2.kind.sign && !(sum_s2.kind.subtract && sum_s2.magnitude == '0);

    // Underflow stays clear because a sum below the normal range is exact.
    flags_s2    = '0;
    if (sum_s2.kind.nan) begin
      result_s2   = QNAN;
      flags_s2.nv = sum_s2.kind.invalid;
    end else if (sum_s2.kind.special) begin
      result_s2 = {sum_s2.kind.sign, EXP_MAX, {MAN_W{1'b0}}};
    end else if (overflow_s2) begin
      result_s2   = {sign_s2, EXP_MAX, {MAN_W{1'b0}}};
      flags_s2.of = 1'b1;
      flags_s2.nx = 1'b1;
    end else begin
      result_s2   = {sign_s2, rounded_s2[MAG_W-1:0]};
      flags_s2.nx = inexact_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (node_fadd_en_s2) begin
      fadd_node_sum_s3   <= result_s2;
      fadd_node_flags_s3 <= flags_s2;
    end
  end

endmodule
