// =============================================================================
// ils_axi_slave.sv : AXI4 slave for data and program memory
// =============================================================================

module ils_axi_slave
  import ils_pkg::*;
  import ils_axi_pkg::*;
#(
  parameter  int unsigned LANES      = 16,
  parameter  int unsigned DMEM_WORDS = 1024,
  parameter  int unsigned AXI_DATA_W = 512,
  localparam int unsigned ROW_W      = $clog2(DMEM_WORDS / SUB_BANKS),
  localparam int unsigned STRB_W     = AXI_DATA_W / 8,
  localparam int unsigned BUNDLES    = AXI_DATA_W / BUNDLE_W
) (
  input logic clk,
  input logic rst_n,

  // write address
  input  logic [  AXI_ID_W-1:0] s_axi_awid,
  input  logic [AXI_ADDR_W-1:0] s_axi_awaddr,
  input  logic [           7:0] s_axi_awlen,
  input  logic [           2:0] s_axi_awsize,
  input  logic [           1:0] s_axi_awburst,
  input  logic                  s_axi_awvalid,
  output logic                  s_axi_awready,

  // write data
  input  logic [AXI_DATA_W-1:0] s_axi_wdata,
  input  logic [    STRB_W-1:0] s_axi_wstrb,
  input  logic                  s_axi_wlast,
  input  logic                  s_axi_wvalid,
  output logic                  s_axi_wready,

  // write response
  output logic [AXI_ID_W-1:0] s_axi_bid,
  output logic [         1:0] s_axi_bresp,
  output logic                s_axi_bvalid,
  input  logic                s_axi_bready,

  // read address
  input  logic [  AXI_ID_W-1:0] s_axi_arid,
  input  logic [AXI_ADDR_W-1:0] s_axi_araddr,
  input  logic [           7:0] s_axi_arlen,
  input  logic [           2:0] s_axi_arsize,
  input  logic [           1:0] s_axi_arburst,
  input  logic                  s_axi_arvalid,
  output logic                  s_axi_arready,

  // read data
  output logic [  AXI_ID_W-1:0] s_axi_rid,
  output logic [AXI_DATA_W-1:0] s_axi_rdata,
  output logic [           1:0] s_axi_rresp,
  output logic                  s_axi_rlast,
  output logic                  s_axi_rvalid,
  input  logic                  s_axi_rready,

  // sub-bank arbiter
  output logic                               slave_arb_wr_valid,
  output logic [     ROW_W-1:0]              slave_arb_wr_row,
  output logic [SUB_BANK_W-1:0]              slave_arb_wr_sub,
  output logic [     LANES-1:0][        1:0] slave_arb_wr_halves,
  output logic [     LANES-1:0][VDATA_W-1:0] slave_arb_wr_data,
  input  logic                               arb_slave_wr_ready,
  input  logic                               arb_slave_wr_done,
  output logic                               slave_arb_rd_valid,
  output logic [     ROW_W-1:0]              slave_arb_rd_row,
  output logic [SUB_BANK_W-1:0]              slave_arb_rd_sub,
  output logic [     LANES-1:0]              slave_arb_rd_lanes,
  input  logic                               arb_slave_rd_ready,
  input  logic                               arb_slave_rd_valid,
  input  logic [     LANES-1:0][VDATA_W-1:0] arb_slave_rd_data,

  // program memory
  input  logic                  debug_host_pmem_en,
  output logic                  slave_pmem_req,
  output logic                  slave_pmem_we,
  output logic [      PC_W-1:0] slave_pmem_addr,
  output logic [   BUNDLES-1:0] slave_pmem_bundle_en,
  output logic [AXI_DATA_W-1:0] slave_pmem_wdata,
  input  logic [AXI_DATA_W-1:0] pmem_slave_rdata
);

  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned BEAT_LANES = AXI_DATA_W / VDATA_W;

  // ===========================================================================
  // Queue depths
  // ===========================================================================

  localparam int unsigned CMD_DEPTH = 4;
  localparam int unsigned W_DEPTH = 2;
  localparam int unsigned B_DEPTH = 4;
  localparam int unsigned FLIGHT_DEPTH = 4;
  // Covers the five cycles from reserving an entry to RREADY
  localparam int unsigned R_DEPTH = 5;

  localparam int unsigned B_COUNT_W = $clog2(B_DEPTH + 1);
  localparam int unsigned R_COUNT_W = $clog2(R_DEPTH + 1);

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [STRB_W-1:0]     strb;
  } w_entry_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    axi_resp_e             resp;
    logic                  last;
    logic [AXI_DATA_W-1:0] data;
  } r_entry_t;

  typedef struct packed {
    logic                dmem;
    logic                last;
    logic [AXI_ID_W-1:0] id;
    axi_resp_e           resp;
  } write_flight_t;

  typedef struct packed {
    axi_target_e           target;
    logic                  last;
    logic [AXI_ID_W-1:0]   id;
    axi_resp_e             resp;
    logic [LANE_W-1:0]     lane_base;
    logic [BEAT_LANES-1:0] chunks;
  } read_flight_t;

  // ===========================================================================
  // Address and write data queues
  // ===========================================================================

  axi_cmd_t aw_in_cmd;
  logic     aw_fifo_valid;
  axi_cmd_t aw_fifo_cmd;
  logic     aw_fifo_ready;
  w_entry_t w_in_entry;
  logic     w_fifo_valid;
  w_entry_t w_fifo_entry;
  logic     w_fifo_ready;
  axi_cmd_t ar_in_cmd;
  logic     ar_fifo_valid;
  axi_cmd_t ar_fifo_cmd;
  logic     ar_fifo_ready;

  always_comb begin
    aw_in_cmd.id    = s_axi_awid;
    aw_in_cmd.addr  = s_axi_awaddr;
    aw_in_cmd.len   = s_axi_awlen;
    aw_in_cmd.size  = s_axi_awsize;
    aw_in_cmd.burst = s_axi_awburst;

    w_in_entry.data = s_axi_wdata;
    w_in_entry.strb = s_axi_wstrb;

    ar_in_cmd.id    = s_axi_arid;
    ar_in_cmd.addr  = s_axi_araddr;
    ar_in_cmd.len   = s_axi_arlen;
    ar_in_cmd.size  = s_axi_arsize;
    ar_in_cmd.burst = s_axi_arburst;
  end

  // Host readies are low while the synchronized reset is asserted. The reset
  // enters the port outputs only, to keep it out of the queue logic.
  logic aw_fifo_room;
  logic w_fifo_room;
  logic ar_fifo_room;

  assign s_axi_awready = aw_fifo_room && rst_n;
  assign s_axi_wready  = w_fifo_room && rst_n;
  assign s_axi_arready = ar_fifo_room && rst_n;

  ils_fifo #(
    .entry_t(axi_cmd_t),
    .DEPTH  (CMD_DEPTH)
  ) u_aw_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (s_axi_awvalid),
    .in_data  (aw_in_cmd),
    .in_ready (aw_fifo_room),
    .out_valid(aw_fifo_valid),
    .out_data (aw_fifo_cmd),
    .out_ready(aw_fifo_ready)
  );

  ils_fifo #(
    .entry_t(w_entry_t),
    .DEPTH  (W_DEPTH)
  ) u_w_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (s_axi_wvalid),
    .in_data  (w_in_entry),
    .in_ready (w_fifo_room),
    .out_valid(w_fifo_valid),
    .out_data (w_fifo_entry),
    .out_ready(w_fifo_ready)
  );

  ils_fifo #(
    .entry_t(axi_cmd_t),
    .DEPTH  (CMD_DEPTH)
  ) u_ar_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (s_axi_arvalid),
    .in_data  (ar_in_cmd),
    .in_ready (ar_fifo_room),
    .out_valid(ar_fifo_valid),
    .out_data (ar_fifo_cmd),
    .out_ready(ar_fifo_ready)
  );

  // WLAST is not used because AWLEN gives the beat count
  logic unused_wlast;
  assign unused_wlast = s_axi_wlast;

  // ===========================================================================
  // Beat builders
  // ===========================================================================

  logic                              b_credit_ok;
  logic                              wr_beat_valid;
  axi_target_e                       wr_beat_target;
  axi_resp_e                         wr_beat_resp;
  logic                              wr_beat_last;
  logic        [  AXI_ID_W-1:0]      wr_beat_id;
  logic        [     ROW_W-1:0]      wr_beat_row;
  logic        [SUB_BANK_W-1:0]      wr_beat_sub;
  logic        [     LANES-1:0][1:0] wr_beat_halves;
  logic        [AXI_DATA_W-1:0]      wr_beat_data;
  logic        [      PC_W-1:0]      wr_beat_bundle;
  logic        [   BUNDLES-1:0]      wr_beat_bundle_en;
  logic                              wr_take;

  ils_axi_wr_beat #(
    .LANES     (LANES),
    .DMEM_WORDS(DMEM_WORDS),
    .AXI_DATA_W(AXI_DATA_W)
  ) u_wr_beat (
    .clk           (clk),
    .rst_n         (rst_n),
    .aw_valid      (aw_fifo_valid),
    .aw_cmd        (aw_fifo_cmd),
    .aw_ready      (aw_fifo_ready),
    .b_credit_ok   (b_credit_ok),
    .w_valid       (w_fifo_valid),
    .w_data        (w_fifo_entry.data),
    .w_strb        (w_fifo_entry.strb),
    .w_ready       (w_fifo_ready),
    .beat_valid    (wr_beat_valid),
    .beat_target   (wr_beat_target),
    .beat_resp     (wr_beat_resp),
    .beat_last     (wr_beat_last),
    .beat_id       (wr_beat_id),
    .beat_row      (wr_beat_row),
    .beat_sub      (wr_beat_sub),
    .beat_halves   (wr_beat_halves),
    .beat_data     (wr_beat_data),
    .beat_bundle   (wr_beat_bundle),
    .beat_bundle_en(wr_beat_bundle_en),
    .beat_take     (wr_take)
  );

  logic                         r_credit_ok;
  logic                         r_credit_take;
  logic                         rd_beat_valid;
  axi_target_e                  rd_beat_target;
  axi_resp_e                    rd_beat_resp;
  logic                         rd_beat_last;
  logic        [  AXI_ID_W-1:0] rd_beat_id;
  logic        [     ROW_W-1:0] rd_beat_row;
  logic        [SUB_BANK_W-1:0] rd_beat_sub;
  logic        [     LANES-1:0] rd_beat_lanes;
  logic        [    LANE_W-1:0] rd_beat_lane_base;
  logic        [BEAT_LANES-1:0] rd_beat_chunks;
  logic        [      PC_W-1:0] rd_beat_bundle;
  logic        [   BUNDLES-1:0] rd_beat_bundle_en;
  logic                         rd_take;

  ils_axi_rd_beat #(
    .LANES     (LANES),
    .DMEM_WORDS(DMEM_WORDS),
    .AXI_DATA_W(AXI_DATA_W)
  ) u_rd_beat (
    .clk           (clk),
    .rst_n         (rst_n),
    .ar_valid      (ar_fifo_valid),
    .ar_cmd        (ar_fifo_cmd),
    .ar_ready      (ar_fifo_ready),
    .r_credit_ok   (r_credit_ok),
    .r_credit_take (r_credit_take),
    .beat_valid    (rd_beat_valid),
    .beat_target   (rd_beat_target),
    .beat_resp     (rd_beat_resp),
    .beat_last     (rd_beat_last),
    .beat_id       (rd_beat_id),
    .beat_row      (rd_beat_row),
    .beat_sub      (rd_beat_sub),
    .beat_lanes    (rd_beat_lanes),
    .beat_lane_base(rd_beat_lane_base),
    .beat_chunks   (rd_beat_chunks),
    .beat_bundle   (rd_beat_bundle),
    .beat_bundle_en(rd_beat_bundle_en),
    .beat_take     (rd_take)
  );

  // ===========================================================================
  // Beat take
  // ===========================================================================

  logic wr_flight_ready;
  logic rd_flight_ready;
  logic wr_is_dmem;
  logic wr_is_pmem;
  logic rd_is_dmem;
  logic rd_is_pmem;
  logic wr_pmem_bundles;
  logic wr_pmem_request;
  logic rd_pmem_request;
  logic pmem_grant_write;
  logic pmem_grant_read;

  always_comb begin
    wr_is_dmem         = wr_beat_target == TARGET_DMEM;
    wr_is_pmem         = wr_beat_target == TARGET_PMEM;
    rd_is_dmem         = rd_beat_target == TARGET_DMEM;
    rd_is_pmem         = rd_beat_target == TARGET_PMEM;

    // A partial-strobe beat with no whole bundle writes nothing, so it takes
    // no program-memory cycle and completes like an unmapped beat.
    wr_pmem_bundles    = wr_is_pmem && debug_host_pmem_en && (wr_beat_bundle_en != '0);

    slave_arb_wr_valid = wr_beat_valid && wr_is_dmem && wr_flight_ready;
    slave_arb_rd_valid = rd_beat_valid && rd_is_dmem && rd_flight_ready;
    wr_pmem_request    = wr_beat_valid && wr_pmem_bundles && wr_flight_ready;
    rd_pmem_request    = rd_beat_valid && rd_is_pmem && debug_host_pmem_en && rd_flight_ready;

    // beats that touch no memory complete without a grant
    if (wr_is_dmem) begin
      wr_take = slave_arb_wr_valid && arb_slave_wr_ready;
    end else if (wr_pmem_bundles) begin
      wr_take = pmem_grant_write;
    end else begin
      wr_take = wr_beat_valid && wr_flight_ready;
    end

    if (rd_is_dmem) begin
      rd_take = slave_arb_rd_valid && arb_slave_rd_ready;
    end else if (rd_is_pmem && debug_host_pmem_en) begin
      rd_take = pmem_grant_read;
    end else begin
      rd_take = rd_beat_valid && rd_flight_ready;
    end
  end

  always_comb begin
    slave_arb_wr_row    = wr_beat_row;
    slave_arb_wr_sub    = wr_beat_sub;
    slave_arb_wr_halves = wr_beat_halves;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      slave_arb_wr_data[lane] = wr_beat_data[(lane%BEAT_LANES)*VDATA_W+:VDATA_W];
    end

    slave_arb_rd_row   = rd_beat_row;
    slave_arb_rd_sub   = rd_beat_sub;
    slave_arb_rd_lanes = rd_beat_lanes;
  end

  // ===========================================================================
  // Program memory port
  // ===========================================================================

  axi_turn_e pmem_turn_q;
  logic      pmem_contest;
  logic      pmem_read_m;
  logic      pmem_read_d;

  always_comb begin
    pmem_contest     = wr_pmem_request && rd_pmem_request;
    pmem_grant_write = wr_pmem_request && (!pmem_contest || (pmem_turn_q == TURN_WRITE));
    pmem_grant_read  = rd_pmem_request && (!pmem_contest || (pmem_turn_q == TURN_READ));
  end

  // The program memory registers the request beside its macros.
  always_comb begin
    slave_pmem_req       = pmem_grant_write || pmem_grant_read;
    slave_pmem_we        = pmem_grant_write;
    slave_pmem_addr      = pmem_grant_write ? wr_beat_bundle : rd_beat_bundle;
    slave_pmem_bundle_en = pmem_grant_write ? wr_beat_bundle_en : rd_beat_bundle_en;
    slave_pmem_wdata     = wr_beat_data;
  end

  // read data two cycles after the grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pmem_turn_q <= TURN_WRITE;
      pmem_read_m <= 1'b0;
      pmem_read_d <= 1'b0;
    end else begin
      if (pmem_contest) begin
        pmem_turn_q <= pmem_grant_write ? TURN_READ : TURN_WRITE;
      end
      pmem_read_m <= pmem_grant_read;
      pmem_read_d <= pmem_read_m;
    end
  end

  // ===========================================================================
  // Write completion
  // ===========================================================================

  write_flight_t wr_flight_entry;
  logic          wr_flight_valid;
  write_flight_t wr_flight_head;
  logic          wr_flight_pop;
  axi_resp_e     wr_resp_q;
  logic          b_push;
  axi_b_t        b_entry;
  // The credit keeps room for every push, the bound checker samples the flag
  /* verilator lint_off UNUSEDSIGNAL */
  logic          b_fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    wr_flight_entry.dmem = wr_is_dmem;
    wr_flight_entry.last = wr_beat_last;
    wr_flight_entry.id = wr_beat_id;
    wr_flight_entry.resp = (wr_is_pmem && !debug_host_pmem_en) ?
      resp_merge(wr_beat_resp, RESP_SLVERR) : wr_beat_resp;
  end

  ils_fifo #(
    .entry_t(write_flight_t),
    .DEPTH  (FLIGHT_DEPTH)
  ) u_wr_flight (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (wr_take),
    .in_data  (wr_flight_entry),
    .in_ready (wr_flight_ready),
    .out_valid(wr_flight_valid),
    .out_data (wr_flight_head),
    .out_ready(wr_flight_pop)
  );

  // The done pulse comes two cycles after the grant, and every beat ahead
  // leaves within two cycles of its take, so the pulse always finds its own
  // beat at the head. The bound checker holds this.
  assign wr_flight_pop = wr_flight_valid && (!wr_flight_head.dmem || arb_slave_wr_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_resp_q <= RESP_OKAY;
    end else if (wr_flight_pop) begin
      wr_resp_q <= wr_flight_head.last ? RESP_OKAY : resp_merge(wr_resp_q, wr_flight_head.resp);
    end
  end

  always_comb begin
    b_push       = wr_flight_pop && wr_flight_head.last;
    b_entry.id   = wr_flight_head.id;
    b_entry.resp = resp_merge(wr_resp_q, wr_flight_head.resp);
  end

  // ===========================================================================
  // Write response
  // ===========================================================================

  axi_b_t                 b_head;
  logic   [B_COUNT_W-1:0] b_credit_q;
  logic                   b_release;

  ils_fifo #(
    .entry_t(axi_b_t),
    .DEPTH  (B_DEPTH)
  ) u_b_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (b_push),
    .in_data  (b_entry),
    .in_ready (b_fifo_ready),
    .out_valid(s_axi_bvalid),
    .out_data (b_head),
    .out_ready(s_axi_bready)
  );

  // Queue storage has no reset, so response fields read zero while no
  // response is offered.
  assign s_axi_bid   = s_axi_bvalid ? b_head.id : '0;
  assign s_axi_bresp = s_axi_bvalid ? b_head.resp : '0;

  // A burst reserves its response entry when it starts
  assign b_release   = s_axi_bvalid && s_axi_bready;
  assign b_credit_ok = b_credit_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_credit_q <= B_COUNT_W'(B_DEPTH);
    end else if (aw_fifo_ready && !b_release) begin
      b_credit_q <= b_credit_q - 1'b1;
    end else if (b_release && !aw_fifo_ready) begin
      b_credit_q <= b_credit_q + 1'b1;
    end
  end

  // ===========================================================================
  // Read return
  // ===========================================================================

  read_flight_t                  rd_flight_entry;
  logic                          rd_flight_valid;
  read_flight_t                  rd_flight_head;
  logic                          rd_flight_pop;
  logic         [AXI_DATA_W-1:0] dmem_beat_data;
  r_entry_t                      r_entry;
  // The credit keeps room for every push, the bound checker samples the flag
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          r_fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    rd_flight_entry.last      = rd_beat_last;
    rd_flight_entry.id        = rd_beat_id;
    rd_flight_entry.lane_base = rd_beat_lane_base;
    rd_flight_entry.chunks    = rd_beat_chunks;
    if (rd_is_pmem && !debug_host_pmem_en) begin
      rd_flight_entry.target = TARGET_NONE;
      rd_flight_entry.resp   = RESP_SLVERR;
    end else begin
      rd_flight_entry.target = rd_beat_target;
      rd_flight_entry.resp   = rd_beat_resp;
    end
  end

  ils_fifo #(
    .entry_t(read_flight_t),
    .DEPTH  (FLIGHT_DEPTH)
  ) u_rd_flight (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (rd_take),
    .in_data  (rd_flight_entry),
    .in_ready (rd_flight_ready),
    .out_valid(rd_flight_valid),
    .out_data (rd_flight_head),
    .out_ready(rd_flight_pop)
  );

  always_comb begin
    case (rd_flight_head.target)
      TARGET_DMEM: rd_flight_pop = rd_flight_valid && arb_slave_rd_valid;
      TARGET_PMEM: rd_flight_pop = rd_flight_valid && pmem_read_d;
      default:     rd_flight_pop = rd_flight_valid;
    endcase
  end

  // lane group of the beat
  always_comb begin
    dmem_beat_data = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (rd_flight_head.lane_base == LANE_W'(lane - lane % BEAT_LANES)) begin
        dmem_beat_data[(lane%BEAT_LANES)*VDATA_W+:VDATA_W] = arb_slave_rd_data[lane];
      end
    end
  end

  always_comb begin
    r_entry.id   = rd_flight_head.id;
    r_entry.resp = rd_flight_head.resp;
    r_entry.last = rd_flight_head.last;
    for (int unsigned chunk = 0; chunk < BEAT_LANES; chunk++) begin
      logic [VDATA_W-1:0] chunk_data;
      case (rd_flight_head.target)
        TARGET_DMEM: chunk_data = dmem_beat_data[chunk*VDATA_W+:VDATA_W];
        TARGET_PMEM: chunk_data = pmem_slave_rdata[chunk*VDATA_W+:VDATA_W];
        default:     chunk_data = '0;
      endcase
      r_entry.data[chunk*VDATA_W+:VDATA_W] = rd_flight_head.chunks[chunk] ? chunk_data : '0;
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================

  r_entry_t                 r_head;
  logic     [R_COUNT_W-1:0] r_credit_q;
  logic                     r_release;

  ils_fifo #(
    .entry_t(r_entry_t),
    .DEPTH  (R_DEPTH)
  ) u_r_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (rd_flight_pop),
    .in_data  (r_entry),
    .in_ready (r_fifo_ready),
    .out_valid(s_axi_rvalid),
    .out_data (r_head),
    .out_ready(s_axi_rready)
  );

  assign s_axi_rid   = s_axi_rvalid ? r_head.id : '0;
  assign s_axi_rresp = s_axi_rvalid ? r_head.resp : '0;
  assign s_axi_rlast = s_axi_rvalid && r_head.last;
  assign s_axi_rdata = r_head.data;

  // A beat reserves its read buffer entry before it is offered
  assign r_release   = s_axi_rvalid && s_axi_rready;
  assign r_credit_ok = r_credit_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_credit_q <= R_COUNT_W'(R_DEPTH);
    end else if (r_credit_take && !r_release) begin
      r_credit_q <= r_credit_q - 1'b1;
    end else if (r_release && !r_credit_take) begin
      r_credit_q <= r_credit_q + 1'b1;
    end
  end

endmodule
