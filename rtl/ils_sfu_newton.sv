// =============================================================================
// ils_sfu_newton.sv : Reciprocal and reciprocal square root pipeline
// =============================================================================

module ils_sfu_newton
  import ils_pkg::*;
#(
  localparam int unsigned SIG_W    = 24,
  localparam int unsigned EXP_W    = 10,
  localparam int unsigned INDEX_W  = 7,
  localparam int unsigned OFFSET_W = 16,
  localparam int unsigned BASE_W   = 20,
  localparam int unsigned SLOPE_W  = 15,
  localparam int unsigned SEED_W   = 18,
  localparam int unsigned SQUARE_W = 2 * SEED_W,
  localparam int unsigned PART_W   = SEED_W,
  localparam int unsigned LOW_W    = SIG_W + PART_W,
  localparam int unsigned TERM_W   = 45,
  localparam int unsigned HIGH_W   = TERM_W - PART_W,
  localparam int unsigned RESID_W  = 21,
  localparam int unsigned PROD_W   = SEED_W + RESID_W,
  localparam int unsigned APPROX_W = 32
) (
  input  logic          clk,
  input  logic          rst_n,
  input  logic          sfu_newton_valid_s0,
  input  logic          sfu_newton_rsqrt_s0,
  input  logic          sfu_newton_half_s0,
  input  logic   [31:0] sfu_newton_operand_s0,
  output logic   [31:0] newton_sfu_result_s9,
  output flags_t        newton_sfu_flags_s9
);

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef enum logic [1:0] {
    TABLE_RCP      = 2'd0,
    TABLE_RSQ_EVEN = 2'd1,
    TABLE_RSQ_ODD  = 2'd2
  } table_e;

  typedef enum logic [1:0] {
    SPECIAL_NONE = 2'd0,
    SPECIAL_ZERO = 2'd1,
    SPECIAL_INF  = 2'd2,
    SPECIAL_NAN  = 2'd3
  } special_e;

  // operation state carried to the rounding stage
  typedef struct packed {
    logic                    sign;
    logic                    half;
    special_e                special;
    logic                    nv;
    logic                    dz;
    logic                    exact;
    logic signed [EXP_W-1:0] exp;
  } info_t;

  localparam int unsigned STAGES = 8;

  logic [STAGES:1] valid_s;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s <= '0;
    end else begin
      valid_s <= {valid_s[STAGES-1:1], sfu_newton_valid_s0};
    end
  end

  // ===========================================================================
  // S0 unpack and special inputs
  // ===========================================================================

  logic                    operand_sign_s0;
  logic                    operand_zero_s0;
  logic                    operand_inf_s0;
  logic                    operand_nan_s0;
  logic                    operand_snan_s0;
  logic        [SIG_W-1:0] operand_sig_s0;
  logic signed [EXP_W-1:0] operand_exp_s0;

  ils_sfu_unpack u_unpack (
    .sfu_unpack_half_s0(sfu_newton_half_s0),
    .sfu_unpack_bits_s0(sfu_newton_operand_s0),
    .unpack_sfu_sign_s0(operand_sign_s0),
    .unpack_sfu_zero_s0(operand_zero_s0),
    .unpack_sfu_inf_s0 (operand_inf_s0),
    .unpack_sfu_nan_s0 (operand_nan_s0),
    .unpack_sfu_snan_s0(operand_snan_s0),
    .unpack_sfu_sig_s0 (operand_sig_s0),
    .unpack_sfu_exp_s0 (operand_exp_s0)
  );

  info_t  info_s0;
  table_e table_s0;

  always_comb begin
    info_s0.half = sfu_newton_half_s0;
    info_s0.sign = operand_sign_s0 && !sfu_newton_rsqrt_s0;
    info_s0.special = SPECIAL_NONE;
    info_s0.nv = 1'b0;
    info_s0.dz = 1'b0;
    info_s0.exact = operand_sig_s0[SIG_W-2:0] == '0 && !(sfu_newton_rsqrt_s0 && operand_exp_s0[0]);

    if (operand_nan_s0) begin
      info_s0.special = SPECIAL_NAN;
      info_s0.nv      = operand_snan_s0;
    end else if (operand_zero_s0) begin
      info_s0.special = SPECIAL_INF;
      info_s0.sign    = operand_sign_s0;
      info_s0.dz      = 1'b1;
    end else if (sfu_newton_rsqrt_s0 && operand_sign_s0) begin
      info_s0.special = SPECIAL_NAN;
      info_s0.nv      = 1'b1;
    end else if (operand_inf_s0) begin
      info_s0.special = SPECIAL_ZERO;
    end

    // R = -E - 1 or -floor(E/2) - 1
    if (sfu_newton_rsqrt_s0) begin
      table_s0    = operand_exp_s0[0] ? TABLE_RSQ_ODD : TABLE_RSQ_EVEN;
      info_s0.exp = ~(operand_exp_s0 >>> 1);
    end else begin
      table_s0    = TABLE_RCP;
      info_s0.exp = ~operand_exp_s0;
    end
  end

  info_t              info_s1;
  table_e             table_s1;
  logic   [SIG_W-1:0] sig_s1;

  always_ff @(posedge clk) begin
    if (sfu_newton_valid_s0) begin
      info_s1  <= info_s0;
      table_s1 <= table_s0;
      sig_s1   <= operand_sig_s0;
    end
  end

  // ===========================================================================
  // S1 seed table
  // ===========================================================================

  logic [ BASE_W-1:0] seed_base_s1;
  logic [SLOPE_W-1:0] seed_slope_s1;

  ils_sfu_seed u_seed (
    .newton_seed_table_s1(table_s1),
    .newton_seed_index_s1(sig_s1[OFFSET_W+:INDEX_W]),
    .seed_newton_base_s1 (seed_base_s1),
    .seed_newton_slope_s1(seed_slope_s1)
  );

  info_t                info_s2;
  table_e               table_s2;
  logic   [  SIG_W-1:0] sig_s2;
  logic   [ BASE_W-1:0] seed_base_s2;
  logic   [SLOPE_W-1:0] seed_slope_s2;

  always_ff @(posedge clk) begin
    if (valid_s[1]) begin
      info_s2       <= info_s1;
      table_s2      <= table_s1;
      sig_s2        <= sig_s1;
      seed_base_s2  <= seed_base_s1;
      seed_slope_s2 <= seed_slope_s1;
    end
  end

  // ===========================================================================
  // S2 linear interpolation
  // ===========================================================================

  localparam int unsigned INTERP_W = BASE_W + SEED_W;

  logic [         SEED_W-1:0] seed_s2;
  logic [INTERP_W-SEED_W-1:0] interp_unused_s2;

  assign {seed_s2, interp_unused_s2} = {seed_base_s2, SEED_W'(0)}
                                       - INTERP_W'(seed_slope_s2) * INTERP_W'(sig_s2[OFFSET_W-1:0]);

  info_t               info_s3;
  table_e              table_s3;
  logic   [ SIG_W-1:0] sig_s3;
  logic   [SEED_W-1:0] seed_s3;

  always_ff @(posedge clk) begin
    if (valid_s[2]) begin
      info_s3  <= info_s2;
      table_s3 <= table_s2;
      sig_s3   <= sig_s2;
      seed_s3  <= seed_s2;
    end
  end

  // ===========================================================================
  // S3 seed square
  // ===========================================================================

  logic [SQUARE_W-1:0] square_s3;

  always_comb begin
    if (table_s3 == TABLE_RCP) begin
      square_s3 = {seed_s3, SEED_W'(0)};
    end else begin
      square_s3 = SQUARE_W'(seed_s3) * SQUARE_W'(seed_s3);
    end
  end

  info_t                 info_s4;
  table_e                table_s4;
  logic   [   SIG_W-1:0] sig_s4;
  logic   [  SEED_W-1:0] seed_s4;
  logic   [SQUARE_W-1:0] square_s4;

  always_ff @(posedge clk) begin
    if (valid_s[3]) begin
      info_s4   <= info_s3;
      table_s4  <= table_s3;
      sig_s4    <= sig_s3;
      seed_s4   <= seed_s3;
      square_s4 <= square_s3;
    end
  end

  // ===========================================================================
  // S4 and S5 residual, split multiply M * S
  // ===========================================================================

  // Only bits 44:0 of M * S reach the residual, so the upper partial
  // product is cut to the bits that land below bit 45.
  logic [ LOW_W-1:0] part_low_s4;
  logic [HIGH_W-1:0] part_high_s4;

  always_comb begin
    part_low_s4  = LOW_W'(sig_s4) * LOW_W'(square_s4[PART_W-1:0]);
    part_high_s4 = HIGH_W'(sig_s4) * HIGH_W'(square_s4[SQUARE_W-1:PART_W]);
  end

  info_t               info_s5;
  table_e              table_s5;
  logic   [SEED_W-1:0] seed_s5;
  logic   [ LOW_W-1:0] part_low_s5;
  logic   [HIGH_W-1:0] part_high_s5;

  always_ff @(posedge clk) begin
    if (valid_s[4]) begin
      info_s5      <= info_s4;
      table_s5     <= table_s4;
      seed_s5      <= seed_s4;
      part_low_s5  <= part_low_s4;
      part_high_s5 <= part_high_s4;
    end
  end

  localparam int unsigned TERM_LOW_W = TERM_W - RESID_W - 1;

  logic [     RESID_W:0] term_s5;
  logic [TERM_LOW_W-1:0] term_unused_s5;
  logic [   RESID_W-1:0] resid_s5;

  // H is the complement of T bits 44:24, with T doubled for the odd table
  always_comb begin
    {term_s5, term_unused_s5} = TERM_W'(part_low_s5) + {part_high_s5, PART_W'(0)};
    if (table_s5 == TABLE_RSQ_ODD) begin
      resid_s5 = ~term_s5[RESID_W-1:0];
    end else begin
      resid_s5 = ~term_s5[RESID_W:1];
    end
  end

  info_t                info_s6;
  table_e               table_s6;
  logic   [ SEED_W-1:0] seed_s6;
  logic   [RESID_W-1:0] resid_s6;

  always_ff @(posedge clk) begin
    if (valid_s[5]) begin
      info_s6  <= info_s5;
      table_s6 <= table_s5;
      seed_s6  <= seed_s5;
      resid_s6 <= resid_s5;
    end
  end

  // ===========================================================================
  // S6 correction product
  // ===========================================================================

  logic signed [PROD_W-1:0] correction_s6;

  assign correction_s6 = $signed({1'b0, seed_s6}) * $signed(resid_s6);

  info_t                    info_s7;
  table_e                   table_s7;
  logic        [SEED_W-1:0] seed_s7;
  logic signed [PROD_W-1:0] correction_s7;

  always_ff @(posedge clk) begin
    if (valid_s[6]) begin
      info_s7       <= info_s6;
      table_s7      <= table_s6;
      seed_s7       <= seed_s6;
      correction_s7 <= correction_s6;
    end
  end

  // ===========================================================================
  // S7 Newton-Raphson update
  // ===========================================================================

  localparam int unsigned SHIFT_RCP = 21;
  localparam int unsigned SHIFT_RSQ = 22;

  logic [APPROX_W-1:0] step_s7;
  logic [APPROX_W-1:0] approx_s7;

  always_comb begin
    if (table_s7 == TABLE_RCP) begin
      step_s7 = APPROX_W'(correction_s7 >>> SHIFT_RCP);
    end else begin
      step_s7 = APPROX_W'(correction_s7 >>> SHIFT_RSQ);
    end
    approx_s7 = {seed_s7, (APPROX_W - SEED_W)'(0)} + step_s7;
  end

  info_t                info_s8;
  logic  [APPROX_W-1:0] approx_s8;

  always_ff @(posedge clk) begin
    if (valid_s[7]) begin
      info_s8   <= info_s7;
      approx_s8 <= approx_s7;
    end
  end

  // ===========================================================================
  // S8 rounding and special results
  // ===========================================================================

  logic [31:0] rounded_bits_s8;
  logic        rounded_of_s8;
  logic        rounded_uf_s8;
  logic        rounded_nx_s8;

  ils_sfu_round u_round (
    .newton_round_approx_s8(approx_s8),
    .newton_round_exp_s8   (info_s8.exp),
    .newton_round_half_s8  (info_s8.half),
    .newton_round_sign_s8  (info_s8.sign),
    .newton_round_exact_s8 (info_s8.exact),
    .round_newton_bits_s8  (rounded_bits_s8),
    .round_newton_of_s8    (rounded_of_s8),
    .round_newton_uf_s8    (rounded_uf_s8),
    .round_newton_nx_s8    (rounded_nx_s8)
  );

  logic   [31:0] result_s8;
  flags_t        flags_s8;

  always_comb begin
    flags_s8    = '0;
    flags_s8.nv = info_s8.nv;
    flags_s8.dz = info_s8.dz;
    case (info_s8.special)
      SPECIAL_ZERO: begin
        result_s8 = info_s8.half ? {16'd0, info_s8.sign, 15'd0} : {info_s8.sign, 31'd0};
      end
      SPECIAL_INF: begin
        result_s8 = info_s8.half ? {16'd0, info_s8.sign, 5'h1f, 10'd0}
                                 : {info_s8.sign, 8'hff, 23'd0};
      end
      SPECIAL_NAN: begin
        result_s8 = info_s8.half ? {16'd0, F16_QNAN} : F32_QNAN;
      end
      default: begin
        result_s8   = rounded_bits_s8;
        flags_s8.of = rounded_of_s8;
        flags_s8.uf = rounded_uf_s8;
        flags_s8.nx = rounded_nx_s8;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (valid_s[8]) begin
      newton_sfu_result_s9 <= result_s8;
      newton_sfu_flags_s9  <= flags_s8;
    end
  end

endmodule
