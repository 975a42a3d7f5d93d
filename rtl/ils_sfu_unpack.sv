// =============================================================================
// ils_sfu_unpack.sv : Float operand classification and normalization
// =============================================================================

module ils_sfu_unpack #(
  localparam int unsigned SIG_W  = 24,
  localparam int unsigned EXP_W  = 10,
  localparam int unsigned FRAC_W = SIG_W - 1
) (
  input  logic                    sfu_unpack_half_s0,
  input  logic        [     31:0] sfu_unpack_bits_s0,
  output logic                    unpack_sfu_sign_s0,
  output logic                    unpack_sfu_zero_s0,
  output logic                    unpack_sfu_inf_s0,
  output logic                    unpack_sfu_nan_s0,
  output logic                    unpack_sfu_snan_s0,
  output logic        [SIG_W-1:0] unpack_sfu_sig_s0,
  output logic signed [EXP_W-1:0] unpack_sfu_exp_s0
);

  localparam logic signed [EXP_W-1:0] BIAS_F32 = EXP_W'(127);
  localparam logic signed [EXP_W-1:0] BIAS_F16 = EXP_W'(15);

  // fields, binary16 widened to the binary32 layout
  logic                     field_zero;
  logic                     field_ones;
  logic        [FRAC_W-1:0] frac;
  logic signed [ EXP_W-1:0] field;
  logic signed [ EXP_W-1:0] bias;

  always_comb begin
    if (sfu_unpack_half_s0) begin
      unpack_sfu_sign_s0 = sfu_unpack_bits_s0[15];
      field_zero         = sfu_unpack_bits_s0[14:10] == '0;
      field_ones         = &sfu_unpack_bits_s0[14:10];
      frac               = {sfu_unpack_bits_s0[9:0], 13'd0};
      field              = EXP_W'(sfu_unpack_bits_s0[14:10]);
      bias               = BIAS_F16;
    end else begin
      unpack_sfu_sign_s0 = sfu_unpack_bits_s0[31];
      field_zero         = sfu_unpack_bits_s0[30:23] == '0;
      field_ones         = &sfu_unpack_bits_s0[30:23];
      frac               = sfu_unpack_bits_s0[22:0];
      field              = EXP_W'(sfu_unpack_bits_s0[30:23]);
      bias               = BIAS_F32;
    end
  end

  // classes
  assign unpack_sfu_zero_s0 = field_zero && frac == '0;
  assign unpack_sfu_inf_s0  = field_ones && frac == '0;
  assign unpack_sfu_nan_s0  = field_ones && frac != '0;
  assign unpack_sfu_snan_s0 = unpack_sfu_nan_s0 && !frac[FRAC_W-1];

  // leading zeros of a subnormal fraction
  logic [4:0] lead_zeros;

  always_comb begin
    lead_zeros = '0;
    for (int bit_index = 0; bit_index < FRAC_W; bit_index++) begin
      if (frac[bit_index]) begin
        lead_zeros = 5'(FRAC_W - 1 - bit_index);
      end
    end
  end

  // normalized significand and exponent
  always_comb begin
    if (field_zero) begin
      unpack_sfu_sig_s0 = {frac, 1'b0} << lead_zeros;
      unpack_sfu_exp_s0 = -bias - EXP_W'(lead_zeros);
    end else begin
      unpack_sfu_sig_s0 = {1'b1, frac};
      unpack_sfu_exp_s0 = field - bias;
    end
  end

endmodule
