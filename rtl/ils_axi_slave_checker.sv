// =============================================================================
// ils_axi_slave_checker.sv : Assertions on the AXI4 slave
// =============================================================================

module ils_axi_slave_checker
  import ils_pkg::*;
  import ils_axi_pkg::*;
#(
  parameter  int unsigned LANES        = 16,
  parameter  int unsigned DMEM_WORDS   = 1024,
  parameter  int unsigned AXI_DATA_W   = 512,
  parameter  int unsigned CMD_DEPTH    = 4,
  parameter  int unsigned W_DEPTH      = 2,
  parameter  int unsigned B_DEPTH      = 4,
  parameter  int unsigned R_DEPTH      = 5,
  parameter  int unsigned FLIGHT_DEPTH = 4,
  localparam int unsigned ROW_W        = $clog2(DMEM_WORDS / SUB_BANKS),
  localparam int unsigned FIFOS        = 7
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
  input logic [    AXI_ID_W-1:0] s_axi_arid,
  input logic [  AXI_ADDR_W-1:0] s_axi_araddr,
  input logic [             7:0] s_axi_arlen,
  input logic [             2:0] s_axi_arsize,
  input logic [             1:0] s_axi_arburst,

  // response channels
  input logic [  AXI_ID_W-1:0] s_axi_bid,
  input logic [           1:0] s_axi_bresp,
  input logic                  s_axi_bvalid,
  input logic                  s_axi_bready,
  input logic [  AXI_ID_W-1:0] s_axi_rid,
  input logic [AXI_DATA_W-1:0] s_axi_rdata,
  input logic [           1:0] s_axi_rresp,
  input logic                  s_axi_rlast,
  input logic                  s_axi_rvalid,
  input logic                  s_axi_rready,

  // arbiter handshakes
  input logic                               slave_arb_wr_valid,
  input logic [     ROW_W-1:0]              slave_arb_wr_row,
  input logic [SUB_BANK_W-1:0]              slave_arb_wr_sub,
  input logic [     LANES-1:0][        1:0] slave_arb_wr_halves,
  input logic [     LANES-1:0][VDATA_W-1:0] slave_arb_wr_data,
  input logic                               arb_slave_wr_ready,
  input logic                               arb_slave_wr_done,
  input logic                               slave_arb_rd_valid,
  input logic [     ROW_W-1:0]              slave_arb_rd_row,
  input logic [SUB_BANK_W-1:0]              slave_arb_rd_sub,
  input logic [     LANES-1:0]              slave_arb_rd_lanes,
  input logic                               arb_slave_rd_ready,
  input logic                               arb_slave_rd_valid,

  // program memory
  input logic debug_host_pmem_en,
  input logic slave_pmem_req,
  input logic pmem_read_d,

  // queues: write address, write data, read address, write response,
  // read data, writes in flight, reads in flight
  input logic [FIFOS-1:0] fifo_in_valid,
  input logic [FIFOS-1:0] fifo_in_ready,
  input logic [FIFOS-1:0] fifo_out_valid,
  input logic [FIFOS-1:0] fifo_out_ready,

  // completion order and credits
  input logic                                wr_flight_head_dmem,
  input axi_target_e                         rd_flight_head_target,
  input logic                                rd_beat_valid,
  input logic        [$clog2(B_DEPTH+1)-1:0] b_credit_q,
  input logic        [$clog2(R_DEPTH+1)-1:0] r_credit_q
);

  localparam int unsigned FIFO_AW = 0;
  localparam int unsigned FIFO_W = 1;
  localparam int unsigned FIFO_AR = 2;
  localparam int unsigned FIFO_B = 3;
  localparam int unsigned FIFO_R = 4;
  localparam int unsigned FIFO_WR_FLIGHT = 5;
  localparam int unsigned FIFO_RD_FLIGHT = 6;

  localparam int unsigned FIFO_DEPTH[FIFOS] = '{
    CMD_DEPTH,
    W_DEPTH,
    CMD_DEPTH,
    B_DEPTH,
    R_DEPTH,
    FLIGHT_DEPTH,
    FLIGHT_DEPTH
  };

  // queues whose producer holds a credit and must never find them full
  localparam logic [FIFOS-1:0] FIFO_CREDITED = FIFOS'(
    (1 << FIFO_B) | (1 << FIFO_R) | (1 << FIFO_WR_FLIGHT) | (1 << FIFO_RD_FLIGHT));

  // ===========================================================================
  // History
  // ===========================================================================

  logic        started_q;
  logic        pmem_en_q;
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
      pmem_en_q     <= 1'b0;
      open_bursts_q <= 0;
      dmem_writes_q <= 0;
      dones_q       <= 0;
      for (int fifo = 0; fifo < FIFOS; fifo++) begin
        fifo_count_q[fifo] <= 0;
      end
    end else begin
      started_q     <= 1'b1;
      pmem_en_q     <= debug_host_pmem_en;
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
    ##1 (!rst_n |-> !fifo_in_ready[FIFO_AW] && !fifo_in_ready[FIFO_W] && !fifo_in_ready[FIFO_AR]
                    && !s_axi_bvalid && !s_axi_rvalid
                    && !slave_arb_wr_valid && !slave_arb_rd_valid && !slave_pmem_req))
  else $error("ready or valid high in reset");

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

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_in_valid[FIFO_AR] && !fifo_in_ready[FIFO_AR] |=> fifo_in_valid[FIFO_AR]
      && $stable(
    s_axi_arid
  ) && $stable(
    s_axi_araddr
  ) && $stable(
    s_axi_arlen
  ) && $stable(
    s_axi_arsize
  ) && $stable(
    s_axi_arburst
  ))
  else $error("read address changed before ARREADY");

  // ===========================================================================
  // Response channels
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

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid
      && $stable(
    s_axi_rid
  ) && $stable(
    s_axi_rresp
  ) && $stable(
    s_axi_rlast
  ) && $stable(
    s_axi_rdata
  ))
  else $error("read data changed before RREADY");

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

  a_arb_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    slave_arb_rd_valid && !arb_slave_rd_ready |=> slave_arb_rd_valid
      && $stable(
    slave_arb_rd_row
  ) && $stable(
    slave_arb_rd_sub
  ) && $stable(
    slave_arb_rd_lanes
  ))
  else $error("offered read beat changed before it was taken");

  a_write_done_owner :
  assert property (@(posedge clk) disable iff (!rst_n) arb_slave_wr_done |-> dmem_writes_q != 0)
  else $error("write done with no data memory write outstanding");

  a_read_data_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_slave_rd_valid |-> fifo_out_valid[FIFO_RD_FLIGHT]
      && (rd_flight_head_target == TARGET_DMEM))
  else $error("data memory read data arrived for another beat");

  // The slave keeps no count of early done pulses, so each must find its
  // data memory beat at the head of the writes in flight.
  a_write_done_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_slave_wr_done |-> fifo_out_valid[FIFO_WR_FLIGHT] && wr_flight_head_dmem)
  else $error("write done with no data memory write at the head");

  // ===========================================================================
  // Program memory
  // ===========================================================================

  a_pmem_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) slave_pmem_req |-> pmem_en_q)
  else $error("program memory request without host access");

  a_pmem_data_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    pmem_read_d |-> fifo_out_valid[FIFO_RD_FLIGHT]
      && (rd_flight_head_target == TARGET_PMEM))
  else $error("program memory read data arrived for another beat");

  // ===========================================================================
  // Queues
  // ===========================================================================

  for (genvar fifo = 0; fifo < FIFOS; fifo++) begin : g_fifo
    a_fifo_flags :
    assert property (@(posedge clk) disable iff (!rst_n)
      started_q |-> (fifo_in_ready[fifo] == (fifo_count_q[fifo] != FIFO_DEPTH[fifo]))
                    && (fifo_out_valid[fifo] == (fifo_count_q[fifo] != 0)))
    else $error("queue %0d flags disagree with occupancy %0d", fifo, fifo_count_q[fifo]);

    a_fifo_bound :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_count_q[fifo] <= FIFO_DEPTH[fifo])
    else $error("queue %0d over its depth", fifo);

    if (FIFO_CREDITED[fifo]) begin : g_credited
      a_fifo_room :
      assert property (@(posedge clk) disable iff (!rst_n)
        fifo_in_valid[fifo] |-> fifo_in_ready[fifo])
      else $error("queue %0d full when its producer holds a credit", fifo);
    end
  end

  // ===========================================================================
  // Response order
  // ===========================================================================
  // Bursts the host has issued and not yet seen answered, oldest first. A
  // write burst is answered once its address and all its data are in, and
  // read beats carry the id of the oldest open read and end on its length.

  localparam int unsigned ORDER_DEPTH = 16;
  localparam int unsigned ORDER_PTR_W = $clog2(ORDER_DEPTH);

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [7:0]          len;
  } order_entry_t;

  order_entry_t [ORDER_DEPTH-1:0] write_order_q;
  order_entry_t [ORDER_DEPTH-1:0] read_order_q;
  logic         [ORDER_PTR_W-1:0] write_head_q;
  logic         [ORDER_PTR_W-1:0] write_tail_q;
  logic         [ORDER_PTR_W-1:0] read_head_q;
  logic         [ORDER_PTR_W-1:0] read_tail_q;
  int unsigned                    write_open_q;
  int unsigned                    read_open_q;
  int unsigned                    data_bursts_q;
  int unsigned                    write_beats_q;
  int unsigned                    dmem_beats_q;
  logic         [            7:0] read_beat_q;
  logic                           aw_take;
  logic                           w_take;
  logic                           ar_take;
  logic                           b_take;
  logic                           r_take;

  always_comb begin
    aw_take = fifo_in_valid[FIFO_AW] && fifo_in_ready[FIFO_AW];
    w_take  = fifo_in_valid[FIFO_W] && fifo_in_ready[FIFO_W];
    ar_take = fifo_in_valid[FIFO_AR] && fifo_in_ready[FIFO_AR];
    b_take  = s_axi_bvalid && s_axi_bready;
    r_take  = s_axi_rvalid && s_axi_rready;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_head_q  <= '0;
      write_tail_q  <= '0;
      read_head_q   <= '0;
      read_tail_q   <= '0;
      write_open_q  <= 0;
      read_open_q   <= 0;
      data_bursts_q <= 0;
      write_beats_q <= 0;
      dmem_beats_q  <= 0;
      read_beat_q   <= '0;
    end else begin
      if (aw_take) begin
        write_order_q[write_tail_q] <= '{id: s_axi_awid, len: s_axi_awlen};
        write_tail_q                <= write_tail_q + 1'b1;
      end
      if (b_take) begin
        write_head_q <= write_head_q + 1'b1;
      end
      if (ar_take) begin
        read_order_q[read_tail_q] <= '{id: s_axi_arid, len: s_axi_arlen};
        read_tail_q               <= read_tail_q + 1'b1;
      end
      if (r_take) begin
        read_beat_q <= s_axi_rlast ? '0 : read_beat_q + 1'b1;
        if (s_axi_rlast) begin
          read_head_q <= read_head_q + 1'b1;
        end
      end
      write_open_q  <= write_open_q + (aw_take ? 1 : 0) - (b_take ? 1 : 0);
      read_open_q   <= read_open_q + (ar_take ? 1 : 0) - ((r_take && s_axi_rlast) ? 1 : 0);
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

  a_r_request :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid |-> read_open_q != 0)
  else $error("read data with no read open");

  a_r_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_rvalid |-> (s_axi_rid == read_order_q[read_head_q].id)
      && (s_axi_rlast == (read_beat_q == read_order_q[read_head_q].len)))
  else $error("read beat out of request order or length");

  a_dmem_beats :
  assert property (@(posedge clk) disable iff (!rst_n) dmem_beats_q <= write_beats_q)
  else $error("more data memory writes than write beats accepted");

  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    (write_open_q < ORDER_DEPTH) && (read_open_q < ORDER_DEPTH))
  else $error("more bursts open than the order record holds");

  // ===========================================================================
  // Credits
  // ===========================================================================

  a_read_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    started_q |-> (int'(r_credit_q) + (rd_beat_valid ? 1 : 0) + fifo_count_q[FIFO_RD_FLIGHT]
                   + fifo_count_q[FIFO_R]) == R_DEPTH)
  else $error("read buffer credit lost");

  a_write_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    started_q |-> (int'(b_credit_q) + open_bursts_q + fifo_count_q[FIFO_B]) == B_DEPTH)
  else $error("write response credit lost");

  a_write_retire :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmem_write_retire |-> (dones_q != 0) || arb_slave_wr_done)
  else $error("data memory write retired before it was done");

