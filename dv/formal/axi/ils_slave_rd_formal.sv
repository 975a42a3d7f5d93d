// =============================================================================
// ils_slave_rd_formal.sv : Chosen read beat proof harness for the AXI4 slave
// =============================================================================

module ils_slave_rd_formal
  import ils_pkg::*;
  import ils_axi_pkg::*;
#(
  parameter  int unsigned LANES      = 2,
  parameter  int unsigned DMEM_WORDS = 256,
  parameter  int unsigned AXI_DATA_W = 128,
  localparam int unsigned ROW_W      = $clog2(DMEM_WORDS / SUB_BANKS),
  localparam int unsigned STRB_W     = AXI_DATA_W / 8,
  localparam int unsigned BUNDLES    = AXI_DATA_W / BUNDLE_W,
  localparam int unsigned PICK_W     = 64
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

  // core claims and program memory access
  input logic [LANES-1:0][SUB_BANKS-1:0] lane_arb_core_use_a,
  input logic                            debug_host_pmem_en,

  // chosen beat, held after the first cycle
  input logic [PICK_W-1:0] pick_burst,
  input logic [       7:0] pick_beat
);

  localparam int unsigned BEAT_LANES = AXI_DATA_W / VDATA_W;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned WORD_BYTE_W = 3;
  localparam int unsigned WORD_LSB = WORD_BYTE_W + LANE_W;
  localparam int unsigned BUNDLE_LSB = $clog2(BUNDLE_W / 8);

  // Place of the chosen beat, from the read address queue to the R channel
  typedef enum logic [2:0] {
    STAGE_IDLE   = 3'd0,
    STAGE_AR     = 3'd1,
    STAGE_SEQ    = 3'd2,
    STAGE_HEAD   = 3'd3,
    STAGE_FLIGHT = 3'd4,
    STAGE_RBUF   = 3'd5,
    STAGE_DONE   = 3'd6
  } stage_e;

  // memory read ports
  logic [     LANES-1:0][VDATA_W-1:0] lane_arb_rd_data_d;
  logic [AXI_DATA_W-1:0]              pmem_slave_rdata;

  `include "ils_slave_formal_bench.svh"

  // ===========================================================================
  // Memory stand-ins
  // ===========================================================================

  // Read data of the stand-in data memory, one word per lane, row, sub-bank
  function automatic logic [VDATA_W-1:0] echo_word(logic [ROW_W-1:0] row,
                                                   logic [SUB_BANK_W-1:0] sub, int lane);
    return {16'h5AC3, 32'(lane), 8'(row), 8'(sub)};
  endfunction

  // Read data of the stand-in program memory, one bundle
  function automatic logic [BUNDLE_W-1:0] echo_bundle(logic [PC_W-1:0] bundle);
    logic [BUNDLE_W-1:0] value;

    for (int unit = 0; unit < BUNDLE_W / HALF_W; unit++) begin
      value[HALF_W*unit+:HALF_W] = {8'hC5, 8'(unit), 5'd0, bundle};
    end
    return value;
  endfunction

  // Data memory answers each read with a word naming its place, one cycle
  // after the request. Writes are not stored.
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_arb_rd_data_d[lane] <= echo_word(arb_lane_rd_row_m, arb_lane_rd_sub_m, lane);
    end
  end

  // Program memory registers the request and answers two cycles after it.
  // Bundles the beat does not enable read zero.
  logic [   PC_W-1:0] pmem_bundle_m_q;
  logic [   PC_W-1:0] pmem_bundle_d_q;
  logic [BUNDLES-1:0] pmem_enable_m_q;
  logic [BUNDLES-1:0] pmem_enable_d_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pmem_enable_m_q <= '0;
      pmem_enable_d_q <= '0;
    end else begin
      pmem_enable_m_q <= (slave_pmem_req && !slave_pmem_we) ? slave_pmem_bundle_en : '0;
      pmem_enable_d_q <= pmem_enable_m_q;
    end
  end

  always_ff @(posedge clk) begin
    if (slave_pmem_req && !slave_pmem_we) begin
      pmem_bundle_m_q <= slave_pmem_addr;
    end
    pmem_bundle_d_q <= pmem_bundle_m_q;
  end

  always_comb begin
    for (int bundle = 0; bundle < BUNDLES; bundle++) begin
      pmem_slave_rdata[BUNDLE_W*bundle+:BUNDLE_W] = pmem_enable_d_q[bundle] ?
        echo_bundle(pmem_bundle_d_q + PC_W'(bundle)) : '0;
    end
  end

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  logic ar_take;
  logic r_take;
  logic r_last_take;
  logic ar_pop;
  logic beat_load;
  logic rd_take;
  logic flight_pop;

  always_comb begin
    ar_take     = s_axi_arvalid && s_axi_arready;
    r_take      = s_axi_rvalid && s_axi_rready;
    r_last_take = r_take && s_axi_rlast;
    ar_pop      = u_slave.ar_fifo_valid && u_slave.ar_fifo_ready;
    beat_load   = u_slave.u_rd_beat.beat_load;
    rd_take     = u_slave.rd_take;
    flight_pop  = u_slave.rd_flight_pop;
  end

  // ===========================================================================
  // Master protocol
  // ===========================================================================

  logic                      aw_hold_q;
  logic                      w_hold_q;
  logic                      ar_hold_q;
  logic                      r_hold_q;
  logic                      rd_beat_hold_q;
  axi_cmd_t                  aw_q;
  axi_cmd_t                  ar_q;
  logic     [AXI_DATA_W-1:0] wdata_q;
  logic     [    STRB_W-1:0] wstrb_q;
  logic                      wlast_q;
  logic     [  AXI_ID_W-1:0] rid_q;
  logic     [AXI_DATA_W-1:0] rdata_q;
  logic     [           1:0] rresp_q;
  logic                      rlast_q;
  logic     [     ROW_W-1:0] rd_beat_row_q;
  logic     [SUB_BANK_W-1:0] rd_beat_sub_q;
  logic     [     LANES-1:0] rd_beat_lanes_q;
  logic     [    PICK_W-1:0] pick_burst_q;
  logic     [           7:0] pick_beat_q;
  axi_cmd_t                  aw_now;
  axi_cmd_t                  ar_now;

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
      r_hold_q       <= 1'b0;
      rd_beat_hold_q <= 1'b0;
    end else begin
      aw_hold_q      <= s_axi_awvalid && !s_axi_awready;
      w_hold_q       <= s_axi_wvalid && !s_axi_wready;
      ar_hold_q      <= s_axi_arvalid && !s_axi_arready;
      r_hold_q       <= s_axi_rvalid && !s_axi_rready;
      rd_beat_hold_q <= slave_arb_rd_valid && !arb_slave_rd_ready;
    end
  end

  always_ff @(posedge clk) begin
    aw_q            <= aw_now;
    ar_q            <= ar_now;
    wdata_q         <= s_axi_wdata;
    wstrb_q         <= s_axi_wstrb;
    wlast_q         <= s_axi_wlast;
    rid_q           <= s_axi_rid;
    rdata_q         <= s_axi_rdata;
    rresp_q         <= s_axi_rresp;
    rlast_q         <= s_axi_rlast;
    rd_beat_row_q   <= slave_arb_rd_row;
    rd_beat_sub_q   <= slave_arb_rd_sub;
    rd_beat_lanes_q <= slave_arb_rd_lanes;
    pick_burst_q    <= pick_burst;
    pick_beat_q     <= pick_beat;
  end

  // Valid held until ready with a stable payload. The choice
  // of beat is a free input held by assumption from the first cycle after
  // reset, because read_slang drops the anyconst attribute.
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
    if (rst_n) begin
      assume ((pick_burst == pick_burst_q) && (pick_beat == pick_beat_q));
    end
  end

  // ===========================================================================
  // Outstanding bursts
  // ===========================================================================

  logic [OPEN_W-1:0] ar_open_q;
  logic              settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_open_q <= '0;
      settled_q <= 1'b0;
    end else begin
      ar_open_q <= ar_open_q + (ar_take ? 1'b1 : 1'b0) - (r_last_take ? 1'b1 : 1'b0);
      settled_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Chosen beat
  // ===========================================================================
  // Burst pick_burst, counted by AR acceptance from reset, and its beat
  // pick_beat. The burst is tracked on R by the bursts still ahead of it and
  // its own beats returned so far, from the ports alone. The beat is tracked
  // through the queues by its stage and the entries ahead of it in that
  // stage, which the invariants below tie to the slave state.

  logic     [PICK_W-1:0] ar_count_q;
  stage_e                stage_q;
  logic     [       2:0] slot_q;
  logic     [       7:0] seq_beat_q;
  logic     [OPEN_W-1:0] bursts_ahead_q;
  logic     [       7:0] own_returned_q;
  logic                  pmem_off_q;
  axi_cmd_t              chosen_q;

  logic                  chosen_take;
  logic                  tracking;
  logic                  beat_now;

  always_comb begin
    chosen_take = ar_take && (stage_q == STAGE_IDLE) && (ar_count_q == pick_burst);
    tracking    = (stage_q != STAGE_IDLE) && (stage_q != STAGE_DONE);
    beat_now    = r_take && tracking && (bursts_ahead_q == '0) && (own_returned_q == pick_beat);
  end

  // The chosen burst is long enough to hold the chosen beat
  always_comb begin
    if (rst_n && chosen_take) begin
      assume (s_axi_arlen >= pick_beat);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_count_q     <= '0;
      stage_q        <= STAGE_IDLE;
      slot_q         <= '0;
      seq_beat_q     <= '0;
      bursts_ahead_q <= '0;
      own_returned_q <= '0;
      pmem_off_q     <= 1'b0;
      chosen_q       <= '0;
    end else begin
      if (ar_take && (stage_q == STAGE_IDLE)) begin
        ar_count_q <= ar_count_q + 1'b1;
      end

      // place in the queues
      case (stage_q)
        STAGE_IDLE: begin
          if (chosen_take) begin
            stage_q  <= STAGE_AR;
            slot_q   <= 3'(u_slave.u_ar_fifo.count_q) - (ar_pop ? 3'd1 : 3'd0);
            chosen_q <= ar_now;
          end
        end
        STAGE_AR: begin
          if (ar_pop) begin
            if (slot_q == '0) begin
              stage_q    <= STAGE_SEQ;
              seq_beat_q <= '0;
            end else begin
              slot_q <= slot_q - 1'b1;
            end
          end
        end
        STAGE_SEQ: begin
          if (beat_load) begin
            if (seq_beat_q == pick_beat) begin
              stage_q <= STAGE_HEAD;
            end else begin
              seq_beat_q <= seq_beat_q + 1'b1;
            end
          end
        end
        STAGE_HEAD: begin
          if (rd_take) begin
            stage_q    <= STAGE_FLIGHT;
            slot_q     <= 3'(u_slave.u_rd_flight.count_q) - (flight_pop ? 3'd1 : 3'd0);
            pmem_off_q <= !debug_host_pmem_en;
          end
        end
        STAGE_FLIGHT: begin
          if (flight_pop) begin
            if (slot_q == '0) begin
              stage_q <= STAGE_RBUF;
              slot_q  <= 3'(u_slave.u_r_fifo.count_q) - (r_take ? 3'd1 : 3'd0);
            end else begin
              slot_q <= slot_q - 1'b1;
            end
          end
        end
        STAGE_RBUF: begin
          if (r_take) begin
            if (slot_q == '0) begin
              stage_q <= STAGE_DONE;
            end else begin
              slot_q <= slot_q - 1'b1;
            end
          end
        end
        default: ;
      endcase

      // place in the R order
      if (chosen_take) begin
        bursts_ahead_q <= ar_open_q - (r_last_take ? 1'b1 : 1'b0);
        own_returned_q <= '0;
      end else if (r_take && tracking) begin
        if (bursts_ahead_q != '0) begin
          if (s_axi_rlast) begin
            bursts_ahead_q <= bursts_ahead_q - 1'b1;
          end
        end else begin
          own_returned_q <= own_returned_q + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Expected beat
  // ===========================================================================

  logic        [AXI_ADDR_W-1:0]              pick_addr;
  region_e                                   pick_region;
  logic        [    STRB_W-1:0]              pick_window;
  logic        [BEAT_LANES-1:0]              pick_chunks;
  logic        [     ROW_W-1:0]              pick_row;
  logic        [SUB_BANK_W-1:0]              pick_sub;
  logic        [    LANE_W-1:0]              pick_lane_base;
  logic        [     LANES-1:0]              pick_lanes;
  logic        [      PC_W-1:0]              pick_bundle;
  logic        [   BUNDLES-1:0]              pick_bundle_en;
  logic                                      pick_last;
  axi_target_e                               pick_target;
  axi_resp_e                                 pick_beat_resp;
  axi_target_e                               pick_flight_target;
  axi_resp_e                                 pick_resp;
  logic        [     LANES-1:0][VDATA_W-1:0] pick_dmem_data;
  logic        [AXI_DATA_W-1:0]              pick_pmem_data;
  logic        [AXI_DATA_W-1:0]              pick_data;
  logic        [AXI_DATA_W-1:0]              pick_mask;
  logic        [AXI_ADDR_W-1:0]              seq_addr;

  always_comb begin
    pick_addr   = beat_addr(chosen_q, pick_beat);
    pick_region = region_of(pick_addr);
    pick_window = active_lanes(pick_addr, chosen_q.size);
    for (int chunk = 0; chunk < BEAT_LANES; chunk++) begin
      pick_chunks[chunk] = |pick_window[VDATA_W/8*chunk+:VDATA_W/8];
    end
    pick_row       = pick_addr[WORD_LSB+SUB_BANK_W+:ROW_W];
    pick_sub       = pick_addr[WORD_LSB+:SUB_BANK_W];
    pick_lane_base = pick_addr[WORD_BYTE_W+:LANE_W] & ~LANE_W'(BEAT_LANES - 1);
    for (int lane = 0; lane < LANES; lane++) begin
      pick_lanes[lane] = (pick_region == REGION_DMEM)
                         && (pick_lane_base == LANE_W'(lane - lane % BEAT_LANES))
                         && pick_chunks[lane%BEAT_LANES];
      pick_dmem_data[lane] = echo_word(pick_row, pick_sub, lane);
    end
    pick_bundle = pick_addr[BUNDLE_LSB+:PC_W] & ~PC_W'(BUNDLES - 1);
    for (int bundle = 0; bundle < BUNDLES; bundle++) begin
      pick_bundle_en[bundle] = (pick_region == REGION_PMEM)
                               && |pick_window[BUNDLE_W/8*bundle+:BUNDLE_W/8];
      pick_pmem_data[BUNDLE_W*bundle+:BUNDLE_W] = echo_bundle(pick_bundle + PC_W'(bundle));
    end
    pick_last = pick_beat == chosen_q.len;

    // target and response at the head, then once taken
    case (pick_region)
      REGION_DMEM: pick_target = TARGET_DMEM;
      REGION_PMEM: pick_target = TARGET_PMEM;
      default:     pick_target = TARGET_NONE;
    endcase
    pick_beat_resp     = (pick_region == REGION_DECERR) ? RESP_DECERR : RESP_OKAY;
    pick_flight_target = pick_target;
    pick_resp          = pick_beat_resp;
    if ((pick_region == REGION_PMEM) && pmem_off_q) begin
      pick_flight_target = TARGET_NONE;
      pick_resp          = RESP_SLVERR;
    end

    // data on R, checked on the byte lanes of the beat
    pick_data = '0;
    for (int chunk = 0; chunk < BEAT_LANES; chunk++) begin
      if (pick_flight_target == TARGET_DMEM) begin
        pick_data[VDATA_W*chunk+:VDATA_W] = pick_dmem_data[int'(pick_lane_base)+chunk];
      end else if (pick_flight_target == TARGET_PMEM) begin
        pick_data[VDATA_W*chunk+:VDATA_W] = pick_pmem_data[VDATA_W*chunk+:VDATA_W];
      end
    end
    pick_mask = '1;
    if (pick_flight_target != TARGET_NONE) begin
      for (int byte_lane = 0; byte_lane < STRB_W; byte_lane++) begin
        pick_mask[8*byte_lane+:8] = {8{pick_window[byte_lane]}};
      end
    end

    seq_addr = beat_addr(chosen_q, seq_beat_q);
  end

  // ===========================================================================
  // Read flow
  // ===========================================================================
  // Every open read burst sits, oldest first, in the read buffer, the reads
  // in flight, the head beat, the burst sequencer or the read address queue,
  // and a burst whose last beat is not built yet is in the sequencer. Flight
  // entries leave exactly two cycles after entry, except unmapped ones, which
  // leave as soon as they reach the head.

  logic              read_queues_ok;
  logic              read_credit_ok;
  logic              read_flight_order_ok;
  logic              read_shape_ok;
  logic              read_open_tail;
  logic [       2:0] read_flight_dmem;
  logic [       2:0] read_flight_pmem;
  logic [OPEN_W-1:0] read_bursts;

  always_comb begin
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
                           && (read_flight_pmem == 3'(u_slave.pmem_read_m)
                                                   + 3'(u_slave.pmem_read_d));
    if (u_slave.u_rd_flight.count_q == 2) begin
      automatic int head = int'(u_slave.u_rd_flight.read_ptr_q);
      automatic int tail = fifo_slot(head, 1, FLIGHT_DEPTH);
      read_flight_order_ok &=
        ((u_slave.u_rd_flight.entry_q[head].target == TARGET_DMEM) == u_arb.read_d)
        && ((u_slave.u_rd_flight.entry_q[head].target == TARGET_PMEM) == u_slave.pmem_read_d)
        && ((u_slave.u_rd_flight.entry_q[tail].target == TARGET_DMEM) == u_arb.read_m)
        && ((u_slave.u_rd_flight.entry_q[tail].target == TARGET_PMEM) == u_slave.pmem_read_m);
    end
  end

  // ===========================================================================
  // Chosen beat position
  // ===========================================================================
  // Walk the beats ahead of the chosen one, oldest first, counting the last
  // beats among them and the run of beats after the last of those, which
  // belong to the chosen burst.

  logic [OPEN_W-1:0] ahead_lasts;
  logic [       7:0] ahead_own;
  logic              place_ok;

  always_comb begin
    ahead_lasts = '0;
    ahead_own   = '0;

    // read buffer
    for (int slot = 0; slot < R_DEPTH; slot++) begin
      if ((slot < int'(u_slave.u_r_fifo.count_q))
          && ((stage_q != STAGE_RBUF) || (slot < int'(slot_q)))) begin
        automatic int index = fifo_slot(int'(u_slave.u_r_fifo.read_ptr_q), slot, R_DEPTH);
        if (u_slave.u_r_fifo.entry_q[index].last) begin
          ahead_lasts += 1'b1;
          ahead_own = '0;
        end else begin
          ahead_own += 1'b1;
        end
      end
    end

    // reads in flight
    for (int slot = 0; slot < FLIGHT_DEPTH; slot++) begin
      if ((slot < int'(u_slave.u_rd_flight.count_q)) && (stage_q != STAGE_RBUF)
          && ((stage_q != STAGE_FLIGHT) || (slot < int'(slot_q)))) begin
        automatic int index = fifo_slot(int'(u_slave.u_rd_flight.read_ptr_q), slot, FLIGHT_DEPTH);
        if (u_slave.u_rd_flight.entry_q[index].last) begin
          ahead_lasts += 1'b1;
          ahead_own = '0;
        end else begin
          ahead_own += 1'b1;
        end
      end
    end

    // head beat
    if (u_slave.u_rd_beat.beat_valid_q && ((stage_q == STAGE_SEQ) || (stage_q == STAGE_AR))) begin
      if (u_slave.u_rd_beat.beat_q.last) begin
        ahead_lasts += 1'b1;
        ahead_own = '0;
      end else begin
        ahead_own += 1'b1;
      end
    end

    case (stage_q)
      STAGE_AR: begin
        place_ok = (int'(ahead_lasts) + int'(u_slave.u_rd_beat.u_burst.active_q) + int'(slot_q)
                    == int'(bursts_ahead_q)) && (own_returned_q == '0);
      end
      STAGE_SEQ: begin
        place_ok = (ahead_lasts == bursts_ahead_q)
                   && (int'(ahead_own) + int'(own_returned_q) == int'(seq_beat_q));
      end
      STAGE_HEAD, STAGE_FLIGHT, STAGE_RBUF: begin
        place_ok = (ahead_lasts == bursts_ahead_q)
                   && (int'(ahead_own) + int'(own_returned_q) == int'(pick_beat));
      end
      default: place_ok = 1'b1;
    endcase
    place_ok &= (bursts_ahead_q == '0) || (own_returned_q == '0);
  end

  // ===========================================================================
  // Chosen beat contents
  // ===========================================================================

  logic carry_ok;
  int   ar_index;
  int   flight_index;
  int   r_index;

  always_comb begin
    ar_index     = fifo_slot(int'(u_slave.u_ar_fifo.read_ptr_q), int'(slot_q), CMD_DEPTH);
    flight_index = fifo_slot(int'(u_slave.u_rd_flight.read_ptr_q), int'(slot_q), FLIGHT_DEPTH);
    r_index      = fifo_slot(int'(u_slave.u_r_fifo.read_ptr_q), int'(slot_q), R_DEPTH);

    carry_ok     = 1'b1;
    case (stage_q)
      STAGE_AR: begin
        carry_ok = (int'(slot_q) < int'(u_slave.u_ar_fifo.count_q))
                   && (u_slave.u_ar_fifo.entry_q[ar_index] == chosen_q);
      end
      STAGE_SEQ: begin
        carry_ok = u_slave.u_rd_beat.u_burst.active_q && (seq_beat_q <= pick_beat)
                   && (u_slave.u_rd_beat.u_burst.id_q == chosen_q.id)
                   && (u_slave.u_rd_beat.u_burst.addr_q == seq_addr)
                   && (u_slave.u_rd_beat.u_burst.remaining_q == chosen_q.len - seq_beat_q)
                   && (u_slave.u_rd_beat.u_burst.size_q == chosen_q.size)
                   && (u_slave.u_rd_beat.u_burst.burst_q == chosen_q.burst)
                   && (u_slave.u_rd_beat.u_burst.wrap_mask_q
                       == ((PAGE_W'(chosen_q.len) + 1'b1) << chosen_q.size) - 1'b1);
      end
      STAGE_HEAD: begin
        carry_ok = u_slave.u_rd_beat.beat_valid_q
                   && (u_slave.u_rd_beat.beat_q.target == pick_target)
                   && (u_slave.u_rd_beat.beat_q.resp == pick_beat_resp)
                   && (u_slave.u_rd_beat.beat_q.last == pick_last)
                   && (u_slave.u_rd_beat.beat_q.id == chosen_q.id)
                   && (u_slave.u_rd_beat.beat_q.row == pick_row)
                   && (u_slave.u_rd_beat.beat_q.sub == pick_sub)
                   && (u_slave.u_rd_beat.beat_q.lanes == pick_lanes)
                   && (u_slave.u_rd_beat.beat_q.lane_base == pick_lane_base)
                   && (u_slave.u_rd_beat.beat_q.chunks == pick_chunks)
                   && (u_slave.u_rd_beat.beat_q.bundle == pick_bundle)
                   && (u_slave.u_rd_beat.beat_q.bundle_en == pick_bundle_en);
      end
      STAGE_FLIGHT: begin
        carry_ok = (int'(slot_q) < int'(u_slave.u_rd_flight.count_q))
                   && (u_slave.u_rd_flight.entry_q[flight_index].target == pick_flight_target)
                   && (u_slave.u_rd_flight.entry_q[flight_index].resp == pick_resp)
                   && (u_slave.u_rd_flight.entry_q[flight_index].last == pick_last)
                   && (u_slave.u_rd_flight.entry_q[flight_index].id == chosen_q.id)
                   && (u_slave.u_rd_flight.entry_q[flight_index].lane_base == pick_lane_base)
                   && (u_slave.u_rd_flight.entry_q[flight_index].chunks == pick_chunks);
        if (pick_flight_target == TARGET_DMEM) begin
          if ((slot_q == '0) && u_arb.read_d) begin
            carry_ok &= lane_arb_rd_data_d == pick_dmem_data;
          end else begin
            carry_ok &= u_arb.read_m && (arb_lane_rd_row_m == pick_row)
                        && (arb_lane_rd_sub_m == pick_sub);
          end
        end
        if (pick_flight_target == TARGET_PMEM) begin
          if ((slot_q == '0) && u_slave.pmem_read_d) begin
            carry_ok &= (pmem_bundle_d_q == pick_bundle) && (pmem_enable_d_q == pick_bundle_en);
          end else begin
            carry_ok &= u_slave.pmem_read_m && (pmem_bundle_m_q == pick_bundle)
                        && (pmem_enable_m_q == pick_bundle_en);
          end
        end
      end
      STAGE_RBUF: begin
        carry_ok = (int'(slot_q) < int'(u_slave.u_r_fifo.count_q))
                   && (u_slave.u_r_fifo.entry_q[r_index].id == chosen_q.id)
                   && (u_slave.u_r_fifo.entry_q[r_index].resp == pick_resp)
                   && (u_slave.u_r_fifo.entry_q[r_index].last == pick_last)
                   && ((u_slave.u_r_fifo.entry_q[r_index].data & pick_mask)
                       == (pick_data & pick_mask));
      end
      default: ;
    endcase
    if (tracking) begin
      carry_ok &= burst_legal(chosen_q.addr, chosen_q.len, chosen_q.size, chosen_q.burst) &&
        (pick_beat <= chosen_q.len);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  always_comb begin
    if (!rst_n) begin
      // quiet in reset
      assert (!s_axi_arready && !s_axi_rvalid && !slave_arb_rd_valid && !slave_pmem_req);
    end
    if (rst_n && !settled_q) begin
      assert (ar_open_q == '0);
      assert (stage_q == STAGE_IDLE);
      assert (!u_slave.u_rd_beat.u_burst.active_q && !u_arb.read_m && !u_arb.read_d);
      assert (!u_slave.pmem_read_m && !u_slave.pmem_read_d);
    end
    if (rst_n) begin
      // flow invariants
      assert (read_queues_ok);
      assert (read_credit_ok);
      assert (read_flight_order_ok);
      assert (read_shape_ok);
      assert (read_bursts == ar_open_q);

      // chosen beat invariants
      assert (stage_q <= STAGE_DONE);
      assert (place_ok);
      assert (carry_ok);

      // read data held until taken, never without its burst
      if (r_hold_q) begin
        assert (s_axi_rvalid && (s_axi_rid == rid_q) && (s_axi_rdata == rdata_q)
                && (s_axi_rresp == rresp_q) && (s_axi_rlast == rlast_q));
      end
      if (s_axi_rvalid) begin
        assert (ar_open_q != '0);
      end

      // beat offered to the arbiter held until taken
      if (rd_beat_hold_q) begin
        assert (slave_arb_rd_valid && (slave_arb_rd_row == rd_beat_row_q)
                && (slave_arb_rd_sub == rd_beat_sub_q)
                && (slave_arb_rd_lanes == rd_beat_lanes_q));
      end

      // The chosen beat is the one on R exactly when every earlier burst and
      // every earlier beat of its own burst has been returned
      if (r_take && tracking) begin
        assert (beat_now == ((stage_q == STAGE_RBUF) && (slot_q == '0)));
      end
      if (r_take && tracking && (bursts_ahead_q == '0) && (own_returned_q < pick_beat)) begin
        assert (!s_axi_rlast);
      end
      if (beat_now) begin
        assert (s_axi_rid == chosen_q.id);
        assert (s_axi_rlast == pick_last);
        assert (s_axi_rresp == pick_resp);
        assert ((s_axi_rdata & pick_mask) == (pick_data & pick_mask));
      end
    end
  end

endmodule
