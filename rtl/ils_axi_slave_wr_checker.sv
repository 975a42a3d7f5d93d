// =============================================================================
// ils_axi_slave_wr_checker.sv : Assertions on the AXI4 slave write side
// =============================================================================

module ils_axi_slave_wr_checker
  import ils_pkg::*;
  import ils_axi_pkg::*;
#(
  parameter  int unsigned LANES        = 16,
  parameter  int unsigned DMEM_WORDS   = 1024,
  parameter  int unsigned AXI_DATA_W   = 512,
  parameter  int unsigned CMD_DEPTH    = 4,
  parameter  int unsigned W_DEPTH      = 2,
  parameter  int unsigned B_DEPTH      = 4,
  parameter  int unsigned FLIGHT_DEPTH = 4,
  localparam int unsigned ROW_W        = $clog2(DMEM_WORDS / SUB_BANKS),
  localparam int unsigned FIFOS        = 4
) (
  input logic clk,
  input logic rst_n,

  // request channels, valid and ready come with the queues below
  input logic [    AXI_ID_W-1:0] s_axi_awid,
  input logic [  AXI_ADDR_W-1:0] s_axi_awaddr,
  input logic [             7:0] s_axi_awlen,
  input logic [             2:0] s_axi_awsize,
  input logic [             1:0] s_axi_awburst,
  input logic [  AXI_DATA_W-1:0] s_axi_wdata,
  input logic [AXI_DATA_W/8-1:0] s_axi_wstrb,
  input logic                    s_axi_wlast,

  // response channel
  input logic [AXI_ID_W-1:0] s_axi_bid,
  input logic [         1:0] s_axi_bresp,
  input logic                s_axi_bvalid,
  input logic                s_axi_bready,

  // arbiter handshakes
  input logic                               slave_arb_wr_valid,
  input logic [     ROW_W-1:0]              slave_arb_wr_row,
  input logic [SUB_BANK_W-1:0]              slave_arb_wr_sub,
  input logic [     LANES-1:0][        1:0] slave_arb_wr_halves,
  input logic [     LANES-1:0][VDATA_W-1:0] slave_arb_wr_data,
  input logic                               arb_slave_wr_ready,
  input logic                               arb_slave_wr_done,

  // queues: write address, write data, write response, writes in flight
  input logic [FIFOS-1:0] fifo_in_valid,
  input logic [FIFOS-1:0] fifo_in_ready,
  input logic [FIFOS-1:0] fifo_out_valid,
  input logic [FIFOS-1:0] fifo_out_ready,

  // beat builder and flight entries
  input logic                     wr_burst_active,
  input logic                     wr_beat_valid,
  input logic                     wr_beat_last,
  input logic      [AXI_ID_W-1:0] wr_beat_id,
  input axi_resp_e                wr_take_resp,
  input logic                     wr_flight_head_last,
  input logic                     wr_flight_head_dmem,
  input logic                     debug_host_pmem_en,

  // response credits
  input logic [$clog2(B_DEPTH+1)-1:0] b_credit_q
);

  localparam int unsigned FIFO_AW = 0;
  localparam int unsigned FIFO_W = 1;
  localparam int unsigned FIFO_B = 2;
  localparam int unsigned FIFO_WR_FLIGHT = 3;

  localparam int unsigned FIFO_DEPTH[FIFOS] = '{CMD_DEPTH, W_DEPTH, B_DEPTH, FLIGHT_DEPTH};

  // queues whose producer holds a credit and must never find them full
  localparam logic [FIFOS-1:0] FIFO_CREDITED = FIFOS'((1 << FIFO_B) | (1 << FIFO_WR_FLIGHT));

  // ===========================================================================
  // Memory map and burst arithmetic
  // ===========================================================================

  localparam int unsigned BUS_BYTES = AXI_DATA_W / 8;
  localparam int unsigned BUS_OFS_W = $clog2(BUS_BYTES);
  localparam int unsigned BEAT_LANES = AXI_DATA_W / VDATA_W;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned WORD_BYTE_W = 3;
  localparam int unsigned PAGE_W = 12;
  localparam int unsigned LEDGER_DEPTH = 8;
  localparam int unsigned BUNDLES = AXI_DATA_W / BUNDLE_W;
  localparam int unsigned BUNDLE_BYTES = BUNDLE_W / 8;
  localparam logic [AXI_ADDR_W-1:0] DMEM_BYTES = AXI_ADDR_W'(LANES * DMEM_WORDS * VDATA_W / 8);

  typedef enum logic [1:0] {
    REGION_DMEM   = 2'd0,
    REGION_PMEM   = 2'd1,
    REGION_DECERR = 2'd2
  } region_e;

  function automatic region_e region_of(logic [AXI_ADDR_W-1:0] addr);
    if (addr < DMEM_BYTES) begin
      return REGION_DMEM;
    end else if ((addr >= PMEM_BASE) && (addr < PMEM_LIMIT)) begin
      return REGION_PMEM;
    end
    return REGION_DECERR;
  endfunction

  // The address helpers each read only some bits of the address
  /* verilator lint_off UNUSEDSIGNAL */

  // Byte bits [2:0], then the lane, then the word, whose low bits pick the
  // sub-bank and the rest the row
  function automatic logic [LANE_W-1:0] lane_base(logic [AXI_ADDR_W-1:0] addr);
    return addr[WORD_BYTE_W+:LANE_W] & ~LANE_W'(BEAT_LANES - 1);
  endfunction

  function automatic logic [SUB_BANK_W-1:0] sub_of(logic [AXI_ADDR_W-1:0] addr);
    return addr[WORD_BYTE_W+LANE_W+:SUB_BANK_W];
  endfunction

  function automatic logic [ROW_W-1:0] row_of(logic [AXI_ADDR_W-1:0] addr);
    return addr[WORD_BYTE_W+LANE_W+SUB_BANK_W+:ROW_W];
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // History
  // ===========================================================================

  logic        started_q;
  int unsigned open_bursts_q;
  int unsigned dmem_writes_q;
  int unsigned dones_q;
  int unsigned fifo_count_q      [FIFOS];
  logic        burst_start;
  logic        b_push;
  logic        dmem_write_take;
  logic        dmem_write_retire;

  always_comb begin
    burst_start = fifo_out_valid[FIFO_AW] && fifo_out_ready[FIFO_AW];
    b_push = fifo_in_valid[FIFO_B] && fifo_in_ready[FIFO_B];
    dmem_write_take = slave_arb_wr_valid && arb_slave_wr_ready;
    dmem_write_retire = fifo_out_valid[FIFO_WR_FLIGHT] && fifo_out_ready[FIFO_WR_FLIGHT]
                        && wr_flight_head_dmem;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q     <= 1'b0;
      open_bursts_q <= 0;
      dmem_writes_q <= 0;
      dones_q       <= 0;
      for (int fifo = 0; fifo < FIFOS; fifo++) begin
        fifo_count_q[fifo] <= 0;
      end
    end else begin
      started_q     <= 1'b1;
      open_bursts_q <= open_bursts_q + (burst_start ? 1 : 0) - (b_push ? 1 : 0);
      dmem_writes_q <= dmem_writes_q + (dmem_write_take ? 1 : 0) - (arb_slave_wr_done ? 1 : 0);
      dones_q       <= dones_q + (arb_slave_wr_done ? 1 : 0) - (dmem_write_retire ? 1 : 0);
      for (int fifo = 0; fifo < FIFOS; fifo++) begin
        fifo_count_q[fifo] <= fifo_count_q[fifo]
                              + ((fifo_in_valid[fifo] && fifo_in_ready[fifo]) ? 1 : 0)
                              - ((fifo_out_valid[fifo] && fifo_out_ready[fifo]) ? 1 : 0);
      end
    end
  end

  // ===========================================================================
  // Reset
  // ===========================================================================

  // The check starts at the second clock. A reset that is already low at
  // power-up, as the synchronizer output of the top level can be, gives the
  // flops no edge, so the simulator resets them only at the first clock.
  a_reset_quiet :
  assert property (@(posedge clk)
    ##1 !rst_n |-> !fifo_in_ready[FIFO_AW] && !fifo_in_ready[FIFO_W] && !s_axi_bvalid
                   && !slave_arb_wr_valid)
  else $error("write ready or valid high in reset");

  // ===========================================================================
  // Request channels
  // ===========================================================================

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_in_valid[FIFO_AW] && !fifo_in_ready[FIFO_AW] |=> fifo_in_valid[FIFO_AW]
      && $stable(
    s_axi_awid
  ) && $stable(
    s_axi_awaddr
  ) && $stable(
    s_axi_awlen
  ) && $stable(
    s_axi_awsize
  ) && $stable(
    s_axi_awburst
  ))
  else $error("write address changed before AWREADY");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_in_valid[FIFO_W] && !fifo_in_ready[FIFO_W] |=> fifo_in_valid[FIFO_W]
      && $stable(
    s_axi_wdata
  ) && $stable(
    s_axi_wstrb
  ) && $stable(
    s_axi_wlast
  ))
  else $error("write data changed before WREADY");

  // ===========================================================================
  // Response channel
  // ===========================================================================

  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid
      && $stable(
    s_axi_bid
  ) && $stable(
    s_axi_bresp
  ))
  else $error("write response changed before BREADY");

  // ===========================================================================
  // Arbiter handshakes
  // ===========================================================================

  a_arb_write_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    slave_arb_wr_valid && !arb_slave_wr_ready |=> slave_arb_wr_valid
      && $stable(
    slave_arb_wr_row
  ) && $stable(
    slave_arb_wr_sub
  ) && $stable(
    slave_arb_wr_halves
  ) && $stable(
    slave_arb_wr_data
  ))
  else $error("offered write beat changed before it was taken");

  a_write_done_owner :
  assert property (@(posedge clk) disable iff (!rst_n) arb_slave_wr_done |-> dmem_writes_q != 0)
  else $error("write done with no data memory write outstanding");

  // The slave keeps no count of early done pulses, so each must find its
  // data memory beat at the head of the writes in flight.
  a_write_done_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_slave_wr_done |-> fifo_out_valid[FIFO_WR_FLIGHT] && wr_flight_head_dmem)
  else $error("write done with no data memory write at the head");

  // ===========================================================================
  // Queues
  // ===========================================================================

  for (genvar fifo = 0; fifo < FIFOS; fifo++) begin : g_fifo
    a_fifo_flags :
    assert property (@(posedge clk) disable iff (!rst_n)
      started_q |-> (fifo_in_ready[fifo] == (fifo_count_q[fifo] != FIFO_DEPTH[fifo]))
                    && (fifo_out_valid[fifo] == (fifo_count_q[fifo] != 0)))
    else $error("write queue %0d flags disagree with occupancy %0d", fifo, fifo_count_q[fifo]);

    a_fifo_bound :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_count_q[fifo] <= FIFO_DEPTH[fifo])
    else $error("write queue %0d over its depth", fifo);

    if (FIFO_CREDITED[fifo]) begin : g_credited
      a_fifo_room :
      assert property (@(posedge clk) disable iff (!rst_n)
        fifo_in_valid[fifo] |-> fifo_in_ready[fifo])
      else $error("write queue %0d full when its producer holds a credit", fifo);
    end
  end

  // ===========================================================================
  // Response order
  // ===========================================================================
  // Bursts the host has issued and not yet seen answered, oldest first. A
  // write burst is answered once its address and all its data are in.

  localparam int unsigned ORDER_DEPTH = 16;
  localparam int unsigned ORDER_PTR_W = $clog2(ORDER_DEPTH);

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
  } order_entry_t;

  // The burst helpers read only some fields and address bits
  /* verilator lint_off UNUSEDSIGNAL */

  // Address of beat n of a burst
  function automatic logic [AXI_ADDR_W-1:0] beat_address(order_entry_t value, logic [7:0] beat);
    logic [  PAGE_W:0] step;
    logic [  PAGE_W:0] size_mask;
    logic [  PAGE_W:0] total_mask;
    logic [  PAGE_W:0] start;
    logic [  PAGE_W:0] boundary;
    logic [PAGE_W-1:0] page_addr;

    start      = {1'b0, value.addr[PAGE_W-1:0]};
    size_mask  = (PAGE_W + 1)'((1 << value.size) - 1);
    step       = (PAGE_W + 1)'(int'(beat) << value.size);
    total_mask = (PAGE_W + 1)'(((int'(value.len) + 1) << value.size) - 1);
    boundary   = start & ~total_mask;
    case (value.burst)
      BURST_FIXED: page_addr = value.addr[PAGE_W-1:0];
      BURST_WRAP:  page_addr = PAGE_W'(boundary + ((start - boundary + step) & total_mask));
      default: begin
        page_addr = (beat == 8'd0) ? value.addr[PAGE_W-1:0] : PAGE_W'((start & ~size_mask) + step);
      end
    endcase
    return {value.addr[AXI_ADDR_W-1:PAGE_W], page_addr};
  endfunction

  // Byte lanes of the bus that a beat at addr carries
  function automatic logic [BUS_BYTES-1:0] active_lanes(logic [AXI_ADDR_W-1:0] addr,
                                                        logic [2:0] size);
    logic [BUS_OFS_W-1:0] lower;
    logic [BUS_OFS_W-1:0] upper;
    logic [BUS_OFS_W-1:0] size_mask;
    logic [BUS_BYTES-1:0] lanes;

    size_mask = BUS_OFS_W'((1 << size) - 1);
    lower     = addr[BUS_OFS_W-1:0];
    upper     = (addr[BUS_OFS_W-1:0] & ~size_mask) | size_mask;
    for (int byte_lane = 0; byte_lane < BUS_BYTES; byte_lane++) begin
      lanes[byte_lane] = (byte_lane >= int'(lower)) && (byte_lane <= int'(upper));
    end
    return lanes;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  order_entry_t [ORDER_DEPTH-1:0] write_order_q;
  logic         [ORDER_PTR_W-1:0] write_head_q;
  logic         [ORDER_PTR_W-1:0] write_tail_q;
  int unsigned                    write_open_q;
  int unsigned                    data_bursts_q;
  int unsigned                    write_beats_q;
  int unsigned                    dmem_beats_q;
  logic                           aw_take;
  logic                           w_take;
  logic                           b_take;

  always_comb begin
    aw_take = fifo_in_valid[FIFO_AW] && fifo_in_ready[FIFO_AW];
    w_take  = fifo_in_valid[FIFO_W] && fifo_in_ready[FIFO_W];
    b_take  = s_axi_bvalid && s_axi_bready;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_head_q  <= '0;
      write_tail_q  <= '0;
      write_open_q  <= 0;
      data_bursts_q <= 0;
      write_beats_q <= 0;
      dmem_beats_q  <= 0;
    end else begin
      if (aw_take) begin
        write_order_q[write_tail_q] <= '{
          id: s_axi_awid,
          addr: s_axi_awaddr,
          len: s_axi_awlen,
          size: s_axi_awsize,
          burst: s_axi_awburst
        };
        write_tail_q <= write_tail_q + 1'b1;
      end
      if (b_take) begin
        write_head_q <= write_head_q + 1'b1;
      end
      write_open_q  <= write_open_q + (aw_take ? 1 : 0) - (b_take ? 1 : 0);
      data_bursts_q <= data_bursts_q + ((w_take && s_axi_wlast) ? 1 : 0) - (b_take ? 1 : 0);
      write_beats_q <= write_beats_q + (w_take ? 1 : 0);
      dmem_beats_q  <= dmem_beats_q + (dmem_write_take ? 1 : 0);
    end
  end

  a_b_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_bvalid |-> (write_open_q != 0) && (data_bursts_q != 0))
  else $error("write response before its address and last data beat");

  a_b_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_bvalid |-> s_axi_bid == write_order_q[write_head_q].id)
  else $error("write response id out of request order");

  a_dmem_beats :
  assert property (@(posedge clk) disable iff (!rst_n) dmem_beats_q <= write_beats_q)
  else $error("more data memory writes than write beats accepted");

  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    (write_open_q < ORDER_DEPTH) && (data_bursts_q < ORDER_DEPTH))
  else $error("more write bursts open than the order record holds");

  // Write data may lead its address or trail it, by a bounded number of bursts
  a_ledger_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    (write_open_q <= data_bursts_q + LEDGER_DEPTH) && (data_bursts_q <= write_open_q + LEDGER_DEPTH))
  else
    $error("write address and data channels %0d and %0d bursts apart", write_open_q, data_bursts_q);

  // ===========================================================================
  // Credits
  // ===========================================================================

  a_write_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    started_q |-> (int'(b_credit_q) + open_bursts_q + fifo_count_q[FIFO_B]) == B_DEPTH)
  else $error("write response credit lost");

  // A data memory beat leaves the flight queue two cycles after its take and
  // any other beat one cycle after it reaches the head
  a_write_flight_depth :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count_q[FIFO_WR_FLIGHT] <= 2)
  else $error("%0d writes in flight", fifo_count_q[FIFO_WR_FLIGHT]);

  a_write_retire :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmem_write_retire |-> (dones_q != 0) || arb_slave_wr_done)
  else $error("data memory write retired before it was done");

  // ===========================================================================
  // Reset state
  // ===========================================================================

  a_reset_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !started_q |-> !wr_burst_active && !wr_beat_valid && (write_open_q == 0))
  else $error("write side not idle in the first cycle after reset");

  // ===========================================================================
  // Open bursts and open tails
  // ===========================================================================
  // Every open burst sits, oldest first, in exactly one place: its address in
  // the address queue, its beats in the sequencer, or its last beat at the
  // head, in flight, or in the response queue.

  int unsigned write_last_flight_q;
  logic        write_taken_last_q;
  int unsigned write_bursts;
  logic        write_tail_last;
  logic        wr_take;
  logic        wr_flight_pop;

  always_comb begin
    wr_take = fifo_in_valid[FIFO_WR_FLIGHT];
    wr_flight_pop = fifo_out_valid[FIFO_WR_FLIGHT] && fifo_out_ready[FIFO_WR_FLIGHT];
    write_bursts    = write_last_flight_q + ((wr_beat_valid && wr_beat_last) ? 1 : 0)
                      + (wr_burst_active ? 1 : 0) + fifo_count_q[FIFO_B] + fifo_count_q[FIFO_AW];
    write_tail_last = wr_beat_valid ? wr_beat_last : write_taken_last_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_last_flight_q <= 0;
      write_taken_last_q  <= 1'b1;
    end else begin
      write_last_flight_q <= write_last_flight_q + ((wr_take && wr_beat_last) ? 1 : 0)
                             - ((wr_flight_pop && wr_flight_head_last) ? 1 : 0);
      if (wr_take) begin
        write_taken_last_q <= wr_beat_last;
      end
    end
  end

  a_write_open_bursts :
  assert property (@(posedge clk) disable iff (!rst_n) write_bursts == write_open_q)
  else $error("%0d write bursts held in the slave, %0d open", write_bursts, write_open_q);

  a_write_open_tail :
  assert property (@(posedge clk) disable iff (!rst_n) !write_tail_last |-> wr_burst_active)
  else $error("write burst left unfinished by its sequencer");

  // ===========================================================================
  // Write beat accounting
  // ===========================================================================
  // Accepted write beats wait here, in order, until the slave takes them.
  // Each is paired with its burst address by burst count, then checked
  // against the beat the slave hands to the arbiter.

  localparam int unsigned TRACK_DEPTH = 8;
  localparam int unsigned TRACK_PTR_W = $clog2(TRACK_DEPTH);

  typedef struct packed {
    logic [AXI_DATA_W-1:0]  data;
    logic [BUS_BYTES-1:0]   strb;
    logic [ORDER_PTR_W-1:0] burst;
    logic [7:0]             beat;
  } write_track_t;

  write_track_t [TRACK_DEPTH-1:0]      write_track_q;
  logic         [TRACK_PTR_W-1:0]      write_track_head_q;
  int unsigned                         write_track_count_q;
  logic         [ORDER_PTR_W-1:0]      w_burst_q;
  logic         [            7:0]      w_beat_q;
  logic         [ORDER_DEPTH-1:0]      write_taken_q;
  logic         [ORDER_DEPTH-1:0]      write_decerr_q;
  logic         [ORDER_DEPTH-1:0]      write_partial_q;
  logic         [ORDER_DEPTH-1:0]      write_dmem_only_q;
  axi_resp_e    [ORDER_DEPTH-1:0]      write_resp_q;
  int unsigned                         write_mark_q        [ORDER_DEPTH];
  int unsigned                         done_total_q;

  write_track_t                        write_head;
  order_entry_t                        write_burst;
  logic                                write_known;
  logic         [ AXI_ADDR_W-1:0]      write_addr;
  region_e                             write_region;
  logic         [  BUS_BYTES-1:0]      write_strobe;
  logic                                write_partial;
  logic                                bundle_partial;
  axi_resp_e                           write_take_resp;
  logic         [      LANES-1:0][1:0] write_halves;
  logic                                write_expected;
  logic                                write_place_ok;
  logic                                write_last;
  logic                                write_b_ok;

  always_comb begin
    write_head = write_track_q[write_track_head_q];
    write_burst = write_order_q[write_head.burst];
    write_known  = (write_track_count_q != 0)
                   && (32'(ORDER_PTR_W'(write_head.burst - write_head_q)) < write_open_q);
    write_addr = beat_address(write_burst, write_head.beat);
    write_region = region_of(write_addr);
    write_strobe = write_head.strb & active_lanes(write_addr, write_burst.size);
    write_last = write_head.beat == write_burst.len;

    // whole 32-bit units of the beat's lane group
    write_partial = 1'b0;
    write_halves = '0;
    for (int unit = 0; unit < 2 * BEAT_LANES; unit++) begin
      automatic int lane = int'(lane_base(write_addr)) + unit / 2;
      write_halves[lane][unit%2] = (write_region == REGION_DMEM) && (&write_strobe[4*unit+:4]);
      write_partial |= (write_region == REGION_DMEM) && (|write_strobe[4*unit+:4])
                       && !(&write_strobe[4*unit+:4]);
    end
    write_expected = write_halves != '0;

    // response the beat takes with it, host access checked at the take
    bundle_partial = 1'b0;
    for (int bundle = 0; bundle < BUNDLES; bundle++) begin
      bundle_partial |= (|write_strobe[BUNDLE_BYTES*bundle+:BUNDLE_BYTES])
                        && !(&write_strobe[BUNDLE_BYTES*bundle+:BUNDLE_BYTES]);
    end
    case (write_region)
      REGION_DMEM: write_take_resp = write_partial ? RESP_SLVERR : RESP_OKAY;
      REGION_PMEM: begin
        write_take_resp = (bundle_partial || !debug_host_pmem_en) ? RESP_SLVERR : RESP_OKAY;
      end
      default:     write_take_resp = RESP_DECERR;
    endcase

    write_place_ok = (write_region == REGION_DMEM) && (slave_arb_wr_halves == write_halves)
                     && (slave_arb_wr_row == row_of(write_addr)) &&
      (slave_arb_wr_sub == sub_of(write_addr));
    for (int unit = 0; unit < 2 * BEAT_LANES; unit++) begin
      automatic int lane = int'(lane_base(write_addr)) + unit / 2;
      if (write_halves[lane][unit%2]) begin
        write_place_ok &= slave_arb_wr_data[lane][HALF_W*(unit%2)+:HALF_W]
                          == write_head.data[HALF_W*unit+:HALF_W];
      end
    end

    // response of the oldest open write burst
    write_b_ok = write_taken_q[write_head_q]
                 && (int'(done_total_q - write_mark_q[write_head_q]) >= 0);
    if (write_decerr_q[write_head_q]) begin
      write_b_ok &= s_axi_bresp == RESP_DECERR;
    end else if (write_dmem_only_q[write_head_q]) begin
      write_b_ok &= s_axi_bresp == (write_partial_q[write_head_q] ? RESP_SLVERR : RESP_OKAY);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_track_head_q  <= '0;
      write_track_count_q <= 0;
      w_burst_q           <= '0;
      w_beat_q            <= '0;
      write_taken_q       <= '0;
      write_decerr_q      <= '0;
      write_partial_q     <= '0;
      write_dmem_only_q   <= '0;
      done_total_q        <= 0;
    end else begin
      if (w_take) begin
        write_track_q[TRACK_PTR_W'(write_track_head_q+write_track_count_q)] <= '{
          data: s_axi_wdata,
          strb: s_axi_wstrb,
          burst: w_burst_q,
          beat: w_beat_q
        };
        w_beat_q <= s_axi_wlast ? '0 : w_beat_q + 1'b1;
        if (s_axi_wlast) begin
          w_burst_q <= w_burst_q + 1'b1;
        end
      end
      if (wr_take) begin
        write_track_head_q <= write_track_head_q + 1'b1;
      end
      write_track_count_q <= write_track_count_q + (w_take ? 1 : 0) - (wr_take ? 1 : 0);

      if (aw_take) begin
        write_taken_q[write_tail_q]     <= 1'b0;
        write_decerr_q[write_tail_q]    <= 1'b0;
        write_partial_q[write_tail_q]   <= 1'b0;
        write_dmem_only_q[write_tail_q] <= 1'b1;
        write_resp_q[write_tail_q]      <= RESP_OKAY;
      end
      if (wr_take) begin
        if (write_last) begin
          write_taken_q[write_head.burst] <= 1'b1;
          write_mark_q[write_head.burst]  <= dmem_beats_q + (dmem_write_take ? 1 : 0);
        end
        if (write_region == REGION_DECERR) begin
          write_decerr_q[write_head.burst] <= 1'b1;
        end
        if (write_partial) begin
          write_partial_q[write_head.burst] <= 1'b1;
        end
        if (write_region != REGION_DMEM) begin
          write_dmem_only_q[write_head.burst] <= 1'b0;
        end
        write_resp_q[write_head.burst] <= resp_merge(
          write_resp_q[write_head.burst], write_take_resp
        );
      end
      done_total_q <= done_total_q + (arb_slave_wr_done ? 1 : 0);
    end
  end

  a_write_track_room :
  assert property (@(posedge clk) disable iff (!rst_n) write_track_count_q <= TRACK_DEPTH)
  else $error("more write beats accepted and not taken than the record holds");

  a_write_beat_source :
  assert property (@(posedge clk) disable iff (!rst_n) wr_take |-> write_known)
  else $error("write beat taken with no accepted beat and burst address");

  a_write_beat_granted :
  assert property (@(posedge clk) disable iff (!rst_n) dmem_write_take |-> wr_take)
  else $error("data memory write granted for a beat the slave did not take");

  a_write_beat_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_take && write_expected |-> dmem_write_take)
  else $error("write beat with whole units in data memory taken without a sub-bank write");

  a_write_beat_place :
  assert property (@(posedge clk) disable iff (!rst_n) dmem_write_take |-> write_place_ok)
  else
    $error(
      "sub-bank write at the wrong place, halves or data for beat %0d at 0x%08x",
      write_head.beat,
      write_addr
    );

  a_write_beat_id :
  assert property (@(posedge clk) disable iff (!rst_n) wr_take |-> wr_beat_id == write_burst.id)
  else $error("write beat taken with id %0d of another burst", wr_beat_id);

  a_write_beat_resp :
  assert property (@(posedge clk) disable iff (!rst_n) wr_take |-> wr_take_resp == write_take_resp)
  else $error("write beat taken with response %0d, expected %0d", wr_take_resp, write_take_resp);

  a_write_b_resp :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_bvalid |-> s_axi_bresp == write_resp_q[write_head_q])
  else $error("write response %0d is not the most severe of its beats", s_axi_bresp);

  a_write_b_after_beats :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid |-> write_b_ok)
  else $error("write response before every beat was written, or with the wrong response");

