// =============================================================================
// ils_scoreboard.sv : Result landing scoreboard and forwarding selects
// =============================================================================

module ils_scoreboard
  import ils_pkg::*;
  import ils_issue_pkg::*;
(
  input  logic                      clk,
  input  logic                      rst_n,
  input  logic                      issue_sb_clear_i,
  input  logic                      issue_sb_fire_i,
  input  hazard_dec_t               issue_sb_hazard_i,
  input  logic                      issue_sb_src_read_i,
  input  logic         [VREG_W-1:0] issue_sb_src_i,
  input  operand_dec_t [       1:0] issue_sb_operand_i,
  output logic                      sb_issue_operand_stall_i,
  output logic                      sb_issue_order_stall_i,
  output fwd_e                      sb_issue_src_fwd_i,
  output logic                      sb_issue_lofs_fwd_i,
  output fwd_e         [       1:0] sb_issue_a_fwd_i,
  output fwd_e         [       1:0] sb_issue_c_fwd_i,
  output logic         [       1:0] sb_issue_acc_fwd_i,
  output logic                      sb_issue_busy
);

  // Every register keeps a thermometer of the cycles until its newest write
  // lands. Bit 1 means in flight, bit 0 alone means forwardable this cycle.
  localparam int unsigned OFFSET_INFLIGHT = 1;

  land_t       [VREG_N-1:0]            vreg_land_q;
  fwd_e        [VREG_N-1:0]            vreg_path_q;
  land_t       [       1:0][ACC_N-1:0] acc_land_q;
  land_t                               lofs_land_q;
  land_t                               c1_taken_q;
  logic        [BUSY_W-1:0]            busy_q;

  hazard_dec_t                         hazard;

  assign hazard = issue_sb_hazard_i;

  // ===========================================================================
  // Landing state per register
  // ===========================================================================

  logic [VREG_N-1:0]            vreg_inflight;
  logic [VREG_N-1:0]            vreg_ready;
  logic [VREG_N-1:0]            vreg_after_ls;
  logic [VREG_N-1:0]            vreg_after_c0;
  logic [VREG_N-1:0]            vreg_after_c1;
  logic [       1:0][ACC_N-1:0] acc_inflight;
  logic [       1:0][ACC_N-1:0] acc_ready;
  logic [       1:0][ACC_N-1:0] acc_after;

  // A new write with latency L is too early when the newest landing is L
  // or more cycles away, which is bit L of the thermometer.
  always_comb begin
    for (int unsigned vreg = 0; vreg < VREG_N; vreg++) begin
      vreg_inflight[vreg] = vreg_land_q[vreg][OFFSET_INFLIGHT];
      vreg_ready[vreg]    = vreg_land_q[vreg][0] && !vreg_land_q[vreg][OFFSET_INFLIGHT];
      vreg_after_ls[vreg] = vreg_land_q[vreg][LAT_LS];
      vreg_after_c0[vreg] = vreg_land_q[vreg][LAT_CMAC];
      vreg_after_c1[vreg] = |({1'b0, vreg_land_q[vreg]} & hazard.c1_land);
    end
    for (int slot = 0; slot < 2; slot++) begin
      for (int unsigned acc = 0; acc < ACC_N; acc++) begin
        acc_inflight[slot][acc] = acc_land_q[slot][acc][OFFSET_INFLIGHT];
        acc_ready[slot][acc] = acc_land_q[slot][acc][0] && !acc_land_q[slot][acc][OFFSET_INFLIGHT];
      end
    end
    for (int unsigned acc = 0; acc < ACC_N; acc++) begin
      acc_after[0][acc] = acc_land_q[0][acc][LAT_CMAC];
      acc_after[1][acc] = |({1'b0, acc_land_q[1][acc]} & hazard.c1_land);
    end
  end

  // ===========================================================================
  // Stall terms
  // ===========================================================================

  logic operand_vreg;
  logic operand_acc;
  logic operand_lofs;
  logic order_vreg;
  logic order_acc;
  logic order_lofs;
  logic order_c1_path;

  assign operand_vreg = |(hazard.vreg_read & vreg_inflight);
  assign operand_acc = |(hazard.acc_read & acc_inflight);
  assign operand_lofs = hazard.lofs_read && lofs_land_q[OFFSET_INFLIGHT];

  assign order_vreg    = |(hazard.vreg_write_ls & vreg_after_ls)
                      || |(hazard.vreg_write_c0 & vreg_after_c0)
                      || |(hazard.vreg_write_c1 & vreg_after_c1);
  assign order_acc = |(hazard.acc_write & acc_after);
  assign order_lofs = hazard.lofs_write && lofs_land_q[LAT_LS];
  assign order_c1_path = |({1'b0, c1_taken_q} & hazard.c1_land);

  assign sb_issue_operand_stall_i = operand_vreg || operand_acc || operand_lofs;
  assign sb_issue_order_stall_i = order_vreg || order_acc || order_lofs || order_c1_path;

  // ===========================================================================
  // Forwarding selects
  // ===========================================================================

  function automatic fwd_e vreg_fwd(logic read, logic [VREG_W-1:0] vreg, logic [VREG_N-1:0] ready,
                                    fwd_e [VREG_N-1:0] path);
    return (read && ready[vreg]) ? path[vreg] : FWD_RF;
  endfunction

  always_comb begin
    sb_issue_src_fwd_i  = vreg_fwd(issue_sb_src_read_i, issue_sb_src_i, vreg_ready, vreg_path_q);
    sb_issue_lofs_fwd_i = hazard.lofs_read && lofs_land_q[0];
    for (int slot = 0; slot < 2; slot++) begin
      operand_dec_t operand;
      operand = issue_sb_operand_i[slot];
      if (operand.a_acc_read) begin
        sb_issue_a_fwd_i[slot] = acc_ready[slot][operand.a[ACC_W-1:0]]
                               ? (slot == 0 ? FWD_C0 : FWD_C1) : FWD_RF;
      end else begin
        sb_issue_a_fwd_i[slot] = vreg_fwd(operand.a_read, operand.a, vreg_ready, vreg_path_q);
      end
      sb_issue_c_fwd_i[slot]   = vreg_fwd(operand.c_read, operand.c, vreg_ready, vreg_path_q);
      sb_issue_acc_fwd_i[slot] = operand.acc_read && acc_ready[slot][operand.acc];
    end
  end

  // ===========================================================================
  // State update
  // ===========================================================================

  // A write is only accepted when it lands after the newest one, so its
  // thermometer covers the shifted old one.
  localparam land_t LS_PENDING = land_pending(LAT_LS);
  localparam land_t CMAC_PENDING = land_pending(LAT_CMAC);

  function automatic land_t land_next(land_t land, logic write, land_t pending);
    return (land >> 1) | (write ? pending : '0);
  endfunction

  logic [VREG_N-1:0] write_ls;
  logic [VREG_N-1:0] write_c0;
  logic [VREG_N-1:0] write_c1;

  assign write_ls = issue_sb_fire_i ? hazard.vreg_write_ls : '0;
  assign write_c0 = issue_sb_fire_i ? hazard.vreg_write_c0 : '0;
  assign write_c1 = issue_sb_fire_i ? hazard.vreg_write_c1 : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vreg_land_q <= '0;
      acc_land_q  <= '0;
      lofs_land_q <= '0;
      c1_taken_q  <= '0;
      busy_q      <= '0;
      for (int unsigned vreg = 0; vreg < VREG_N; vreg++) begin
        vreg_path_q[vreg] <= FWD_RF;
      end
    end else begin
      for (int unsigned vreg = 0; vreg < VREG_N; vreg++) begin
        if (write_ls[vreg]) begin
          vreg_land_q[vreg] <= land_next(vreg_land_q[vreg], 1'b1, LS_PENDING);
          vreg_path_q[vreg] <= FWD_LS;
        end else if (write_c0[vreg]) begin
          vreg_land_q[vreg] <= land_next(vreg_land_q[vreg], 1'b1, CMAC_PENDING);
          vreg_path_q[vreg] <= FWD_C0;
        end else if (write_c1[vreg]) begin
          vreg_land_q[vreg] <= land_next(vreg_land_q[vreg], 1'b1, hazard.c1_pending);
          vreg_path_q[vreg] <= FWD_C1;
        end else begin
          vreg_land_q[vreg] <= land_next(vreg_land_q[vreg], 1'b0, '0);
        end
      end

      for (int unsigned acc = 0; acc < ACC_N; acc++) begin
        acc_land_q[0][acc] <= land_next(
          acc_land_q[0][acc], issue_sb_fire_i && hazard.acc_write[0][acc], CMAC_PENDING
        );
        acc_land_q[1][acc] <= land_next(
          acc_land_q[1][acc], issue_sb_fire_i && hazard.acc_write[1][acc], hazard.c1_pending
        );
      end

      if (issue_sb_clear_i) begin
        lofs_land_q <= '0;
      end else begin
        lofs_land_q <= land_next(lofs_land_q, issue_sb_fire_i && hazard.lofs_write, LS_PENDING);
      end

      c1_taken_q <= (c1_taken_q >> 1)
                  | (issue_sb_fire_i && hazard.c1_result ? hazard.c1_land[LAND_W-1:1] : '0);
      busy_q <= (busy_q >> 1) | (issue_sb_fire_i ? hazard.busy_span : '0);
    end
  end

  assign sb_issue_busy = |busy_q;

endmodule
