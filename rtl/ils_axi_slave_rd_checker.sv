// =============================================================================
// ils_axi_slave_rd_checker.sv : Assertions on the AXI4 slave read side
// =============================================================================

module ils_axi_slave_rd_checker
  import ils_pkg::*;
  import ils_axi_pkg::*;
#(
  parameter  int unsigned LANES        = 16,
  parameter  int unsigned DMEM_WORDS   = 1024,
  parameter  int unsigned AXI_DATA_W   = 512,
  parameter  int unsigned CMD_DEPTH    = 4,
  parameter  int unsigned R_DEPTH      = 5,
  parameter  int unsigned FLIGHT_DEPTH = 4,
  localparam int unsigned ROW_W        = $clog2(DMEM_WORDS / SUB_BANKS),
  localparam int unsigned BUNDLES      = AXI_DATA_W / BUNDLE_W,
  localparam int unsigned FIFOS        = 3
) (
  input logic clk,
  input logic rst_n,

  // request channel, valid and ready come with the queues below
  input logic [  AXI_ID_W-1:0] s_axi_arid,
  input logic [AXI_ADDR_W-1:0] s_axi_araddr,
  input logic [           7:0] s_axi_arlen,
  input logic [           2:0] s_axi_arsize,
  input logic [           1:0] s_axi_arburst,

  // response channel
  input logic [  AXI_ID_W-1:0] s_axi_rid,
  input logic [AXI_DATA_W-1:0] s_axi_rdata,
  input logic [           1:0] s_axi_rresp,
  input logic                  s_axi_rlast,
  input logic                  s_axi_rvalid,
  input logic                  s_axi_rready,

  // arbiter handshakes
  input logic                  slave_arb_rd_valid,
  input logic [     ROW_W-1:0] slave_arb_rd_row,
  input logic [SUB_BANK_W-1:0] slave_arb_rd_sub,
  input logic [     LANES-1:0] slave_arb_rd_lanes,
  input logic                  arb_slave_rd_ready,
  input logic                  arb_slave_rd_valid,

  input logic [LANES-1:0][VDATA_W-1:0] arb_slave_rd_data,

  // program memory, whose requests also carry writes
  input logic                  debug_host_pmem_en,
  input logic                  slave_pmem_req,
  input logic                  slave_pmem_we,
  input logic [      PC_W-1:0] slave_pmem_addr,
  input logic [   BUNDLES-1:0] slave_pmem_bundle_en,
  input logic [AXI_DATA_W-1:0] pmem_slave_rdata,
  input logic                  pmem_read_d,

  // queues: read address, read data, reads in flight
  input logic [FIFOS-1:0] fifo_in_valid,
  input logic [FIFOS-1:0] fifo_in_ready,
  input logic [FIFOS-1:0] fifo_out_valid,
  input logic [FIFOS-1:0] fifo_out_ready,

  // beat builder, read address queue head and flight entries
  input logic        rd_burst_active,
  input logic        rd_beat_valid,
  input logic        rd_beat_last,
  // the id of the queued command is not checked
  /* verilator lint_off UNUSEDSIGNAL */
  input axi_cmd_t    ar_fifo_cmd,
  /* verilator lint_on UNUSEDSIGNAL */
  input axi_target_e rd_flight_entry_target,
  input logic        rd_flight_head_last,
  input axi_target_e rd_flight_head_target,

  // read buffer credits
  input logic [$clog2(R_DEPTH+1)-1:0] r_credit_q
);

  localparam int unsigned FIFO_AR = 0;
  localparam int unsigned FIFO_R = 1;
  localparam int unsigned FIFO_RD_FLIGHT = 2;

  localparam int unsigned FIFO_DEPTH[FIFOS] = '{CMD_DEPTH, R_DEPTH, FLIGHT_DEPTH};

  // queues whose producer holds a credit and must never find them full
  localparam logic [FIFOS-1:0] FIFO_CREDITED = FIFOS'((1 << FIFO_R) | (1 << FIFO_RD_FLIGHT));

  // ===========================================================================
  // Memory map and burst arithmetic
  // ===========================================================================

  localparam int unsigned BUS_BYTES = AXI_DATA_W / 8;
  localparam int unsigned BUS_OFS_W = $clog2(BUS_BYTES);
  localparam int unsigned BEAT_LANES = AXI_DATA_W / VDATA_W;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned WORD_BYTE_W = 3;
  localparam int unsigned BUNDLE_LSB = $clog2(BUNDLE_W / 8);
  localparam int unsigned PAGE_W = 12;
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

  // First program memory bundle of the beat
  function automatic logic [PC_W-1:0] bundle_of(logic [AXI_ADDR_W-1:0] addr);
    return addr[BUNDLE_LSB+:PC_W] & ~PC_W'(BUNDLES - 1);
  endfunction

  // No reserved type, no wider than the bus, WRAP aligned with 2, 4, 8 or 16
  // beats, FIXED up to 16 beats, INCR within 4 KiB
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

  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // History
  // ===========================================================================

  logic        started_q;
  int unsigned fifo_count_q[FIFOS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      for (int fifo = 0; fifo < FIFOS; fifo++) begin
        fifo_count_q[fifo] <= 0;
      end
    end else begin
      started_q <= 1'b1;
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
    ##1 !rst_n |-> !fifo_in_ready[FIFO_AR] && !s_axi_rvalid && !slave_arb_rd_valid
                   && !slave_pmem_req)
  else $error("read ready, valid or program memory request high in reset");

  // ===========================================================================
  // Request channel
  // ===========================================================================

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
  // Response channel
  // ===========================================================================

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

  a_read_data_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_slave_rd_valid |-> fifo_out_valid[FIFO_RD_FLIGHT]
      && (rd_flight_head_target == TARGET_DMEM))
  else $error("data memory read data arrived for another beat");

  // ===========================================================================
  // Program memory
  // ===========================================================================

  // The request check covers program memory writes as well as reads
  a_pmem_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) slave_pmem_req |-> debug_host_pmem_en)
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
    else $error("read queue %0d flags disagree with occupancy %0d", fifo, fifo_count_q[fifo]);

    a_fifo_bound :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_count_q[fifo] <= FIFO_DEPTH[fifo])
    else $error("read queue %0d over its depth", fifo);

    if (FIFO_CREDITED[fifo]) begin : g_credited
      a_fifo_room :
      assert property (@(posedge clk) disable iff (!rst_n)
        fifo_in_valid[fifo] |-> fifo_in_ready[fifo])
      else $error("read queue %0d full when its producer holds a credit", fifo);
    end
  end

  // ===========================================================================
  // Response order
  // ===========================================================================
  // Bursts the host has issued and not yet seen answered, oldest first. Read
  // beats carry the id of the oldest open read and end on its length.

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

  order_entry_t [ORDER_DEPTH-1:0] read_order_q;
  logic         [ORDER_PTR_W-1:0] read_head_q;
  logic         [ORDER_PTR_W-1:0] read_tail_q;
  int unsigned                    read_open_q;
  logic         [            7:0] read_beat_q;
  logic                           ar_take;
  logic                           r_take;

  always_comb begin
    ar_take = fifo_in_valid[FIFO_AR] && fifo_in_ready[FIFO_AR];
    r_take  = s_axi_rvalid && s_axi_rready;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_head_q <= '0;
      read_tail_q <= '0;
      read_open_q <= 0;
      read_beat_q <= '0;
    end else begin
      if (ar_take) begin
        read_order_q[read_tail_q] <= '{
          id: s_axi_arid,
          addr: s_axi_araddr,
          len: s_axi_arlen,
          size: s_axi_arsize,
          burst: s_axi_arburst
        };
        read_tail_q <= read_tail_q + 1'b1;
      end
      if (r_take) begin
        read_beat_q <= s_axi_rlast ? '0 : read_beat_q + 1'b1;
        if (s_axi_rlast) begin
          read_head_q <= read_head_q + 1'b1;
        end
      end
      read_open_q <= read_open_q + (ar_take ? 1 : 0) - ((r_take && s_axi_rlast) ? 1 : 0);
    end
  end

  a_r_request :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid |-> read_open_q != 0)
  else $error("read data with no read open");

  a_r_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_rvalid |-> (s_axi_rid == read_order_q[read_head_q].id)
      && (s_axi_rlast == (read_beat_q == read_order_q[read_head_q].len)))
  else $error("read beat out of request order or length");

  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_open_q < ORDER_DEPTH)
  else $error("more read bursts open than the order record holds");

  // ===========================================================================
  // Credits
  // ===========================================================================

  a_read_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    started_q |-> (int'(r_credit_q) + (rd_beat_valid ? 1 : 0) + fifo_count_q[FIFO_RD_FLIGHT]
                   + fifo_count_q[FIFO_R]) == R_DEPTH)
  else $error("read buffer credit lost");

  // ===========================================================================
  // Reset state
  // ===========================================================================

  a_reset_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !started_q |-> !rd_burst_active && !rd_beat_valid && !arb_slave_rd_valid && !slave_pmem_req
                   && !pmem_read_d && (read_open_q == 0))
  else $error("read side not idle in the first cycle after reset");

  // ===========================================================================
  // Open bursts and open tails
  // ===========================================================================
  // Every open burst sits, oldest first, in exactly one place: its address in
  // the address queue, its beats in the sequencer, or its last beat at the
  // head, in flight, or in the read data queue.

  int unsigned read_last_flight_q;
  int unsigned read_last_buffer_q;
  logic        read_taken_last_q;
  int unsigned read_bursts;
  logic        read_tail_last;
  logic        rd_take;
  logic        rd_flight_pop;

  always_comb begin
    rd_take = fifo_in_valid[FIFO_RD_FLIGHT];
    rd_flight_pop = fifo_out_valid[FIFO_RD_FLIGHT] && fifo_out_ready[FIFO_RD_FLIGHT];
    read_bursts    = read_last_buffer_q + read_last_flight_q
                     + ((rd_beat_valid && rd_beat_last) ? 1 : 0) + (rd_burst_active ? 1 : 0)
                     + fifo_count_q[FIFO_AR];
    read_tail_last = rd_beat_valid ? rd_beat_last : read_taken_last_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_last_flight_q <= 0;
      read_last_buffer_q <= 0;
      read_taken_last_q  <= 1'b1;
    end else begin
      read_last_flight_q <= read_last_flight_q + ((rd_take && rd_beat_last) ? 1 : 0)
                            - ((rd_flight_pop && rd_flight_head_last) ? 1 : 0);
      read_last_buffer_q <= read_last_buffer_q + ((rd_flight_pop && rd_flight_head_last) ? 1 : 0)
                            - ((r_take && s_axi_rlast) ? 1 : 0);
      if (rd_take) begin
        read_taken_last_q <= rd_beat_last;
      end
    end
  end

  a_read_open_bursts :
  assert property (@(posedge clk) disable iff (!rst_n) read_bursts == read_open_q)
  else $error("%0d read bursts held in the slave, %0d open", read_bursts, read_open_q);

  a_read_open_tail :
  assert property (@(posedge clk) disable iff (!rst_n) !read_tail_last |-> rd_burst_active)
  else $error("read burst left unfinished by its sequencer");

  // ===========================================================================
  // Read flight order
  // ===========================================================================
  // At most two reads are in flight, one per memory stage, and the older of
  // two is at its data stage.

  int unsigned read_flight_dmem_q;
  int unsigned read_flight_pmem_q;
  axi_target_e read_flight_tail_q;
  logic        read_dmem_m_q;
  logic        read_pmem_m_q;
  logic        read_flight_order_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_flight_dmem_q <= 0;
      read_flight_pmem_q <= 0;
      read_flight_tail_q <= TARGET_NONE;
      read_dmem_m_q      <= 1'b0;
      read_pmem_m_q      <= 1'b0;
    end else begin
      read_flight_dmem_q <= read_flight_dmem_q
                            + ((rd_take && (rd_flight_entry_target == TARGET_DMEM)) ? 1 : 0)
                            - ((rd_flight_pop && (rd_flight_head_target == TARGET_DMEM)) ? 1 : 0);
      read_flight_pmem_q <= read_flight_pmem_q
                            + ((rd_take && (rd_flight_entry_target == TARGET_PMEM)) ? 1 : 0)
                            - ((rd_flight_pop && (rd_flight_head_target == TARGET_PMEM)) ? 1 : 0);
      if (rd_take) begin
        read_flight_tail_q <= rd_flight_entry_target;
      end
      read_dmem_m_q <= slave_arb_rd_valid && arb_slave_rd_ready;
      read_pmem_m_q <= slave_pmem_req && !slave_pmem_we;
    end
  end

  always_comb begin
    read_flight_order_ok = (fifo_count_q[FIFO_RD_FLIGHT] <= 2)
      && (read_flight_dmem_q == (read_dmem_m_q ? 1 : 0) + (arb_slave_rd_valid ? 1 : 0))
      && (read_flight_pmem_q == (read_pmem_m_q ? 1 : 0) + (pmem_read_d ? 1 : 0));
    if (fifo_count_q[FIFO_RD_FLIGHT] == 2) begin
      read_flight_order_ok &= ((rd_flight_head_target == TARGET_DMEM) == arb_slave_rd_valid)
        && ((rd_flight_head_target == TARGET_PMEM) == pmem_read_d)
        && ((read_flight_tail_q == TARGET_DMEM) == read_dmem_m_q)
        && ((read_flight_tail_q == TARGET_PMEM) == read_pmem_m_q);
    end
  end

  a_read_flight_order :
  assert property (@(posedge clk) disable iff (!rst_n) read_flight_order_ok)
  else $error("reads in flight disagree with the memory stages");

  // ===========================================================================
  // Queued read bursts
  // ===========================================================================
  // Every entry reaches the head of the queue, so checking the head covers all.

  a_read_queue_legal :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_out_valid[FIFO_AR] |-> burst_legal(
    ar_fifo_cmd.addr, ar_fifo_cmd.len, ar_fifo_cmd.size, ar_fifo_cmd.burst
  ))
  else $error("illegal burst in the read address queue");

  // ===========================================================================
  // Read data
  // ===========================================================================
  // Read beats are checked twice in request order: when the slave takes a
  // beat, against the memory read it asks for, and when the beat is
  // presented on R, against the data the memory returned for it. Program
  // memory access is sampled for each beat when it is taken.

  localparam int unsigned TRACK_DEPTH = 8;
  localparam int unsigned TRACK_PTR_W = $clog2(TRACK_DEPTH);

  typedef logic [LANES-1:0][VDATA_W-1:0] lane_data_t;

  lane_data_t                     read_data_q       [TRACK_DEPTH];
  logic         [TRACK_PTR_W-1:0] read_data_head_q;
  int unsigned                    read_data_count_q;
  logic         [ AXI_DATA_W-1:0] pmem_data_q       [TRACK_DEPTH];
  logic         [TRACK_PTR_W-1:0] pmem_data_head_q;
  int unsigned                    pmem_data_count_q;
  logic         [TRACK_DEPTH-1:0] take_enabled_q;
  logic         [TRACK_PTR_W-1:0] take_head_q;
  int unsigned                    take_count_q;
  logic         [ORDER_PTR_W-1:0] rd_burst_q;
  logic         [            7:0] rd_beat_q;

  order_entry_t                   take_burst;
  logic                           take_known;
  logic         [ AXI_ADDR_W-1:0] take_addr;
  region_e                        take_region;
  logic         [  BUS_BYTES-1:0] take_window;
  logic         [      LANES-1:0] take_lanes;
  logic                           take_place_ok;
  logic         [    BUNDLES-1:0] take_bundle_en;
  logic                           take_bundle_ok;
  logic                           dmem_read_take;
  logic                           pmem_read_take;
  logic                           r_enabled;
  order_entry_t                   r_burst;
  logic         [ AXI_ADDR_W-1:0] r_addr;
  region_e                        r_region;
  logic         [  BUS_BYTES-1:0] r_window;
  lane_data_t                     r_memory;
  logic         [ AXI_DATA_W-1:0] r_pmem;
  logic                           r_data_ok;

  always_comb begin
    dmem_read_take = slave_arb_rd_valid && arb_slave_rd_ready;
    pmem_read_take = slave_pmem_req && !slave_pmem_we;

    // beat the slave takes
    take_burst     = read_order_q[rd_burst_q];
    take_known     = 32'(ORDER_PTR_W'(rd_burst_q - read_head_q)) < read_open_q;
    take_addr      = beat_address(take_burst, rd_beat_q);
    take_region    = region_of(take_addr);
    take_window    = active_lanes(take_addr, take_burst.size);
    take_lanes     = '0;
    for (int chunk = 0; chunk < BEAT_LANES; chunk++) begin
      take_lanes[int'(lane_base(take_addr))+chunk] = |take_window[8*chunk+:8];
    end
    take_place_ok = (take_region == REGION_DMEM) && (slave_arb_rd_lanes == take_lanes)
                    && (slave_arb_rd_row == row_of(take_addr)) &&
      (slave_arb_rd_sub == sub_of(take_addr));
    for (int bundle = 0; bundle < BUNDLES; bundle++) begin
      take_bundle_en[bundle] = |take_window[BUNDLE_W/8*bundle+:BUNDLE_W/8];
    end
    take_bundle_ok = (take_region == REGION_PMEM) && (slave_pmem_addr == bundle_of(take_addr)) &&
      (slave_pmem_bundle_en == take_bundle_en);

    // beat presented on R
    r_burst = read_order_q[read_head_q];
    r_addr = beat_address(r_burst, read_beat_q);
    r_region = region_of(r_addr);
    r_window = active_lanes(r_addr, r_burst.size);
    r_memory = read_data_q[read_data_head_q];
    r_pmem = pmem_data_q[pmem_data_head_q];
    r_enabled = take_enabled_q[take_head_q];
    r_data_ok = 1'b1;
    case (r_region)
      REGION_DMEM: begin
        r_data_ok = (s_axi_rresp == RESP_OKAY) && (read_data_count_q != 0);
        for (int byte_lane = 0; byte_lane < BUS_BYTES; byte_lane++) begin
          automatic int lane = int'(lane_base(r_addr)) + byte_lane / 8;
          if (r_window[byte_lane]) begin
            r_data_ok &= s_axi_rdata[8*byte_lane+:8] == r_memory[lane][8*(byte_lane%8)+:8];
          end
        end
      end
      REGION_PMEM: begin
        if (r_enabled) begin
          r_data_ok = (s_axi_rresp == RESP_OKAY) && (pmem_data_count_q != 0);
          for (int byte_lane = 0; byte_lane < BUS_BYTES; byte_lane++) begin
            if (r_window[byte_lane]) begin
              r_data_ok &= s_axi_rdata[8*byte_lane+:8] == r_pmem[8*byte_lane+:8];
            end
          end
        end else begin
          r_data_ok = (s_axi_rresp == RESP_SLVERR) && (s_axi_rdata == '0);
        end
      end
      default: r_data_ok = (s_axi_rresp == RESP_DECERR) && (s_axi_rdata == '0);
    endcase
    r_data_ok &= take_count_q != 0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_data_head_q  <= '0;
      read_data_count_q <= 0;
      pmem_data_head_q  <= '0;
      pmem_data_count_q <= 0;
      take_head_q       <= '0;
      take_count_q      <= 0;
      rd_burst_q        <= '0;
      rd_beat_q         <= '0;
    end else begin
      if (rd_take) begin
        rd_beat_q <= (rd_beat_q == take_burst.len) ? '0 : rd_beat_q + 1'b1;
        if (rd_beat_q == take_burst.len) begin
          rd_burst_q <= rd_burst_q + 1'b1;
        end
      end
      if (arb_slave_rd_valid) begin
        read_data_q[TRACK_PTR_W'(read_data_head_q+read_data_count_q)] <= arb_slave_rd_data;
      end
      if (r_take && (r_region == REGION_DMEM)) begin
        read_data_head_q <= read_data_head_q + 1'b1;
      end
      read_data_count_q <= read_data_count_q + (arb_slave_rd_valid ? 1 : 0)
                           - ((r_take && (r_region == REGION_DMEM)) ? 1 : 0);

      // program memory data and access state of each taken beat
      if (pmem_read_d) begin
        pmem_data_q[TRACK_PTR_W'(pmem_data_head_q+pmem_data_count_q)] <= pmem_slave_rdata;
      end
      if (r_take && (r_region == REGION_PMEM) && r_enabled) begin
        pmem_data_head_q <= pmem_data_head_q + 1'b1;
      end
      pmem_data_count_q <= pmem_data_count_q + (pmem_read_d ? 1 : 0)
                           - ((r_take && (r_region == REGION_PMEM) && r_enabled) ? 1 : 0);
      if (rd_take) begin
        take_enabled_q[TRACK_PTR_W'(take_head_q+take_count_q)] <= debug_host_pmem_en;
      end
      if (r_take) begin
        take_head_q <= take_head_q + 1'b1;
      end
      take_count_q <= take_count_q + (rd_take ? 1 : 0) - (r_take ? 1 : 0);
    end
  end

  a_read_data_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    (read_data_count_q <= TRACK_DEPTH) && (pmem_data_count_q <= TRACK_DEPTH)
      && (take_count_q <= TRACK_DEPTH))
  else $error("more read beats taken and not sent than the record holds");

  a_read_beat_source :
  assert property (@(posedge clk) disable iff (!rst_n) rd_take |-> take_known)
  else $error("read beat taken with no accepted burst");

  a_read_beat_granted :
  assert property (@(posedge clk) disable iff (!rst_n) dmem_read_take |-> rd_take)
  else $error("data memory read granted for a beat the slave did not take");

  a_read_beat_memory :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_take && (take_region == REGION_DMEM) |-> dmem_read_take)
  else $error("data memory read beat taken without a sub-bank read");

  a_read_beat_place :
  assert property (@(posedge clk) disable iff (!rst_n) dmem_read_take |-> take_place_ok)
  else $error("sub-bank read at the wrong place for beat %0d at 0x%08x", rd_beat_q, take_addr);

  a_read_pmem_granted :
  assert property (@(posedge clk) disable iff (!rst_n) pmem_read_take |-> rd_take)
  else $error("program memory read granted for a beat the slave did not take");

  a_read_beat_pmem :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_take && (take_region == REGION_PMEM) && debug_host_pmem_en |-> pmem_read_take)
  else $error("program memory read beat taken without a program memory read");

  a_read_beat_bundle :
  assert property (@(posedge clk) disable iff (!rst_n) pmem_read_take |-> take_bundle_ok)
  else
    $error("program memory read at the wrong bundle for beat %0d at 0x%08x", rd_beat_q, take_addr);

  a_read_beat_data :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid |-> r_data_ok)
  else $error("read beat %0d at 0x%08x with the wrong data or response", read_beat_q, r_addr);

endmodule

bind ils_axi_slave ils_axi_slave_rd_checker #(
  .LANES       (LANES),
  .DMEM_WORDS  (DMEM_WORDS),
  .AXI_DATA_W  (AXI_DATA_W),
  .CMD_DEPTH   (CMD_DEPTH),
  .R_DEPTH     (R_DEPTH),
  .FLIGHT_DEPTH(FLIGHT_DEPTH)
) u_rd_checker (
  .clk                   (clk),
  .rst_n                 (rst_n),
  .s_axi_arid            (s_axi_arid),
  .s_axi_araddr          (s_axi_araddr),
  .s_axi_arlen           (s_axi_arlen),
  .s_axi_arsize          (s_axi_arsize),
  .s_axi_arburst         (s_axi_arburst),
  .s_axi_rid             (s_axi_rid),
  .s_axi_rdata           (s_axi_rdata),
  .s_axi_rresp           (s_axi_rresp),
  .s_axi_rlast           (s_axi_rlast),
  .s_axi_rvalid          (s_axi_rvalid),
  .s_axi_rready          (s_axi_rready),
  .slave_arb_rd_valid    (slave_arb_rd_valid),
  .slave_arb_rd_row      (slave_arb_rd_row),
  .slave_arb_rd_sub      (slave_arb_rd_sub),
  .slave_arb_rd_lanes    (slave_arb_rd_lanes),
  .arb_slave_rd_ready    (arb_slave_rd_ready),
  .arb_slave_rd_valid    (arb_slave_rd_valid),
  .arb_slave_rd_data     (arb_slave_rd_data),
  .debug_host_pmem_en    (debug_host_pmem_en),
  .slave_pmem_req        (slave_pmem_req),
  .slave_pmem_we         (slave_pmem_we),
  .slave_pmem_addr       (slave_pmem_addr),
  .slave_pmem_bundle_en  (slave_pmem_bundle_en),
  .pmem_slave_rdata      (pmem_slave_rdata),
  .pmem_read_d           (pmem_read_d),
  .fifo_in_valid         ({rd_take, rd_flight_pop, s_axi_arvalid}),
  .fifo_in_ready         ({rd_flight_ready, r_fifo_ready, s_axi_arready}),
  .fifo_out_valid        ({rd_flight_valid, s_axi_rvalid, ar_fifo_valid}),
  .fifo_out_ready        ({rd_flight_pop, s_axi_rready, ar_fifo_ready}),
  .rd_burst_active       (u_rd_beat.burst_active),
  .rd_beat_valid         (rd_beat_valid),
  .rd_beat_last          (rd_beat_last),
  .ar_fifo_cmd           (ar_fifo_cmd),
  .rd_flight_entry_target(rd_flight_entry.target),
  .rd_flight_head_last   (rd_flight_head.last),
  .rd_flight_head_target (rd_flight_head.target),
  .r_credit_q            (r_credit_q)
);
