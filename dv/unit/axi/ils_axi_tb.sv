// =============================================================================
// ils_axi_tb.sv : AXI4 slave, sub-bank arbiter and data memory testbench
// =============================================================================

module ils_axi_tb
  import ils_pkg::*;
#(
  parameter int unsigned LANES      = 16,
  parameter int unsigned DMEM_WORDS = 1024,
  parameter int unsigned AXI_DATA_W = 512,
  parameter bit          DMEM_MACRO = 1'b1
);

  localparam int unsigned ROW_W = $clog2(DMEM_WORDS / SUB_BANKS);
  localparam int unsigned ROWS = DMEM_WORDS / SUB_BANKS;
  localparam int unsigned BUS_BYTES = AXI_DATA_W / 8;
  localparam int unsigned BUS_OFS_W = $clog2(BUS_BYTES);
  localparam int unsigned BUNDLES = AXI_DATA_W / BUNDLE_W;
  localparam int unsigned PMEM_BUNDLES = 2048;
  localparam longint unsigned DMEM_BYTES = longint'(LANES) * DMEM_WORDS * 8;
  localparam longint unsigned PMEM_BASE_ADDR = 64'h2_0000;
  localparam longint unsigned PMEM_END_ADDR = 64'h2_8000;
  localparam longint unsigned PAGE_BYTES = 4096;
  localparam int unsigned WAIT_BOUND = 16;

  // ===========================================================================
  // Clock and signals
  // ===========================================================================

  logic clk = 1'b0;

  always #1.25 clk = ~clk;

  ils_axi_tb_if #(
    .LANES     (LANES),
    .DMEM_WORDS(DMEM_WORDS),
    .AXI_DATA_W(AXI_DATA_W)
  ) vif (
    .clk(clk)
  );

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                               slave_arb_wr_valid;
  logic [     ROW_W-1:0]              slave_arb_wr_row;
  logic [SUB_BANK_W-1:0]              slave_arb_wr_sub;
  logic [     LANES-1:0][        1:0] slave_arb_wr_halves;
  logic [     LANES-1:0][VDATA_W-1:0] slave_arb_wr_data;
  logic                               arb_slave_wr_ready;
  logic                               arb_slave_wr_done;
  logic                               slave_arb_rd_valid;
  logic [     ROW_W-1:0]              slave_arb_rd_row;
  logic [SUB_BANK_W-1:0]              slave_arb_rd_sub;
  logic [     LANES-1:0]              slave_arb_rd_lanes;
  logic                               arb_slave_rd_ready;
  logic                               arb_slave_rd_valid;
  logic [     LANES-1:0][VDATA_W-1:0] arb_slave_rd_data;
  logic [     LANES-1:0][VDATA_W-1:0] lane_arb_rd_data_d;

  ils_axi_slave #(
    .LANES     (LANES),
    .DMEM_WORDS(DMEM_WORDS),
    .AXI_DATA_W(AXI_DATA_W)
  ) u_slave (
    .clk                 (clk),
    .rst_n               (vif.rst_n),
    .s_axi_awid          (vif.awid),
    .s_axi_awaddr        (vif.awaddr),
    .s_axi_awlen         (vif.awlen),
    .s_axi_awsize        (vif.awsize),
    .s_axi_awburst       (vif.awburst),
    .s_axi_awvalid       (vif.awvalid),
    .s_axi_awready       (vif.awready),
    .s_axi_wdata         (vif.wdata),
    .s_axi_wstrb         (vif.wstrb),
    .s_axi_wlast         (vif.wlast),
    .s_axi_wvalid        (vif.wvalid),
    .s_axi_wready        (vif.wready),
    .s_axi_bid           (vif.bid),
    .s_axi_bresp         (vif.bresp),
    .s_axi_bvalid        (vif.bvalid),
    .s_axi_bready        (vif.bready),
    .s_axi_arid          (vif.arid),
    .s_axi_araddr        (vif.araddr),
    .s_axi_arlen         (vif.arlen),
    .s_axi_arsize        (vif.arsize),
    .s_axi_arburst       (vif.arburst),
    .s_axi_arvalid       (vif.arvalid),
    .s_axi_arready       (vif.arready),
    .s_axi_rid           (vif.rid),
    .s_axi_rdata         (vif.rdata),
    .s_axi_rresp         (vif.rresp),
    .s_axi_rlast         (vif.rlast),
    .s_axi_rvalid        (vif.rvalid),
    .s_axi_rready        (vif.rready),
    .slave_arb_wr_valid  (slave_arb_wr_valid),
    .slave_arb_wr_row    (slave_arb_wr_row),
    .slave_arb_wr_sub    (slave_arb_wr_sub),
    .slave_arb_wr_halves (slave_arb_wr_halves),
    .slave_arb_wr_data   (slave_arb_wr_data),
    .arb_slave_wr_ready  (arb_slave_wr_ready),
    .arb_slave_wr_done   (arb_slave_wr_done),
    .slave_arb_rd_valid  (slave_arb_rd_valid),
    .slave_arb_rd_row    (slave_arb_rd_row),
    .slave_arb_rd_sub    (slave_arb_rd_sub),
    .slave_arb_rd_lanes  (slave_arb_rd_lanes),
    .arb_slave_rd_ready  (arb_slave_rd_ready),
    .arb_slave_rd_valid  (arb_slave_rd_valid),
    .arb_slave_rd_data   (arb_slave_rd_data),
    .debug_host_pmem_en  (vif.pmem_en),
    .slave_pmem_req      (vif.pmem_req),
    .slave_pmem_we       (vif.pmem_we),
    .slave_pmem_addr     (vif.pmem_addr),
    .slave_pmem_bundle_en(vif.pmem_bundle_en),
    .slave_pmem_wdata    (vif.pmem_wdata),
    .pmem_slave_rdata    (vif.pmem_rdata)
  );

  ils_bank_arb #(
    .LANES     (LANES),
    .DMEM_WORDS(DMEM_WORDS)
  ) u_arb (
    .clk                (clk),
    .rst_n              (vif.rst_n),
    .lane_arb_core_use_a(vif.core_use_a),
    .arb_issue_withhold (vif.issue_withhold),
    .slave_arb_wr_valid (slave_arb_wr_valid),
    .slave_arb_wr_row   (slave_arb_wr_row),
    .slave_arb_wr_sub   (slave_arb_wr_sub),
    .slave_arb_wr_halves(slave_arb_wr_halves),
    .slave_arb_wr_data  (slave_arb_wr_data),
    .arb_slave_wr_ready (arb_slave_wr_ready),
    .arb_slave_wr_done  (arb_slave_wr_done),
    .slave_arb_rd_valid (slave_arb_rd_valid),
    .slave_arb_rd_row   (slave_arb_rd_row),
    .slave_arb_rd_sub   (slave_arb_rd_sub),
    .slave_arb_rd_lanes (slave_arb_rd_lanes),
    .arb_slave_rd_ready (arb_slave_rd_ready),
    .arb_slave_rd_valid (arb_slave_rd_valid),
    .arb_slave_rd_data  (arb_slave_rd_data),
    .arb_lane_wr_row_m  (vif.wr_row_m),
    .arb_lane_wr_sub_m  (vif.wr_sub_m),
    .arb_lane_wr_mask_m (vif.wr_mask_m),
    .arb_lane_wr_data_m (vif.wr_data_m),
    .arb_lane_rd_row_m  (vif.rd_row_m),
    .arb_lane_rd_sub_m  (vif.rd_sub_m),
    .arb_lane_rd_req_m  (vif.rd_req_m),
    .lane_arb_rd_data_d (lane_arb_rd_data_d)
  );

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    ils_dmem #(
      .DMEM_WORDS(DMEM_WORDS),
      .USE_MACRO (DMEM_MACRO)
    ) u_dmem (
      .clk               (clk),
      .rst_n             (vif.rst_n),
      .lsu_dmem_req_m    (vif.core_req_m[lane]),
      .lsu_dmem_we_m     (vif.core_we_m[lane]),
      .lsu_dmem_row_m    (vif.core_row_m[lane]),
      .lsu_dmem_sub_m    (vif.core_sub_m[lane]),
      .lsu_dmem_mask_m   (vif.core_mask_m[lane]),
      .lsu_dmem_data_m   (vif.core_data_m[lane]),
      .dmem_lsu_data_d   (vif.core_data_d[lane]),
      .arb_dmem_wr_row_m (vif.wr_row_m),
      .arb_dmem_wr_sub_m (vif.wr_sub_m),
      .arb_dmem_wr_mask_m(vif.wr_mask_m[lane]),
      .arb_dmem_wr_data_m(vif.wr_data_m[lane]),
      .arb_dmem_rd_row_m (vif.rd_row_m),
      .arb_dmem_rd_sub_m (vif.rd_sub_m),
      .arb_dmem_rd_req_m (vif.rd_req_m[lane]),
      .dmem_arb_rd_data_d(lane_arb_rd_data_d[lane])
    );
  end

  assign vif.wr_beat_valid  = slave_arb_wr_valid;
  assign vif.wr_beat_ready  = arb_slave_wr_ready;
  assign vif.wr_beat_sub    = slave_arb_wr_sub;
  assign vif.wr_beat_halves = slave_arb_wr_halves;
  assign vif.rd_beat_valid  = slave_arb_rd_valid;
  assign vif.rd_beat_ready  = arb_slave_rd_ready;
  assign vif.rd_beat_sub    = slave_arb_rd_sub;
  assign vif.rd_beat_lanes  = slave_arb_rd_lanes;

  // Program memory stand-in. A request is taken while host access is on and
  // reaches the array one cycle later, with read data in the cycle after that.
  logic [  BUNDLE_W-1:0] pmem_array           [PMEM_BUNDLES];
  logic                  pmem_taken = 1'b0;
  logic                  pmem_taken_we;
  logic [      PC_W-1:0] pmem_taken_addr;
  logic [   BUNDLES-1:0] pmem_taken_bundle_en;
  logic [AXI_DATA_W-1:0] pmem_taken_wdata;

  always_ff @(posedge clk) begin
    pmem_taken <= vif.rst_n && vif.pmem_req && vif.pmem_en;
    if (vif.pmem_req) begin
      pmem_taken_we        <= vif.pmem_we;
      pmem_taken_addr      <= vif.pmem_addr;
      pmem_taken_bundle_en <= vif.pmem_bundle_en;
      pmem_taken_wdata     <= vif.pmem_wdata;
    end

    if (pmem_taken) begin
      for (int bundle = 0; bundle < BUNDLES; bundle++) begin
        if (pmem_taken_we && pmem_taken_bundle_en[bundle]) begin
          pmem_array[int'(pmem_taken_addr)+bundle] <= pmem_taken_wdata[BUNDLE_W*bundle+:BUNDLE_W];
        end
        if (!pmem_taken_we) begin
          vif.pmem_rdata[BUNDLE_W*bundle+:BUNDLE_W] <= pmem_array[int'(pmem_taken_addr)+bundle];
        end
      end
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  `include "ils_axi_tb_model.svh"
  `include "ils_axi_tb_memory.svh"
  `include "ils_axi_tb_master.svh"
  `include "ils_axi_tb_core.svh"

  ref_memory     mem;
  memory_monitor monitor;
  axi_master     master;
  core_traffic   core;

  // host beat wait, measured here as well as in the checker
  int unsigned   write_wait;
  int unsigned   read_wait;
  int unsigned   max_wait;

  always @(posedge clk) begin
    if (master != null) begin
      cycle++;
      master.sample();
      monitor.sample_reads();
      core.check_d();
      core.sample_reads();
      monitor.sample_writes();
      core.sample_writes();

      write_wait = (vif.wr_beat_valid && !vif.wr_beat_ready) ? write_wait + 1 : 0;
      read_wait  = (vif.rd_beat_valid && !vif.rd_beat_ready) ? read_wait + 1 : 0;
      if ((write_wait == WAIT_BOUND) || (read_wait == WAIT_BOUND)) begin
        tb_error($sformatf("host beat waited %0d cycles", WAIT_BOUND));
      end
      if (write_wait > max_wait) begin
        max_wait = write_wait;
      end
      if (read_wait > max_wait) begin
        max_wait = read_wait;
      end
    end
  end

  always @(negedge clk) begin
    if (master != null) begin
      master.drive();
      core.drive();
    end
  end

  `include "ils_axi_tb_tests.svh"

endmodule
