// =============================================================================
// ils_slave_formal_bench.svh : Slave, arbiter and master rules for slave proofs
// =============================================================================
// Included in the body of each slave harness. The harness declares the two
// memory read ports, lane_arb_rd_data_d and pmem_slave_rdata, ahead of it.

localparam int unsigned BUS_BYTES = AXI_DATA_W / 8;
localparam int unsigned BUS_OFS_W = $clog2(BUS_BYTES);
localparam int unsigned PAGE_W = 12;
localparam logic [AXI_ADDR_W-1:0] DMEM_BYTES = LANES * DMEM_WORDS * VDATA_W / 8;
localparam int unsigned OPEN_W = 5;
localparam int unsigned CLAIM_DELAY = 3;

// slave queue depths
localparam int unsigned CMD_DEPTH = 4;
localparam int unsigned W_DEPTH = 2;
localparam int unsigned B_DEPTH = 4;
localparam int unsigned FLIGHT_DEPTH = 4;
localparam int unsigned R_DEPTH = 5;

typedef enum logic [1:0] {
  REGION_DMEM   = 2'd0,
  REGION_PMEM   = 2'd1,
  REGION_DECERR = 2'd2
} region_e;

// ===========================================================================
// Burst arithmetic
// ===========================================================================

function automatic region_e region_of(logic [AXI_ADDR_W-1:0] addr);
  if (addr < DMEM_BYTES) begin
    return REGION_DMEM;
  end else if (addr >= PMEM_BASE && addr < PMEM_LIMIT) begin
    return REGION_PMEM;
  end
  return REGION_DECERR;
endfunction

