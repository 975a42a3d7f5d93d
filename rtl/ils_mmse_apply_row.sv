// =============================================================================
// ils_mmse_apply_row.sv : One row of the apply array
// =============================================================================

module ils_mmse_apply_row
  import ils_mmse_pkg::*;
#(
  parameter  int unsigned SHIFT_LIMIT_W = 7,
  localparam int unsigned PRODUCT_W     = 33,
  localparam int unsigned CPRODUCT_W    = 33,
  localparam int unsigned QUAD_W        = 35,
  localparam int unsigned ROW_SUM_W     = 37
) (
  input logic clk,

  // operands with their sums, registered by the issue stage
  input logic                          issue_row_valid_p1,
  input apply_weight_t [TILE_SIZE-1:0] issue_row_weight_p1,
  input apply_sample_t [TILE_SIZE-1:0] issue_row_sample_p1,

  // stage enables and controls
  input logic                            issue_row_valid_p2,
  input logic                            issue_row_valid_p3,
  input logic                            issue_row_valid_p4,
  input logic                            issue_row_valid_p5,
  input logic                            issue_row_first_p5,
  input logic                            issue_row_emit_p6,
  input logic signed [SHIFT_LIMIT_W-1:0] issue_row_shift_p6,

  // rounded output and saturation flags
  output cq15_t       row_out_sample_p7,
  output logic  [1:0] row_out_saturated_p7
);

  localparam int unsigned WIDE_W = APPLY_SUM_W + 17;
  localparam int unsigned BIASED_W = APPLY_SUM_W + 3;

  // ===========================================================================
  // Real products
  // ===========================================================================

  // For weight a + jb and sample c + jd the shared product is c(a + b), and
  // the real and imaginary parts add a(d - c) and subtract b(c + d).
  logic signed [PRODUCT_W-1:0] product_shared_p2[TILE_SIZE];
  logic signed [PRODUCT_W-1:0] product_re_p2    [TILE_SIZE];
  logic signed [PRODUCT_W-1:0] product_im_p2    [TILE_SIZE];

  function automatic logic signed [PRODUCT_W-1:0] product(input logic [15:0] x,
                                                          input logic [OPERAND_SUM_W-1:0] y);
    return $signed(x) * $signed(y);
  endfunction

  always_ff @(posedge clk) begin
    if (issue_row_valid_p1) begin
      for (int c = 0; c < TILE_SIZE; c++) begin
        product_shared_p2[c] <= product(
          issue_row_sample_p1[c].re, issue_row_weight_p1[c].re_plus_im
        );
        product_re_p2[c] <= product(
          issue_row_weight_p1[c].value.re, issue_row_sample_p1[c].im_minus_re
        );
        product_im_p2[c] <= product(
          issue_row_weight_p1[c].value.im, issue_row_sample_p1[c].re_plus_im
        );
      end
    end
  end

  // ===========================================================================
  // Complex products
  // ===========================================================================

  // A real product can reach 2^31 in magnitude, but a complex product part
  // fits the width, so the wrapping sums below are exact.
  logic signed [CPRODUCT_W-1:0] cproduct_re_p3[TILE_SIZE];
  logic signed [CPRODUCT_W-1:0] cproduct_im_p3[TILE_SIZE];

  always_ff @(posedge clk) begin
    if (issue_row_valid_p2) begin
      for (int c = 0; c < TILE_SIZE; c++) begin
        cproduct_re_p3[c] <= CPRODUCT_W'(product_shared_p2[c]) - CPRODUCT_W'(product_im_p2[c]);
        cproduct_im_p3[c] <= CPRODUCT_W'(product_shared_p2[c]) + CPRODUCT_W'(product_re_p2[c]);
      end
    end
  end

  // ===========================================================================
  // Adder tree
  // ===========================================================================

  logic signed [   QUAD_W-1:0] quad_re_p4    [TILE_SIZE/4];
  logic signed [   QUAD_W-1:0] quad_im_p4    [TILE_SIZE/4];
  logic signed [ROW_SUM_W-1:0] row_sum_re_p5;
  logic signed [ROW_SUM_W-1:0] row_sum_im_p5;

  always_ff @(posedge clk) begin
    if (issue_row_valid_p3) begin
      for (int q = 0; q < TILE_SIZE / 4; q++) begin
        quad_re_p4[q] <= (QUAD_W'(cproduct_re_p3[4*q]) + QUAD_W'(cproduct_re_p3[4*q+1]))
                       + (QUAD_W'(cproduct_re_p3[4*q+2]) + QUAD_W'(cproduct_re_p3[4*q+3]));
        quad_im_p4[q] <= (QUAD_W'(cproduct_im_p3[4*q]) + QUAD_W'(cproduct_im_p3[4*q+1]))
                       + (QUAD_W'(cproduct_im_p3[4*q+2]) + QUAD_W'(cproduct_im_p3[4*q+3]));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_row_valid_p4) begin
      row_sum_re_p5 <= (ROW_SUM_W'(quad_re_p4[0]) + ROW_SUM_W'(quad_re_p4[1]))
                     + (ROW_SUM_W'(quad_re_p4[2]) + ROW_SUM_W'(quad_re_p4[3]));
      row_sum_im_p5 <= (ROW_SUM_W'(quad_im_p4[0]) + ROW_SUM_W'(quad_im_p4[1]))
                     + (ROW_SUM_W'(quad_im_p4[2]) + ROW_SUM_W'(quad_im_p4[3]));
    end
  end

  // ===========================================================================
  // Accumulation
  // ===========================================================================

  logic signed [APPLY_SUM_W-1:0] acc_re_p6;
  logic signed [APPLY_SUM_W-1:0] acc_im_p6;
  logic signed [APPLY_SUM_W-1:0] acc_re_next_p5;
  logic signed [APPLY_SUM_W-1:0] acc_im_next_p5;

  always_comb begin
    acc_re_next_p5 = APPLY_SUM_W'(row_sum_re_p5);
    acc_im_next_p5 = APPLY_SUM_W'(row_sum_im_p5);
    if (!issue_row_first_p5) begin
      acc_re_next_p5 = acc_re_next_p5 + acc_re_p6;
      acc_im_next_p5 = acc_im_next_p5 + acc_im_p6;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_row_valid_p5) begin
      acc_re_p6 <= acc_re_next_p5;
      acc_im_p6 <= acc_im_next_p5;
    end
  end

  // ===========================================================================
  // Rounding and saturation
  // ===========================================================================

  // The shift arrives limited to -40 to 16. A left shift of 16 saturates any
  // nonzero sum, and a right shift of 40 rounds any sum below 2^38 to zero.
  function automatic logic [16:0] round_component(input logic signed [APPLY_SUM_W-1:0] sum,
                                                  input logic signed [SHIFT_LIMIT_W-1:0] shift);
    logic signed [  WIDE_W-1:0] wide;
    logic signed [BIASED_W-1:0] biased;
    logic        [         5:0] right;
    logic                       saturated;
    logic        [        15:0] value;

    if (shift >= 0) begin
      wide = WIDE_W'(sum) <<< shift;
    end else begin
      right  = 6'(-shift);
      biased = BIASED_W'(sum) + (BIASED_W'(1) << (right - 1'b1));
      if (sum < 0) begin
        biased = biased - BIASED_W'(1);
      end
      wide = WIDE_W'(biased >>> right);
    end

    saturated = 1'b1;
    if (wide > WIDE_W'(32767)) begin
      value = 16'h7FFF;
    end else if (wide < -WIDE_W'(32768)) begin
      value = 16'h8000;
    end else begin
      value     = wide[15:0];
      saturated = 1'b0;
    end
    return {saturated, value};
  endfunction

  logic [16:0] round_re_p6;
  logic [16:0] round_im_p6;

  assign round_re_p6 = round_component(acc_re_p6, issue_row_shift_p6);
  assign round_im_p6 = round_component(acc_im_p6, issue_row_shift_p6);

  always_ff @(posedge clk) begin
    if (issue_row_emit_p6) begin
      row_out_sample_p7.re    <= round_re_p6[15:0];
      row_out_sample_p7.im    <= round_im_p6[15:0];
      row_out_saturated_p7[0] <= round_re_p6[16];
      row_out_saturated_p7[1] <= round_im_p6[16];
    end
  end

endmodule
