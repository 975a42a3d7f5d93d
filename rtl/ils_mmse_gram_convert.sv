// =============================================================================
// ils_mmse_gram_convert.sv : Exact Gram entry to binary32
// =============================================================================

module ils_mmse_gram_convert
  import ils_mmse_pkg::*;
#(
  parameter  type         side_t = logic,
  localparam int unsigned PARTS  = 2
) (
  input logic clk,
  input logic rst_n,

  // entry from the holding bank
  input logic                          gram_convert_valid,
  input side_t                         gram_convert_side,
  input logic  [PARTS-1:0][GRAM_W-1:0] gram_convert_value,
  input logic  [PARTS-1:0]             gram_convert_keep,
  input logic                          gram_convert_one,

  // binary32 entry
  output logic                    convert_gram_valid_c4,
  output side_t                   convert_gram_side_c4,
  output logic  [PARTS-1:0][31:0] convert_gram_float_c4
);

  localparam int unsigned PART_RE = 0;
  localparam int unsigned MAG_W = GRAM_W - 1;
  localparam int unsigned ZEROS_W = $clog2(MAG_W + 1);
  localparam int unsigned F32_FRAC_W = 23;
  localparam int unsigned F32_EXP_W = 8;
  localparam int unsigned F32_BIAS = 127;

  localparam logic [F32_EXP_W-1:0] TOP_EXP = F32_EXP_W'(F32_BIAS + MAG_W - 1);

  function automatic logic [ZEROS_W-1:0] leading_zeros(logic [MAG_W-1:0] value);
    logic [ZEROS_W-1:0] count;

    count = ZEROS_W'(MAG_W);
    for (int unsigned position = 0; position < MAG_W; position++) begin
      if (value[position]) begin
        count = ZEROS_W'(MAG_W - 1 - position);
      end
    end
    return count;
  endfunction

  // ===========================================================================
  // Pipeline
  // ===========================================================================

  logic                  valid_c0;
  logic                  valid_c1;
  logic                  valid_c2;
  logic                  valid_c3;
  logic                  valid_c4;
  side_t                 side_c0;
  side_t                 side_c1;
  side_t                 side_c2;
  side_t                 side_c3;
  side_t                 side_c4;
  logic  [   GRAM_W-1:0] value_c0   [PARTS];
  logic                  keep_c0    [PARTS];
  logic                  one_c0;
  logic  [   GRAM_W-1:0] negated_c0 [PARTS];
  logic                  sign_c1    [PARTS];
  logic  [    MAG_W-1:0] mag_c1     [PARTS];
  logic                  sign_c2    [PARTS];
  logic  [    MAG_W-1:0] mag_c2     [PARTS];
  logic  [  ZEROS_W-1:0] zeros_c2   [PARTS];
  logic                  sign_c3    [PARTS];
  logic                  zero_c3    [PARTS];
  logic  [    MAG_W-1:0] norm_c3    [PARTS];
  logic  [F32_EXP_W-1:0] exp_c3     [PARTS];
  logic                  round_up_c3[PARTS];
  logic  [         30:0] rounded_c3 [PARTS];
  logic  [         31:0] float_c4   [PARTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c0 <= 1'b0;
      valid_c1 <= 1'b0;
      valid_c2 <= 1'b0;
      valid_c3 <= 1'b0;
      valid_c4 <= 1'b0;
    end else begin
      valid_c0 <= gram_convert_valid;
      valid_c1 <= valid_c0;
      valid_c2 <= valid_c1;
      valid_c3 <= valid_c2;
      valid_c4 <= valid_c3;
    end
  end

  // input register
  always_ff @(posedge clk) begin
    if (gram_convert_valid) begin
      side_c0 <= gram_convert_side;
      one_c0  <= gram_convert_one;
      for (int part = 0; part < PARTS; part++) begin
        value_c0[part] <= gram_convert_value[part];
        keep_c0[part]  <= gram_convert_keep[part];
      end
    end
  end

  // magnitude
  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      negated_c0[part] = -value_c0[part];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_c0) begin
      side_c1 <= side_c0;
      for (int part = 0; part < PARTS; part++) begin
        sign_c1[part] <= keep_c0[part] && value_c0[part][GRAM_W-1];
        if (!keep_c0[part]) begin
          mag_c1[part] <= MAG_W'((part == PART_RE) && one_c0);
        end else if (value_c0[part][GRAM_W-1]) begin
          mag_c1[part] <= negated_c0[part][MAG_W-1:0];
        end else begin
          mag_c1[part] <= value_c0[part][MAG_W-1:0];
        end
      end
    end
  end

  // leading zeros
  always_ff @(posedge clk) begin
    if (valid_c1) begin
      side_c2 <= side_c1;
      for (int part = 0; part < PARTS; part++) begin
        sign_c2[part]  <= sign_c1[part];
        mag_c2[part]   <= mag_c1[part];
        zeros_c2[part] <= leading_zeros(mag_c1[part]);
      end
    end
  end

  // normalize
  always_ff @(posedge clk) begin
    if (valid_c2) begin
      side_c3 <= side_c2;
      for (int part = 0; part < PARTS; part++) begin
        sign_c3[part] <= sign_c2[part];
        zero_c3[part] <= zeros_c2[part] == ZEROS_W'(MAG_W);
        norm_c3[part] <= mag_c2[part] << zeros_c2[part];
        exp_c3[part]  <= TOP_EXP - F32_EXP_W'(zeros_c2[part]);
      end
    end
  end

  // round to nearest even and pack
  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      round_up_c3[part] = norm_c3[part][MAG_W-F32_FRAC_W-2]
                        && ((|norm_c3[part][MAG_W-F32_FRAC_W-3:0])
                            || norm_c3[part][MAG_W-F32_FRAC_W-1]);
      rounded_c3[part] = {exp_c3[part], norm_c3[part][MAG_W-2-:F32_FRAC_W]}
                       + 31'(round_up_c3[part]);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_c3) begin
      side_c4 <= side_c3;
      for (int part = 0; part < PARTS; part++) begin
        float_c4[part] <= zero_c3[part] ? F32_ZERO : {sign_c3[part], rounded_c3[part]};
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign convert_gram_valid_c4 = valid_c4;
  assign convert_gram_side_c4  = side_c4;

  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      convert_gram_float_c4[part] = float_c4[part];
    end
  end

endmodule
