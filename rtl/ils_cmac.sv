// =============================================================================
// ils_cmac.sv : Complex multiply-accumulate slot unit
// =============================================================================

module ils_cmac
  import ils_pkg::*;
(
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic                     lane_cmac_valid_r,
  input  cmac_ctrl_t               lane_cmac_ctrl_r,
  input  logic       [VDATA_W-1:0] lane_cmac_a_r,
  input  logic       [VDATA_W-1:0] lane_cmac_c_r,
  input  logic       [VDATA_W-1:0] lane_cmac_acc_r,
  output logic                     cmac_lane_valid_w,
  output logic       [VDATA_W-1:0] cmac_lane_result_w,
  output flags_t                   cmac_lane_flags_w
);

  localparam int unsigned HALF_ELEMS = VDATA_W / HALF_W;
  localparam int unsigned LAST_STAGE = 7;

  typedef struct packed {
    logic valid;
    logic fmt;
    logic move;
  } stage_ctrl_t;

  // ===========================================================================
  // Operand registers
  // ===========================================================================

  logic                     valid_e1;
  cmac_ctrl_t               ctrl_e1;
  logic       [VDATA_W-1:0] a_e1;
  logic       [VDATA_W-1:0] c_e1;
  logic       [VDATA_W-1:0] acc_e1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_e1 <= 1'b0;
      ctrl_e1  <= '{func: CMAC_MOV, default: '0};
    end else begin
      valid_e1 <= lane_cmac_valid_r;
      if (lane_cmac_valid_r) begin
        ctrl_e1 <= lane_cmac_ctrl_r;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lane_cmac_valid_r) begin
      a_e1   <= lane_cmac_a_r;
      c_e1   <= lane_cmac_c_r;
      acc_e1 <= lane_cmac_acc_r;
    end
  end

  // ===========================================================================
  // Element datapaths
  // ===========================================================================

  logic        arith_e1;
  logic        single_valid_e1;
  logic        half_valid_e1;
  stage_ctrl_t stage_e1;

  always_comb begin
    arith_e1        = valid_e1 & (ctrl_e1.func != CMAC_MOV);
    single_valid_e1 = arith_e1 & ~ctrl_e1.fmt;
    half_valid_e1   = arith_e1 & ctrl_e1.fmt;

    stage_e1.valid  = valid_e1;
    stage_e1.fmt    = ctrl_e1.fmt;
    stage_e1.move   = valid_e1 & (ctrl_e1.func == CMAC_MOV);
  end

  logic   [   VDATA_W-1:0]             single_result_e7;
  flags_t                              single_flags_e7;
  logic   [HALF_ELEMS-1:0][HALF_W-1:0] half_result_e7;
  flags_t [HALF_ELEMS-1:0]             half_flags_e7;

  ils_cmac_elem #(
    .FMT(1'b0)
  ) u_elem_single (
    .clk                (clk),
    .rst_n              (rst_n),
    .cmac_elem_valid_e1 (single_valid_e1),
    .cmac_elem_func_e1  (ctrl_e1.func),
    .cmac_elem_conj_a_e1(ctrl_e1.conj_a),
    .cmac_elem_conj_c_e1(ctrl_e1.conj_c),
    .cmac_elem_neg_e1   (ctrl_e1.neg),
    .cmac_elem_a_e1     (a_e1),
    .cmac_elem_c_e1     (c_e1),
    .cmac_elem_acc_e1   (acc_e1),
    .elem_cmac_result_e7(single_result_e7),
    .elem_cmac_flags_e7 (single_flags_e7)
  );

  for (genvar elem = 0; elem < HALF_ELEMS; elem++) begin : g_half
    ils_cmac_elem #(
      .FMT(1'b1)
    ) u_elem_half (
      .clk                (clk),
      .rst_n              (rst_n),
      .cmac_elem_valid_e1 (half_valid_e1),
      .cmac_elem_func_e1  (ctrl_e1.func),
      .cmac_elem_conj_a_e1(ctrl_e1.conj_a),
      .cmac_elem_conj_c_e1(ctrl_e1.conj_c),
      .cmac_elem_neg_e1   (ctrl_e1.neg),
      .cmac_elem_a_e1     (a_e1[elem*HALF_W+:HALF_W]),
      .cmac_elem_c_e1     (c_e1[elem*HALF_W+:HALF_W]),
      .cmac_elem_acc_e1   (acc_e1[elem*HALF_W+:HALF_W]),
      .elem_cmac_result_e7(half_result_e7[elem]),
      .elem_cmac_flags_e7 (half_flags_e7[elem])
    );
  end

  // ===========================================================================
  // Control and move pipeline
  // ===========================================================================

  // Moves skip the FMAs and carry the raw operand to the result stage
  stage_ctrl_t               stage_q    [2:LAST_STAGE];
  logic        [VDATA_W-1:0] move_data_q[2:LAST_STAGE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 2; stage <= LAST_STAGE; stage++) begin
        stage_q[stage] <= '0;
      end
    end else begin
      stage_q[2] <= stage_e1;
      for (int stage = 3; stage <= LAST_STAGE; stage++) begin
        stage_q[stage] <= stage_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_e1.move) begin
      move_data_q[2] <= a_e1;
    end
    for (int stage = 3; stage <= LAST_STAGE; stage++) begin
      if (stage_q[stage-1].move) begin
        move_data_q[stage] <= move_data_q[stage-1];
      end
    end
  end

  // ===========================================================================
  // Result register
  // ===========================================================================

  stage_ctrl_t               stage_e7;
  logic        [VDATA_W-1:0] result_e7;
  flags_t                    flags_e7;

  always_comb begin
    stage_e7 = stage_q[LAST_STAGE];
    if (stage_e7.move) begin
      result_e7 = move_data_q[LAST_STAGE];
      flags_e7  = '0;
    end else if (stage_e7.fmt) begin
      result_e7 = half_result_e7;
      flags_e7  = '0;
      for (int elem = 0; elem < HALF_ELEMS; elem++) begin
        flags_e7 = flags_e7 | half_flags_e7[elem];
      end
    end else begin
      result_e7 = single_result_e7;
      flags_e7  = single_flags_e7;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmac_lane_valid_w <= 1'b0;
    end else begin
      cmac_lane_valid_w <= stage_e7.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_e7.valid) begin
      cmac_lane_result_w <= result_e7;
      cmac_lane_flags_w  <= flags_e7;
    end
  end

endmodule
