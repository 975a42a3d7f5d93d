// =============================================================================
// ils_tb_monitor.sv : Bound monitors and port checkers of the testbench
// =============================================================================

// ---------------------------------------------------------------------------
// Lane results, flags and memory port
// ---------------------------------------------------------------------------

module ils_tb_lane_monitor
  import ils_pkg::*;
#(
  parameter int unsigned ROW_W = 8
) (
  input logic                  clk,
  input logic                  rst_n,
  input logic [LANE_IDX_W-1:0] lane_index,

  // register file write ports
  input logic               vrf_ls_we,
  input logic [ VREG_W-1:0] vrf_ls_waddr,
  input logic [VDATA_W-1:0] vrf_ls_wdata,
  input logic               vrf_slot0_we,
  input logic [ VREG_W-1:0] vrf_slot0_waddr,
  input logic [VDATA_W-1:0] vrf_slot0_wdata,
  input logic               vrf_slot1_we,
  input logic [ VREG_W-1:0] vrf_slot1_waddr,
  input logic [VDATA_W-1:0] vrf_slot1_wdata,

  // accumulator write ports
  input logic               acc_slot0_we,
  input logic [  ACC_W-1:0] acc_slot0_index,
  input logic [VDATA_W-1:0] acc_slot0_wdata,
  input logic               acc_slot1_we,
  input logic [  ACC_W-1:0] acc_slot1_index,
  input logic [VDATA_W-1:0] acc_slot1_wdata,

  // flag contributions
  input logic   flags_slot0_valid,
  input flags_t flags_slot0,
  input logic   flags_slot1_valid,
  input flags_t flags_slot1,

  // data memory core port
  input logic                  dmem_req,
  input logic                  dmem_we,
  input logic [     ROW_W-1:0] dmem_row,
  input logic [SUB_BANK_W-1:0] dmem_sub,
  input logic [           1:0] dmem_mask,
  input logic [   VDATA_W-1:0] dmem_data
);

  import ils_tb_pkg::*;

  logic [ROW_W+SUB_BANK_W:0] dmem_addr32;

  assign dmem_addr32 = {dmem_row, dmem_sub, dmem_mask == 2'b10};

  // event capture
  always @(posedge clk) begin
    if (rst_n) begin
      if (vrf_ls_we)
        ils_monitor_hub::record_write(lane_index, SOURCE_LOAD_STORE, ils_model_pkg::DST_VREG,
                                      vrf_ls_waddr, vrf_ls_wdata);
      if (vrf_slot0_we)
        ils_monitor_hub::record_write(lane_index, SOURCE_SLOT0, ils_model_pkg::DST_VREG,
                                      vrf_slot0_waddr, vrf_slot0_wdata);
      if (vrf_slot1_we)
        ils_monitor_hub::record_write(lane_index, SOURCE_SLOT1, ils_model_pkg::DST_VREG,
                                      vrf_slot1_waddr, vrf_slot1_wdata);
      if (acc_slot0_we)
        ils_monitor_hub::record_write(lane_index, SOURCE_SLOT0, ils_model_pkg::DST_ACC0,
                                      acc_slot0_index, acc_slot0_wdata);
      if (acc_slot1_we)
        ils_monitor_hub::record_write(lane_index, SOURCE_SLOT1, ils_model_pkg::DST_ACC1,
                                      acc_slot1_index, acc_slot1_wdata);
      if (flags_slot0_valid) ils_monitor_hub::record_flags(lane_index, 0, flags_slot0);
      if (flags_slot1_valid) ils_monitor_hub::record_flags(lane_index, 1, flags_slot1);
      if (dmem_req)
        ils_monitor_hub::record_memory(lane_index, dmem_we, dmem_addr32, dmem_mask, dmem_data);
    end
  end

  // Writes to one register land in different cycles.
  a_vrf_ls_slot0_distinct :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    vrf_ls_we && vrf_slot0_we |-> vrf_ls_waddr != vrf_slot0_waddr
  )
  else
    ils_tb_log::error($sformatf(
                      "lane %0d: v%0d written by two ports at once", lane_index, vrf_ls_waddr));

  a_vrf_ls_slot1_distinct :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    vrf_ls_we && vrf_slot1_we |-> vrf_ls_waddr != vrf_slot1_waddr
  )
  else
    ils_tb_log::error($sformatf(
                      "lane %0d: v%0d written by two ports at once", lane_index, vrf_ls_waddr));

  a_vrf_slot0_slot1_distinct :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    vrf_slot0_we && vrf_slot1_we |-> vrf_slot0_waddr != vrf_slot1_waddr
  )
  else
    ils_tb_log::error($sformatf(
                      "lane %0d: v%0d written by two ports at once", lane_index, vrf_slot0_waddr));

  a_store_mask :
  assert property (@(posedge clk) disable iff (!rst_n) dmem_req && dmem_we |-> dmem_mask != 2'b00)
  else ils_tb_log::error($sformatf("lane %0d: store with no half enabled", lane_index));

endmodule

// ---------------------------------------------------------------------------
// Issue stream
// ---------------------------------------------------------------------------

module ils_tb_issue_monitor
  import ils_pkg::*;
(
  input logic            clk,
  input logic            rst_n,
  input logic            issued,
  input logic [PC_W-1:0] pc
);

  import ils_tb_pkg::*;

  always @(posedge clk) begin
    if (rst_n && issued) ils_monitor_hub::record_issue(pc);
  end

endmodule

// ---------------------------------------------------------------------------
// Host port rules
// ---------------------------------------------------------------------------

module ils_tb_host_checker
  import ils_pkg::*;
#(
  parameter int unsigned AXI_DATA_W = 512
) (
  input logic clk,
  input logic rst_n,

  input logic                  s_axi_awready,
  input logic                  s_axi_wready,
  input logic [  AXI_ID_W-1:0] s_axi_bid,
  input logic [           1:0] s_axi_bresp,
  input logic                  s_axi_bvalid,
  input logic                  s_axi_bready,
  input logic                  s_axi_arready,
  input logic [  AXI_ID_W-1:0] s_axi_rid,
  input logic [AXI_DATA_W-1:0] s_axi_rdata,
  input logic [           1:0] s_axi_rresp,
  input logic                  s_axi_rlast,
  input logic                  s_axi_rvalid,
  input logic                  s_axi_rready,

  input logic                   s_axil_awready,
  input logic                   s_axil_wready,
  input logic [            1:0] s_axil_bresp,
  input logic                   s_axil_bvalid,
  input logic                   s_axil_bready,
  input logic                   s_axil_arready,
  input logic [AXIL_DATA_W-1:0] s_axil_rdata,
  input logic [            1:0] s_axil_rresp,
  input logic                   s_axil_rvalid,
  input logic                   s_axil_rready
);

  // quiet in reset
  logic [9:0] host_handshake;

  assign host_handshake = {
    s_axi_awready,
    s_axi_wready,
    s_axi_bvalid,
    s_axi_arready,
    s_axi_rvalid,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid
  };

  // The first edge is left out. Flops whose reset net starts low in a
  // two-state simulation see no falling edge and clear only at that edge.
  always @(posedge clk) begin
    if (!rst_n && ils_tb_pkg::ils_monitor_hub::cycle >= 1 && host_handshake != '0)
      ils_tb_pkg::ils_tb_log::error($sformatf(
                                    {
                                      "host port ready or valid high in reset",
                                      " (AXI4 aw w b ar r, AXI4-Lite aw w b ar r: %b)"
                                    },
                                    host_handshake
                                    ));
  end

  // ready in the first cycle after reset
  // A reset leaves both ports idle, because transactions outstanding at reset
  // are lost. This copy of the two-stage reset synchronizer has one more
  // stage, which is high in the first cycle after the synchronized reset ends.
  localparam int unsigned RELEASE_STAGES = 3;

  logic [RELEASE_STAGES-1:0] release_q;
  logic                      first_cycle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= '0;
    end else begin
      release_q <= {release_q[RELEASE_STAGES-2:0], 1'b1};
    end
  end

  assign first_cycle = release_q[RELEASE_STAGES-2] && !release_q[RELEASE_STAGES-1];

  a_axi_ready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    first_cycle |-> s_axi_awready && s_axi_wready && s_axi_arready)
  else
    ils_tb_pkg::ils_tb_log::error($sformatf(
                                  "AXI4 not ready in the first cycle after reset (aw w ar: %b)",
                                  {
                                    $sampled(s_axi_awready),
                                    $sampled(s_axi_wready),
                                    $sampled(s_axi_arready)
                                  }
                                  ));

  a_axil_ready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    first_cycle |-> s_axil_awready && s_axil_wready && s_axil_arready)
  else
    ils_tb_pkg::ils_tb_log::error($sformatf(
                                  "AXI4-Lite not ready in the first cycle after reset (aw w ar: %b)",
                                  {
                                    $sampled(s_axil_awready),
                                    $sampled(s_axil_wready),
                                    $sampled(s_axil_arready)
                                  }
                                  ));

  // responses held until taken
  a_axi_b_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
    s_axi_bid
  ) && $stable(
    s_axi_bresp
  ))
  else ils_tb_pkg::ils_tb_log::error("AXI4 B changed before BREADY");

  a_axi_r_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
    s_axi_rid
  ) && $stable(
    s_axi_rdata
  ) && $stable(
    s_axi_rresp
  ) && $stable(
    s_axi_rlast
  ))
  else ils_tb_pkg::ils_tb_log::error("AXI4 R changed before RREADY");

  a_axil_b_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
    s_axil_bresp
  ))
  else ils_tb_pkg::ils_tb_log::error("AXI4-Lite B changed before BREADY");

  a_axil_r_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
    s_axil_rdata
  ) && $stable(
    s_axil_rresp
  ))
  else ils_tb_pkg::ils_tb_log::error("AXI4-Lite R changed before RREADY");

endmodule
