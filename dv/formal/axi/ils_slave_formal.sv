// =============================================================================
// ils_slave_formal.sv : Tagged-beat proof harness for the AXI4 slave
// =============================================================================

module ils_slave_formal
  import ils_pkg::*;
  import ils_axi_pkg::*;
#(
  parameter  int unsigned LANES      = 2,
  parameter  int unsigned DMEM_WORDS = 256,
  parameter  int unsigned AXI_DATA_W = 128,
  localparam int unsigned ROW_W      = $clog2(DMEM_WORDS / SUB_BANKS),
  localparam int unsigned STRB_W     = AXI_DATA_W / 8,
  localparam int unsigned BUNDLES    = AXI_DATA_W / BUNDLE_W
) (
  input logic clk,

  // write master
  input logic [  AXI_ID_W-1:0] s_axi_awid,
  input logic [AXI_ADDR_W-1:0] s_axi_awaddr,
  input logic [           7:0] s_axi_awlen,
  input logic [           2:0] s_axi_awsize,
  input logic [           1:0] s_axi_awburst,
  input logic                  s_axi_awvalid,
  input logic [AXI_DATA_W-1:0] s_axi_wdata,
  input logic [    STRB_W-1:0] s_axi_wstrb,
  input logic                  s_axi_wlast,
  input logic                  s_axi_wvalid,
  input logic                  s_axi_bready,

  // read master
  input logic [  AXI_ID_W-1:0] s_axi_arid,
  input logic [AXI_ADDR_W-1:0] s_axi_araddr,
  input logic [           7:0] s_axi_arlen,
  input logic [           2:0] s_axi_arsize,
  input logic [           1:0] s_axi_arburst,
  input logic                  s_axi_arvalid,
  input logic                  s_axi_rready,

  // core claims and program memory
  input logic [     LANES-1:0][SUB_BANKS-1:0] lane_arb_core_use_a,
  input logic                                 debug_host_pmem_en,
  input logic [AXI_DATA_W-1:0]                pmem_slave_rdata,

  // tagged beat choice
  input logic pick_write,
  input logic pick_read
);

  localparam int unsigned BUS_BYTES = AXI_DATA_W / 8;
  localparam int unsigned BUS_OFS_W = $clog2(BUS_BYTES);
  localparam int unsigned UNITS = AXI_DATA_W / HALF_W;
  localparam int unsigned PAGE_W = 12;
  localparam logic [AXI_ADDR_W-1:0] DMEM_BYTES = AXI_ADDR_W'(LANES * DMEM_WORDS * VDATA_W / 8);
  localparam int unsigned LEDGER_DEPTH = 8;
  localparam int unsigned LEDGER_PTR_W = $clog2(LEDGER_DEPTH);
  localparam int unsigned OPEN_W = 5;
  localparam int unsigned CLAIM_DELAY = 3;

  // Cross-lane address bits assume that one beat covers one row of all lanes
  if (AXI_DATA_W != LANES * VDATA_W) begin : g_width_check
    $error("harness expects one beat per row");
  end

  typedef enum logic [1:0] {
    REGION_DMEM   = 2'd0,
    REGION_PMEM   = 2'd1,
    REGION_DECERR = 2'd2
  } region_e;

  typedef enum logic [1:0] {
    TRACK_IDLE = 2'd0,
    TRACK_OPEN = 2'd1,
    TRACK_DONE = 2'd2
  } track_e;

  // Burst as the harness keeps it, address within its 4 KiB page
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [PAGE_W-1:0]   addr;
    region_e             region;
    logic [7:0]          len;
    logic [2:0]          size;
    logic [1:0]          burst;
  } burst_t;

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

  function automatic burst_t burst_of(logic [AXI_ID_W-1:0] id, logic [AXI_ADDR_W-1:0] addr,
                                      logic [7:0] len, logic [2:0] size, logic [1:0] burst);
    burst_t value;
    value.id     = id;
    value.addr   = addr[PAGE_W-1:0];
    value.region = region_of(addr);
    value.len    = len;
    value.size   = size;
    value.burst  = burst;
    return value;
  endfunction

  // Legal burst of this slave: no reserved type, no wider than the bus, WRAP
  // aligned with 2, 4, 8 or 16 beats, FIXED up to 16 beats, INCR within 4 KiB
  function automatic logic burst_legal(logic [AXI_ADDR_W-1:0] addr, logic [7:0] len,
                                       logic [2:0] size, logic [1:0] burst);
    logic [PAGE_W:0] aligned;
    logic [PAGE_W:0] span;
    logic [PAGE_W:0] size_mask;

    size_mask = (PAGE_W + 1)'((1 << size) - 1);
    aligned   = {1'b0, addr[PAGE_W-1:0]} & ~size_mask;
    span      = (PAGE_W + 1)'((int'(len) + 1) << size);
    if (size > 3'(BUS_OFS_W)) begin
      return 1'b0;
    end
    case (burst)
      BURST_FIXED: return len < 8'd16;
      BURST_INCR: return (aligned + span) <= (PAGE_W + 1)'(1 << PAGE_W);
      BURST_WRAP:
      return ((len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15))
             && (({1'b0, addr[PAGE_W-1:0]} & size_mask) == '0);
      default: return 1'b0;
    endcase
  endfunction

  // Address of beat n
  function automatic logic [PAGE_W-1:0] beat_addr(burst_t value, logic [7:0] beat);
    logic [PAGE_W:0] step;
    logic [PAGE_W:0] size_mask;
    logic [PAGE_W:0] total_mask;
    logic [PAGE_W:0] start;
    logic [PAGE_W:0] boundary;

    start      = {1'b0, value.addr};
    size_mask  = (PAGE_W + 1)'((1 << value.size) - 1);
    step       = (PAGE_W + 1)'(int'(beat) << value.size);
    total_mask = (PAGE_W + 1)'(((int'(value.len) + 1) << value.size) - 1);
    boundary   = start & ~total_mask;
    case (value.burst)
      BURST_FIXED: return value.addr;
      BURST_WRAP:  return PAGE_W'(boundary + ((start - boundary + step) & total_mask));
      default:     return (beat == 8'd0) ? value.addr : PAGE_W'((start & ~size_mask) + step);
    endcase
  endfunction

  // Byte lanes of the bus that a beat at addr carries
  function automatic logic [STRB_W-1:0] active_lanes(logic [PAGE_W-1:0] addr, logic [2:0] size);
    logic [BUS_OFS_W-1:0] lower;
    logic [BUS_OFS_W-1:0] upper;
    logic [BUS_OFS_W-1:0] size_mask;
    logic [   STRB_W-1:0] lanes;

    size_mask = BUS_OFS_W'((1 << size) - 1);
    lower     = addr[BUS_OFS_W-1:0];
    upper     = (addr[BUS_OFS_W-1:0] & ~size_mask) | size_mask;
    for (int byte_lane = 0; byte_lane < STRB_W; byte_lane++) begin
      lanes[byte_lane] = (byte_lane >= int'(lower)) && (byte_lane <= int'(upper));
    end
    return lanes;
  endfunction

  // Data of one 32-bit unit of the tagged write beat
  function automatic logic [HALF_W-1:0] unit_tag(int unit);
    return {24'hA53C96, 8'(unit + 1)};
  endfunction

  // Read data of the stand-in memory, one word per lane, row, sub-bank
  function automatic logic [VDATA_W-1:0] echo_word(logic [ROW_W-1:0] row,
                                                   logic [SUB_BANK_W-1:0] sub, int lane);
    return {16'h5AC3, 32'(lane), 8'(row), 8'(sub)};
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
  logic [     LANES-1:0][VDATA_W-1:0] lane_arb_rd_data_d;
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

  // Data memory stand-in answers each read with a word naming its place, one
  // cycle after the request as the data memory does. Writes are observed at
  // the sub-bank port and not stored.
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_arb_rd_data_d[lane] <= echo_word(arb_lane_rd_row_m, arb_lane_rd_sub_m, lane);
    end
  end

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  logic aw_take;
  logic w_take;
  logic w_last_take;
  logic b_take;
  logic ar_take;
  logic r_take;
  logic r_last_take;

  always_comb begin
    aw_take     = s_axi_awvalid && s_axi_awready;
    w_take      = s_axi_wvalid && s_axi_wready;
    w_last_take = w_take && s_axi_wlast;
    b_take      = s_axi_bvalid && s_axi_bready;
    ar_take     = s_axi_arvalid && s_axi_arready;
    r_take      = s_axi_rvalid && s_axi_rready;
    r_last_take = r_take && s_axi_rlast;
  end

  // ===========================================================================
  // Master protocol
  // ===========================================================================

  logic                                  aw_hold_q;
  logic                                  w_hold_q;
  logic                                  ar_hold_q;
  logic                                  b_hold_q;
  logic                                  r_hold_q;
  logic                                  wr_beat_hold_q;
  logic                                  rd_beat_hold_q;
  burst_t                                aw_q;
  burst_t                                ar_q;
  logic   [ AXI_ADDR_W-1:0]              awaddr_q;
  logic   [ AXI_ADDR_W-1:0]              araddr_q;
  logic   [ AXI_DATA_W-1:0]              wdata_q;
  logic   [     STRB_W-1:0]              wstrb_q;
  logic                                  wlast_q;
  logic   [   AXI_ID_W-1:0]              bid_q;
  logic   [            1:0]              bresp_q;
  logic   [   AXI_ID_W-1:0]              rid_q;
  logic   [ AXI_DATA_W-1:0]              rdata_q;
  logic   [            1:0]              rresp_q;
  logic                                  rlast_q;
  logic   [      ROW_W-1:0]              wr_beat_row_q;
  logic   [ SUB_BANK_W-1:0]              wr_beat_sub_q;
  logic   [      LANES-1:0][        1:0] wr_beat_halves_q;
  logic   [      LANES-1:0][VDATA_W-1:0] wr_beat_data_q;
  logic   [      ROW_W-1:0]              rd_beat_row_q;
  logic   [ SUB_BANK_W-1:0]              rd_beat_sub_q;
  logic   [      LANES-1:0]              rd_beat_lanes_q;
  logic   [CLAIM_DELAY-1:0]              withhold_history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_hold_q          <= 1'b0;
      w_hold_q           <= 1'b0;
      ar_hold_q          <= 1'b0;
      b_hold_q           <= 1'b0;
      r_hold_q           <= 1'b0;
      wr_beat_hold_q     <= 1'b0;
      rd_beat_hold_q     <= 1'b0;
      withhold_history_q <= '0;
    end else begin
      aw_hold_q          <= s_axi_awvalid && !s_axi_awready;
      w_hold_q           <= s_axi_wvalid && !s_axi_wready;
      ar_hold_q          <= s_axi_arvalid && !s_axi_arready;
      b_hold_q           <= s_axi_bvalid && !s_axi_bready;
      r_hold_q           <= s_axi_rvalid && !s_axi_rready;
      wr_beat_hold_q     <= slave_arb_wr_valid && !arb_slave_wr_ready;
      rd_beat_hold_q     <= slave_arb_rd_valid && !arb_slave_rd_ready;
      withhold_history_q <= {withhold_history_q[CLAIM_DELAY-2:0], arb_issue_withhold};
    end
  end

  always_ff @(posedge clk) begin
    awaddr_q <= s_axi_awaddr;
    araddr_q <= s_axi_araddr;
    aw_q <= burst_of(s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst);
    ar_q <= burst_of(s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst);
    wdata_q <= s_axi_wdata;
    wstrb_q <= s_axi_wstrb;
    wlast_q <= s_axi_wlast;
    bid_q <= s_axi_bid;
    bresp_q <= s_axi_bresp;
    rid_q <= s_axi_rid;
    rdata_q <= s_axi_rdata;
    rresp_q <= s_axi_rresp;
    rlast_q <= s_axi_rlast;
    wr_beat_row_q <= slave_arb_wr_row;
    wr_beat_sub_q <= slave_arb_wr_sub;
    wr_beat_halves_q <= slave_arb_wr_halves;
    wr_beat_data_q <= slave_arb_wr_data;
    rd_beat_row_q <= slave_arb_rd_row;
    rd_beat_sub_q <= slave_arb_rd_sub;
    rd_beat_lanes_q <= slave_arb_rd_lanes;
  end

  // Valid held until ready with a stable payload, legal bursts
  always_comb begin
    if (rst_n && aw_hold_q) begin
      assume (s_axi_awvalid);
      assume (s_axi_awaddr == awaddr_q);
      assume (burst_of(s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst) == aw_q);
    end
    if (rst_n && w_hold_q) begin
      assume (s_axi_wvalid);
      assume (s_axi_wdata == wdata_q);
      assume (s_axi_wstrb == wstrb_q);
      assume (s_axi_wlast == wlast_q);
    end
    if (rst_n && ar_hold_q) begin
      assume (s_axi_arvalid);
      assume (s_axi_araddr == araddr_q);
      assume (burst_of(s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst) == ar_q);
    end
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

  // ===========================================================================
  // Burst ledger
  // ===========================================================================
  // Write data may run ahead of its address. The ledger holds the bursts of
  // one channel that the other has not reached yet: whole write addresses
  // while the address channel leads, or the lengths of finished write-data
  // bursts while the data leads. WLAST is then tied to AWLEN either way.

  burst_t [LEDGER_DEPTH-1:0] ledger_q;
  logic   [LEDGER_PTR_W-1:0] ledger_head_q;
  logic   [  LEDGER_PTR_W:0] ledger_count_q;
  logic                      ledger_data_lead_q;
  logic   [             7:0] w_beat_q;

  burst_t                    ledger_head;
  logic                      aw_meets_data;
  logic                      aw_push;
  logic                      w_burst_known;
  burst_t                    w_burst;
  logic                      w_pop;
  logic                      w_push;
  logic                      ledger_push;
  logic                      ledger_pop;
  burst_t                    ledger_entry;
  burst_t                    aw_now;

  always_comb begin
    aw_now        = burst_of(s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst);
    ledger_head   = ledger_q[ledger_head_q];
    aw_meets_data = aw_take && ledger_data_lead_q && (ledger_count_q != 0);
    aw_push       = aw_take && !aw_meets_data;

    // Address of the write-data burst in progress
    w_burst_known = 1'b0;
    w_burst       = aw_now;
    if (!ledger_data_lead_q && (ledger_count_q != 0)) begin
      w_burst_known = 1'b1;
      w_burst       = ledger_head;
    end else if (aw_push && (ledger_count_q == 0)) begin
      w_burst_known = 1'b1;
    end

    w_pop        = w_last_take && w_burst_known;
    w_push       = w_last_take && !w_burst_known;
    ledger_push  = (aw_push || w_push) && !(aw_push && w_pop && (ledger_count_q == 0));
    ledger_pop   = (aw_meets_data || w_pop) && !(aw_push && w_pop && (ledger_count_q == 0));
    ledger_entry = aw_now;
    if (w_push) begin
      ledger_entry     = '0;
      ledger_entry.len = w_beat_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ledger_head_q      <= '0;
      ledger_count_q     <= '0;
      ledger_data_lead_q <= 1'b0;
      w_beat_q           <= '0;
    end else begin
      if (ledger_push) begin
        ledger_q[LEDGER_PTR_W'(ledger_head_q+ledger_count_q)] <= ledger_entry;
        ledger_data_lead_q                                    <= w_push;
      end
      if (ledger_pop) begin
        ledger_head_q <= ledger_head_q + 1'b1;
      end
      ledger_count_q <= ledger_count_q + (ledger_push ? 1'b1 : 1'b0) - (ledger_pop ? 1'b1 : 0);
      if (w_take) begin
        w_beat_q <= s_axi_wlast ? 8'd0 : w_beat_q + 1'b1;
      end
    end
  end

  // WLAST on beat AWLEN, lengths matched where the data came first
  always_comb begin
    if (rst_n && s_axi_wvalid) begin
      if (w_burst_known) begin
        assume (s_axi_wlast == (w_beat_q == w_burst.len));
      end else if (w_beat_q == 8'hFF) begin
        assume (s_axi_wlast);
      end
    end
    if (rst_n && aw_meets_data) begin
      assume (s_axi_awlen == ledger_head.len);
    end
    if (rst_n && aw_push && (ledger_count_q == 0)) begin
      assume (s_axi_awlen >= w_beat_q);
    end
  end

  // ===========================================================================
  // Outstanding bursts
  // ===========================================================================

  logic [OPEN_W-1:0] aw_open_q;
  logic [OPEN_W-1:0] w_open_q;
  logic [OPEN_W-1:0] ar_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open_q <= '0;
      w_open_q  <= '0;
      ar_open_q <= '0;
    end else begin
      aw_open_q <= aw_open_q + (aw_take ? 1'b1 : 1'b0) - (b_take ? 1'b1 : 1'b0);
      w_open_q  <= w_open_q + (w_last_take ? 1'b1 : 1'b0) - (b_take ? 1'b1 : 1'b0);
      ar_open_q <= ar_open_q + (ar_take ? 1'b1 : 1'b0) - (r_last_take ? 1'b1 : 1'b0);
    end
  end

  // ===========================================================================
  // Tagged write beat
  // ===========================================================================

  track_e                   write_track_q;
  logic   [       7:0]      write_beat_q;
  logic   [STRB_W-1:0]      write_strb_q;
  logic   [OPEN_W-1:0]      write_b_skip_q;
  logic   [OPEN_W-1:0]      write_aw_skip_q;
  logic                     write_aw_known_q;
  burst_t                   write_burst_q;
  logic   [       1:0]      write_count_q;

  logic                     write_pick;
  logic                     write_aw_capture;
  logic   [PAGE_W-1:0]      write_addr;
  logic   [ LANES-1:0][1:0] write_units;
  logic                     write_partial;
  logic                     write_expected;
  logic   [ LANES-1:0][1:0] tag_hit;
  logic   [ LANES-1:0][1:0] tag_data;
  logic                     tag_write;
  logic                     write_b_head;

  always_comb begin
    write_pick = w_take && pick_write && (write_track_q == TRACK_IDLE);
    write_aw_capture = aw_take && (write_track_q == TRACK_OPEN) && !write_aw_known_q
                       && (write_aw_skip_q == 0);

    // units the tagged beat writes: whole 32-bit strobe groups
    write_addr = beat_addr(write_burst_q, write_beat_q);
    write_partial = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int half = 0; half < 2; half++) begin
        write_units[lane][half] = &write_strb_q[(2*lane+half)*4+:4];
        write_partial |= (|write_strb_q[(2*lane+half)*4+:4])
                         && !(&write_strb_q[(2*lane+half)*4+:4]);
      end
    end
    write_expected = (write_burst_q.region == REGION_DMEM) && (write_units != '0);

    // tag at the sub-bank write port
    for (int lane = 0; lane < LANES; lane++) begin
      for (int half = 0; half < 2; half++) begin
        tag_hit[lane][half] = arb_lane_wr_mask_m[lane][half]
                              && (arb_lane_wr_data_m[lane][HALF_W*half+:HALF_W] != '0);
        tag_data[lane][half] = arb_lane_wr_data_m[lane][HALF_W*half+:HALF_W] ==
          unit_tag(2 * lane + half);
      end
    end
    tag_write    = tag_hit != '0;
    write_b_head = (write_track_q == TRACK_OPEN) && (write_b_skip_q == 0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_track_q    <= TRACK_IDLE;
      write_beat_q     <= '0;
      write_strb_q     <= '0;
      write_b_skip_q   <= '0;
      write_aw_skip_q  <= '0;
      write_aw_known_q <= 1'b0;
      write_burst_q    <= '0;
      write_count_q    <= '0;
    end else begin
      if (write_pick) begin
        write_track_q <= TRACK_OPEN;
        write_beat_q <= w_beat_q;
        write_strb_q <= s_axi_wstrb;
        write_b_skip_q <= w_open_q - (b_take ? 1'b1 : 1'b0);
        write_aw_known_q <= w_burst_known;
        write_burst_q <= w_burst;
        write_aw_skip_q  <= ledger_data_lead_q ?
            OPEN_W'(ledger_count_q) - (aw_meets_data ? 1'b1 : 1'b0) : '0;
      end
      if (write_aw_capture) begin
        write_aw_known_q <= 1'b1;
        write_burst_q    <= aw_now;
      end else if (aw_take && (write_track_q == TRACK_OPEN) && !write_aw_known_q) begin
        write_aw_skip_q <= write_aw_skip_q - 1'b1;
      end
      if (b_take && (write_track_q == TRACK_OPEN)) begin
        if (write_b_skip_q == 0) begin
          write_track_q <= TRACK_DONE;
        end else begin
          write_b_skip_q <= write_b_skip_q - 1'b1;
        end
      end
      if (tag_write && (write_count_q != 2'd3)) begin
        write_count_q <= write_count_q + 1'b1;
      end
    end
  end

  // The tagged beat carries its own pattern in each 32-bit unit and every
  // other beat carries zero. Write data only passes through the slave, so
  // the tag is what a lost, repeated or misplaced beat shows up in. The
  // tagged strobes stay within the byte lanes of the beat.
`ifdef CHECK_WRITE
  always_comb begin
    if (rst_n && w_take) begin
      for (int unit = 0; unit < UNITS; unit++) begin
        assume (s_axi_wdata[HALF_W*unit+:HALF_W] == (write_pick ? unit_tag(unit) : '0));
      end
    end
    if (rst_n && (write_track_q != TRACK_IDLE) && write_aw_known_q) begin
      assume ((write_strb_q & ~active_lanes(write_addr, write_burst_q.size)) == '0);
    end
  end
`endif

  // ===========================================================================
  // Tagged read burst
  // ===========================================================================

  track_e                  read_track_q;
  logic   [    OPEN_W-1:0] read_skip_q;
  logic   [           7:0] read_beat_q;
  burst_t                  read_burst_q;

  logic                    read_pick;
  logic                    read_beat_now;
  logic   [    PAGE_W-1:0] read_addr;
  logic   [    STRB_W-1:0] read_lanes;
  logic   [AXI_DATA_W-1:0] read_expect;
  logic   [AXI_DATA_W-1:0] read_mask;

  always_comb begin
    read_pick     = ar_take && pick_read && (read_track_q == TRACK_IDLE);
    read_beat_now = r_take && (read_track_q == TRACK_OPEN) && (read_skip_q == 0);
    read_addr     = beat_addr(read_burst_q, read_beat_q);
    read_lanes    = active_lanes(read_addr, read_burst_q.size);
    for (int lane = 0; lane < LANES; lane++) begin
      read_expect[VDATA_W*lane+:VDATA_W] = echo_word(
        read_addr[PAGE_W-1:PAGE_W-ROW_W], read_addr[BUS_OFS_W+SUB_BANK_W-1:BUS_OFS_W], lane);
    end
    for (int byte_lane = 0; byte_lane < STRB_W; byte_lane++) begin
      read_mask[8*byte_lane+:8] = {8{read_lanes[byte_lane]}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_track_q <= TRACK_IDLE;
      read_skip_q  <= '0;
      read_beat_q  <= '0;
      read_burst_q <= '0;
    end else begin
      if (read_pick) begin
        read_track_q <= TRACK_OPEN;
        read_skip_q <= ar_open_q - (r_last_take ? 1'b1 : 1'b0);
        read_beat_q <= '0;
        read_burst_q <= burst_of(
          s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst
        );
      end
      if (r_take && (read_track_q == TRACK_OPEN)) begin
        if (read_skip_q != 0) begin
          if (s_axi_rlast) begin
            read_skip_q <= read_skip_q - 1'b1;
          end
        end else begin
          read_beat_q <= read_beat_q + 1'b1;
          if (s_axi_rlast) begin
            read_track_q <= TRACK_DONE;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Queue soundness
  // ===========================================================================

  localparam int unsigned CMD_DEPTH = 4;
  localparam int unsigned W_DEPTH = 2;
  localparam int unsigned B_DEPTH = 4;
  localparam int unsigned FLIGHT_DEPTH = 4;
  localparam int unsigned R_DEPTH = 5;

  // Occupancy, flags and pointers of a flop FIFO agree, and ready rises one
  // cycle after reset
  function automatic logic fifo_sound(int count, int read_ptr, int write_ptr, logic in_ready,
                                      logic out_valid, int depth);
    int wrapped;

    wrapped = (read_ptr + count >= depth) ? read_ptr + count - depth : read_ptr + count;
    return (count <= depth) && (read_ptr < depth) && (write_ptr == wrapped)
           && (in_ready == (count != depth)) && (out_valid == (count != 0));
  endfunction

  function automatic int fifo_slot(int read_ptr, int slot, int depth);
    return (read_ptr + slot >= depth) ? read_ptr + slot - depth : read_ptr + slot;
  endfunction

  logic settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
    end
  end

`ifdef READ_FLOW
  // ===========================================================================
  // Read flow invariants
  // ===========================================================================
  // Strengthening for the induction. Every open read burst sits, oldest first,
  // in the read buffer, the reads in flight, the head beat, the burst
  // sequencer or the read address queue, and a burst whose last beat is not
  // built yet is in the sequencer. Flight entries leave exactly two cycles
  // after entry, except unmapped ones, which leave as soon as they reach the
  // head.

  logic              read_queues_ok;
  logic              read_credit_ok;
  logic              read_flight_order_ok;
  logic              read_shape_ok;
  logic              read_open_tail;
  logic              read_pmem_m;
  logic [       2:0] read_flight_dmem;
  logic [       2:0] read_flight_pmem;
  logic [OPEN_W-1:0] read_bursts;

  always_comb begin
    read_pmem_m = u_slave.pmem_read_m;

    read_queues_ok = fifo_sound(
      int'(u_slave.u_ar_fifo.count_q),
      int'(u_slave.u_ar_fifo.read_ptr_q),
      int'(u_slave.u_ar_fifo.write_ptr_q),
      u_slave.u_ar_fifo.in_ready_q,
      u_slave.u_ar_fifo.out_valid_q,
      CMD_DEPTH
    ) && fifo_sound(
      int'(u_slave.u_rd_flight.count_q),
      int'(u_slave.u_rd_flight.read_ptr_q),
      int'(u_slave.u_rd_flight.write_ptr_q),
      u_slave.u_rd_flight.in_ready_q,
      u_slave.u_rd_flight.out_valid_q,
      FLIGHT_DEPTH
    ) && fifo_sound(
      int'(u_slave.u_r_fifo.count_q),
      int'(u_slave.u_r_fifo.read_ptr_q),
      int'(u_slave.u_r_fifo.write_ptr_q),
      u_slave.u_r_fifo.in_ready_q,
      u_slave.u_r_fifo.out_valid_q,
      R_DEPTH
    );

    read_credit_ok = int'(u_slave.r_credit_q) + int'(u_slave.u_rd_beat.beat_valid_q)
                     + int'(u_slave.u_rd_flight.count_q) + int'(u_slave.u_r_fifo.count_q)
                     == R_DEPTH;

    read_bursts = '0;
    read_open_tail = 1'b0;
    read_flight_dmem = '0;
    read_flight_pmem = '0;
    read_shape_ok = 1'b1;

    // read buffer
    for (int slot = 0; slot < R_DEPTH; slot++) begin
      if (slot < int'(u_slave.u_r_fifo.count_q)) begin
        automatic int index = fifo_slot(int'(u_slave.u_r_fifo.read_ptr_q), slot, R_DEPTH);
        read_bursts    = read_bursts + OPEN_W'(u_slave.u_r_fifo.entry_q[index].last);
        read_open_tail = !u_slave.u_r_fifo.entry_q[index].last;
      end
    end

    // reads in flight
    for (int slot = 0; slot < FLIGHT_DEPTH; slot++) begin
      if (slot < int'(u_slave.u_rd_flight.count_q)) begin
        automatic int index = fifo_slot(int'(u_slave.u_rd_flight.read_ptr_q), slot, FLIGHT_DEPTH);
        read_flight_dmem += 3'(u_slave.u_rd_flight.entry_q[index].target == TARGET_DMEM);
        read_flight_pmem += 3'(u_slave.u_rd_flight.entry_q[index].target == TARGET_PMEM);
        read_bursts    = read_bursts + OPEN_W'(u_slave.u_rd_flight.entry_q[index].last);
        read_open_tail = !u_slave.u_rd_flight.entry_q[index].last;
      end
    end

    // head beat and burst sequencer
    if (u_slave.u_rd_beat.beat_valid_q) begin
      read_bursts    = read_bursts + OPEN_W'(u_slave.u_rd_beat.beat_q.last);
      read_open_tail = !u_slave.u_rd_beat.beat_q.last;
    end
    read_shape_ok &= !read_open_tail || u_slave.u_rd_beat.u_burst.active_q;
    if (u_slave.u_rd_beat.u_burst.active_q) begin
      read_bursts = read_bursts + 1'b1;
    end

    // read address queue
    for (int slot = 0; slot < CMD_DEPTH; slot++) begin
      if (slot < int'(u_slave.u_ar_fifo.count_q)) begin
        automatic int index = fifo_slot(int'(u_slave.u_ar_fifo.read_ptr_q), slot, CMD_DEPTH);
        read_shape_ok &= burst_legal(
          u_slave.u_ar_fifo.entry_q[index].addr,
          u_slave.u_ar_fifo.entry_q[index].len,
          u_slave.u_ar_fifo.entry_q[index].size,
          u_slave.u_ar_fifo.entry_q[index].burst
        );
        read_bursts = read_bursts + 1'b1;
      end
    end

    // The older of two flight entries is in its second cycle, at the data
    // stage of its memory
    read_flight_order_ok = (u_slave.u_rd_flight.count_q <= 2)
                           && (read_flight_dmem == 3'(u_arb.read_m) + 3'(u_arb.read_d))
                           && (read_flight_pmem == 3'(read_pmem_m) + 3'(u_slave.pmem_read_d));
    if (u_slave.u_rd_flight.count_q == 2) begin
      automatic int head = int'(u_slave.u_rd_flight.read_ptr_q);
      automatic int tail = fifo_slot(head, 1, FLIGHT_DEPTH);
      read_flight_order_ok &=
        ((u_slave.u_rd_flight.entry_q[head].target == TARGET_DMEM) == u_arb.read_d)
        && ((u_slave.u_rd_flight.entry_q[head].target == TARGET_PMEM) == u_slave.pmem_read_d)
        && ((u_slave.u_rd_flight.entry_q[tail].target == TARGET_DMEM) == u_arb.read_m)
        && ((u_slave.u_rd_flight.entry_q[tail].target == TARGET_PMEM) == read_pmem_m);
    end
  end

  always_comb begin
    if (rst_n && !settled_q) begin
      assert (ar_open_q == 0);
      assert (!u_slave.u_rd_beat.u_burst.active_q && !u_arb.read_m && !u_arb.read_d);
      assert (!u_slave.pmem_read_m && !u_slave.pmem_read_d);
    end
    if (rst_n) begin
      assert (read_queues_ok);
      assert (read_credit_ok);
      assert (read_flight_order_ok);
      assert (read_shape_ok);
      assert (read_bursts == ar_open_q);
    end
  end
`endif

`ifdef WRITE_FLOW
  // ===========================================================================
  // Write flow invariants
  // ===========================================================================
  // Strengthening for the induction. Every write burst whose address is
  // accepted and whose response is not taken sits in the write address
  // queue, the burst sequencer, the head beat, the writes in flight or the
  // response queue, and holds its response credit from its start.

  logic              write_queues_ok;
  logic              write_shape_ok;
  logic              write_open_tail;
  logic [OPEN_W-1:0] write_started;
  logic [OPEN_W-1:0] write_bursts;

  always_comb begin
    write_queues_ok = fifo_sound(
      int'(u_slave.u_aw_fifo.count_q),
      int'(u_slave.u_aw_fifo.read_ptr_q),
      int'(u_slave.u_aw_fifo.write_ptr_q),
      u_slave.u_aw_fifo.in_ready_q,
      u_slave.u_aw_fifo.out_valid_q,
      CMD_DEPTH
    ) && fifo_sound(
      int'(u_slave.u_w_fifo.count_q),
      int'(u_slave.u_w_fifo.read_ptr_q),
      int'(u_slave.u_w_fifo.write_ptr_q),
      u_slave.u_w_fifo.in_ready_q,
      u_slave.u_w_fifo.out_valid_q,
      W_DEPTH
    ) && fifo_sound(
      int'(u_slave.u_wr_flight.count_q),
      int'(u_slave.u_wr_flight.read_ptr_q),
      int'(u_slave.u_wr_flight.write_ptr_q),
      u_slave.u_wr_flight.in_ready_q,
      u_slave.u_wr_flight.out_valid_q,
      FLIGHT_DEPTH
    ) && fifo_sound(
      int'(u_slave.u_b_fifo.count_q),
      int'(u_slave.u_b_fifo.read_ptr_q),
      int'(u_slave.u_b_fifo.write_ptr_q),
      u_slave.u_b_fifo.in_ready_q,
      u_slave.u_b_fifo.out_valid_q,
      B_DEPTH
    );

    // started bursts whose response is not queued yet
    write_started = '0;
    write_open_tail = 1'b0;
    for (int slot = 0; slot < FLIGHT_DEPTH; slot++) begin
      if (slot < int'(u_slave.u_wr_flight.count_q)) begin
        automatic int index = fifo_slot(int'(u_slave.u_wr_flight.read_ptr_q), slot, FLIGHT_DEPTH);
        write_started   = write_started + OPEN_W'(u_slave.u_wr_flight.entry_q[index].last);
        write_open_tail = !u_slave.u_wr_flight.entry_q[index].last;
      end
    end
    if (u_slave.u_wr_beat.beat_valid_q) begin
      write_started   = write_started + OPEN_W'(u_slave.u_wr_beat.beat_q.last);
      write_open_tail = !u_slave.u_wr_beat.beat_q.last;
    end
    write_shape_ok = !write_open_tail || u_slave.u_wr_beat.u_burst.active_q;
    if (u_slave.u_wr_beat.u_burst.active_q) begin
      write_started = write_started + 1'b1;
    end

    write_shape_ok &= int'(u_slave.b_credit_q) + int'(write_started)
                      + int'(u_slave.u_b_fifo.count_q) == B_DEPTH;
    write_bursts = write_started + OPEN_W'(u_slave.u_b_fifo.count_q)
                   + OPEN_W'(u_slave.u_aw_fifo.count_q);
  end

  always_comb begin
    if (rst_n && !settled_q) begin
      assert (aw_open_q == 0);
      assert (!u_slave.u_wr_beat.u_burst.active_q && !u_slave.u_wr_beat.beat_valid_q);
    end
    if (rst_n) begin
      assert (write_queues_ok);
      assert (write_shape_ok);
      assert (write_bursts == aw_open_q);
    end
  end
`endif

  // ===========================================================================
  // Assertions
  // ===========================================================================

  always_comb begin
    if (!rst_n) begin
      // quiet in reset
      assert (!s_axi_awready && !s_axi_wready && !s_axi_arready);
      assert (!s_axi_bvalid && !s_axi_rvalid);
      assert (!slave_arb_wr_valid && !slave_arb_rd_valid && !slave_pmem_req);
    end
  end

`ifdef CHECK_WRITE
  always_comb begin
    if (rst_n) begin
      // harness bounds
      assert (aw_open_q != '1);
`ifndef WRITE_FLOW
      assert (!ledger_push || ledger_pop || (ledger_count_q != (LEDGER_PTR_W + 1)'(LEDGER_DEPTH)));
      assert (w_open_q != '1);
`endif

      // response held until taken, never without its burst
      if (b_hold_q) begin
        assert (s_axi_bvalid && (s_axi_bid == bid_q) && (s_axi_bresp == bresp_q));
      end
      if (s_axi_bvalid) begin
        assert (aw_open_q != 0);
`ifndef WRITE_FLOW
        assert (w_open_q != 0);
`endif
      end

      // beat offered to the arbiter held until taken
      if (wr_beat_hold_q) begin
        assert (slave_arb_wr_valid && (slave_arb_wr_row == wr_beat_row_q)
                && (slave_arb_wr_sub == wr_beat_sub_q)
                && (slave_arb_wr_halves == wr_beat_halves_q)
                && (slave_arb_wr_data == wr_beat_data_q));
      end

`ifndef WRITE_FLOW
      // tagged beat reaches the sub-banks once, where its address and strobes
      // say, and before the response of its burst
      if (tag_write) begin
        assert (write_track_q == TRACK_OPEN);
        assert (write_count_q == 2'd0);
        assert (write_aw_known_q && write_expected);
        assert (arb_lane_wr_row_m == write_addr[PAGE_W-1:PAGE_W-ROW_W]);
        assert (arb_lane_wr_sub_m == write_addr[BUS_OFS_W+SUB_BANK_W-1:BUS_OFS_W]);
        assert (arb_lane_wr_mask_m == write_units);
        for (int lane = 0; lane < LANES; lane++) begin
          for (int half = 0; half < 2; half++) begin
            assert (!arb_lane_wr_mask_m[lane][half] || tag_data[lane][half]);
          end
        end
      end
      if (write_b_head && s_axi_bvalid) begin
        assert (write_aw_known_q);
        assert (write_count_q == (write_expected ? 2'd1 : 2'd0));
        assert (s_axi_bid == write_burst_q.id);
        if (write_burst_q.region == REGION_DECERR) begin
          assert (s_axi_bresp == RESP_DECERR);
        end
        if (write_burst_q.region == REGION_DMEM) begin
          assert ((s_axi_bresp == RESP_OKAY) || (s_axi_bresp == RESP_SLVERR));
          if (write_partial) begin
            assert (s_axi_bresp == RESP_SLVERR);
          end
        end
      end
`endif
    end
  end
`endif

`ifdef CHECK_READ
  always_comb begin
    if (rst_n) begin
      assert (ar_open_q != '1);

      // read data held until taken, never without its burst
      if (r_hold_q) begin
        assert (s_axi_rvalid && (s_axi_rid == rid_q) && (s_axi_rdata == rdata_q)
                && (s_axi_rresp == rresp_q) && (s_axi_rlast == rlast_q));
      end
      if (s_axi_rvalid) begin
        assert (ar_open_q != 0);
      end

      // beat offered to the arbiter held until taken
      if (rd_beat_hold_q) begin
        assert (slave_arb_rd_valid && (slave_arb_rd_row == rd_beat_row_q)
                && (slave_arb_rd_sub == rd_beat_sub_q)
                && (slave_arb_rd_lanes == rd_beat_lanes_q));
      end

`ifndef READ_FLOW
      // tagged burst in request order, with its own data and length
      if (read_beat_now) begin
        assert (s_axi_rid == read_burst_q.id);
        assert (s_axi_rlast == (read_beat_q == read_burst_q.len));
        if (read_burst_q.region == REGION_DMEM) begin
          assert (s_axi_rresp == RESP_OKAY);
          assert ((s_axi_rdata & read_mask) == (read_expect & read_mask));
        end
        if (read_burst_q.region == REGION_DECERR) begin
          assert (s_axi_rresp == RESP_DECERR);
          assert (s_axi_rdata == '0);
        end
      end
`endif
    end
  end
`endif

endmodule
