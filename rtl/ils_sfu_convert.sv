// =============================================================================
// ils_sfu_convert.sv : Q15 conversions to and from floating point
// =============================================================================

module ils_sfu_convert
  import ils_pkg::*;
#(
  localparam int unsigned PARTS   = 4,
  localparam int unsigned Q_W     = 16,
  localparam int unsigned LZ_W    = 4,
  localparam int unsigned SIG_W   = 24,
  localparam int unsigned EXP_W   = 10,
  localparam int unsigned SHIFT_W = 5,
  localparam int unsigned PAD_W   = 17,
  localparam int unsigned ALIGN_W = SIG_W + PAD_W,
  localparam int unsigned INT_W   = Q_W + 1
) (
  input  logic                    clk,
  input  logic                    rst_n,
  input  logic                    sfu_convert_valid_s0,
  input  sfu_ctrl_t               sfu_convert_ctrl_s0,
  input  logic      [VDATA_W-1:0] sfu_convert_operand_s0,
  output logic      [VDATA_W-1:0] convert_sfu_result_s2,
  output flags_t                  convert_sfu_flags_s2
);

  localparam logic [EXP_W-1:0] BIAS_F32 = EXP_W'(127);
  localparam logic [EXP_W-1:0] BIAS_F16 = EXP_W'(15);
  localparam logic [SHIFT_W-1:0] SHIFT_MAX = SHIFT_W'(PAD_W);
  localparam logic signed [EXP_W-1:0] FLUSH_EXP = -EXP_W'(PAD_W);
  localparam logic [INT_W-1:0] Q_POS_MAX = INT_W'(16'h7fff);
  localparam logic [INT_W-1:0] Q_NEG_MAX = INT_W'(17'h08000);

  // Q15 to float, first half
  typedef struct packed {
    logic            sign;
    logic            zero;
    logic [Q_W-1:0]  magnitude;
    logic [LZ_W-1:0] lead_zeros;
  } fixed_t;

  // float to Q15, first half
  typedef struct packed {
    logic             sign;
    logic             nan;
    logic             saturate;
    logic [INT_W-1:0] whole;
    logic             round_bit;
    logic             sticky;
  } float_t;

  logic      valid_s1;
  sfu_func_e func_s1;
  logic      fmt_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      func_s1  <= SFU_Q2F32;
      fmt_s1   <= 1'b0;
    end else begin
      valid_s1 <= sfu_convert_valid_s0;
      if (sfu_convert_valid_s0) begin
        func_s1 <= sfu_convert_ctrl_s0.func;
        fmt_s1  <= sfu_convert_ctrl_s0.fmt;
      end
    end
  end

  // ===========================================================================
  // S0 operand preparation
  // ===========================================================================

  fixed_t [PARTS-1:0] fixed_s0;
  float_t [PARTS-1:0] float_s0;

  for (genvar part = 0; part < PARTS; part++) begin : g_part_s0
    // parts 2 and 3 never read a binary32 word, their index only stays in range
    localparam int unsigned WORD = part % 2;

    logic [Q_W-1:0] q_value;

    // Q2F32 reads the selected element, every other case the own position
    always_comb begin
      if (sfu_convert_ctrl_s0.func == SFU_Q2F32 && sfu_convert_ctrl_s0.elem && part < 2) begin
        q_value = sfu_convert_operand_s0[2*Q_W+Q_W*WORD+:Q_W];
      end else begin
        q_value = sfu_convert_operand_s0[Q_W*part+:Q_W];
      end
    end

    always_comb begin
      fixed_s0[part].sign       = q_value[Q_W-1];
      fixed_s0[part].zero       = q_value == '0;
      fixed_s0[part].magnitude  = q_value[Q_W-1] ? -q_value : q_value;
      fixed_s0[part].lead_zeros = '0;
      for (int bit_index = 0; bit_index < Q_W; bit_index++) begin
        if (fixed_s0[part].magnitude[bit_index]) begin
          fixed_s0[part].lead_zeros = LZ_W'(Q_W - 1 - bit_index);
        end
      end
    end

    // float fields, binary16 widened to the binary32 layout
    logic                    single;
    logic                    sign;
    logic                    field_zero;
    logic                    field_ones;
    logic        [SIG_W-2:0] frac;
    logic signed [EXP_W-1:0] exp;

    always_comb begin
      single = !sfu_convert_ctrl_s0.fmt && part < 2;
      if (single) begin
        sign = sfu_convert_operand_s0[32*WORD+31];
        field_zero = sfu_convert_operand_s0[32*WORD+23+:8] == '0;
        field_ones = &sfu_convert_operand_s0[32*WORD+23+:8];
        frac = sfu_convert_operand_s0[32*WORD+:23];
        exp        = field_zero ? EXP_W'(1) - BIAS_F32
                                : EXP_W'(sfu_convert_operand_s0[32*WORD+23+:8]) - BIAS_F32;
      end else begin
        sign = sfu_convert_operand_s0[Q_W*part+15];
        field_zero = sfu_convert_operand_s0[Q_W*part+10+:5] == '0;
        field_ones = &sfu_convert_operand_s0[Q_W*part+10+:5];
        frac = {sfu_convert_operand_s0[Q_W*part+:10], 13'd0};
        exp        = field_zero ? EXP_W'(1) - BIAS_F16
                                : EXP_W'(sfu_convert_operand_s0[Q_W*part+10+:5]) - BIAS_F16;
      end
    end

    // x * 2^15 = sig * 2^(exp - 8), the binary point lands above bit SIG_W
    logic [SHIFT_W-1:0] shift;
    logic [ALIGN_W-1:0] aligned;

    always_comb begin
      if (exp > 0) begin
        shift = '0;
      end else if (exp < FLUSH_EXP) begin
        shift = SHIFT_MAX;
      end else begin
        shift = SHIFT_W'(-exp);
      end
      aligned                  = {!field_zero, frac, PAD_W'(0)} >> shift;

      float_s0[part].sign      = sign;
      float_s0[part].nan       = field_ones && frac != '0;
      float_s0[part].saturate  = field_ones || exp > 0;
      float_s0[part].whole     = INT_W'(aligned[ALIGN_W-1-:Q_W]);
      float_s0[part].round_bit = aligned[SIG_W];
      float_s0[part].sticky    = |aligned[SIG_W-1:0];
    end
  end

  fixed_t [PARTS-1:0] fixed_s1;
  float_t [PARTS-1:0] float_s1;

  always_ff @(posedge clk) begin
    if (sfu_convert_valid_s0) begin
      fixed_s1 <= fixed_s0;
      float_s1 <= float_s0;
    end
  end

  // ===========================================================================
  // S1 rounding and packing
  // ===========================================================================

  logic [      1:0][   31:0] single_s1;
  logic [PARTS-1:0][Q_W-1:0] half_s1;
  logic [PARTS-1:0]          half_nx_s1;
  logic [PARTS-1:0][Q_W-1:0] q15_s1;
  logic [PARTS-1:0]          q15_nv_s1;
  logic [PARTS-1:0]          q15_nx_s1;

  for (genvar part = 0; part < PARTS; part++) begin : g_part_s1
    // Q15 to binary32 and binary16
    logic [  Q_W-1:0] normal;
    logic [EXP_W-1:0] exp_base;
    logic             half_up;
    logic [     11:0] half_sig;
    logic [      4:0] half_exp;

    always_comb begin
      normal           = fixed_s1[part].magnitude << fixed_s1[part].lead_zeros;
      exp_base         = EXP_W'(fixed_s1[part].lead_zeros);
      half_up          = normal[4] && (|normal[3:0] || normal[5]);
      half_sig         = {1'b0, normal[15:5]} + 12'(half_up);
      half_exp         = 5'(BIAS_F16 - exp_base - EXP_W'(1) + EXP_W'(half_sig[11:10]));
      half_nx_s1[part] = |normal[4:0];

      // |q| = 1 is the only subnormal result
      if (fixed_s1[part].zero) begin
        half_s1[part] = '0;
      end else if (fixed_s1[part].lead_zeros == LZ_W'(Q_W - 1)) begin
        half_s1[part] = {fixed_s1[part].sign, 15'h0200};
      end else begin
        half_s1[part] = {fixed_s1[part].sign, half_exp, half_sig[9:0]};
      end
    end

    if (part < 2) begin : g_single
      always_comb begin
        if (fixed_s1[part].zero) begin
          single_s1[part] = '0;
        end else begin
          single_s1[part] = {fixed_s1[part].sign, 8'(BIAS_F32 - exp_base), normal[14:0], 8'd0};
        end
      end
    end

    // float to Q15
    logic             q_up;
    logic [INT_W-1:0] q_magnitude;
    logic             q_saturate;

    always_comb begin
      q_up        = float_s1[part].round_bit && (float_s1[part].sticky || float_s1[part].whole[0]);
      q_magnitude = float_s1[part].whole + INT_W'(q_up);
      if (float_s1[part].sign) begin
        q_saturate = float_s1[part].saturate || q_magnitude > Q_NEG_MAX;
      end else begin
        q_saturate = float_s1[part].saturate || q_magnitude > Q_POS_MAX;
      end

      if (float_s1[part].nan) begin
        q15_s1[part] = '0;
      end else if (q_saturate) begin
        q15_s1[part] = float_s1[part].sign ? 16'h8000 : 16'h7fff;
      end else if (float_s1[part].sign) begin
        q15_s1[part] = Q_W'(-q_magnitude);
      end else begin
        q15_s1[part] = Q_W'(q_magnitude);
      end

      q15_nv_s1[part] = float_s1[part].nan || q_saturate;
      q15_nx_s1[part] = !q15_nv_s1[part] && (float_s1[part].round_bit || float_s1[part].sticky);
    end
  end

  // result select
  logic   [VDATA_W-1:0] result_s1;
  flags_t               flags_s1;

  always_comb begin
    flags_s1 = '0;
    case (func_s1)
      SFU_Q2F32: begin
        result_s1 = {single_s1[1], single_s1[0]};
      end
      SFU_Q2F16: begin
        result_s1   = half_s1;
        flags_s1.nx = |half_nx_s1;
      end
      default: begin
        if (fmt_s1) begin
          result_s1   = q15_s1;
          flags_s1.nv = |q15_nv_s1;
          flags_s1.nx = |q15_nx_s1;
        end else begin
          result_s1   = {32'd0, q15_s1[1], q15_s1[0]};
          flags_s1.nv = |q15_nv_s1[1:0];
          flags_s1.nx = |q15_nx_s1[1:0];
        end
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      convert_sfu_result_s2 <= result_s1;
      convert_sfu_flags_s2  <= flags_s1;
    end
  end

endmodule
