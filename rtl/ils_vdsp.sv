// =============================================================================
// ils_vdsp.sv : Ilsan-VDSP core top level
// =============================================================================

module ils_vdsp
  import ils_pkg::*;
#(
  parameter int unsigned LANES      = 16,
  parameter int unsigned DMEM_WORDS = 1024,
  parameter int unsigned AXI_DATA_W = 512,
  parameter bit          DMEM_MACRO = 1'b1
) (
  input logic clk,
  input logic rst_n,

  // AXI4 slave: write address
  input  logic [  AXI_ID_W-1:0] s_axi_awid,
  input  logic [AXI_ADDR_W-1:0] s_axi_awaddr,
  input  logic [           7:0] s_axi_awlen,
  input  logic [           2:0] s_axi_awsize,
  input  logic [           1:0] s_axi_awburst,
  input  logic                  s_axi_awvalid,
  output logic                  s_axi_awready,

  // AXI4 slave: write data
  input  logic [  AXI_DATA_W-1:0] s_axi_wdata,
  input  logic [AXI_DATA_W/8-1:0] s_axi_wstrb,
  input  logic                    s_axi_wlast,
  input  logic                    s_axi_wvalid,
  output logic                    s_axi_wready,

  // AXI4 slave: write response
  output logic [AXI_ID_W-1:0] s_axi_bid,
  output logic [         1:0] s_axi_bresp,
  output logic                s_axi_bvalid,
  input  logic                s_axi_bready,

  // AXI4 slave: read address
  input  logic [  AXI_ID_W-1:0] s_axi_arid,
  input  logic [AXI_ADDR_W-1:0] s_axi_araddr,
  input  logic [           7:0] s_axi_arlen,
  input  logic [           2:0] s_axi_arsize,
  input  logic [           1:0] s_axi_arburst,
  input  logic                  s_axi_arvalid,
  output logic                  s_axi_arready,

  // AXI4 slave: read data
  output logic [  AXI_ID_W-1:0] s_axi_rid,
  output logic [AXI_DATA_W-1:0] s_axi_rdata,
  output logic [           1:0] s_axi_rresp,
  output logic                  s_axi_rlast,
  output logic                  s_axi_rvalid,
  input  logic                  s_axi_rready,

  // AXI4-Lite slave
  input  logic [  AXIL_ADDR_W-1:0] s_axil_awaddr,
  input  logic                     s_axil_awvalid,
  output logic                     s_axil_awready,
  input  logic [  AXIL_DATA_W-1:0] s_axil_wdata,
  input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
  input  logic                     s_axil_wvalid,
  output logic                     s_axil_wready,
  output logic [              1:0] s_axil_bresp,
  output logic                     s_axil_bvalid,
  input  logic                     s_axil_bready,
  input  logic [  AXIL_ADDR_W-1:0] s_axil_araddr,
  input  logic                     s_axil_arvalid,
  output logic                     s_axil_arready,
  output logic [  AXIL_DATA_W-1:0] s_axil_rdata,
  output logic [              1:0] s_axil_rresp,
  output logic                     s_axil_rvalid,
  input  logic                     s_axil_rready,

  // Completion and fault interrupt
  output logic irq
);

  localparam int unsigned ROW_W = $clog2(DMEM_WORDS / SUB_BANKS);

  // ===========================================================================
  // Reset
  // ===========================================================================

  // reset copies, one per unit instance and one for each lane's own flops
  localparam int unsigned RESET_CSR = 0;
  localparam int unsigned RESET_DEBUG = 1;
  localparam int unsigned RESET_PMEM = 2;
  localparam int unsigned RESET_FETCH = 3;
  localparam int unsigned RESET_ISSUE = 4;
  localparam int unsigned RESET_PERMUTE = 5;
  localparam int unsigned RESET_BANK_ARB = 6;
  localparam int unsigned RESET_AXI_SLAVE = 7;
  localparam int unsigned RESET_LANE = 8;
  localparam int unsigned LANE_UNIT_RESETS = $bits(lane_rst_t);
  localparam int unsigned LANE_RESETS = 1 + LANE_UNIT_RESETS;
  localparam int unsigned RESET_COPIES = RESET_LANE + LANES * LANE_RESETS;

  logic [RESET_COPIES-1:0] sync_unit_rst_n;

  ils_rst_sync #(
    .COPIES(RESET_COPIES)
  ) u_rst_sync (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_sync_n(sync_unit_rst_n)
  );

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  // run control
  logic csr_debug_start;
  logic csr_debug_halt;
  logic csr_debug_resume;
  logic csr_debug_step;
  logic csr_debug_abort;
  logic [PC_W-1:0] csr_debug_start_pc;
  logic csr_debug_break_en;
  logic [PC_W-1:0] csr_debug_break_pc;
  run_state_e debug_csr_state;
  logic debug_csr_done;
  logic debug_csr_fault;
  fault_e debug_csr_fault_cause;
  logic [PC_W:0] debug_csr_fault_pc;  // 0x800 for fetch past the end
  logic debug_csr_clear;
  logic debug_host_pmem_en;

  logic debug_fetch_start;
  logic [PC_W-1:0] debug_fetch_start_pc;
  logic debug_fetch_flush;
  logic debug_issue_enable;
  logic debug_issue_flush;
  logic debug_issue_start;

  logic issue_debug_head_valid;
  logic [PC_W-1:0] issue_debug_head_pc;
  logic issue_debug_head_fetched;
  logic issue_debug_issued;
  logic issue_debug_end;
  logic issue_debug_fault;
  fault_e issue_debug_fault_cause;
  logic [PC_W-1:0] issue_debug_fault_pc;
  logic issue_debug_busy;

  // fetch and program memory
  logic fetch_pmem_req_f1;
  logic [PC_W-1:0] fetch_pmem_addr_f1;
  bundle_t pmem_fetch_bundle_f2;
  logic fetch_decode_valid;
  fetch_entry_t fetch_decode_entry;
  logic decode_fetch_ready;
  loop_count_t issue_fetch_count;

  // host program memory port
  logic slave_pmem_req;
  logic slave_pmem_we;
  logic [PC_W-1:0] slave_pmem_addr;
  logic [AXI_DATA_W/BUNDLE_W-1:0] slave_pmem_bundle_en;
  logic [AXI_DATA_W-1:0] slave_pmem_wdata;
  logic [AXI_DATA_W-1:0] pmem_slave_rdata;

  // issue, counters and semaphores
  dist_t issue_lane_dist_x;
  logic arb_issue_withhold;
  logic [SEM_N-1:0][SEM_COUNT_W-1:0] csr_issue_sem_count;
  sem_update_t issue_csr_sem_take;
  sem_update_t issue_csr_sem_post;
  logic issue_csr_issued;
  stall_e issue_csr_stall;
  logic [1:0] issue_csr_cops;

  // data beats for the counters
  logic axi_csr_read_beat;
  logic axi_csr_write_beat;

  assign axi_csr_read_beat  = s_axi_rvalid && s_axi_rready;
  assign axi_csr_write_beat = s_axi_wvalid && s_axi_wready;

  // lanes
  flags_t [     LANES-1:0]                lane_csr_flags_w;
  logic   [     LANES-1:0][  VDATA_W-1:0] lane_perm_operand_r;
  logic   [     LANES-1:0][  VDATA_W-1:0] perm_lane_result_w;
  logic                                   perm_lane_valid_w;
  flags_t                                 perm_lane_flags_w;
  logic   [     LANES-1:0][SUB_BANKS-1:0] lane_arb_core_use_a;
  logic   [     ROW_W-1:0]                arb_lane_wr_row_m;
  logic   [SUB_BANK_W-1:0]                arb_lane_wr_sub_m;
  logic   [     LANES-1:0][          1:0] arb_lane_wr_mask_m;
  logic   [     LANES-1:0][  VDATA_W-1:0] arb_lane_wr_data_m;
  logic   [     ROW_W-1:0]                arb_lane_rd_row_m;
  logic   [SUB_BANK_W-1:0]                arb_lane_rd_sub_m;
  logic   [     LANES-1:0]                arb_lane_rd_req_m;
  logic   [     LANES-1:0][  VDATA_W-1:0] lane_arb_rd_data_d;

  // AXI4 slave to sub-bank arbiter
  logic                                   slave_arb_wr_valid;
  logic   [     ROW_W-1:0]                slave_arb_wr_row;
  logic   [SUB_BANK_W-1:0]                slave_arb_wr_sub;
  logic   [     LANES-1:0][          1:0] slave_arb_wr_halves;
  logic   [     LANES-1:0][  VDATA_W-1:0] slave_arb_wr_data;
  logic                                   arb_slave_wr_ready;
  logic                                   arb_slave_wr_done;
  logic                                   slave_arb_rd_valid;
  logic   [     ROW_W-1:0]                slave_arb_rd_row;
  logic   [SUB_BANK_W-1:0]                slave_arb_rd_sub;
  logic   [     LANES-1:0]                slave_arb_rd_lanes;
  logic                                   arb_slave_rd_ready;
  logic                                   arb_slave_rd_valid;
  logic   [     LANES-1:0][  VDATA_W-1:0] arb_slave_rd_data;

  // ===========================================================================
  // Host interface
  // ===========================================================================

  ils_csr #(
    .LANES     (LANES),
    .DMEM_WORDS(DMEM_WORDS),
    .AXI_DATA_W(AXI_DATA_W)
  ) u_csr (
    .clk                  (clk),
    .rst_n                (sync_unit_rst_n[RESET_CSR]),
    .s_axil_awaddr        (s_axil_awaddr),
    .s_axil_awvalid       (s_axil_awvalid),
    .s_axil_awready       (s_axil_awready),
    .s_axil_wdata         (s_axil_wdata),
    .s_axil_wstrb         (s_axil_wstrb),
    .s_axil_wvalid        (s_axil_wvalid),
    .s_axil_wready        (s_axil_wready),
    .s_axil_bresp         (s_axil_bresp),
    .s_axil_bvalid        (s_axil_bvalid),
    .s_axil_bready        (s_axil_bready),
    .s_axil_araddr        (s_axil_araddr),
    .s_axil_arvalid       (s_axil_arvalid),
    .s_axil_arready       (s_axil_arready),
    .s_axil_rdata         (s_axil_rdata),
    .s_axil_rresp         (s_axil_rresp),
    .s_axil_rvalid        (s_axil_rvalid),
    .s_axil_rready        (s_axil_rready),
    .irq                  (irq),
    .csr_debug_start      (csr_debug_start),
    .csr_debug_halt       (csr_debug_halt),
    .csr_debug_resume     (csr_debug_resume),
    .csr_debug_step       (csr_debug_step),
    .csr_debug_abort      (csr_debug_abort),
    .csr_debug_start_pc   (csr_debug_start_pc),
    .csr_debug_break_en   (csr_debug_break_en),
    .csr_debug_break_pc   (csr_debug_break_pc),
    .debug_csr_state      (debug_csr_state),
    .debug_csr_done       (debug_csr_done),
    .debug_csr_fault      (debug_csr_fault),
    .debug_csr_fault_cause(debug_csr_fault_cause),
    .debug_csr_fault_pc   (debug_csr_fault_pc),
    .debug_csr_clear      (debug_csr_clear),
    .issue_csr_pc         (issue_debug_head_pc),
    .issue_csr_sem_take   (issue_csr_sem_take),
    .issue_csr_sem_post   (issue_csr_sem_post),
    .csr_issue_sem_count  (csr_issue_sem_count),
    .issue_csr_issued     (issue_csr_issued),
    .issue_csr_stall      (issue_csr_stall),
    .issue_csr_cops       (issue_csr_cops),
    .axi_csr_read_beat    (axi_csr_read_beat),
    .axi_csr_write_beat   (axi_csr_write_beat),
    .lane_csr_flags_w     (lane_csr_flags_w)
  );

  ils_debug u_debug (
    .clk                     (clk),
    .rst_n                   (sync_unit_rst_n[RESET_DEBUG]),
    .csr_debug_start         (csr_debug_start),
    .csr_debug_halt          (csr_debug_halt),
    .csr_debug_resume        (csr_debug_resume),
    .csr_debug_step          (csr_debug_step),
    .csr_debug_abort         (csr_debug_abort),
    .csr_debug_start_pc      (csr_debug_start_pc),
    .csr_debug_break_en      (csr_debug_break_en),
    .csr_debug_break_pc      (csr_debug_break_pc),
    .debug_csr_state         (debug_csr_state),
    .debug_csr_done          (debug_csr_done),
    .debug_csr_fault         (debug_csr_fault),
    .debug_csr_fault_cause   (debug_csr_fault_cause),
    .debug_csr_fault_pc      (debug_csr_fault_pc),
    .debug_csr_clear         (debug_csr_clear),
    .debug_host_pmem_en      (debug_host_pmem_en),
    .debug_fetch_start       (debug_fetch_start),
    .debug_fetch_start_pc    (debug_fetch_start_pc),
    .debug_fetch_flush       (debug_fetch_flush),
    .debug_issue_enable      (debug_issue_enable),
    .debug_issue_flush       (debug_issue_flush),
    .debug_issue_start       (debug_issue_start),
    .issue_debug_head_valid  (issue_debug_head_valid),
    .issue_debug_head_pc     (issue_debug_head_pc),
    .issue_debug_head_fetched(issue_debug_head_fetched),
    .issue_debug_issued      (issue_debug_issued),
    .issue_debug_end         (issue_debug_end),
    .issue_debug_fault       (issue_debug_fault),
    .issue_debug_fault_cause (issue_debug_fault_cause),
    .issue_debug_fault_pc    (issue_debug_fault_pc),
    .issue_debug_busy        (issue_debug_busy)
  );

  // ===========================================================================
  // Fetch
  // ===========================================================================

  ils_pmem #(
    .AXI_DATA_W(AXI_DATA_W)
  ) u_pmem (
    .clk                 (clk),
    .rst_n               (sync_unit_rst_n[RESET_PMEM]),
    .fetch_pmem_req_f1   (fetch_pmem_req_f1),
    .fetch_pmem_addr_f1  (fetch_pmem_addr_f1),
    .pmem_fetch_bundle_f2(pmem_fetch_bundle_f2),
    .debug_host_pmem_en  (debug_host_pmem_en),
    .slave_pmem_req      (slave_pmem_req),
    .slave_pmem_we       (slave_pmem_we),
    .slave_pmem_addr     (slave_pmem_addr),
    .slave_pmem_bundle_en(slave_pmem_bundle_en),
    .slave_pmem_wdata    (slave_pmem_wdata),
    .pmem_slave_rdata    (pmem_slave_rdata)
  );

  ils_fetch u_fetch (
    .clk                 (clk),
    .rst_n               (sync_unit_rst_n[RESET_FETCH]),
    .debug_fetch_start   (debug_fetch_start),
    .debug_fetch_start_pc(debug_fetch_start_pc),
    .debug_fetch_flush   (debug_fetch_flush),
    .fetch_pmem_req_f1   (fetch_pmem_req_f1),
    .fetch_pmem_addr_f1  (fetch_pmem_addr_f1),
    .pmem_fetch_bundle_f2(pmem_fetch_bundle_f2),
    .fetch_decode_valid  (fetch_decode_valid),
    .fetch_decode_entry  (fetch_decode_entry),
    .decode_fetch_ready  (decode_fetch_ready),
    .issue_fetch_count   (issue_fetch_count)
  );

  // ===========================================================================
  // Decode and issue
  // ===========================================================================

  ils_issue #(
    .LANES(LANES)
  ) u_issue (
    .clk                     (clk),
    .rst_n                   (sync_unit_rst_n[RESET_ISSUE]),
    .fetch_decode_valid      (fetch_decode_valid),
    .fetch_decode_entry      (fetch_decode_entry),
    .decode_fetch_ready      (decode_fetch_ready),
    .issue_fetch_count       (issue_fetch_count),
    .debug_issue_enable      (debug_issue_enable),
    .debug_issue_flush       (debug_issue_flush),
    .debug_issue_start       (debug_issue_start),
    .issue_debug_head_valid  (issue_debug_head_valid),
    .issue_debug_head_pc     (issue_debug_head_pc),
    .issue_debug_head_fetched(issue_debug_head_fetched),
    .issue_debug_issued      (issue_debug_issued),
    .issue_debug_end         (issue_debug_end),
    .issue_debug_fault       (issue_debug_fault),
    .issue_debug_fault_cause (issue_debug_fault_cause),
    .issue_debug_fault_pc    (issue_debug_fault_pc),
    .issue_debug_busy        (issue_debug_busy),
    .arb_issue_withhold      (arb_issue_withhold),
    .csr_issue_sem_count     (csr_issue_sem_count),
    .issue_csr_sem_take      (issue_csr_sem_take),
    .issue_csr_sem_post      (issue_csr_sem_post),
    .issue_csr_issued        (issue_csr_issued),
    .issue_csr_stall         (issue_csr_stall),
    .issue_csr_cops          (issue_csr_cops),
    .issue_lane_dist_x       (issue_lane_dist_x)
  );

  // ===========================================================================
  // Lanes
  // ===========================================================================

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int unsigned LANE_RESET = RESET_LANE + lane * LANE_RESETS;

    lane_rst_t lane_unit_rst_n;

    assign lane_unit_rst_n = lane_rst_t'(sync_unit_rst_n[LANE_RESET+1+:LANE_UNIT_RESETS]);

    ils_lane #(
      .DMEM_WORDS(DMEM_WORDS),
      .DMEM_MACRO(DMEM_MACRO)
    ) u_lane (
      .clk                (clk),
      .rst_n              (sync_unit_rst_n[LANE_RESET]),
      .unit_rst_n         (lane_unit_rst_n),
      .lane_index         (LANE_IDX_W'(lane)),
      .issue_lane_dist_x  (issue_lane_dist_x),
      .debug_lane_clear   (debug_issue_start),
      .lane_perm_operand_r(lane_perm_operand_r[lane]),
      .perm_lane_valid_w  (perm_lane_valid_w),
      .perm_lane_result_w (perm_lane_result_w[lane]),
      .perm_lane_flags_w  (perm_lane_flags_w),
      .lane_arb_core_use_a(lane_arb_core_use_a[lane]),
      .arb_lane_wr_row_m  (arb_lane_wr_row_m),
      .arb_lane_wr_sub_m  (arb_lane_wr_sub_m),
      .arb_lane_wr_mask_m (arb_lane_wr_mask_m[lane]),
      .arb_lane_wr_data_m (arb_lane_wr_data_m[lane]),
      .arb_lane_rd_row_m  (arb_lane_rd_row_m),
      .arb_lane_rd_sub_m  (arb_lane_rd_sub_m),
      .arb_lane_rd_req_m  (arb_lane_rd_req_m[lane]),
      .lane_arb_rd_data_d (lane_arb_rd_data_d[lane]),
      .lane_csr_flags_w   (lane_csr_flags_w[lane])
    );
  end

  // ===========================================================================
  // Permute and reduction
  // ===========================================================================

  ils_permute #(
    .LANES(LANES)
  ) u_permute (
    .clk                (clk),
    .rst_n              (sync_unit_rst_n[RESET_PERMUTE]),
    .issue_perm_cop_x   (issue_lane_dist_x.cop[1]),
    .lane_perm_operand_r(lane_perm_operand_r),
    .perm_lane_valid_w  (perm_lane_valid_w),
    .perm_lane_result_w (perm_lane_result_w),
    .perm_lane_flags_w  (perm_lane_flags_w)
  );

  // ===========================================================================
  // Data memory host access
  // ===========================================================================

  ils_bank_arb #(
    .LANES     (LANES),
    .DMEM_WORDS(DMEM_WORDS)
  ) u_bank_arb (
    .clk                (clk),
    .rst_n              (sync_unit_rst_n[RESET_BANK_ARB]),
    .lane_arb_core_use_a(lane_arb_core_use_a),
    .arb_issue_withhold (arb_issue_withhold),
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
    .arb_lane_wr_row_m  (arb_lane_wr_row_m),
    .arb_lane_wr_sub_m  (arb_lane_wr_sub_m),
    .arb_lane_wr_mask_m (arb_lane_wr_mask_m),
    .arb_lane_wr_data_m (arb_lane_wr_data_m),
    .arb_lane_rd_row_m  (arb_lane_rd_row_m),
    .arb_lane_rd_sub_m  (arb_lane_rd_sub_m),
    .arb_lane_rd_req_m  (arb_lane_rd_req_m),
    .lane_arb_rd_data_d (lane_arb_rd_data_d)
  );

  ils_axi_slave #(
    .LANES     (LANES),
    .DMEM_WORDS(DMEM_WORDS),
    .AXI_DATA_W(AXI_DATA_W)
  ) u_axi_slave (
    .clk                 (clk),
    .rst_n               (sync_unit_rst_n[RESET_AXI_SLAVE]),
    .s_axi_awid          (s_axi_awid),
    .s_axi_awaddr        (s_axi_awaddr),
    .s_axi_awlen         (s_axi_awlen),
    .s_axi_awsize        (s_axi_awsize),
    .s_axi_awburst       (s_axi_awburst),
    .s_axi_awvalid       (s_axi_awvalid),
    .s_axi_awready       (s_axi_awready),
    .s_axi_wdata         (s_axi_wdata),
    .s_axi_wstrb         (s_axi_wstrb),
    .s_axi_wlast         (s_axi_wlast),
    .s_axi_wvalid        (s_axi_wvalid),
    .s_axi_wready        (s_axi_wready),
    .s_axi_bid           (s_axi_bid),
    .s_axi_bresp         (s_axi_bresp),
    .s_axi_bvalid        (s_axi_bvalid),
    .s_axi_bready        (s_axi_bready),
    .s_axi_arid          (s_axi_arid),
    .s_axi_araddr        (s_axi_araddr),
    .s_axi_arlen         (s_axi_arlen),
    .s_axi_arsize        (s_axi_arsize),
    .s_axi_arburst       (s_axi_arburst),
    .s_axi_arvalid       (s_axi_arvalid),
    .s_axi_arready       (s_axi_arready),
    .s_axi_rid           (s_axi_rid),
    .s_axi_rdata         (s_axi_rdata),
    .s_axi_rresp         (s_axi_rresp),
    .s_axi_rlast         (s_axi_rlast),
    .s_axi_rvalid        (s_axi_rvalid),
    .s_axi_rready        (s_axi_rready),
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
    .debug_host_pmem_en  (debug_host_pmem_en),
    .slave_pmem_req      (slave_pmem_req),
    .slave_pmem_we       (slave_pmem_we),
    .slave_pmem_addr     (slave_pmem_addr),
    .slave_pmem_bundle_en(slave_pmem_bundle_en),
    .slave_pmem_wdata    (slave_pmem_wdata),
    .pmem_slave_rdata    (pmem_slave_rdata)
  );

endmodule
