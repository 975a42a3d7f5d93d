// =============================================================================
// ils_permute_node.sv : One reduction tree node in both formats
// =============================================================================

module ils_permute_node
  import ils_pkg::*;
(
  input  logic                 clk,
  input  logic                 tree_node_valid_s0,
  input  logic                 tree_node_valid_s1,
  input  logic                 tree_node_valid_s2,
  input  logic                 tree_node_fmt_s0,
  input  logic                 tree_node_fmt_s1,
  input  logic                 tree_node_fmt_s2,
  input  logic                 tree_node_fmt_s3,
  input  logic   [VDATA_W-1:0] tree_node_left_s0,
  input  logic   [VDATA_W-1:0] tree_node_right_s0,
  input  flags_t               tree_node_flags_s0,
  output logic   [VDATA_W-1:0] node_tree_sum_s3,
  output flags_t               node_tree_flags_s3
);

  localparam int unsigned F32_EXP_W = 8;
  localparam int unsigned F32_MAN_W = 23;
  localparam int unsigned F32_W = 1 + F32_EXP_W + F32_MAN_W;
  localparam int unsigned F32_N = VDATA_W / F32_W;

  localparam int unsigned F16_EXP_W = 5;
  localparam int unsigned F16_MAN_W = 10;
  localparam int unsigned F16_W = 1 + F16_EXP_W + F16_MAN_W;
  localparam int unsigned F16_N = VDATA_W / F16_W;

  // ===========================================================================
  // Adders
  // ===========================================================================

  logic                          f32_en_s0;
  logic                          f32_en_s1;
  logic                          f32_en_s2;
  logic                          f16_en_s0;
  logic                          f16_en_s1;
  logic                          f16_en_s2;
  logic   [F32_N-1:0][F32_W-1:0] f32_sum_s3;
  flags_t [F32_N-1:0]            f32_flags_s3;
  logic   [F16_N-1:0][F16_W-1:0] f16_sum_s3;
  flags_t [F16_N-1:0]            f16_flags_s3;

  // Only the adders of the active format load.
  always_comb begin
    f32_en_s0 = tree_node_valid_s0 && !tree_node_fmt_s0;
    f32_en_s1 = tree_node_valid_s1 && !tree_node_fmt_s1;
    f32_en_s2 = tree_node_valid_s2 && !tree_node_fmt_s2;
    f16_en_s0 = tree_node_valid_s0 && tree_node_fmt_s0;
    f16_en_s1 = tree_node_valid_s1 && tree_node_fmt_s1;
    f16_en_s2 = tree_node_valid_s2 && tree_node_fmt_s2;
  end

  for (genvar element = 0; element < F32_N; element++) begin : g_f32
    ils_fadd #(
      .EXP_W(F32_EXP_W),
      .MAN_W(F32_MAN_W)
    ) u_fadd (
      .clk               (clk),
      .node_fadd_en_s0   (f32_en_s0),
      .node_fadd_en_s1   (f32_en_s1),
      .node_fadd_en_s2   (f32_en_s2),
      .node_fadd_a_s0    (tree_node_left_s0[F32_W*element+:F32_W]),
      .node_fadd_b_s0    (tree_node_right_s0[F32_W*element+:F32_W]),
      .fadd_node_sum_s3  (f32_sum_s3[element]),
      .fadd_node_flags_s3(f32_flags_s3[element])
    );
  end

  for (genvar element = 0; element < F16_N; element++) begin : g_f16
    ils_fadd #(
      .EXP_W(F16_EXP_W),
      .MAN_W(F16_MAN_W)
    ) u_fadd (
      .clk               (clk),
      .node_fadd_en_s0   (f16_en_s0),
      .node_fadd_en_s1   (f16_en_s1),
      .node_fadd_en_s2   (f16_en_s2),
      .node_fadd_a_s0    (tree_node_left_s0[F16_W*element+:F16_W]),
      .node_fadd_b_s0    (tree_node_right_s0[F16_W*element+:F16_W]),
      .fadd_node_sum_s3  (f16_sum_s3[element]),
      .fadd_node_flags_s3(f16_flags_s3[element])
    );
  end

  // ===========================================================================
  // Flags of the subtrees below
  // ===========================================================================

  flags_t child_flags_s1;
  flags_t child_flags_s2;
  flags_t child_flags_s3;

  always_ff @(posedge clk) begin
    if (tree_node_valid_s0) begin
      child_flags_s1 <= tree_node_flags_s0;
    end
    if (tree_node_valid_s1) begin
      child_flags_s2 <= child_flags_s1;
    end
    if (tree_node_valid_s2) begin
      child_flags_s3 <= child_flags_s2;
    end
  end

  // ===========================================================================
  // Result
  // ===========================================================================

  always_comb begin
    node_tree_flags_s3 = child_flags_s3;
    if (tree_node_fmt_s3) begin
      node_tree_sum_s3 = f16_sum_s3;
      for (int element = 0; element < F16_N; element++) begin
        node_tree_flags_s3 = node_tree_flags_s3 | f16_flags_s3[element];
      end
    end else begin
      node_tree_sum_s3 = f32_sum_s3;
      for (int element = 0; element < F32_N; element++) begin
        node_tree_flags_s3 = node_tree_flags_s3 | f32_flags_s3[element];
      end
    end
  end

endmodule
