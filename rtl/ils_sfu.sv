// =============================================================================
// ils_sfu.sv : Per-lane reciprocal, square root and Q15 unit
// =============================================================================

module ils_sfu
  import ils_pkg::*;
(
  input  logic                    clk,
  input  logic                    rst_n,
  input  logic                    lane_sfu_valid_r,
  input  sfu_ctrl_t               lane_sfu_ctrl_r,
  input  logic      [VDATA_W-1:0] lane_sfu_a_r,
  output logic                    sfu_lane_valid_w,
  output logic      [VDATA_W-1:0] sfu_lane_result_w,
  output flags_t                  sfu_lane_flags_w
);

  localparam int unsigned LAST = LAT_SFU - 1;
  localparam int unsigned CONVERT_LAT = 2;
  localparam int unsigned ELEM_W = 16;

  typedef struct packed {
    logic      valid;
    sfu_func_e func;
    logic      fmt;
  } stage_t;

  // ===========================================================================
  // Control pipeline
  // ===========================================================================

  stage_t stage_s0;
  stage_t stage_s  [1:LAST];

  always_comb begin
    stage_s0.valid = lane_sfu_valid_r;
    stage_s0.func  = lane_sfu_ctrl_r.func;
    stage_s0.fmt   = lane_sfu_ctrl_r.fmt;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= LAST; stage++) begin
        stage_s[stage] <= '{valid: 1'b0, func: SFU_RCP, fmt: 1'b0};
      end
    end else begin
      stage_s[1].valid <= stage_s0.valid;
      if (stage_s0.valid) begin
        stage_s[1].func <= stage_s0.func;
        stage_s[1].fmt  <= stage_s0.fmt;
      end
      for (int stage = 2; stage <= LAST; stage++) begin
        stage_s[stage].valid <= stage_s[stage-1].valid;
        if (stage_s[stage-1].valid) begin
          stage_s[stage].func <= stage_s[stage-1].func;
          stage_s[stage].fmt  <= stage_s[stage-1].fmt;
        end
      end
    end
  end

  // ===========================================================================
  // Reciprocal and reciprocal square root, one datapath per element
  // ===========================================================================

  logic        newton_s0;
  logic [ 1:0] newton_valid_s0;
  logic [31:0] newton_operand_s0[2];

  always_comb begin
    newton_s0            = lane_sfu_ctrl_r.func inside {SFU_RCP, SFU_RSQ};
    newton_valid_s0[0]   = lane_sfu_valid_r && newton_s0;
    newton_valid_s0[1]   = lane_sfu_valid_r && newton_s0 && lane_sfu_ctrl_r.fmt;
    newton_operand_s0[0] = lane_sfu_a_r[31:0];
    newton_operand_s0[1] = {16'd0, lane_sfu_a_r[32+:ELEM_W]};
    if (lane_sfu_ctrl_r.fmt) begin
      newton_operand_s0[0] = {16'd0, lane_sfu_a_r[ELEM_W-1:0]};
    end
  end

  logic   [31:0] newton_result_s9[2];
  flags_t        newton_flags_s9 [2];

  for (genvar element = 0; element < 2; element++) begin : g_newton
    ils_sfu_newton u_newton (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sfu_newton_valid_s0  (newton_valid_s0[element]),
      .sfu_newton_rsqrt_s0  (lane_sfu_ctrl_r.func == SFU_RSQ),
      .sfu_newton_half_s0   (element == 1 || lane_sfu_ctrl_r.fmt),
      .sfu_newton_operand_s0(newton_operand_s0[element]),
      .newton_sfu_result_s9 (newton_result_s9[element]),
      .newton_sfu_flags_s9  (newton_flags_s9[element])
    );
  end

  // ===========================================================================
  // Q15 conversions, delayed to the common latency
  // ===========================================================================

  logic                 convert_valid_s0;
  logic   [VDATA_W-1:0] convert_result_s [CONVERT_LAT:LAST];
  flags_t               convert_flags_s  [CONVERT_LAT:LAST];

  assign convert_valid_s0 = lane_sfu_valid_r && !newton_s0;

  ils_sfu_convert u_convert (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .sfu_convert_valid_s0  (convert_valid_s0),
    .sfu_convert_ctrl_s0   (lane_sfu_ctrl_r),
    .sfu_convert_operand_s0(lane_sfu_a_r),
    .convert_sfu_result_s2 (convert_result_s[CONVERT_LAT]),
    .convert_sfu_flags_s2  (convert_flags_s[CONVERT_LAT])
  );

  logic [LAST:CONVERT_LAT] convert_s;

  always_comb begin
    for (int stage = CONVERT_LAT; stage <= LAST; stage++) begin
      convert_s[stage] = stage_s[stage].valid
                         && stage_s[stage].func != SFU_RCP && stage_s[stage].func != SFU_RSQ;
    end
  end

  always_ff @(posedge clk) begin
    for (int stage = CONVERT_LAT + 1; stage <= LAST; stage++) begin
      if (convert_s[stage-1]) begin
        convert_result_s[stage] <= convert_result_s[stage-1];
        convert_flags_s[stage]  <= convert_flags_s[stage-1];
      end
    end
  end

  // ===========================================================================
  // Result register
  // ===========================================================================

  logic   [VDATA_W-1:0] result_s9;
  flags_t               flags_s9;

  always_comb begin
    if (convert_s[LAST]) begin
      result_s9 = convert_result_s[LAST];
      flags_s9  = convert_flags_s[LAST];
    end else if (stage_s[LAST].fmt) begin
      result_s9 = {16'd0, newton_result_s9[1][ELEM_W-1:0], 16'd0, newton_result_s9[0][ELEM_W-1:0]};
      flags_s9  = newton_flags_s9[0] | newton_flags_s9[1];
    end else begin
      result_s9 = {32'd0, newton_result_s9[0]};
      flags_s9  = newton_flags_s9[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfu_lane_valid_w <= 1'b0;
    end else begin
      sfu_lane_valid_w <= stage_s[LAST].valid;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_s[LAST].valid) begin
      sfu_lane_result_w <= result_s9;
      sfu_lane_flags_w  <= flags_s9;
    end
  end

endmodule
