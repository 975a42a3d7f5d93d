// =============================================================================
// ils_tb_top.sv : Top-level testbench with the core and its monitors
// =============================================================================

`timescale 1ns / 1ps

module ils_tb_top;

  import ils_pkg::*;
  import ils_tb_pkg::*;

  localparam realtime HALF_PERIOD = 1.25ns;

  logic clk;
  logic rst_n;
  logic irq;

  // ===========================================================================
  // Clock and interfaces
  // ===========================================================================

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // cycle numbers for the monitors move between rising edges
  always @(negedge clk) ils_monitor_hub::tick();

  ils_tb_reset_if u_reset_if (.clk(clk));

  assign rst_n = u_reset_if.rst_n;

  ils_axi_if #(
    .DATA_W(TB_AXI_DATA_W)
  ) u_axi_if (
    .clk  (clk),
    .rst_n(rst_n)
  );

  ils_axil_if u_axil_if (
    .clk  (clk),
    .rst_n(rst_n)
  );

  assign u_axil_if.irq = irq;

  // ===========================================================================
  // Core
  // ===========================================================================

  ils_vdsp #(
    .LANES     (TB_LANES),
    .DMEM_WORDS(TB_DMEM_WORDS),
    .AXI_DATA_W(TB_AXI_DATA_W),
    .DMEM_MACRO(TB_DMEM_MACRO)
  ) u_dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axi_awid    (u_axi_if.awid),
    .s_axi_awaddr  (u_axi_if.awaddr),
    .s_axi_awlen   (u_axi_if.awlen),
    .s_axi_awsize  (u_axi_if.awsize),
    .s_axi_awburst (u_axi_if.awburst),
    .s_axi_awvalid (u_axi_if.awvalid),
    .s_axi_awready (u_axi_if.awready),
    .s_axi_wdata   (u_axi_if.wdata),
    .s_axi_wstrb   (u_axi_if.wstrb),
    .s_axi_wlast   (u_axi_if.wlast),
    .s_axi_wvalid  (u_axi_if.wvalid),
    .s_axi_wready  (u_axi_if.wready),
    .s_axi_bid     (u_axi_if.bid),
    .s_axi_bresp   (u_axi_if.bresp),
    .s_axi_bvalid  (u_axi_if.bvalid),
    .s_axi_bready  (u_axi_if.bready),
    .s_axi_arid    (u_axi_if.arid),
    .s_axi_araddr  (u_axi_if.araddr),
    .s_axi_arlen   (u_axi_if.arlen),
    .s_axi_arsize  (u_axi_if.arsize),
    .s_axi_arburst (u_axi_if.arburst),
    .s_axi_arvalid (u_axi_if.arvalid),
    .s_axi_arready (u_axi_if.arready),
    .s_axi_rid     (u_axi_if.rid),
    .s_axi_rdata   (u_axi_if.rdata),
    .s_axi_rresp   (u_axi_if.rresp),
    .s_axi_rlast   (u_axi_if.rlast),
    .s_axi_rvalid  (u_axi_if.rvalid),
    .s_axi_rready  (u_axi_if.rready),
    .s_axil_awaddr (u_axil_if.awaddr),
    .s_axil_awvalid(u_axil_if.awvalid),
    .s_axil_awready(u_axil_if.awready),
    .s_axil_wdata  (u_axil_if.wdata),
    .s_axil_wstrb  (u_axil_if.wstrb),
    .s_axil_wvalid (u_axil_if.wvalid),
    .s_axil_wready (u_axil_if.wready),
    .s_axil_bresp  (u_axil_if.bresp),
    .s_axil_bvalid (u_axil_if.bvalid),
    .s_axil_bready (u_axil_if.bready),
    .s_axil_araddr (u_axil_if.araddr),
    .s_axil_arvalid(u_axil_if.arvalid),
    .s_axil_arready(u_axil_if.arready),
    .s_axil_rdata  (u_axil_if.rdata),
    .s_axil_rresp  (u_axil_if.rresp),
    .s_axil_rvalid (u_axil_if.rvalid),
    .s_axil_rready (u_axil_if.rready),
    .irq           (irq)
  );

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin
    string            test_name;
    bit        [63:0] seed;
    ils_tb_env        env;
    // a falling reset edge before the first clock, as at power-on
    u_reset_if.rst_n = 1'b1;
    #(HALF_PERIOD / 4);
    u_reset_if.rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    env = new(u_axi_if, u_axil_if, u_reset_if, seed);
    run_test(test_name, seed, env);
    $finish;
  end

endmodule

// =============================================================================
// Monitor binds
// =============================================================================

bind ils_lane ils_tb_lane_monitor #(
  .ROW_W(ils_tb_pkg::TB_ROW_W)
) u_tb_lane_monitor (
  .clk              (ils_tb_top.clk),
  .rst_n            (ils_tb_top.rst_n),
  .lane_index       (lane_index),
  .vrf_ls_we        (lane_vrf_we_w[0]),
  .vrf_ls_waddr     (lane_vrf_waddr_w[0]),
  .vrf_ls_wdata     (lane_vrf_wdata_w[0]),
  .vrf_slot0_we     (lane_vrf_we_w[1]),
  .vrf_slot0_waddr  (lane_vrf_waddr_w[1]),
  .vrf_slot0_wdata  (lane_vrf_wdata_w[1]),
  .vrf_slot1_we     (lane_vrf_we_w[2]),
  .vrf_slot1_waddr  (lane_vrf_waddr_w[2]),
  .vrf_slot1_wdata  (lane_vrf_wdata_w[2]),
  .acc_slot0_we     (slot_acc_we_w[0]),
  .acc_slot0_index  (slot_acc_idx_w[0]),
  .acc_slot0_wdata  (slot_result_w[0]),
  .acc_slot1_we     (slot_acc_we_w[1]),
  .acc_slot1_index  (slot_acc_idx_w[1]),
  .acc_slot1_wdata  (slot_result_w[1]),
  .flags_slot0_valid(cmac_lane_valid_w[0]),
  .flags_slot0      (cmac_lane_flags_w[0]),
  .flags_slot1_valid(slot1_wb_q[0].valid),
  .flags_slot1      (slot1_flags_w),
  .dmem_req         (lsu_dmem_req_m),
  .dmem_we          (lsu_dmem_we_m),
  .dmem_row         (lsu_dmem_row_m),
  .dmem_sub         (lsu_dmem_sub_m),
  .dmem_mask        (lsu_dmem_mask_m),
  .dmem_data        (lsu_dmem_data_m)
);

bind ils_issue ils_tb_issue_monitor u_tb_issue_monitor (
  .clk   (ils_tb_top.clk),
  .rst_n (ils_tb_top.rst_n),
  .issued(issue_debug_issued),
  .pc    (issue_debug_head_pc)
);

bind ils_vdsp ils_tb_host_checker #(
  .AXI_DATA_W(AXI_DATA_W)
) u_tb_host_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .s_axi_awready (s_axi_awready),
  .s_axi_wready  (s_axi_wready),
  .s_axi_bid     (s_axi_bid),
  .s_axi_bresp   (s_axi_bresp),
  .s_axi_bvalid  (s_axi_bvalid),
  .s_axi_bready  (s_axi_bready),
  .s_axi_arready (s_axi_arready),
  .s_axi_rid     (s_axi_rid),
  .s_axi_rdata   (s_axi_rdata),
  .s_axi_rresp   (s_axi_rresp),
  .s_axi_rlast   (s_axi_rlast),
  .s_axi_rvalid  (s_axi_rvalid),
  .s_axi_rready  (s_axi_rready),
  .s_axil_awready(s_axil_awready),
  .s_axil_wready (s_axil_wready),
  .s_axil_bresp  (s_axil_bresp),
  .s_axil_bvalid (s_axil_bvalid),
  .s_axil_bready (s_axil_bready),
  .s_axil_arready(s_axil_arready),
  .s_axil_rdata  (s_axil_rdata),
  .s_axil_rresp  (s_axil_rresp),
  .s_axil_rvalid (s_axil_rvalid),
  .s_axil_rready (s_axil_rready)
);
