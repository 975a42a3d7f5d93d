// =============================================================================
// ils_slave_formal.sv : Queue and credit flow harness for the AXI4 slave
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

  // core claims, memories
  input logic [     LANES-1:0][SUB_BANKS-1:0] lane_arb_core_use_a,
  input logic [     LANES-1:0][  VDATA_W-1:0] lane_arb_rd_data_d,
  input logic                                 debug_host_pmem_en,
  input logic [AXI_DATA_W-1:0]                pmem_slave_rdata
);

  `include "ils_slave_formal_bench.svh"

  // Cross-lane address bits assume that one beat covers one row of all lanes
  if (AXI_DATA_W != LANES * VDATA_W) begin : g_width_check
    $error("harness expects one beat per row");
  end

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  logic aw_take;
  logic b_take;
  logic ar_take;
  logic r_take;
  logic r_last_take;

  always_comb begin
    aw_take     = s_axi_awvalid && s_axi_awready;
    b_take      = s_axi_bvalid && s_axi_bready;
    ar_take     = s_axi_arvalid && s_axi_arready;
    r_take      = s_axi_rvalid && s_axi_rready;
    r_last_take = r_take && s_axi_rlast;
  end

  // ===========================================================================
  // Master protocol
  // ===========================================================================
  // Memory read data and WLAST are left free, because the flows do not depend
  // on them.

  logic                                   aw_hold_q;
  logic                                   w_hold_q;
  logic                                   ar_hold_q;
  logic                                   b_hold_q;
  logic                                   r_hold_q;
  logic                                   wr_beat_hold_q;
  logic                                   rd_beat_hold_q;
  axi_cmd_t                               aw_q;
  axi_cmd_t                               ar_q;
  logic     [AXI_DATA_W-1:0]              wdata_q;
  logic     [    STRB_W-1:0]              wstrb_q;
  logic                                   wlast_q;
  logic     [  AXI_ID_W-1:0]              bid_q;
  logic     [           1:0]              bresp_q;
  logic     [  AXI_ID_W-1:0]              rid_q;
  logic     [AXI_DATA_W-1:0]              rdata_q;
  logic     [           1:0]              rresp_q;
  logic                                   rlast_q;
  logic     [     ROW_W-1:0]              wr_beat_row_q;
  logic     [SUB_BANK_W-1:0]              wr_beat_sub_q;
  logic     [     LANES-1:0][        1:0] wr_beat_halves_q;
  logic     [     LANES-1:0][VDATA_W-1:0] wr_beat_data_q;
  logic     [     ROW_W-1:0]              rd_beat_row_q;
  logic     [SUB_BANK_W-1:0]              rd_beat_sub_q;
  logic     [     LANES-1:0]              rd_beat_lanes_q;
  axi_cmd_t                               aw_now;
  axi_cmd_t                               ar_now;

  always_comb begin
    aw_now = '{
      id: s_axi_awid,
      addr: s_axi_awaddr,
      len: s_axi_awlen,
      size: s_axi_awsize,
      burst: s_axi_awburst
    };
    ar_now = '{
      id: s_axi_arid,
      addr: s_axi_araddr,
      len: s_axi_arlen,
      size: s_axi_arsize,
      burst: s_axi_arburst
    };
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_hold_q      <= 1'b0;
      w_hold_q       <= 1'b0;
      ar_hold_q      <= 1'b0;
      b_hold_q       <= 1'b0;
      r_hold_q       <= 1'b0;
      wr_beat_hold_q <= 1'b0;
      rd_beat_hold_q <= 1'b0;
    end else begin
      aw_hold_q      <= s_axi_awvalid && !s_axi_awready;
      w_hold_q       <= s_axi_wvalid && !s_axi_wready;
      ar_hold_q      <= s_axi_arvalid && !s_axi_arready;
      b_hold_q       <= s_axi_bvalid && !s_axi_bready;
      r_hold_q       <= s_axi_rvalid && !s_axi_rready;
      wr_beat_hold_q <= slave_arb_wr_valid && !arb_slave_wr_ready;
      rd_beat_hold_q <= slave_arb_rd_valid && !arb_slave_rd_ready;
    end
  end

  always_ff @(posedge clk) begin
    aw_q             <= aw_now;
    ar_q             <= ar_now;
    wdata_q          <= s_axi_wdata;
    wstrb_q          <= s_axi_wstrb;
    wlast_q          <= s_axi_wlast;
    bid_q            <= s_axi_bid;
    bresp_q          <= s_axi_bresp;
    rid_q            <= s_axi_rid;
    rdata_q          <= s_axi_rdata;
    rresp_q          <= s_axi_rresp;
    rlast_q          <= s_axi_rlast;
    wr_beat_row_q    <= slave_arb_wr_row;
    wr_beat_sub_q    <= slave_arb_wr_sub;
    wr_beat_halves_q <= slave_arb_wr_halves;
    wr_beat_data_q   <= slave_arb_wr_data;
    rd_beat_row_q    <= slave_arb_rd_row;
    rd_beat_sub_q    <= slave_arb_rd_sub;
    rd_beat_lanes_q  <= slave_arb_rd_lanes;
  end

  // Valid held until ready with a stable payload
  always_comb begin
    if (rst_n && aw_hold_q) begin
      assume (s_axi_awvalid && (aw_now == aw_q));
    end
    if (rst_n && w_hold_q) begin
      assume (s_axi_wvalid && (s_axi_wdata == wdata_q) && (s_axi_wstrb == wstrb_q)
              && (s_axi_wlast == wlast_q));
    end
    if (rst_n && ar_hold_q) begin
      assume (s_axi_arvalid && (ar_now == ar_q));
    end
  end

  // ===========================================================================
  // Outstanding bursts
  // ===========================================================================

  logic [OPEN_W-1:0] aw_open_q;
  logic [OPEN_W-1:0] ar_open_q;
  logic              settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open_q <= '0;
      ar_open_q <= '0;
      settled_q <= 1'b0;
    end else begin
      aw_open_q <= aw_open_q + (aw_take ? 1'b1 : 1'b0) - (b_take ? 1'b1 : 1'b0);
      ar_open_q <= ar_open_q + (ar_take ? 1'b1 : 1'b0) - (r_last_take ? 1'b1 : 1'b0);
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

`ifdef WRITE_FLOW
  always_comb begin
    if (rst_n) begin
      assert (aw_open_q != '1);

      // response held until taken, never without its burst
      if (b_hold_q) begin
        assert (s_axi_bvalid && (s_axi_bid == bid_q) && (s_axi_bresp == bresp_q));
      end
      if (s_axi_bvalid) begin
        assert (aw_open_q != 0);
      end

      // beat offered to the arbiter held until taken
      if (wr_beat_hold_q) begin
        assert (slave_arb_wr_valid && (slave_arb_wr_row == wr_beat_row_q)
                && (slave_arb_wr_sub == wr_beat_sub_q)
                && (slave_arb_wr_halves == wr_beat_halves_q)
                && (slave_arb_wr_data == wr_beat_data_q));
      end
    end
  end
`endif

`ifdef READ_FLOW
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
    end
  end
`endif

endmodule