endmodule

bind ils_axi_slave ils_axi_slave_wr_checker #(
  .LANES       (LANES),
  .DMEM_WORDS  (DMEM_WORDS),
  .AXI_DATA_W  (AXI_DATA_W),
  .CMD_DEPTH   (CMD_DEPTH),
  .W_DEPTH     (W_DEPTH),
  .B_DEPTH     (B_DEPTH),
  .FLIGHT_DEPTH(FLIGHT_DEPTH)
) u_wr_checker (
  .clk                (clk),
  .rst_n              (rst_n),
  .s_axi_awid         (s_axi_awid),
  .s_axi_awaddr       (s_axi_awaddr),
  .s_axi_awlen        (s_axi_awlen),
  .s_axi_awsize       (s_axi_awsize),
  .s_axi_awburst      (s_axi_awburst),
  .s_axi_wdata        (s_axi_wdata),
  .s_axi_wstrb        (s_axi_wstrb),
  .s_axi_wlast        (s_axi_wlast),
  .s_axi_bid          (s_axi_bid),
  .s_axi_bresp        (s_axi_bresp),
  .s_axi_bvalid       (s_axi_bvalid),
  .s_axi_bready       (s_axi_bready),
  .slave_arb_wr_valid (slave_arb_wr_valid),
  .slave_arb_wr_row   (slave_arb_wr_row),
  .slave_arb_wr_sub   (slave_arb_wr_sub),
  .slave_arb_wr_halves(slave_arb_wr_halves),
  .slave_arb_wr_data  (slave_arb_wr_data),
  .arb_slave_wr_ready (arb_slave_wr_ready),
  .arb_slave_wr_done  (arb_slave_wr_done),
  .fifo_in_valid      ({wr_take, b_push, s_axi_wvalid, s_axi_awvalid}),
  .fifo_in_ready      ({wr_flight_ready, b_fifo_ready, s_axi_wready, s_axi_awready}),
  .fifo_out_valid     ({wr_flight_valid, s_axi_bvalid, w_fifo_valid, aw_fifo_valid}),
  .fifo_out_ready     ({wr_flight_pop, s_axi_bready, w_fifo_ready, aw_fifo_ready}),
  .wr_burst_active    (u_wr_beat.burst_active),
  .wr_beat_valid      (wr_beat_valid),
  .wr_beat_last       (wr_beat_last),
  .wr_beat_id         (wr_beat_id),
  .wr_take_resp       (wr_flight_entry.resp),
  .wr_flight_head_last(wr_flight_head.last),
  .wr_flight_head_dmem(wr_flight_head.dmem),
  .debug_host_pmem_en (debug_host_pmem_en),
  .b_credit_q         (b_credit_q)
);
