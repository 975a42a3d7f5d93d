// =============================================================================
// ils_mmse_inv_lane.sv : Inversion complex multiply-add lane
// =============================================================================

module ils_mmse_inv_lane
  import ils_mmse_pkg::*;
  import ils_mmse_inv_pkg::*;
#(
  parameter int unsigned DST_W = 1
) (
  input logic clk,
  input logic rst_n,

  // operands, first lane stage
  input logic                 seq_lane_valid_e1,
  input lane_op_e             seq_lane_op_e1,
  input cf32_t                seq_lane_a_e1,
  input cf32_t                seq_lane_c_e1,
  input cf32_t                seq_lane_acc_e1,
  input logic                 seq_lane_forward_e1,
  input logic     [DST_W-1:0] seq_lane_tag_e1,

  // result register
  output logic              lane_seq_valid_e7,
  output cf32_t             lane_seq_result_e7,
  output logic  [DST_W-1:0] lane_seq_tag_e7
);

  import ils_pkg::flags_t;

  localparam logic [31:0] SIGN = 32'h8000_0000;

  // ===========================================================================
  // Control pipeline
  // ===========================================================================

  logic [7:2] valid_e;
  logic       cmac_e2;
  logic       cmac_e3;
  logic       cmac_e4;
  logic       cmac_e5;
  logic       forward_e2;
  logic       forward_e3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_e <= '0;
    end else begin
      valid_e <= {valid_e[6:2], seq_lane_valid_e1};
    end
  end

  always_ff @(posedge clk) begin
    if (seq_lane_valid_e1) begin
      cmac_e2    <= seq_lane_op_e1 == OP_CMAC;
      forward_e2 <= seq_lane_forward_e1;
    end
    if (valid_e[2]) begin
      cmac_e3    <= cmac_e2;
      forward_e3 <= forward_e2;
    end
    if (valid_e[3]) begin
      cmac_e4 <= cmac_e3;
    end
    if (valid_e[4]) begin
      cmac_e5 <= cmac_e4;
    end
  end

  logic [DST_W-1:0] tag_e[7:2];

  always_ff @(posedge clk) begin
    if (seq_lane_valid_e1) begin
      tag_e[2] <= seq_lane_tag_e1;
    end
    for (int unsigned stage = 3; stage <= 7; stage++) begin
      if (valid_e[stage-1]) begin
        tag_e[stage] <= tag_e[stage-1];
      end
    end
  end

  // ===========================================================================
  // Accumulator
  // ===========================================================================

  // A forwarded accumulator is the result of this lane's operation issued
  // four cycles earlier, which sits in the result register during e3.
  cf32_t acc_e2;
  cf32_t acc_file_e3;
  cf32_t acc_e3;
  cf32_t acc_e4;
  cf32_t acc_e5;
  cf32_t result_e7;

  always_ff @(posedge clk) begin
    if (seq_lane_valid_e1) begin
      acc_e2 <= seq_lane_acc_e1;
    end
    if (valid_e[2]) begin
      acc_file_e3 <= acc_e2;
    end
    if (valid_e[3]) begin
      acc_e4 <= acc_e3;
    end
    if (valid_e[4]) begin
      acc_e5 <= acc_e4;
    end
  end

  assign acc_e3 = forward_e3 ? result_e7 : acc_file_e3;

  // ===========================================================================
  // Products
  // ===========================================================================

  logic        inner_valid_e1;
  logic [31:0] inner_re_a_e1;
  logic [31:0] inner_re_b_e1;
  logic [31:0] inner_im_a_e1;
  logic [31:0] inner_im_b_e1;
  logic [31:0] outer_re_a_e1;
  logic [31:0] outer_re_b_e1;
  logic [31:0] outer_im_a_e1;
  logic [31:0] outer_im_b_e1;

  always_comb begin
    inner_valid_e1 = seq_lane_valid_e1 && (seq_lane_op_e1 == OP_CMAC);
    inner_re_a_e1  = seq_lane_a_e1.im ^ SIGN;
    inner_re_b_e1  = seq_lane_c_e1.im;
    inner_im_a_e1  = seq_lane_a_e1.im;
    inner_im_b_e1  = seq_lane_c_e1.re;
    outer_re_a_e1  = seq_lane_a_e1.re;
    outer_re_b_e1  = seq_lane_c_e1.re;
    if (seq_lane_op_e1 == OP_CMAC) begin
      outer_im_a_e1 = seq_lane_a_e1.re;
      outer_im_b_e1 = seq_lane_c_e1.im;
    end else begin
      outer_im_a_e1 = seq_lane_a_e1.im;
      outer_im_b_e1 = seq_lane_c_e1.re;
    end
  end

  // ===========================================================================
  // Inner multiply-adds
  // ===========================================================================

  cf32_t  inner_e5;
  flags_t inner_re_flags_e5;
  flags_t inner_im_flags_e5;

  ils_fma #(
    .FMT       (1'b0),
    .PROD_DELAY(0)
  ) u_fma_inner_re (
    .clk                (clk),
    .rst_n              (rst_n),
    .cmac_fma_valid_mul1(inner_valid_e1),
    .cmac_fma_a_mul1    (inner_re_a_e1),
    .cmac_fma_b_mul1    (inner_re_b_e1),
    .cmac_fma_c_add     (acc_e3.re),
    .fma_cmac_result_out(inner_e5.re),
    .fma_cmac_flags_out (inner_re_flags_e5)
  );

  ils_fma #(
    .FMT       (1'b0),
    .PROD_DELAY(0)
  ) u_fma_inner_im (
    .clk                (clk),
    .rst_n              (rst_n),
    .cmac_fma_valid_mul1(inner_valid_e1),
    .cmac_fma_a_mul1    (inner_im_a_e1),
    .cmac_fma_b_mul1    (inner_im_b_e1),
    .cmac_fma_c_add     (acc_e3.im),
    .fma_cmac_result_out(inner_e5.im),
    .fma_cmac_flags_out (inner_im_flags_e5)
  );

  // ===========================================================================
  // Outer multiply-adds
  // ===========================================================================

  cf32_t  addend_e5;
  flags_t outer_re_flags_e7;
  flags_t outer_im_flags_e7;

  assign addend_e5 = cmac_e5 ? inner_e5 : acc_e5;

  ils_fma #(
    .FMT       (1'b0),
    .PROD_DELAY(2)
  ) u_fma_outer_re (
    .clk                (clk),
    .rst_n              (rst_n),
    .cmac_fma_valid_mul1(seq_lane_valid_e1),
    .cmac_fma_a_mul1    (outer_re_a_e1),
    .cmac_fma_b_mul1    (outer_re_b_e1),
    .cmac_fma_c_add     (addend_e5.re),
    .fma_cmac_result_out(result_e7.re),
    .fma_cmac_flags_out (outer_re_flags_e7)
  );

  ils_fma #(
    .FMT       (1'b0),
    .PROD_DELAY(2)
  ) u_fma_outer_im (
    .clk                (clk),
    .rst_n              (rst_n),
    .cmac_fma_valid_mul1(seq_lane_valid_e1),
    .cmac_fma_a_mul1    (outer_im_a_e1),
    .cmac_fma_b_mul1    (outer_im_b_e1),
    .cmac_fma_c_add     (addend_e5.im),
    .fma_cmac_result_out(result_e7.im),
    .fma_cmac_flags_out (outer_im_flags_e7)
  );

  // flags are not kept
  flags_t unused_flags;

  assign unused_flags = inner_re_flags_e5 | inner_im_flags_e5 | outer_re_flags_e7
                      | outer_im_flags_e7;

  assign lane_seq_valid_e7 = valid_e[7];
  assign lane_seq_result_e7 = result_e7;
  assign lane_seq_tag_e7 = tag_e[7];

endmodule
