// =============================================================================
// ils_lane.sv : One vector lane with its registers, units and memory
// =============================================================================

module ils_lane
  import ils_pkg::*;
#(
  parameter  int unsigned DMEM_WORDS = 1024,
  parameter  bit          DMEM_MACRO = 1'b1,
  localparam int unsigned ROW_W      = $clog2(DMEM_WORDS / SUB_BANKS)
) (
  input logic                       clk,
  input logic                       rst_n,
  input lane_rst_t                  unit_rst_n,
  input logic      [LANE_IDX_W-1:0] lane_index,

  // distribution stage
  input dist_t issue_lane_dist_x,
  input logic  debug_lane_clear,

  // permute unit
  output logic   [VDATA_W-1:0] lane_perm_operand_r,
  input  logic                 perm_lane_valid_w,
  input  logic   [VDATA_W-1:0] perm_lane_result_w,
  input  flags_t               perm_lane_flags_w,

  // host access to the sub-banks
  output logic [ SUB_BANKS-1:0] lane_arb_core_use_a,
  input  logic [     ROW_W-1:0] arb_lane_wr_row_m,
  input  logic [SUB_BANK_W-1:0] arb_lane_wr_sub_m,
  input  logic [           1:0] arb_lane_wr_mask_m,
  input  logic [   VDATA_W-1:0] arb_lane_wr_data_m,
  input  logic [     ROW_W-1:0] arb_lane_rd_row_m,
  input  logic [SUB_BANK_W-1:0] arb_lane_rd_sub_m,
  input  logic                  arb_lane_rd_req_m,
  output logic [   VDATA_W-1:0] lane_arb_rd_data_d,

  // flag contributions
  output flags_t lane_csr_flags_w
);

  localparam int unsigned READ_PORTS = 5;
  localparam int unsigned WRITE_PORTS = 3;

  localparam int unsigned RP_LS = 0;
  localparam int unsigned RP_A0 = 1;
  localparam int unsigned RP_C0 = 2;
  localparam int unsigned RP_A1 = 3;
  localparam int unsigned RP_C1 = 4;

  localparam int unsigned WP_LS = 0;
  localparam int unsigned WP_C0 = 1;
  localparam int unsigned WP_C1 = 2;

  typedef enum logic [1:0] {
    SRC_CMAC = 2'd0,
    SRC_SFU  = 2'd1,
    SRC_PERM = 2'd2
  } wb_src_e;

  typedef struct packed {
    logic              valid;
    logic              dst_acc;
    logic [VREG_W-1:0] dst;
    wb_src_e           src;
  } wb_slot_t;

  // ===========================================================================
  // Operand read stage
  // ===========================================================================

  dist_t       dist_r;
  dist_t       dist_payload_q;
  logic        ls_valid_q;
  logic        lofs_valid_q;
  logic  [1:0] cop_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ls_valid_q   <= 1'b0;
      lofs_valid_q <= 1'b0;
      cop_valid_q  <= '0;
    end else begin
      ls_valid_q   <= issue_lane_dist_x.ls.valid;
      lofs_valid_q <= issue_lane_dist_x.lofs.valid;
      cop_valid_q  <= {issue_lane_dist_x.cop[1].valid, issue_lane_dist_x.cop[0].valid};
    end
  end

  // Payload fields carry no state of their own, so they load every cycle.
  always_ff @(posedge clk) begin
    dist_payload_q <= issue_lane_dist_x;
  end

  always_comb begin
    dist_r              = dist_payload_q;
    dist_r.ls.valid     = ls_valid_q;
    dist_r.lofs.valid   = lofs_valid_q;
    dist_r.cop[0].valid = cop_valid_q[0];
    dist_r.cop[1].valid = cop_valid_q[1];
  end

  // ===========================================================================
  // Vector register file
  // ===========================================================================

  logic [ READ_PORTS-1:0][ VREG_W-1:0] lane_vrf_raddr_r;
  fwd_e [ READ_PORTS-1:0]              lane_vrf_rfwd_r;
  logic [ READ_PORTS-1:0][VDATA_W-1:0] vrf_lane_rdata_r;
  logic [WRITE_PORTS-1:0]              lane_vrf_we_w;
  logic [WRITE_PORTS-1:0][ VREG_W-1:0] lane_vrf_waddr_w;
  logic [WRITE_PORTS-1:0][VDATA_W-1:0] lane_vrf_wdata_w;

  always_comb begin
    lane_vrf_raddr_r[RP_LS] = dist_r.ls.src;
    lane_vrf_rfwd_r[RP_LS]  = dist_r.ls.src_fwd;
    lane_vrf_raddr_r[RP_A0] = dist_r.cop[0].a;
    lane_vrf_rfwd_r[RP_A0]  = dist_r.cop[0].a_fwd;
    lane_vrf_raddr_r[RP_C0] = dist_r.cop[0].c;
    lane_vrf_rfwd_r[RP_C0]  = dist_r.cop[0].c_fwd;
    lane_vrf_raddr_r[RP_A1] = dist_r.cop[1].a;
    lane_vrf_rfwd_r[RP_A1]  = dist_r.cop[1].a_fwd;
    lane_vrf_raddr_r[RP_C1] = dist_r.cop[1].c;
    lane_vrf_rfwd_r[RP_C1]  = dist_r.cop[1].c_fwd;
  end

  ils_vrf #(
    .READ_PORTS (READ_PORTS),
    .WRITE_PORTS(WRITE_PORTS)
  ) u_vrf (
    .clk             (clk),
    .lane_vrf_raddr_r(lane_vrf_raddr_r),
    .lane_vrf_rfwd_r (lane_vrf_rfwd_r),
    .vrf_lane_rdata_r(vrf_lane_rdata_r),
    .lane_vrf_we_w   (lane_vrf_we_w),
    .lane_vrf_waddr_w(lane_vrf_waddr_w),
    .lane_vrf_wdata_w(lane_vrf_wdata_w)
  );

  // ===========================================================================
  // Compute slots
  // ===========================================================================

  logic       [1:0][VDATA_W-1:0] slot_result_w;
  logic       [1:0]              slot_acc_we_w;
  logic       [1:0][  ACC_W-1:0] slot_acc_idx_w;
  logic       [1:0][VDATA_W-1:0] acc_lane_a_data_r;
  logic       [1:0][VDATA_W-1:0] acc_lane_m_data_r;
  logic       [1:0][VDATA_W-1:0] slot_a_r;
  logic       [1:0][VDATA_W-1:0] slot_c_r;
  logic       [1:0][VDATA_W-1:0] slot_acc_r;
  logic       [1:0]              cmac_valid_r;
  cmac_ctrl_t [1:0]              cmac_ctrl_r;
  logic       [1:0]              cmac_lane_valid_w;
  logic       [1:0][VDATA_W-1:0] cmac_lane_result_w;
  flags_t     [1:0]              cmac_lane_flags_w;

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot
    // accumulators
    ils_acc u_acc (
      .clk              (clk),
      .lane_acc_a_idx_r (dist_r.cop[slot].a[ACC_W-1:0]),
      .lane_acc_a_fwd_r (dist_r.cop[slot].a_fwd != FWD_RF),
      .acc_lane_a_data_r(acc_lane_a_data_r[slot]),
      .lane_acc_m_idx_r (dist_r.cop[slot].acc),
      .lane_acc_m_fwd_r (dist_r.cop[slot].acc_fwd),
      .acc_lane_m_data_r(acc_lane_m_data_r[slot]),
      .lane_acc_we_w    (slot_acc_we_w[slot]),
      .lane_acc_idx_w   (slot_acc_idx_w[slot]),
      .lane_acc_data_w  (slot_result_w[slot])
    );

    // operands
    always_comb begin
      slot_a_r[slot]   = dist_r.cop[slot].a_acc ? acc_lane_a_data_r[slot]
                                                : vrf_lane_rdata_r[slot == 0 ? RP_A0 : RP_A1];
      slot_c_r[slot] = vrf_lane_rdata_r[slot==0?RP_C0 : RP_C1];
      slot_acc_r[slot] = dist_r.cop[slot].acc_en ? acc_lane_m_data_r[slot] : '0;
    end

    // complex multiply-accumulate
    always_comb begin
      cmac_valid_r[slot]       = dist_r.cop[slot].valid;
      cmac_ctrl_r[slot].fmt    = dist_r.cop[slot].fmt;
      cmac_ctrl_r[slot].conj_a = dist_r.cop[slot].conj_a;
      cmac_ctrl_r[slot].conj_c = dist_r.cop[slot].conj_c;
      cmac_ctrl_r[slot].neg    = dist_r.cop[slot].neg;
      case (dist_r.cop[slot].func)
        CF_MUL: cmac_ctrl_r[slot].func = CMAC_MUL;
        CF_MAC: cmac_ctrl_r[slot].func = CMAC_MAC;
        CF_ADD: cmac_ctrl_r[slot].func = CMAC_ADD;
        CF_SUB: cmac_ctrl_r[slot].func = CMAC_SUB;
        CF_MOV: cmac_ctrl_r[slot].func = CMAC_MOV;
        default: begin
          cmac_ctrl_r[slot].func = CMAC_MOV;
          cmac_valid_r[slot]     = 1'b0;
        end
      endcase
    end

    ils_cmac u_cmac (
      .clk               (clk),
      .rst_n             (unit_rst_n.cmac[slot]),
      .lane_cmac_valid_r (cmac_valid_r[slot]),
      .lane_cmac_ctrl_r  (cmac_ctrl_r[slot]),
      .lane_cmac_a_r     (slot_a_r[slot]),
      .lane_cmac_c_r     (slot_c_r[slot]),
      .lane_cmac_acc_r   (slot_acc_r[slot]),
      .cmac_lane_valid_w (cmac_lane_valid_w[slot]),
      .cmac_lane_result_w(cmac_lane_result_w[slot]),
      .cmac_lane_flags_w (cmac_lane_flags_w[slot])
    );
  end

  // ===========================================================================
  // Special-function unit
  // ===========================================================================

  logic                    sfu_valid_r;
  sfu_ctrl_t               sfu_ctrl_r;
  logic                    sfu_lane_valid_w;
  logic      [VDATA_W-1:0] sfu_lane_result_w;
  flags_t                  sfu_lane_flags_w;

  always_comb begin
    sfu_valid_r     = dist_r.cop[1].valid;
    sfu_ctrl_r.fmt  = dist_r.cop[1].fmt;
    sfu_ctrl_r.elem = dist_r.cop[1].sel[0];
    case (dist_r.cop[1].func)
      CF_RCP:   sfu_ctrl_r.func = SFU_RCP;
      CF_RSQ:   sfu_ctrl_r.func = SFU_RSQ;
      CF_Q2F32: sfu_ctrl_r.func = SFU_Q2F32;
      CF_Q2F16: sfu_ctrl_r.func = SFU_Q2F16;
      CF_F2Q:   sfu_ctrl_r.func = SFU_F2Q;
      default: begin
        sfu_ctrl_r.func = SFU_RCP;
        sfu_valid_r     = 1'b0;
      end
    endcase
  end

  ils_sfu u_sfu (
    .clk              (clk),
    .rst_n            (unit_rst_n.sfu),
    .lane_sfu_valid_r (sfu_valid_r),
    .lane_sfu_ctrl_r  (sfu_ctrl_r),
    .lane_sfu_a_r     (slot_a_r[1]),
    .sfu_lane_valid_w (sfu_lane_valid_w),
    .sfu_lane_result_w(sfu_lane_result_w),
    .sfu_lane_flags_w (sfu_lane_flags_w)
  );

  assign lane_perm_operand_r = slot_a_r[1];

  // ===========================================================================
  // Result write-back
  // ===========================================================================

  // slot 0 has one latency, so a plain delay line carries its destination
  wb_slot_t [LAT_CMAC-1:0] slot0_wb_q;
  wb_slot_t                slot0_wb_d;

  always_comb begin
    slot0_wb_d.valid   = dist_r.cop[0].valid;
    slot0_wb_d.dst_acc = dist_r.cop[0].dst_acc;
    slot0_wb_d.dst     = dist_r.cop[0].dst;
    slot0_wb_d.src     = SRC_CMAC;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot0_wb_q <= '0;
    end else begin
      slot0_wb_q <= {slot0_wb_d, slot0_wb_q[LAT_CMAC-1:1]};
    end
  end

  // Slot 1 mixes three latencies. Each operation enters the schedule at the
  // position of its own write cycle; issue has already kept the positions
  // free, so an insert never lands on a live entry.
  wb_slot_t    [LAT_MAX-1:0] slot1_wb_q;
  wb_slot_t                  slot1_wb_d;
  int unsigned               slot1_latency;

  always_comb begin
    slot1_wb_d.valid   = dist_r.cop[1].valid;
    slot1_wb_d.dst_acc = dist_r.cop[1].dst_acc;
    slot1_wb_d.dst     = dist_r.cop[1].dst;
    case (dist_r.cop[1].func)
      CF_RCP, CF_RSQ, CF_Q2F32, CF_Q2F16, CF_F2Q: slot1_wb_d.src = SRC_SFU;
      CF_BCAST, CF_BFLY, CF_RED:                  slot1_wb_d.src = SRC_PERM;
      default:                                    slot1_wb_d.src = SRC_CMAC;
    endcase
    slot1_latency = cfunc_latency(dist_r.cop[1].func);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot1_wb_q <= '0;
    end else begin
      for (int position = 0; position < LAT_MAX; position++) begin
        if (slot1_wb_d.valid && position == slot1_latency - 1) begin
          slot1_wb_q[position] <= slot1_wb_d;
        end else if (position == LAT_MAX - 1) begin
          slot1_wb_q[position] <= '0;
        end else begin
          slot1_wb_q[position] <= slot1_wb_q[position+1];
        end
      end
    end
  end

  // result select
  flags_t slot1_flags_w;

  always_comb begin
    slot_result_w[0] = cmac_lane_result_w[0];
    case (slot1_wb_q[0].src)
      SRC_SFU: begin
        slot_result_w[1] = sfu_lane_result_w;
        slot1_flags_w    = sfu_lane_valid_w ? sfu_lane_flags_w : '0;
      end
      SRC_PERM: begin
        slot_result_w[1] = perm_lane_result_w;
        slot1_flags_w    = perm_lane_valid_w ? perm_lane_flags_w : '0;
      end
      default: begin
        slot_result_w[1] = cmac_lane_result_w[1];
        slot1_flags_w    = cmac_lane_valid_w[1] ? cmac_lane_flags_w[1] : '0;
      end
    endcase
  end

  // register and accumulator writes
  logic               lsu_lane_we_w;
  logic [ VREG_W-1:0] lsu_lane_waddr_w;
  logic [VDATA_W-1:0] lsu_lane_wdata_w;

  always_comb begin
    lane_vrf_we_w[WP_LS]    = lsu_lane_we_w;
    lane_vrf_waddr_w[WP_LS] = lsu_lane_waddr_w;
    lane_vrf_wdata_w[WP_LS] = lsu_lane_wdata_w;

    lane_vrf_we_w[WP_C0]    = slot0_wb_q[0].valid && !slot0_wb_q[0].dst_acc;
    lane_vrf_waddr_w[WP_C0] = slot0_wb_q[0].dst;
    lane_vrf_wdata_w[WP_C0] = slot_result_w[0];

    lane_vrf_we_w[WP_C1]    = slot1_wb_q[0].valid && !slot1_wb_q[0].dst_acc;
    lane_vrf_waddr_w[WP_C1] = slot1_wb_q[0].dst;
    lane_vrf_wdata_w[WP_C1] = slot_result_w[1];

    slot_acc_we_w[0]        = slot0_wb_q[0].valid && slot0_wb_q[0].dst_acc;
    slot_acc_idx_w[0]       = slot0_wb_q[0].dst[ACC_W-1:0];
    slot_acc_we_w[1]        = slot1_wb_q[0].valid && slot1_wb_q[0].dst_acc;
    slot_acc_idx_w[1]       = slot1_wb_q[0].dst[ACC_W-1:0];
  end

  // flag contribution of this cycle
  assign lane_csr_flags_w = (cmac_lane_valid_w[0] ? cmac_lane_flags_w[0] : '0) | slot1_flags_w;

  // ===========================================================================
  // Load-store datapath and data memory
  // ===========================================================================

  logic                  lsu_dmem_req_m;
  logic                  lsu_dmem_we_m;
  logic [     ROW_W-1:0] lsu_dmem_row_m;
  logic [SUB_BANK_W-1:0] lsu_dmem_sub_m;
  logic [           1:0] lsu_dmem_mask_m;
  logic [   VDATA_W-1:0] lsu_dmem_data_m;
  logic [   VDATA_W-1:0] dmem_lsu_data_d;

  ils_lsu #(
    .DMEM_WORDS(DMEM_WORDS)
  ) u_lsu (
    .clk               (clk),
    .rst_n             (unit_rst_n.lsu),
    .lane_index        (lane_index),
    .lane_lsu_clear    (debug_lane_clear),
    .lane_lsu_op_r     (dist_r.ls),
    .lane_lsu_lofs_r   (dist_r.lofs),
    .lane_lsu_src_r    (vrf_lane_rdata_r[RP_LS]),
    .lsu_arb_core_use_a(lane_arb_core_use_a),
    .lsu_dmem_req_m    (lsu_dmem_req_m),
    .lsu_dmem_we_m     (lsu_dmem_we_m),
    .lsu_dmem_row_m    (lsu_dmem_row_m),
    .lsu_dmem_sub_m    (lsu_dmem_sub_m),
    .lsu_dmem_mask_m   (lsu_dmem_mask_m),
    .lsu_dmem_data_m   (lsu_dmem_data_m),
    .dmem_lsu_data_d   (dmem_lsu_data_d),
    .lsu_lane_we_w     (lsu_lane_we_w),
    .lsu_lane_waddr_w  (lsu_lane_waddr_w),
    .lsu_lane_wdata_w  (lsu_lane_wdata_w)
  );

  ils_dmem #(
    .DMEM_WORDS(DMEM_WORDS),
    .USE_MACRO (DMEM_MACRO)
  ) u_dmem (
    .clk               (clk),
    .rst_n             (unit_rst_n.dmem),
    .lsu_dmem_req_m    (lsu_dmem_req_m),
    .lsu_dmem_we_m     (lsu_dmem_we_m),
    .lsu_dmem_row_m    (lsu_dmem_row_m),
    .lsu_dmem_sub_m    (lsu_dmem_sub_m),
    .lsu_dmem_mask_m   (lsu_dmem_mask_m),
    .lsu_dmem_data_m   (lsu_dmem_data_m),
    .dmem_lsu_data_d   (dmem_lsu_data_d),
    .arb_dmem_wr_row_m (arb_lane_wr_row_m),
    .arb_dmem_wr_sub_m (arb_lane_wr_sub_m),
    .arb_dmem_wr_mask_m(arb_lane_wr_mask_m),
    .arb_dmem_wr_data_m(arb_lane_wr_data_m),
    .arb_dmem_rd_row_m (arb_lane_rd_row_m),
    .arb_dmem_rd_sub_m (arb_lane_rd_sub_m),
    .arb_dmem_rd_req_m (arb_lane_rd_req_m),
    .dmem_arb_rd_data_d(lane_arb_rd_data_d)
  );

endmodule
