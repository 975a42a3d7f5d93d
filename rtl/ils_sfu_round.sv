// =============================================================================
// ils_sfu_round.sv : Final rounding and packing of the approximation
// =============================================================================

module ils_sfu_round #(
  localparam int unsigned APPROX_W = 32,
  localparam int unsigned EXP_W    = 10,
  localparam int unsigned SIG_W    = 24
) (
  input  logic        [APPROX_W-1:0] newton_round_approx_s8,
  input  logic signed [   EXP_W-1:0] newton_round_exp_s8,
  input  logic                       newton_round_half_s8,
  input  logic                       newton_round_sign_s8,
  input  logic                       newton_round_exact_s8,
  output logic        [        31:0] round_newton_bits_s8,
  output logic                       round_newton_of_s8,
  output logic                       round_newton_uf_s8,
  output logic                       round_newton_nx_s8
);

  localparam int unsigned KEEP_F32 = SIG_W;
  localparam int unsigned KEEP_F16 = 11;

  localparam logic signed [EXP_W-1:0] EMIN_F32 = -EXP_W'(126);
  localparam logic signed [EXP_W-1:0] EMIN_F16 = -EXP_W'(14);
  localparam logic signed [EXP_W-1:0] BIAS_F32 = EXP_W'(127);
  localparam logic signed [EXP_W-1:0] BIAS_F16 = EXP_W'(15);
  localparam logic [EXP_W-1:0] EINF_F32 = EXP_W'(255);
  localparam logic [EXP_W-1:0] EINF_F16 = EXP_W'(31);

  logic signed [EXP_W-1:0] emin;
  logic signed [EXP_W-1:0] bias;
  logic signed [EXP_W-1:0] below;
  logic                    normal;

  assign emin   = newton_round_half_s8 ? EMIN_F16 : EMIN_F32;
  assign bias   = newton_round_half_s8 ? BIAS_F16 : BIAS_F32;
  assign below  = emin - newton_round_exp_s8;
  assign normal = below <= 0;

  // subnormal alignment, at most two places for any input
  logic [         1:0] shift;
  logic [APPROX_W-1:0] aligned;
  logic                lost;

  always_comb begin
    if (normal) begin
      shift = 2'd0;
    end else if (below >= 2) begin
      shift = 2'd2;
    end else begin
      shift = 2'd1;
    end
    aligned = newton_round_approx_s8 >> shift;
    case (shift)
      2'd1:    lost = newton_round_approx_s8[0];
      2'd2:    lost = |newton_round_approx_s8[1:0];
      default: lost = 1'b0;
    endcase
  end

  // round to nearest even
  logic [SIG_W-1:0] keep;
  logic             round_bit;
  logic             sticky;
  logic             round_up;
  logic [  SIG_W:0] rounded;

  always_comb begin
    if (newton_round_half_s8) begin
      keep      = SIG_W'(aligned[APPROX_W-1-:KEEP_F16]);
      round_bit = aligned[APPROX_W-1-KEEP_F16];
      sticky    = |aligned[APPROX_W-2-KEEP_F16:0] || lost;
    end else begin
      keep      = aligned[APPROX_W-1-:KEEP_F32];
      round_bit = aligned[APPROX_W-1-KEEP_F32];
      sticky    = |aligned[APPROX_W-2-KEEP_F32:0] || lost;
    end
    round_up = round_bit && (sticky || keep[0]);
    rounded  = {1'b0, keep} + (SIG_W + 1)'(round_up);
  end

  // exponent field, the rounding carry and hidden bit add into it
  logic [EXP_W-1:0] exp_base;
  logic [      1:0] exp_carry;
  logic [EXP_W-1:0] exp_field;

  always_comb begin
    exp_base  = normal ? EXP_W'(newton_round_exp_s8 + bias - EXP_W'(1)) : '0;
    exp_carry = newton_round_half_s8 ? rounded[KEEP_F16:KEEP_F16-1] : rounded[KEEP_F32:KEEP_F32-1];
    exp_field = exp_base + EXP_W'(exp_carry);
  end

  // tininess with an unbounded exponent range
  logic unbounded_carry;
  logic tiny;

  always_comb begin
    if (newton_round_half_s8) begin
      unbounded_carry = &newton_round_approx_s8[APPROX_W-1-:KEEP_F16]
                        && newton_round_approx_s8[APPROX_W-1-KEEP_F16];
    end else begin
      unbounded_carry = &newton_round_approx_s8[APPROX_W-1-:KEEP_F32]
                        && newton_round_approx_s8[APPROX_W-1-KEEP_F32];
    end
    tiny = below > 1 || (below == 1 && !unbounded_carry);
  end

  // pack
  always_comb begin
    if (newton_round_half_s8) begin
      round_newton_of_s8 = exp_field >= EINF_F16;
    end else begin
      round_newton_of_s8 = exp_field >= EINF_F32;
    end
    round_newton_nx_s8 = !newton_round_exact_s8 || round_newton_of_s8;
    round_newton_uf_s8 = tiny && round_newton_nx_s8;

    if (newton_round_half_s8 && round_newton_of_s8) begin
      round_newton_bits_s8 = {16'd0, newton_round_sign_s8, 5'h1f, 10'd0};
    end else if (newton_round_half_s8) begin
      round_newton_bits_s8 = {16'd0, newton_round_sign_s8, exp_field[4:0], rounded[9:0]};
    end else if (round_newton_of_s8) begin
      round_newton_bits_s8 = {newton_round_sign_s8, 8'hff, 23'd0};
    end else begin
      round_newton_bits_s8 = {newton_round_sign_s8, exp_field[7:0], rounded[22:0]};
    end
  end

endmodule
