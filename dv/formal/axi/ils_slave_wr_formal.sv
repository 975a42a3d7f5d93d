// =============================================================================
// ils_slave_wr_formal.sv : Chosen write beat proof harness for the AXI4 slave
// =============================================================================

module ils_slave_wr_formal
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
  input logic [AXI_DATA_W-1:0]                pmem_slave_rdata,

  // chosen beat
  input logic       pick_burst,
  input logic [7:0] pick_beat,
  input logic       pick_lead
);

  localparam int unsigned UNITS = AXI_DATA_W / HALF_W;
  localparam int unsigned OWED_W = 12;

  // Cross-lane address bits assume that one beat covers one row of all lanes
  if (AXI_DATA_W != LANES * VDATA_W) begin : g_width_check
    $error("harness expects one beat per row");
  end

  // Place of the chosen beat
  typedef enum logic [2:0] {
    STAGE_IDLE   = 3'd0,
    STAGE_WAIT   = 3'd1,
    STAGE_QUEUE  = 3'd2,
    STAGE_HEAD   = 3'd3,
    STAGE_FLIGHT = 3'd4,
    STAGE_GONE   = 3'd5,
    STAGE_DONE   = 3'd6
  } stage_e;

  // Place of the address of the chosen burst
  typedef enum logic [1:0] {
    SEQ_QUEUED = 2'd0,
    SEQ_ACTIVE = 2'd1,
    SEQ_ENDED  = 2'd2
  } seq_e;

  `include "ils_slave_formal_bench.svh"

  // ===========================================================================
  // Chosen beat data
  // ===========================================================================

  // Data of one 32-bit unit of the chosen beat
  function automatic logic [HALF_W-1:0] unit_tag(int unit);
    return {24'hA53C96, 8'(unit + 1)};
  endfunction

  function automatic logic [AXI_DATA_W-1:0] beat_tag();
    logic [AXI_DATA_W-1:0] value;
    for (int unit = 0; unit < UNITS; unit++) begin
      value[HALF_W*unit+:HALF_W] = unit_tag(unit);
    end
    return value;
  endfunction

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  logic aw_take;
  logic w_take;
  logic b_take;
  logic aw_pop;
  logic w_pop;
  logic beat_load;
  logic beat_take;
  logic flight_pop;

  always_comb begin
    aw_take    = s_axi_awvalid && s_axi_awready;
    w_take     = s_axi_wvalid && s_axi_wready;
    b_take     = s_axi_bvalid && s_axi_bready;
    aw_pop     = u_slave.aw_fifo_valid && u_slave.aw_fifo_ready;
    w_pop      = u_slave.w_fifo_valid && u_slave.w_fifo_ready;
    beat_load  = u_slave.u_wr_beat.beat_load;
    beat_take  = u_slave.wr_take;
    flight_pop = u_slave.wr_flight_pop;
  end

  // ===========================================================================
  // Beats owed
  // ===========================================================================
  // Beats that accepted addresses still expect on W, less the beats accepted.
  // A negative value counts data beats that lead their address. WLAST is left
  // free because the slave counts beats by AWLEN. Held payloads are not
  // assumed either, which only widens the set of masters.

  logic signed [OWED_W-1:0] owed_q;
  logic signed [OWED_W-1:0] owed_mid;
  logic        [OPEN_W-1:0] aw_open_q;

  always_comb begin
    owed_mid = owed_q + (aw_take ? OWED_W'(s_axi_awlen) + 1'b1 : '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q    <= '0;
      aw_open_q <= '0;
    end else begin
      owed_q    <= owed_mid - (w_take ? 1'b1 : 1'b0);
      aw_open_q <= aw_open_q + (aw_take ? 1'b1 : 1'b0) - (b_take ? 1'b1 : 1'b0);
    end
  end

  // ===========================================================================
  // Chosen beat
  // ===========================================================================
  // The beat is chosen once. A beat that trails its address is chosen with
  // the address, by its index in the burst. A beat that leads its address is
  // chosen on W and joins the burst whose address takes it. The flight queue
  // pops of the chosen burst are merged beside the slave's own merge, once
  // every burst ahead has its response queued.

  stage_e                            stage_q;
  logic        [    OWED_W-1:0]      w_wait_q;
  logic        [           1:0]      w_ahead_q;
  logic        [           1:0]      lead_q;
  logic        [    STRB_W-1:0]      strb_q;
  logic                              known_q;
  axi_cmd_t                          cmd_q;
  logic        [           7:0]      index_q;
  seq_e                              seq_q;
  logic        [           2:0]      aw_ahead_q;
  logic        [           7:0]      seq_beat_q;
  logic        [           1:0]      flight_ahead_q;
  logic                              m_stage_q;
  logic        [    OPEN_W-1:0]      b_ahead_q;
  logic                              b_pushed_q;
  axi_resp_e                         take_resp_q;
  logic        [           1:0]      write_count_q;
  axi_resp_e                         window_resp_q;
  logic        [           8:0]      window_pops_q;
  axi_resp_e                         burst_resp_q;
  logic        [           8:0]      burst_beats_q;

  logic                              burst_pick;
  logic        [    OWED_W-1:0]      burst_wait;
  logic                              lead_pick;
  logic                              lead_join;
  logic                              tag_accept;
  axi_cmd_t                          aw_cmd;
  logic        [AXI_ADDR_W-1:0]      write_addr;
  region_e                           region;
  logic        [    STRB_W-1:0]      strobe;
  logic        [     LANES-1:0][1:0] write_halves;
  logic                              unit_partial;
  logic                              bundle_partial;
  axi_target_e                       target;
  axi_resp_e                         beat_resp;
  axi_resp_e                         take_resp;
  logic                              last;
  logic        [     ROW_W-1:0]      row;
  logic        [SUB_BANK_W-1:0]      sub;
  logic        [     LANES-1:0][1:0] tag_hit;
  logic                              tag_write;
  logic                              b_head;
  logic                              window;

  always_comb begin
    aw_cmd.id = s_axi_awid;
    aw_cmd.addr = s_axi_awaddr;
    aw_cmd.len = s_axi_awlen;
    aw_cmd.size = s_axi_awsize;
    aw_cmd.burst = s_axi_awburst;

    burst_pick = aw_take && pick_burst && (stage_q == STAGE_IDLE) && (pick_beat <= s_axi_awlen)
                 && (int'(owed_q) + int'(pick_beat) >= 0);
    burst_wait = owed_q + OWED_W'(pick_beat);
    lead_pick = w_take && pick_lead && (stage_q == STAGE_IDLE) && !burst_pick
                && (int'(owed_mid) <= 0);
    lead_join = aw_take && (stage_q == STAGE_QUEUE) && !known_q && (8'(lead_q) <= s_axi_awlen);
    tag_accept = lead_pick || (w_take && (stage_q == STAGE_WAIT) && (w_wait_q == '0))
                 || (w_take && burst_pick && (burst_wait == '0));

    // expected beat
    write_addr = beat_addr(cmd_q, index_q);
    region = region_of(cmd_q.addr);
    strobe = strb_q & active_lanes(write_addr, cmd_q.size);
    unit_partial = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int half = 0; half < 2; half++) begin
        automatic int unit = 2 * lane + half;
        write_halves[lane][half] = (region == REGION_DMEM) && (&strobe[4*unit+:4]);
        unit_partial |= (|strobe[4*unit+:4]) && !(&strobe[4*unit+:4]);
      end
    end
    bundle_partial = (|strobe) && !(&strobe);
    case (region)
      REGION_DMEM: begin
        target    = TARGET_DMEM;
        beat_resp = unit_partial ? RESP_SLVERR : RESP_OKAY;
      end
      REGION_PMEM: begin
        target    = TARGET_PMEM;
        beat_resp = bundle_partial ? RESP_SLVERR : RESP_OKAY;
      end
      default: begin
        target    = TARGET_NONE;
        beat_resp = RESP_DECERR;
      end
    endcase
    take_resp = ((region == REGION_PMEM) && !debug_host_pmem_en) ?
      resp_merge(beat_resp, RESP_SLVERR) : beat_resp;
    last = index_q == cmd_q.len;
    row = write_addr[PAGE_W-1:PAGE_W-ROW_W];
    sub = write_addr[BUS_OFS_W+SUB_BANK_W-1:BUS_OFS_W];

    // chosen data at the sub-bank write port
    for (int lane = 0; lane < LANES; lane++) begin
      for (int half = 0; half < 2; half++) begin
        tag_hit[lane][half] = arb_lane_wr_mask_m[lane][half]
                              && (arb_lane_wr_data_m[lane][HALF_W*half+:HALF_W] != '0);
      end
    end
    tag_write = tag_hit != '0;
    b_head = known_q && (stage_q != STAGE_DONE) && (b_ahead_q == '0);

    // flight queue pops of the chosen burst
    window    = known_q && !b_pushed_q && (stage_q != STAGE_DONE)
                && (b_ahead_q == OPEN_W'(u_slave.u_b_fifo.count_q));
  end

  // Only the chosen beat carries data, so a lost, repeated or misplaced beat
  // shows up at the sub-bank port
  always_comb begin
    if (rst_n && w_take) begin
      assume (s_axi_wdata == (tag_accept ? beat_tag() : '0));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q        <= STAGE_IDLE;
      w_wait_q       <= '0;
      w_ahead_q      <= '0;
      lead_q         <= '0;
      strb_q         <= '0;
      known_q        <= 1'b0;
      cmd_q          <= '0;
      index_q        <= '0;
      seq_q          <= SEQ_QUEUED;
      aw_ahead_q     <= '0;
      seq_beat_q     <= '0;
      flight_ahead_q <= '0;
      m_stage_q      <= 1'b0;
      b_ahead_q      <= '0;
      b_pushed_q     <= 1'b0;
      take_resp_q    <= RESP_OKAY;
      write_count_q  <= '0;
      window_resp_q  <= RESP_OKAY;
      window_pops_q  <= '0;
      burst_resp_q   <= RESP_OKAY;
      burst_beats_q  <= '0;
    end else begin
      // choice
      if (burst_pick || lead_join) begin
        known_q    <= 1'b1;
        cmd_q      <= aw_cmd;
        seq_q      <= SEQ_QUEUED;
        aw_ahead_q <= u_slave.u_aw_fifo.count_q - (aw_pop ? 1'b1 : 1'b0);
        b_ahead_q  <= aw_open_q - (b_take ? 1'b1 : 1'b0);
      end
      if (burst_pick) begin
        index_q <= pick_beat;
        if (w_take && (burst_wait == '0)) begin
          stage_q   <= STAGE_QUEUE;
          w_ahead_q <= u_slave.u_w_fifo.count_q - (w_pop ? 1'b1 : 1'b0);
          strb_q    <= s_axi_wstrb;
        end else begin
          stage_q  <= STAGE_WAIT;
          w_wait_q <= burst_wait - (w_take ? 1'b1 : 1'b0);
        end
      end
      if (lead_pick) begin
        stage_q   <= STAGE_QUEUE;
        w_ahead_q <= u_slave.u_w_fifo.count_q - (w_pop ? 1'b1 : 1'b0);
        lead_q    <= 2'(-owed_mid);
        strb_q    <= s_axi_wstrb;
      end
      if (lead_join) begin
        index_q <= 8'(lead_q);
      end else if (aw_take && (stage_q == STAGE_QUEUE) && !known_q) begin
        lead_q <= lead_q - 2'(s_axi_awlen) - 1'b1;
      end

      // address of the chosen burst
      if (known_q) begin
        case (seq_q)
          SEQ_QUEUED: begin
            if (aw_pop) begin
              if (aw_ahead_q == '0) begin
                seq_q      <= SEQ_ACTIVE;
                seq_beat_q <= '0;
              end else begin
                aw_ahead_q <= aw_ahead_q - 1'b1;
              end
            end
          end
          SEQ_ACTIVE: begin
            if (beat_load) begin
              if (seq_beat_q == cmd_q.len) begin
                seq_q <= SEQ_ENDED;
              end
              seq_beat_q <= seq_beat_q + 1'b1;
            end
          end
          default: ;
        endcase
        if (b_take && (b_ahead_q != '0)) begin
          b_ahead_q <= b_ahead_q - 1'b1;
        end
      end

      // chosen beat
      m_stage_q <= 1'b0;
      case (stage_q)
        STAGE_WAIT: begin
          if (w_take) begin
            if (w_wait_q == '0) begin
              stage_q   <= STAGE_QUEUE;
              w_ahead_q <= u_slave.u_w_fifo.count_q - (w_pop ? 1'b1 : 1'b0);
              strb_q    <= s_axi_wstrb;
            end else begin
              w_wait_q <= w_wait_q - 1'b1;
            end
          end
        end
        STAGE_QUEUE: begin
          if (w_pop) begin
            if (w_ahead_q == '0) begin
              stage_q <= STAGE_HEAD;
            end else begin
              w_ahead_q <= w_ahead_q - 1'b1;
            end
          end
        end
        STAGE_HEAD: begin
          if (beat_take) begin
            stage_q        <= STAGE_FLIGHT;
            flight_ahead_q <= 2'(u_slave.u_wr_flight.count_q) - (flight_pop ? 1'b1 : 1'b0);
            m_stage_q      <= region == REGION_DMEM;
            take_resp_q    <= take_resp;
          end
        end
        STAGE_FLIGHT: begin
          if (flight_pop) begin
            if (flight_ahead_q == '0) begin
              stage_q    <= STAGE_GONE;
              b_pushed_q <= last;
            end else begin
              flight_ahead_q <= flight_ahead_q - 1'b1;
            end
          end
        end
        STAGE_GONE: begin
          if (!b_pushed_q && flight_pop && u_slave.wr_flight_head.last) begin
            b_pushed_q <= 1'b1;
          end
          if (b_take && b_pushed_q && (b_ahead_q == '0)) begin
            stage_q <= STAGE_DONE;
          end
        end
        default: ;
      endcase

      if (tag_write && (write_count_q != 2'd3)) begin
        write_count_q <= write_count_q + 1'b1;
      end

      // entries merged into the response of the chosen burst
      if (!window) begin
        window_resp_q <= RESP_OKAY;
        window_pops_q <= '0;
      end else if (flight_pop) begin
        window_resp_q <= resp_merge(window_resp_q, u_slave.wr_flight_head.resp);
        window_pops_q <= window_pops_q + 1'b1;
        if (u_slave.wr_flight_head.last) begin
          burst_resp_q  <= resp_merge(window_resp_q, u_slave.wr_flight_head.resp);
          burst_beats_q <= window_pops_q + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Held outputs
  // ===========================================================================

  logic                               b_hold_q;
  logic                               wr_beat_hold_q;
  logic [  AXI_ID_W-1:0]              bid_q;
  logic [           1:0]              bresp_q;
  logic [     ROW_W-1:0]              wr_beat_row_q;
  logic [SUB_BANK_W-1:0]              wr_beat_sub_q;
  logic [     LANES-1:0][        1:0] wr_beat_halves_q;
  logic [     LANES-1:0][VDATA_W-1:0] wr_beat_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_hold_q       <= 1'b0;
      wr_beat_hold_q <= 1'b0;
    end else begin
      b_hold_q       <= s_axi_bvalid && !s_axi_bready;
      wr_beat_hold_q <= slave_arb_wr_valid && !arb_slave_wr_ready;
    end
  end

  always_ff @(posedge clk) begin
    bid_q            <= s_axi_bid;
    bresp_q          <= s_axi_bresp;
    wr_beat_row_q    <= slave_arb_wr_row;
    wr_beat_sub_q    <= slave_arb_wr_sub;
    wr_beat_halves_q <= slave_arb_wr_halves;
    wr_beat_data_q   <= slave_arb_wr_data;
  end

  // ===========================================================================
  // Invariants
  // ===========================================================================
  // Strengthening for the induction, proved with the properties. The first
  // group restates the write flow invariants and adds the flight queue order,
  // the beats owed on W and the burst chains. The rest place the chosen beat
  // and its burst in the queues by the items ahead of them, and keep every
  // other beat free of the chosen data.

  logic settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
    end
  end

  localparam int unsigned SUM_W = OWED_W + 1;

  logic                  queues_ok;
  logic                  shape_ok;
  logic                  open_tail;
  logic [    OPEN_W-1:0] started;
  logic [    OPEN_W-1:0] bursts;
  logic                  flight_order_ok;
  logic                  data_ok;
  logic                  chain_ok;
  logic [           2:0] aw_count;
  logic [           1:0] w_count;
  logic [           2:0] flight_count;
  logic [           2:0] b_count;
  logic [           1:0] aw_read;
  logic                  w_read;
  logic [           1:0] flight_read;
  logic [           1:0] b_read;
  logic [           1:0] aw_slot;
  logic                  w_slot;
  logic [           1:0] flight_slot;
  logic [           1:0] b_slot;
  logic [           2:0] flight_dmem;
  logic [    OPEN_W-1:0] flight_lasts;
  logic [    OPEN_W-1:0] flight_lasts_ahead;
  logic [    OPEN_W-1:0] lasts_ahead;
  logic [     SUM_W-1:0] owed_all;
  logic [     SUM_W-1:0] owed_ahead;
  logic [     SUM_W-1:0] load_ahead;
  logic                  first_valid;
  logic                  first_decerr;
  logic [  AXI_ID_W-1:0] first_id;
  logic                  seq_decerr;
  logic                  beat_decerr;
  logic [AXI_ADDR_W-1:0] seq_addr;
  logic                  window_ok;
  logic                  window_last;
  logic [           8:0] window_flight;
  logic                  window_beat;
  logic [    OPEN_W-1:0] window_skip;

  always_comb begin
    aw_count = u_slave.u_aw_fifo.count_q;
    w_count = u_slave.u_w_fifo.count_q;
    flight_count = u_slave.u_wr_flight.count_q;
    b_count = u_slave.u_b_fifo.count_q;
    aw_read = u_slave.u_aw_fifo.read_ptr_q;
    w_read = u_slave.u_w_fifo.read_ptr_q;
    flight_read = u_slave.u_wr_flight.read_ptr_q;
    b_read = u_slave.u_b_fifo.read_ptr_q;
    aw_slot = aw_read + 2'(aw_ahead_q);
    w_slot = w_read + 1'(w_ahead_q);
    flight_slot = flight_read + flight_ahead_q;
    b_slot = b_read + 2'(b_ahead_q);

    queues_ok = fifo_sound(
      int'(aw_count),
      int'(aw_read),
      int'(u_slave.u_aw_fifo.write_ptr_q),
      u_slave.u_aw_fifo.in_ready_q,
      u_slave.u_aw_fifo.out_valid_q,
      CMD_DEPTH
    ) && fifo_sound(
      int'(w_count),
      int'(w_read),
      int'(u_slave.u_w_fifo.write_ptr_q),
      u_slave.u_w_fifo.in_ready_q,
      u_slave.u_w_fifo.out_valid_q,
      W_DEPTH
    ) && fifo_sound(
      int'(flight_count),
      int'(flight_read),
      int'(u_slave.u_wr_flight.write_ptr_q),
      u_slave.u_wr_flight.in_ready_q,
      u_slave.u_wr_flight.out_valid_q,
      FLIGHT_DEPTH
    ) && fifo_sound(
      int'(b_count),
      int'(b_read),
      int'(u_slave.u_b_fifo.write_ptr_q),
      u_slave.u_b_fifo.in_ready_q,
      u_slave.u_b_fifo.out_valid_q,
      B_DEPTH
    );

    seq_decerr = region_of(u_slave.u_wr_beat.u_burst.addr_q) == REGION_DECERR;
    beat_decerr = u_slave.u_wr_beat.beat_q.resp == RESP_DECERR;

    // Writes in flight, by storage index to keep the sums aligned across a
    // pop. An entry that is not the last of its burst is followed by one of
    // the same burst, in flight, at the head or in the sequencer.
    chain_ok = 1'b1;
    shape_ok = u_slave.wr_resp_q != RESP_EXOKAY;
    flight_dmem = '0;
    flight_lasts = '0;
    flight_lasts_ahead = '0;
    for (int index = 0; index < FLIGHT_DEPTH; index++) begin
      automatic logic [1:0] offset = 2'(index) - flight_read;
      automatic logic [1:0] next = 2'(index + 1);
      automatic logic entry_last = u_slave.u_wr_flight.entry_q[index].last;
      automatic logic entry_decerr = u_slave.u_wr_flight.entry_q[index].resp == RESP_DECERR;
      automatic logic [AXI_ID_W-1:0] entry_id = u_slave.u_wr_flight.entry_q[index].id;
      if (3'(offset) < flight_count) begin
        flight_dmem += 3'(u_slave.u_wr_flight.entry_q[index].dmem);
        flight_lasts += OPEN_W'(entry_last);
        if (offset < flight_ahead_q) begin
          flight_lasts_ahead += OPEN_W'(entry_last);
        end
        shape_ok &= (u_slave.u_wr_flight.entry_q[index].resp != RESP_EXOKAY)
                    && (!u_slave.u_wr_flight.entry_q[index].dmem || !entry_decerr);
        if (!entry_last) begin
          if (3'(offset) + 1'b1 < flight_count) begin
            chain_ok &= (u_slave.u_wr_flight.entry_q[next].id == entry_id)
                        && ((u_slave.u_wr_flight.entry_q[next].resp == RESP_DECERR)
                            == entry_decerr);
          end else if (u_slave.u_wr_beat.beat_valid_q) begin
            chain_ok &= (u_slave.u_wr_beat.beat_q.id == entry_id) && (beat_decerr == entry_decerr);
          end else begin
            chain_ok &= u_slave.u_wr_beat.u_burst.active_q
                        && (u_slave.u_wr_beat.u_burst.id_q == entry_id)
                        && (seq_decerr == entry_decerr);
          end
        end
      end
    end
    if (u_slave.u_wr_beat.beat_valid_q && !u_slave.u_wr_beat.beat_q.last) begin
      chain_ok &= u_slave.u_wr_beat.u_burst.active_q
                  && (u_slave.u_wr_beat.u_burst.id_q == u_slave.u_wr_beat.beat_q.id)
                  && (seq_decerr == beat_decerr);
    end

    // oldest item of the open bursts past the sequencer
    if (flight_count != '0) begin
      first_valid  = 1'b1;
      first_decerr = u_slave.u_wr_flight.entry_q[flight_read].resp == RESP_DECERR;
      first_id     = u_slave.u_wr_flight.entry_q[flight_read].id;
    end else if (u_slave.u_wr_beat.beat_valid_q) begin
      first_valid  = 1'b1;
      first_decerr = beat_decerr;
      first_id     = u_slave.u_wr_beat.beat_q.id;
    end else begin
      first_valid  = u_slave.u_wr_beat.u_burst.active_q;
      first_decerr = seq_decerr;
      first_id     = u_slave.u_wr_beat.u_burst.id_q;
    end
    shape_ok &= (u_slave.wr_resp_q != RESP_DECERR) || (first_valid && first_decerr);

    for (int index = 0; index < B_DEPTH; index++) begin
      automatic logic [1:0] offset = 2'(index) - b_read;
      if (3'(offset) < b_count) begin
        shape_ok &= u_slave.u_b_fifo.entry_q[index].resp != RESP_EXOKAY;
      end
    end
    if (u_slave.u_wr_beat.beat_valid_q) begin
      shape_ok &= (u_slave.u_wr_beat.beat_q.resp != RESP_EXOKAY)
                  && (u_slave.u_wr_beat.beat_q.target != 2'd3)
                  && ((u_slave.u_wr_beat.beat_q.target == TARGET_NONE) == beat_decerr);
    end

    // started bursts whose response is not queued yet, and response credits
    open_tail = 1'b0;
    if (flight_count != '0) begin
      open_tail = !u_slave.u_wr_flight.entry_q[u_slave.u_wr_flight.write_ptr_q-1'b1].last;
    end
    started = flight_lasts;
    if (u_slave.u_wr_beat.beat_valid_q) begin
      started   = started + OPEN_W'(u_slave.u_wr_beat.beat_q.last);
      open_tail = !u_slave.u_wr_beat.beat_q.last;
    end
    shape_ok &= !open_tail || u_slave.u_wr_beat.u_burst.active_q;
    if (u_slave.u_wr_beat.u_burst.active_q) begin
      started = started + 1'b1;
    end
    shape_ok &= OPEN_W'(u_slave.b_credit_q) + started + OPEN_W'(b_count) == OPEN_W'(B_DEPTH);
    bursts = started + OPEN_W'(b_count) + OPEN_W'(aw_count);

    // A data memory beat leaves the flight queue two cycles after its take,
    // the others one cycle after they reach the head
    flight_order_ok = (flight_count <= 3'd2)
                      && (flight_dmem == 3'(u_arb.write_m) + 3'(u_arb.write_done_q))
                      && (u_arb.write_m || (arb_lane_wr_mask_m == '0));
    if (flight_count == 3'd2) begin
      flight_order_ok &=
        (u_slave.u_wr_flight.entry_q[flight_read].dmem == u_arb.write_done_q)
        && (u_slave.u_wr_flight.entry_q[flight_read+1'b1].dmem == u_arb.write_m);
    end

    // beats owed to accepted addresses, all and ahead of the chosen burst
    owed_all = u_slave.u_wr_beat.u_burst.active_q ?
        SUM_W'(u_slave.u_wr_beat.u_burst.remaining_q) + 1'b1 : '0;
    owed_ahead = owed_all;
    for (int index = 0; index < CMD_DEPTH; index++) begin
      automatic logic [1:0] offset = 2'(index) - aw_read;
      if (3'(offset) < aw_count) begin
        owed_all += SUM_W'(u_slave.u_aw_fifo.entry_q[index].len) + 1'b1;
        if (offset < aw_ahead_q) begin
          owed_ahead += SUM_W'(u_slave.u_aw_fifo.entry_q[index].len) + 1'b1;
        end
      end
    end

    // other beats carry no data
    data_ok = 1'b1;
    for (int index = 0; index < W_DEPTH; index++) begin
      automatic logic offset = 1'(index) - w_read;
      if ((2'(offset) < w_count) && !((stage_q == STAGE_QUEUE) && (offset == w_ahead_q[0]))) begin
        data_ok &= u_slave.u_w_fifo.entry_q[index].data == '0;
      end
    end
    if (u_slave.u_wr_beat.beat_valid_q && (stage_q != STAGE_HEAD)) begin
      data_ok &= u_slave.u_wr_beat.beat_q.data == '0;
    end

    // W beats loaded ahead of the chosen beat, and bursts answered ahead of
    // the chosen burst
    load_ahead = (stage_q == STAGE_WAIT) ? SUM_W'(w_wait_q) + SUM_W'(w_count) : SUM_W'(w_ahead_q);
    case (stage_q)
      STAGE_HEAD:   lasts_ahead = flight_lasts;
      STAGE_FLIGHT: lasts_ahead = flight_lasts_ahead;
      STAGE_GONE:   lasts_ahead = '0;
      default: begin
        lasts_ahead = flight_lasts + OPEN_W'(u_slave.u_wr_beat.beat_valid_q
                                             && u_slave.u_wr_beat.beat_q.last);
        if (seq_q == SEQ_QUEUED) begin
          lasts_ahead += OPEN_W'(u_slave.u_wr_beat.u_burst.active_q) + OPEN_W'(aw_ahead_q);
        end
      end
    endcase

    seq_addr      = beat_addr(cmd_q, seq_beat_q);

    // Beats of the chosen burst past the sequencer, after the last beats of
    // the bursts ahead, numbered from the pops already merged. Each is the
    // last exactly at beat AWLEN.
    window_ok     = 1'b1;
    window_last   = 1'b0;
    window_flight = '0;
    window_skip   = lasts_ahead;
    for (int slot = 0; slot < FLIGHT_DEPTH; slot++) begin
      automatic logic [1:0] index = flight_read + 2'(slot);
      if ((3'(slot) < flight_count) && !window_last) begin
        if (window_skip != '0) begin
          window_skip -= OPEN_W'(u_slave.u_wr_flight.entry_q[index].last);
        end else begin
          window_ok &= u_slave.u_wr_flight.entry_q[index].last
                       == (window_pops_q + window_flight == 9'(cmd_q.len));
          window_flight += 1'b1;
          window_last = u_slave.u_wr_flight.entry_q[index].last;
        end
      end
    end
    window_beat = 1'b0;
    if (!window_last && u_slave.u_wr_beat.beat_valid_q) begin
      if (window_skip != '0) begin
        window_skip -= OPEN_W'(u_slave.u_wr_beat.beat_q.last);
      end else begin
        window_ok &= u_slave.u_wr_beat.beat_q.last
                     == (window_pops_q + window_flight == 9'(cmd_q.len));
        window_beat = 1'b1;
        window_last = u_slave.u_wr_beat.beat_q.last;
      end
    end
    case (seq_q)
      SEQ_QUEUED: window_ok &= (window_pops_q == '0) && (window_flight == '0) && !window_beat;
      SEQ_ACTIVE: begin
        window_ok &= (window_skip == '0) && !window_last
                     && (9'(seq_beat_q) == window_pops_q + window_flight + 9'(window_beat));
      end
      default:    window_ok &= window_last;
    endcase
  end

  always_comb begin
    if (rst_n && !settled_q) begin
      assert (aw_open_q == 0 && owed_q == '0);
      assert (!u_slave.u_wr_beat.u_burst.active_q && !u_slave.u_wr_beat.beat_valid_q);
      assert (!u_arb.write_m && !u_arb.write_done_q);
      assert (stage_q == STAGE_IDLE && !known_q);
    end
    if (rst_n) begin
      // write flow
      assert (queues_ok);
      assert (shape_ok);
      assert (chain_ok);
      assert (flight_order_ok);
      assert (bursts == aw_open_q);
      assert (SUM_W'(owed_q) == owed_all - SUM_W'(w_count));
      assert (data_ok);
      assert ((u_slave.wr_resp_q == RESP_OKAY) || first_valid);

      // chosen beat and burst
      assert ((stage_q == STAGE_IDLE) == !(known_q || (stage_q == STAGE_QUEUE)));
      assert (stage_q != 3'd7);
      assert (m_stage_q == ((stage_q == STAGE_FLIGHT) && u_arb.write_m
                            && (3'(flight_ahead_q) + 1'b1 == flight_count)
                            && (region == REGION_DMEM)));
      assert (!b_pushed_q || (stage_q == STAGE_GONE) || (stage_q == STAGE_DONE));
      assert (write_count_q == ((((stage_q == STAGE_FLIGHT) && !m_stage_q)
                                 || (stage_q == STAGE_GONE) || (stage_q == STAGE_DONE))
                                && (write_halves != '0) ? 2'd1 : 2'd0));
      if (stage_q == STAGE_WAIT) begin
        assert (known_q);
      end
      if (stage_q == STAGE_QUEUE) begin
        assert (w_ahead_q < w_count);
        assert (u_slave.u_w_fifo.entry_q[w_slot].data == beat_tag());
        assert (u_slave.u_w_fifo.entry_q[w_slot].strb == strb_q);
      end
      if ((stage_q == STAGE_QUEUE) && !known_q) begin
        assert (load_ahead == owed_all + SUM_W'(lead_q));
      end
      if (((stage_q == STAGE_WAIT) || (stage_q == STAGE_QUEUE)) && known_q) begin
        if (seq_q == SEQ_QUEUED) begin
          assert (load_ahead == owed_ahead + SUM_W'(index_q));
        end else begin
          assert (seq_q == SEQ_ACTIVE);
          assert (seq_beat_q <= index_q);
          assert (load_ahead == SUM_W'(index_q - seq_beat_q));
        end
      end
      if (known_q) begin
        assert (index_q <= cmd_q.len);
        assert (burst_legal(cmd_q.addr, cmd_q.len, cmd_q.size, cmd_q.burst));
        assert (seq_q != 2'd3);
        if (seq_q == SEQ_QUEUED) begin
          assert (aw_ahead_q < aw_count);
          assert (u_slave.u_aw_fifo.entry_q[aw_slot] == cmd_q);
        end
        if (seq_q == SEQ_ACTIVE) begin
          assert (u_slave.u_wr_beat.u_burst.active_q);
          assert (seq_beat_q <= cmd_q.len);
          assert (u_slave.u_wr_beat.u_burst.remaining_q == cmd_q.len - seq_beat_q);
          assert (u_slave.u_wr_beat.u_burst.id_q == cmd_q.id);
          assert (u_slave.u_wr_beat.u_burst.addr_q == seq_addr);
          assert (u_slave.u_wr_beat.u_burst.size_q == cmd_q.size);
          assert (u_slave.u_wr_beat.u_burst.burst_q == cmd_q.burst);
          assert (u_slave.u_wr_beat.u_burst.wrap_mask_q
                  == PAGE_W'((((PAGE_W + 1)'(cmd_q.len) + 1'b1) << cmd_q.size) - 1'b1));
        end
        if ((stage_q != STAGE_WAIT) && (stage_q != STAGE_QUEUE)) begin
          assert ((seq_q == SEQ_ENDED) || ((seq_q == SEQ_ACTIVE) && (seq_beat_q > index_q)));
        end
        if ((stage_q == STAGE_HEAD) && (seq_q == SEQ_ACTIVE)) begin
          assert (seq_beat_q == index_q + 1'b1);
        end
        if ((stage_q == STAGE_HEAD) && (seq_q == SEQ_ENDED)) begin
          assert (last);
        end
        if (!b_pushed_q && (stage_q != STAGE_DONE)) begin
          assert (b_ahead_q == OPEN_W'(b_count) + lasts_ahead);
        end
        if (!b_pushed_q && (stage_q != STAGE_DONE)) begin
          assert (window_ok);
        end
        if (window) begin
          assert (u_slave.wr_resp_q == window_resp_q);
        end else if (!b_pushed_q) begin
          assert ((window_pops_q == '0) && (window_resp_q == RESP_OKAY));
        end
      end
      if (stage_q == STAGE_HEAD) begin
        assert (u_slave.u_wr_beat.beat_valid_q);
        assert (u_slave.u_wr_beat.beat_q.target == target);
        assert (u_slave.u_wr_beat.beat_q.resp == beat_resp);
        assert (u_slave.u_wr_beat.beat_q.last == last);
        assert (u_slave.u_wr_beat.beat_q.id == cmd_q.id);
        assert (u_slave.u_wr_beat.beat_q.row == row);
        assert (u_slave.u_wr_beat.beat_q.sub == sub);
        assert (u_slave.u_wr_beat.beat_q.halves == write_halves);
        assert (u_slave.u_wr_beat.beat_q.data == beat_tag());
      end
      if (stage_q == STAGE_FLIGHT) begin
        assert (3'(flight_ahead_q) < flight_count);
        assert (u_slave.u_wr_flight.entry_q[flight_slot].dmem == (region == REGION_DMEM));
        assert (u_slave.u_wr_flight.entry_q[flight_slot].last == last);
        assert (u_slave.u_wr_flight.entry_q[flight_slot].id == cmd_q.id);
        assert (u_slave.u_wr_flight.entry_q[flight_slot].resp == take_resp_q);
        assert ((u_slave.u_wr_flight.entry_q[flight_slot].resp == RESP_DECERR)
                == (region == REGION_DECERR));
      end
      if ((stage_q == STAGE_GONE) && !b_pushed_q) begin
        assert (first_valid && (first_id == cmd_q.id)
                && (first_decerr == (region == REGION_DECERR)));
        assert (resp_merge(u_slave.wr_resp_q, take_resp_q) == u_slave.wr_resp_q);
      end
      if ((stage_q == STAGE_GONE) && b_pushed_q) begin
        assert (b_ahead_q < OPEN_W'(b_count));
        assert (u_slave.u_b_fifo.entry_q[b_slot].id == cmd_q.id);
        assert (resp_merge(
          u_slave.u_b_fifo.entry_q[b_slot].resp, take_resp_q
        ) == u_slave.u_b_fifo.entry_q[b_slot].resp);
        assert ((u_slave.u_b_fifo.entry_q[b_slot].resp == RESP_DECERR)
                == (region == REGION_DECERR));
        assert (u_slave.u_b_fifo.entry_q[b_slot].resp == burst_resp_q);
        assert (burst_beats_q == 9'(cmd_q.len) + 1'b1);
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (!rst_n) begin
      // quiet in reset
      assert (!s_axi_awready && !s_axi_wready);
      assert (!s_axi_bvalid && !slave_arb_wr_valid);
    end
    if (rst_n) begin
      // response held until taken, never without an open burst
      if (b_hold_q) begin
        assert (s_axi_bvalid && (s_axi_bid == bid_q) && (s_axi_bresp == bresp_q));
      end
      if (s_axi_bvalid) begin
        assert (aw_open_q != '0);
      end

      // beat offered to the arbiter held until taken
      if (wr_beat_hold_q) begin
        assert (slave_arb_wr_valid && (slave_arb_wr_row == wr_beat_row_q)
                && (slave_arb_wr_sub == wr_beat_sub_q)
                && (slave_arb_wr_halves == wr_beat_halves_q)
                && (slave_arb_wr_data == wr_beat_data_q));
      end

      // the chosen beat reaches the sub-banks once, in the cycle after its
      // take, where its address and strobes say
      if (tag_write) begin
        assert (m_stage_q && (write_count_q == 2'd0));
      end
      if (m_stage_q) begin
        assert (arb_lane_wr_mask_m == write_halves);
        assert (arb_lane_wr_row_m == row);
        assert (arb_lane_wr_sub_m == sub);
        for (int lane = 0; lane < LANES; lane++) begin
          for (int half = 0; half < 2; half++) begin
            assert (!write_halves[lane][half] ||
                    (arb_lane_wr_data_m[lane][HALF_W*half+:HALF_W] == unit_tag(2 * lane + half)));
          end
        end
      end

      // the chosen beat leaves for the sub-banks with its own response
      if ((stage_q == STAGE_HEAD) && beat_take) begin
        assert (u_slave.wr_flight_entry.resp == take_resp);
      end

      // Response of the chosen burst after the beat, with the burst's id.
      // The response merges exactly the AWLEN + 1 entries of the burst, and
      // each entry carries the response checked above when its beat is the
      // chosen one, so the burst answers the most severe response of its
      // beats.
      if (b_head && s_axi_bvalid) begin
        assert ((stage_q == STAGE_GONE) && b_pushed_q);
        assert (write_count_q == ((write_halves != '0) ? 2'd1 : 2'd0));
        assert (s_axi_bid == cmd_q.id);
        assert (burst_beats_q == 9'(cmd_q.len) + 1'b1);
        assert (s_axi_bresp == burst_resp_q);
        assert (resp_merge(axi_resp_e'(s_axi_bresp), take_resp_q) == axi_resp_e'(s_axi_bresp));
        if (region == REGION_DECERR) begin
          assert (s_axi_bresp == RESP_DECERR);
        end else begin
          assert ((s_axi_bresp == RESP_OKAY) || (s_axi_bresp == RESP_SLVERR));
        end
      end
    end
  end

endmodule