endmodule

bind ils_axi_slave ils_axi_slave_checker #(
  .LANES       (LANES),
  .DMEM_WORDS  (DMEM_WORDS),
  .AXI_DATA_W  (AXI_DATA_W),
  .CMD_DEPTH   (CMD_DEPTH),
  .W_DEPTH     (W_DEPTH),
  .B_DEPTH     (B_DEPTH),
  .R_DEPTH     (R_DEPTH),
  .FLIGHT_DEPTH(FLIGHT_DEPTH)
) u_checker (
  .clk(clk),
  .rst_n(rst_n),
  .s_axi_awid(s_axi_awid),
  .s_axi_awaddr(s_axi_awaddr),
  .s_axi_awlen(s_axi_awlen),
  .s_axi_awsize(s_axi_awsize),
  .s_axi_awburst(s_axi_awburst),
  .s_axi_wdata(s_axi_wdata),
  .s_axi_wstrb(s_axi_wstrb),
  .s_axi_wlast(s_axi_wlast),
  .s_axi_arid(s_axi_arid),
  .s_axi_araddr(s_axi_araddr),
  .s_axi_arlen(s_axi_arlen),
  .s_axi_arsize(s_axi_arsize),
  .s_axi_arburst(s_axi_arburst),
  .s_axi_bid(s_axi_bid),
  .s_axi_bresp(s_axi_bresp),
  .s_axi_bvalid(s_axi_bvalid),
  .s_axi_bready(s_axi_bready),
  .s_axi_rid(s_axi_rid),
  .s_axi_rdata(s_axi_rdata),
  .s_axi_rresp(s_axi_rresp),
  .s_axi_rlast(s_axi_rlast),
  .s_axi_rvalid(s_axi_rvalid),
  .s_axi_rready(s_axi_rready),
  .slave_arb_wr_valid(slave_arb_wr_valid),
  .slave_arb_wr_row(slave_arb_wr_row),
  .slave_arb_wr_sub(slave_arb_wr_sub),
  .slave_arb_wr_halves(slave_arb_wr_halves),
  .slave_arb_wr_data(slave_arb_wr_data),
  .arb_slave_wr_ready(arb_slave_wr_ready),
  .arb_slave_wr_done(arb_slave_wr_done),
  .slave_arb_rd_valid(slave_arb_rd_valid),
  .slave_arb_rd_row(slave_arb_rd_row),
  .slave_arb_rd_sub(slave_arb_rd_sub),
  .slave_arb_rd_lanes(slave_arb_rd_lanes),
  .arb_slave_rd_ready(arb_slave_rd_ready),
  .arb_slave_rd_valid(arb_slave_rd_valid),
  .debug_host_pmem_en(debug_host_pmem_en),
  .slave_pmem_req(slave_pmem_req),
  .pmem_read_d(pmem_read_d),
  .fifo_in_valid({
    rd_take, wr_take, rd_flight_pop, b_push, s_axi_arvalid, s_axi_wvalid, s_axi_awvalid
  }),
  .fifo_in_ready({
    rd_flight_ready,
    wr_flight_ready,
    r_fifo_ready,
    b_fifo_ready,
    s_axi_arready,
    s_axi_wready,
    s_axi_awready
  }),
  .fifo_out_valid({
    rd_flight_valid,
    wr_flight_valid,
    s_axi_rvalid,
    s_axi_bvalid,
    ar_fifo_valid,
    w_fifo_valid,
    aw_fifo_valid
  }),
  .fifo_out_ready({
    rd_flight_pop,
    wr_flight_pop,
    s_axi_rready,
    s_axi_bready,
    ar_fifo_ready,
    w_fifo_ready,
    aw_fifo_ready
  }),
  .wr_flight_head_dmem(wr_flight_head.dmem),
  .rd_flight_head_target(rd_flight_head.target),
  .rd_beat_valid(rd_beat_valid),
  .b_credit_q(b_credit_q),
  .r_credit_q(r_credit_q)
);