// Legal burst of this slave: no reserved type, no wider than the bus, WRAP
// aligned with 2, 4, 8 or 16 beats, FIXED up to 16 beats, INCR within 4 KiB
function automatic logic burst_legal(logic [AXI_ADDR_W-1:0] addr, logic [7:0] len, logic [2:0] size,
                                     logic [1:0] burst);
  logic [PAGE_W:0] aligned;
  logic [PAGE_W:0] span;
  logic [PAGE_W:0] size_mask;

  size_mask = ((PAGE_W + 1)'(1) << size) - 1'b1;
  aligned   = {1'b0, addr[PAGE_W-1:0]} & ~size_mask;
  span      = ((PAGE_W + 1)'(len) + 1'b1) << size;
  if (size > 3'(BUS_OFS_W)) begin
    return 1'b0;
  end
  case (burst)
    BURST_FIXED: return len < 8'd16;
    BURST_INCR: return ({1'b0, aligned} + {1'b0, span}) <= (PAGE_W + 2)'(1 << PAGE_W);
    BURST_WRAP:
    return ((len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15))
             && (({1'b0, addr[PAGE_W-1:0]} & size_mask) == '0);
    default: return 1'b0;
  endcase
endfunction

// Address of beat n
function automatic logic [AXI_ADDR_W-1:0] beat_addr(axi_cmd_t cmd, logic [7:0] beat);
  logic [  PAGE_W:0] step;
  logic [  PAGE_W:0] size_mask;
  logic [  PAGE_W:0] total_mask;
  logic [  PAGE_W:0] start;
  logic [  PAGE_W:0] boundary;
  logic [PAGE_W-1:0] page_addr;

  start      = {1'b0, cmd.addr[PAGE_W-1:0]};
  size_mask  = ((PAGE_W + 1)'(1) << cmd.size) - 1'b1;
  step       = (PAGE_W + 1)'(beat) << cmd.size;
  total_mask = (((PAGE_W + 1)'(cmd.len) + 1'b1) << cmd.size) - 1'b1;
  boundary   = start & ~total_mask;
  case (cmd.burst)
    BURST_FIXED: page_addr = cmd.addr[PAGE_W-1:0];
    BURST_WRAP: page_addr = PAGE_W'(boundary + ((start - boundary + step) & total_mask));
    default:
    page_addr = (beat == 8'd0) ? cmd.addr[PAGE_W-1:0] : PAGE_W'((start & ~size_mask) + step);
  endcase
  return {cmd.addr[AXI_ADDR_W-1:PAGE_W], page_addr};
endfunction

// Byte lanes of the bus that a beat at addr carries
function automatic logic [STRB_W-1:0] active_lanes(logic [AXI_ADDR_W-1:0] addr, logic [2:0] size);
  logic [BUS_OFS_W-1:0] lower;
  logic [BUS_OFS_W-1:0] upper;
  logic [BUS_OFS_W-1:0] size_mask;
  logic [   STRB_W-1:0] lanes;

  size_mask = (BUS_OFS_W'(1) << size) - 1'b1;
  lower     = addr[BUS_OFS_W-1:0];
  upper     = (addr[BUS_OFS_W-1:0] & ~size_mask) | size_mask;
  for (int byte_lane = 0; byte_lane < STRB_W; byte_lane++) begin
    lanes[byte_lane] = (BUS_OFS_W'(byte_lane) >= lower) && (BUS_OFS_W'(byte_lane) <= upper);
  end
  return lanes;
endfunction

function automatic int fifo_slot(int read_ptr, int slot, int depth);
  return (read_ptr + slot >= depth) ? read_ptr + slot - depth : read_ptr + slot;
endfunction

// Occupancy, flags and pointers of a flop FIFO agree
function automatic logic fifo_sound(int count, int read_ptr, int write_ptr, logic in_ready,
                                    logic out_valid, int depth);
  return (count <= depth) && (read_ptr < depth) &&
    (write_ptr == fifo_slot(read_ptr, count, depth)) && (in_ready == (count != depth)) &&
    (out_valid == (count != 0));
endfunction

// ===========================================================================
// Design
// ===========================================================================

logic                               first_q = 1'b1;
logic                               rst_n;
logic                               s_axi_awready;
logic                               s_axi_wready;
logic [  AXI_ID_W-1:0]              s_axi_bid;
logic [           1:0]              s_axi_bresp;
logic                               s_axi_bvalid;
logic                               s_axi_arready;
logic [  AXI_ID_W-1:0]              s_axi_rid;
logic [AXI_DATA_W-1:0]              s_axi_rdata;
logic [           1:0]              s_axi_rresp;
logic                               s_axi_rlast;
logic                               s_axi_rvalid;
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
logic                               arb_issue_withhold;
logic [     ROW_W-1:0]              arb_lane_wr_row_m;
logic [SUB_BANK_W-1:0]              arb_lane_wr_sub_m;
logic [     LANES-1:0][        1:0] arb_lane_wr_mask_m;
logic [     LANES-1:0][VDATA_W-1:0] arb_lane_wr_data_m;
logic [     ROW_W-1:0]              arb_lane_rd_row_m;
logic [SUB_BANK_W-1:0]              arb_lane_rd_sub_m;
logic [     LANES-1:0]              arb_lane_rd_req_m;
logic                               slave_pmem_req;
logic                               slave_pmem_we;
logic [      PC_W-1:0]              slave_pmem_addr;
logic [   BUNDLES-1:0]              slave_pmem_bundle_en;
logic [AXI_DATA_W-1:0]              slave_pmem_wdata;

assign rst_n = !first_q;

always_ff @(posedge clk) begin
  first_q <= 1'b0;
end

ils_axi_slave #(
  .LANES     (LANES),
  .DMEM_WORDS(DMEM_WORDS),
  .AXI_DATA_W(AXI_DATA_W)
) u_slave (
  .clk                 (clk),
  .rst_n               (rst_n),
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

ils_bank_arb #(
  .LANES     (LANES),
  .DMEM_WORDS(DMEM_WORDS)
) u_arb (
  .clk                (clk),
  .rst_n              (rst_n),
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

// ===========================================================================
// Legal master and core
// ===========================================================================

logic [CLAIM_DELAY-1:0] withhold_history_q;

always_ff @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    withhold_history_q <= '0;
  end else begin
    withhold_history_q <= {withhold_history_q[CLAIM_DELAY-2:0], arb_issue_withhold};
  end
end

always_comb begin
  if (s_axi_awvalid) begin
    assume (burst_legal(s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst));
  end
  if (s_axi_arvalid) begin
    assume (burst_legal(s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst));
  end
end

// Legal core program, as in the grant proof: one sub-bank per lane and no
// claim three cycles after a withheld issue cycle
always_comb begin
  for (int lane = 0; lane < LANES; lane++) begin
    assume ((lane_arb_core_use_a[lane] & (lane_arb_core_use_a[lane] - 1'b1)) == '0);
    if (withhold_history_q[CLAIM_DELAY-1]) begin
      assume (lane_arb_core_use_a[lane] == '0);
    end
  end
end
