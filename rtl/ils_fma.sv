// =============================================================================
// ils_fma.sv : Four-stage IEEE 754 fused multiply-add
// =============================================================================

module ils_fma
  import ils_pkg::*;
#(
  parameter  logic        FMT        = 1'b0,
  parameter  int unsigned PROD_DELAY = 0,
  localparam int unsigned WIDTH      = FMT ? 16 : 32
) (
  input logic clk,
  input logic rst_n,

  // multiply operands, first stage
  input logic             cmac_fma_valid_mul1,
  input logic [WIDTH-1:0] cmac_fma_a_mul1,
  input logic [WIDTH-1:0] cmac_fma_b_mul1,

  // addend, add stage (PROD_DELAY + 2 cycles after the operands)
  input logic [WIDTH-1:0] cmac_fma_c_add,

  // result register
  output logic   [WIDTH-1:0] fma_cmac_result_out,
  output flags_t             fma_cmac_flags_out
);

  // ===========================================================================
  // Format
  // ===========================================================================

  localparam int unsigned EXP_W = FMT ? 5 : 8;
  localparam int unsigned FRAC_W = FMT ? 10 : 23;
  localparam int unsigned PREC = FRAC_W + 1;
  localparam int unsigned BIAS = (1 << (EXP_W - 1)) - 1;
  localparam int unsigned EXP_MAX = (1 << EXP_W) - 1;
  localparam int unsigned PROD_W = 2 * PREC;
  localparam int unsigned LOW_W = PREC / 2;
  localparam int unsigned HIGH_W = PREC - LOW_W;
  localparam int unsigned SHIFT_MAX = 3 * PREC + 4;
  localparam int unsigned SHIFT_W = $clog2(SHIFT_MAX + 1);
  localparam int unsigned ALIGN_W = PREC + SHIFT_MAX;
  localparam int unsigned SUM_W = SHIFT_MAX + 1;
  localparam int unsigned TOP = SUM_W - 1;
  localparam int unsigned COUNT_W = $clog2(SUM_W + 1);
  localparam int unsigned CALC_W = EXP_W + 3;

  localparam logic [WIDTH-1:0] QNAN = FMT ? WIDTH'(F16_QNAN) : WIDTH'(F32_QNAN);

  localparam logic signed [CALC_W-1:0] ONE_S = CALC_W'(1);
  localparam logic signed [CALC_W-1:0] BIAS_S = CALC_W'(BIAS);
  localparam logic signed [CALC_W-1:0] EXP_MAX_S = CALC_W'(EXP_MAX);
  localparam logic signed [CALC_W-1:0] REF_OFFSET = CALC_W'(PREC + 3);
  localparam logic signed [CALC_W-1:0] SHIFT_MAX_S = CALC_W'(SHIFT_MAX);

  typedef struct packed {
    logic             sign;
    logic [EXP_W-1:0] exp;
    logic [PREC-1:0]  mant;
    logic             zero;
    logic infinite;
    logic             nan;
    logic             snan;
  } operand_t;

  typedef struct packed {
    logic                     sign;
    logic signed [CALC_W-1:0] exp;
    logic                     zero;
    logic infinite;
    logic                     nan;
    logic                     snan;
    logic                     invalid;
  } prod_info_t;

  typedef struct packed {
    prod_info_t        info;
    logic [PROD_W-1:0] mant;
  } prod_t;

  typedef struct packed {
    logic                     special;
    logic [WIDTH-1:0]         special_result;
    flags_t                   special_flags;
    logic                     sign;
    logic signed [CALC_W-1:0] ref_exp;
    logic [COUNT_W-1:0]       lead_zeros;
    logic [SUM_W-1:0]         magnitude;
  } sum_t;

  function automatic operand_t decode(logic [WIDTH-1:0] value);
    operand_t operand;
    logic     exp_zero;
    logic     exp_ones;
    logic     frac_zero;

    exp_zero         = value[WIDTH-2-:EXP_W] == '0;
    exp_ones         = &value[WIDTH-2-:EXP_W];
    frac_zero        = value[FRAC_W-1:0] == '0;

    operand.sign     = value[WIDTH-1];
    operand.exp      = exp_zero ? EXP_W'(1) : value[WIDTH-2-:EXP_W];
    operand.mant     = {~exp_zero, value[FRAC_W-1:0]};
    operand.zero     = exp_zero & frac_zero;
    operand.infinite = exp_ones & frac_zero;
    operand.nan      = exp_ones & ~frac_zero;
    operand.snan     = exp_ones & ~frac_zero & ~value[FRAC_W-1];
    return operand;
  endfunction

  // ===========================================================================
  // Valid pipeline
  // ===========================================================================

  logic                valid_mul2;
  logic [PROD_DELAY:0] valid_prod;
  logic                valid_add;
  logic                valid_round;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_mul2  <= 1'b0;
      valid_prod  <= '0;
      valid_round <= 1'b0;
    end else begin
      valid_mul2    <= cmac_fma_valid_mul1;
      valid_prod[0] <= valid_mul2;
      for (int unsigned stage = 1; stage <= PROD_DELAY; stage++) begin
        valid_prod[stage] <= valid_prod[stage-1];
      end
      valid_round <= valid_add;
    end
  end

  assign valid_add = valid_prod[PROD_DELAY];

  // ===========================================================================
  // Multiply stage 1: decode and two half products
  // ===========================================================================

  operand_t                     a_mul1;
  operand_t                     b_mul1;
  prod_info_t                   info_mul1;
  logic       [ PREC+LOW_W-1:0] low_mul1;
  logic       [PREC+HIGH_W-1:0] high_mul1;

  always_comb begin
    a_mul1             = decode(cmac_fma_a_mul1);
    b_mul1             = decode(cmac_fma_b_mul1);

    info_mul1.sign     = a_mul1.sign ^ b_mul1.sign;
    info_mul1.exp      = $signed({3'b000, a_mul1.exp}) + $signed({3'b000, b_mul1.exp}) - BIAS_S;
    info_mul1.nan      = a_mul1.nan | b_mul1.nan;
    info_mul1.snan     = a_mul1.snan | b_mul1.snan;
    info_mul1.infinite = (a_mul1.infinite | b_mul1.infinite) & ~info_mul1.nan;
    info_mul1.zero     = a_mul1.zero | b_mul1.zero;
    info_mul1.invalid  = (a_mul1.infinite & b_mul1.zero) | (a_mul1.zero & b_mul1.infinite);

    low_mul1           = a_mul1.mant * b_mul1.mant[LOW_W-1:0];
    high_mul1          = a_mul1.mant * b_mul1.mant[PREC-1:LOW_W];
  end

  prod_info_t                   info_mul2;
  logic       [ PREC+LOW_W-1:0] low_mul2;
  logic       [PREC+HIGH_W-1:0] high_mul2;

  always_ff @(posedge clk) begin
    if (cmac_fma_valid_mul1) begin
      info_mul2 <= info_mul1;
      low_mul2  <= low_mul1;
      high_mul2 <= high_mul1;
    end
  end

  // ===========================================================================
  // Multiply stage 2: product sum and delay to the add stage
  // ===========================================================================

  prod_t prod_mul2;
  prod_t prod_q    [PROD_DELAY+1];

  always_comb begin
    prod_mul2.info = info_mul2;
    prod_mul2.mant = PROD_W'(low_mul2) + (PROD_W'(high_mul2) << LOW_W);
  end

  always_ff @(posedge clk) begin
    if (valid_mul2) begin
      prod_q[0] <= prod_mul2;
    end
    for (int unsigned stage = 1; stage <= PROD_DELAY; stage++) begin
      if (valid_prod[stage-1]) begin
        prod_q[stage] <= prod_q[stage-1];
      end
    end
  end

  // ===========================================================================
  // Add stage: alignment, add and leading-zero anticipation
  // ===========================================================================

  prod_t                     prod_add;
  operand_t                  c_add;
  logic signed [ CALC_W-1:0] exp_c_add;
  logic signed [ CALC_W-1:0] exp_diff_add;
  logic signed [ CALC_W-1:0] shift_raw_add;
  logic                      addend_big_add;
  logic        [SHIFT_W-1:0] align_shift_add;
  logic        [ALIGN_W-1:0] aligned_add;
  logic        [  SUM_W-1:0] addend_add;
  logic        [  SUM_W-1:0] product_add;
  logic                      subtract_add;
  logic        [  SUM_W-1:0] total_add;
  logic        [    SUM_W:0] forward_add;
  logic        [  SUM_W-1:0] reverse_add;
  logic                      negative_add;
  logic        [COUNT_W-1:0] zeros_forward_add;
  logic        [COUNT_W-1:0] zeros_reverse_add;
  logic                      invalid_add;
  logic                      tiny_product_add;
  sum_t                      sum_add;

  assign prod_add = prod_q[PROD_DELAY];

  // exponent compare
  always_comb begin
    c_add          = decode(cmac_fma_c_add);
    exp_c_add      = $signed({3'b000, c_add.exp});
    exp_diff_add   = exp_c_add - prod_add.info.exp;
    shift_raw_add  = REF_OFFSET - exp_diff_add;
    addend_big_add = ~c_add.zero & (exp_diff_add >= REF_OFFSET);

    if (addend_big_add) begin
      align_shift_add = '0;
    end else if (shift_raw_add > SHIFT_MAX_S) begin
      align_shift_add = SHIFT_W'(SHIFT_MAX);
    end else begin
      align_shift_add = shift_raw_add[SHIFT_W-1:0];
    end

    sum_add.ref_exp = addend_big_add ? exp_c_add : prod_add.info.exp + REF_OFFSET;
  end

  // The addend starts above the product and shifts right. Bits shifted past
  // the window collapse into bit 0, which acts as a sticky bit for both add
  // and subtract because the product never has a bit that low.
  always_comb begin
    aligned_add  = {c_add.mant, SHIFT_MAX'(0)} >> align_shift_add;
    addend_add   = {aligned_add[ALIGN_W-1:PREC], |aligned_add[PREC-1:0]};
    product_add  = {(SUM_W - PROD_W - 3)'(0), prod_add.mant, 3'b000};
    subtract_add = prod_add.info.sign ^ c_add.sign;
  end

  // Both differences are formed so that the magnitude needs no negation
  always_comb begin
    total_add    = product_add + addend_add;
    forward_add  = {1'b0, product_add} - {1'b0, addend_add};
    reverse_add  = addend_add - product_add;
    negative_add = subtract_add & forward_add[SUM_W];

    if (!subtract_add) begin
      sum_add.magnitude = total_add;
    end else if (negative_add) begin
      sum_add.magnitude = reverse_add;
    end else begin
      sum_add.magnitude = forward_add[SUM_W-1:0];
    end

    sum_add.sign       = negative_add ? c_add.sign : prod_add.info.sign;
    sum_add.lead_zeros = negative_add ? zeros_reverse_add : zeros_forward_add;
  end

  ils_fma_lza #(
    .WIDTH(SUM_W)
  ) u_lza_forward (
    .fma_lza_x    ({2'b00, product_add}),
    .fma_lza_y    (subtract_add ? ~{2'b00, addend_add} : {2'b00, addend_add}),
    .fma_lza_carry(subtract_add),
    .lza_fma_count(zeros_forward_add)
  );

  ils_fma_lza #(
    .WIDTH(SUM_W)
  ) u_lza_reverse (
    .fma_lza_x    ({2'b00, addend_add}),
    .fma_lza_y    (~{2'b00, product_add}),
    .fma_lza_carry(1'b1),
    .lza_fma_count(zeros_reverse_add)
  );

  // Special operands bypass the datapath. A zero product returns the addend
  // unchanged, and a product too small to reach half the smallest subnormal
  // with a zero addend rounds to a signed zero.
  always_comb begin
    invalid_add = prod_add.info.snan | c_add.snan | prod_add.info.invalid
                | (prod_add.info.infinite & c_add.infinite & subtract_add);
    tiny_product_add = c_add.zero & (sum_add.ref_exp < ONE_S);

    sum_add.special = 1'b1;
    sum_add.special_flags = '0;
    if (prod_add.info.nan | c_add.nan | invalid_add) begin
      sum_add.special_result   = QNAN;
      sum_add.special_flags.nv = invalid_add;
    end else if (prod_add.info.infinite) begin
      sum_add.special_result = {prod_add.info.sign, EXP_W'(EXP_MAX), FRAC_W'(0)};
    end else if (c_add.infinite) begin
      sum_add.special_result = cmac_fma_c_add;
    end else if (prod_add.info.zero) begin
      if (c_add.zero) begin
        sum_add.special_result = {prod_add.info.sign & c_add.sign, (WIDTH - 1)'(0)};
      end else begin
        sum_add.special_result = cmac_fma_c_add;
      end
    end else if (tiny_product_add) begin
      sum_add.special_result   = {prod_add.info.sign, (WIDTH - 1)'(0)};
      sum_add.special_flags.uf = 1'b1;
      sum_add.special_flags.nx = 1'b1;
    end else begin
      sum_add.special        = 1'b0;
      sum_add.special_result = QNAN;
    end
  end

  sum_t sum_round;

  always_ff @(posedge clk) begin
    if (valid_add) begin
      sum_round <= sum_add;
    end
  end

  // ===========================================================================
  // Round stage: normalize, round and pack
  // ===========================================================================

  logic signed [ CALC_W-1:0] limit_round;
  logic signed [ CALC_W-1:0] zeros_round;
  logic        [COUNT_W-1:0] shift_round;
  logic        [  SUM_W-1:0] shifted_round;
  logic                      extra_round;
  logic        [  SUM_W-1:0] norm_round;
  logic signed [ CALC_W-1:0] exp_round;
  logic        [ FRAC_W-1:0] mant_round;
  logic                      guard_round;
  logic                      sticky_round;
  logic                      tiny_round;
  logic                      huge_round;
  logic                      increment_round;
  logic        [  WIDTH-2:0] packed_round;
  logic                      nonzero_round;
  logic        [  WIDTH-1:0] result_round;
  flags_t                    flags_round;

  // Normalization stops at the subnormal exponent, and the anticipated count
  // can be one short, which the extra one-bit shift corrects.
  always_comb begin
    limit_round = sum_round.ref_exp - ONE_S;
    zeros_round = $signed({{(CALC_W - COUNT_W) {1'b0}}, sum_round.lead_zeros});
    shift_round = (zeros_round < limit_round) ? sum_round.lead_zeros : limit_round[COUNT_W-1:0];
    shifted_round = sum_round.magnitude << shift_round;
    extra_round = ~shifted_round[TOP] &
      ($signed({{(CALC_W - COUNT_W) {1'b0}}, shift_round}) < limit_round);
    norm_round = extra_round ? {shifted_round[TOP-1:0], 1'b0} : shifted_round;
    exp_round = norm_round[TOP] ?
      sum_round.ref_exp - $signed({{(CALC_W - COUNT_W) {1'b0}}, shift_round}) -
      $signed({{(CALC_W - 1) {1'b0}}, extra_round}) : '0;
  end

  // Tininess is judged after rounding, with the round position one bit lower
  always_comb begin
    mant_round      = norm_round[TOP-1-:FRAC_W];
    guard_round     = norm_round[TOP-PREC];
    sticky_round    = |norm_round[TOP-PREC-1:0];
    tiny_round      = ~norm_round[TOP] & ~(&norm_round[TOP-1-:PREC] & norm_round[TOP-PREC-1]);
    huge_round      = exp_round >= EXP_MAX_S;
    increment_round = guard_round & (sticky_round | mant_round[0]);
    packed_round    = {exp_round[EXP_W-1:0], mant_round} + (WIDTH - 1)'(increment_round);
    nonzero_round   = |sum_round.magnitude;

    flags_round     = '0;
    flags_round.of  = huge_round | (&packed_round[WIDTH-2-:EXP_W]);
    flags_round.nx  = guard_round | sticky_round | huge_round;
    flags_round.uf  = tiny_round & flags_round.nx;

    if (huge_round) begin
      result_round = {sum_round.sign, EXP_W'(EXP_MAX), FRAC_W'(0)};
    end else begin
      result_round = {sum_round.sign & nonzero_round, packed_round};
    end

    if (sum_round.special) begin
      result_round = sum_round.special_result;
      flags_round  = sum_round.special_flags;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_round) begin
      fma_cmac_result_out <= result_round;
      fma_cmac_flags_out  <= flags_round;
    end
  end

endmodule
