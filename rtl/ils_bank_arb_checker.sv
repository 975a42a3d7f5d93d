// =============================================================================
// ils_bank_arb_checker.sv : Assertions on the sub-bank arbiter
// =============================================================================

module ils_bank_arb_checker
  import ils_pkg::*;
#(
  parameter  int unsigned LANES      = 16,
  parameter  int unsigned DMEM_WORDS = 1024,
  parameter  int unsigned WAIT_W     = 4,
  localparam int unsigned ROW_W      = $clog2(DMEM_WORDS / SUB_BANKS)
) (
  input logic clk,
  input logic rst_n,

  input logic [LANES-1:0][SUB_BANKS-1:0] lane_arb_core_use_a,
  input logic                            arb_issue_withhold,

  input logic                               slave_arb_wr_valid,
  input logic [     ROW_W-1:0]              slave_arb_wr_row,
  input logic [SUB_BANK_W-1:0]              slave_arb_wr_sub,
  input logic [     LANES-1:0][        1:0] slave_arb_wr_halves,
  input logic [     LANES-1:0][VDATA_W-1:0] slave_arb_wr_data,
  input logic                               arb_slave_wr_ready,
  input logic                               arb_slave_wr_done,

  input logic                  slave_arb_rd_valid,
  input logic [     ROW_W-1:0] slave_arb_rd_row,
  input logic [SUB_BANK_W-1:0] slave_arb_rd_sub,
  input logic [     LANES-1:0] slave_arb_rd_lanes,
  input logic                  arb_slave_rd_ready,
  input logic                  arb_slave_rd_valid,

  input logic [     ROW_W-1:0]              arb_lane_wr_row_m,
  input logic [SUB_BANK_W-1:0]              arb_lane_wr_sub_m,
  input logic [     LANES-1:0][        1:0] arb_lane_wr_mask_m,
  input logic [     LANES-1:0][VDATA_W-1:0] arb_lane_wr_data_m,
  input logic [     ROW_W-1:0]              arb_lane_rd_row_m,
  input logic [SUB_BANK_W-1:0]              arb_lane_rd_sub_m,
  input logic [     LANES-1:0]              arb_lane_rd_req_m,

  // arbiter wait counters and read stage
  input logic [WAIT_W-1:0] arb_write_wait,
  input logic [WAIT_W-1:0] arb_read_wait,
  input logic              arb_read_m
);

  // A waiting beat is granted no later than its sixteenth cycle, and memory
  // bundles are held back from its eighth. Both numbers are the
  // specification's, not the package constant the arbiter is built from.
  localparam int unsigned WAIT_BOUND = 16;
  localparam int unsigned WITHHOLD_WAIT = 8;

  // ===========================================================================
  // Reference view of the grant
  // ===========================================================================

  logic [LANES-1:0] write_lanes;
  logic             write_blocked;
  logic             read_blocked;
  logic             write_eligible;
  logic             read_eligible;
  logic             clash;
  logic             contest;

  always_comb begin
    write_blocked = 1'b0;
    read_blocked  = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      write_lanes[lane] = |slave_arb_wr_halves[lane];
      write_blocked |= write_lanes[lane] && lane_arb_core_use_a[lane][slave_arb_wr_sub];
      read_blocked |= slave_arb_rd_lanes[lane] && lane_arb_core_use_a[lane][slave_arb_rd_sub];
    end
    write_eligible = slave_arb_wr_valid && !write_blocked;
    read_eligible  = slave_arb_rd_valid && !read_blocked;
    clash          = (slave_arb_wr_sub == slave_arb_rd_sub) && |(write_lanes & slave_arb_rd_lanes);
    contest        = write_eligible && read_eligible && clash;
  end

  // ===========================================================================
  // History
  // ===========================================================================

  logic                                        started_q;
  logic                                        contest_seen_q;
  logic                                        write_won_q;
  int unsigned                                 write_wait_q;
  int unsigned                                 read_wait_q;
  logic        [     LANES-1:0][SUB_BANKS-1:0] core_use_m_q;
  logic                                        write_m_q;
  logic                                        read_m_q;
  logic                                        write_d_q;
  logic                                        read_d_q;
  logic        [     LANES-1:0][          1:0] write_mask_m_q;
  logic        [     LANES-1:0]                read_req_m_q;
  logic        [     ROW_W-1:0]                write_row_m_q;
  logic        [SUB_BANK_W-1:0]                write_sub_m_q;
  logic        [     LANES-1:0][  VDATA_W-1:0] write_data_m_q;
  logic        [     ROW_W-1:0]                read_row_m_q;
  logic        [SUB_BANK_W-1:0]                read_sub_m_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q      <= 1'b0;
      contest_seen_q <= 1'b0;
      write_won_q    <= 1'b0;
      write_wait_q   <= 0;
      read_wait_q    <= 0;
      core_use_m_q   <= '0;
      write_m_q      <= 1'b0;
      read_m_q       <= 1'b0;
      write_d_q      <= 1'b0;
      read_d_q       <= 1'b0;
      write_mask_m_q <= '0;
      read_req_m_q   <= '0;
    end else begin
      started_q <= 1'b1;
      if (contest) begin
        contest_seen_q <= 1'b1;
        write_won_q    <= arb_slave_wr_ready;
      end
      write_wait_q   <= (slave_arb_wr_valid && !arb_slave_wr_ready) ? write_wait_q + 1 : 0;
      read_wait_q    <= (slave_arb_rd_valid && !arb_slave_rd_ready) ? read_wait_q + 1 : 0;
      core_use_m_q   <= lane_arb_core_use_a;
      write_m_q      <= arb_slave_wr_ready;
      read_m_q       <= arb_slave_rd_ready;
      write_d_q      <= write_m_q;
      read_d_q       <= read_m_q;
      write_mask_m_q <= arb_slave_wr_ready ? slave_arb_wr_halves : '0;
      read_req_m_q   <= arb_slave_rd_ready ? slave_arb_rd_lanes : '0;
    end
  end

  always_ff @(posedge clk) begin
    write_row_m_q  <= slave_arb_wr_row;
    write_sub_m_q  <= slave_arb_wr_sub;
    write_data_m_q <= slave_arb_wr_data;
    read_row_m_q   <= slave_arb_rd_row;
    read_sub_m_q   <= slave_arb_rd_sub;
  end

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  a_write_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) arb_slave_wr_ready |-> slave_arb_wr_valid)
  else $error("write beat taken while not offered");

  a_read_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) arb_slave_rd_ready |-> slave_arb_rd_valid)
  else $error("read beat taken while not offered");

  a_write_hold :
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
  else $error("waiting write beat changed or withdrew");

  a_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    slave_arb_rd_valid && !arb_slave_rd_ready |=> slave_arb_rd_valid
      && $stable(
    slave_arb_rd_row
  ) && $stable(
    slave_arb_rd_sub
  ) && $stable(
    slave_arb_rd_lanes
  ))
  else $error("waiting read beat changed or withdrew");

  // ===========================================================================
  // Grant rules
  // ===========================================================================

  a_write_core_first :
  assert property (@(posedge clk) disable iff (!rst_n) arb_slave_wr_ready |-> !write_blocked)
  else $error("write beat granted on a sub-bank the core claims");

  a_read_core_first :
  assert property (@(posedge clk) disable iff (!rst_n) arb_slave_rd_ready |-> !read_blocked)
  else $error("read beat granted on a sub-bank the core claims");

  a_no_clash :
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_slave_wr_ready && arb_slave_rd_ready |-> !clash)
  else $error("read and write beats granted on one sub-bank of one lane");

  a_write_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_eligible && !contest |-> arb_slave_wr_ready)
  else $error("free write beat not granted");

  a_read_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_eligible && !contest |-> arb_slave_rd_ready)
  else $error("free read beat not granted");

  a_contest_single :
  assert property (@(posedge clk) disable iff (!rst_n)
    contest |-> arb_slave_wr_ready != arb_slave_rd_ready)
  else $error("contest not resolved to exactly one beat");

  a_alternate :
  assert property (@(posedge clk) disable iff (!rst_n)
    contest && contest_seen_q |-> arb_slave_wr_ready != write_won_q)
  else $error("contest winner did not alternate");

  // ===========================================================================
  // Starvation bound and issue hold
  // ===========================================================================

  a_write_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) write_wait_q < WAIT_BOUND)
  else $error("write beat waited %0d cycles", write_wait_q);

  a_read_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) read_wait_q < WAIT_BOUND)
  else $error("read beat waited %0d cycles", read_wait_q);

  // The arbiter counts the wait in a counter sized to the bound, so a
  // mismatch here means the counter wrapped.
  a_write_wait_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(arb_write_wait) == write_wait_q)
  else $error("write wait counter reads %0d after %0d cycles", arb_write_wait, write_wait_q);

  a_read_wait_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(arb_read_wait) == read_wait_q)
  else $error("read wait counter reads %0d after %0d cycles", arb_read_wait, read_wait_q);

  a_withhold :
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_issue_withhold == ((write_wait_q >= WITHHOLD_WAIT)
                           || (read_wait_q >= WITHHOLD_WAIT)))
  else $error("issue hold disagrees with the wait counts");

  // ===========================================================================
  // Sub-bank access
  // ===========================================================================

  a_write_m :
  assert property (@(posedge clk) disable iff (!rst_n)
    (arb_lane_wr_mask_m == write_mask_m_q)
      && (!write_m_q || ((arb_lane_wr_row_m == write_row_m_q)
                         && (arb_lane_wr_sub_m == write_sub_m_q)
                         && (arb_lane_wr_data_m == write_data_m_q))))
  else $error("sub-bank write does not match the granted beat");

  a_read_m :
  assert property (@(posedge clk) disable iff (!rst_n)
    (arb_lane_rd_req_m == read_req_m_q)
      && (!read_m_q || ((arb_lane_rd_row_m == read_row_m_q)
                        && (arb_lane_rd_sub_m == read_sub_m_q))))
  else $error("sub-bank read does not match the granted beat");

  a_write_done :
  assert property (@(posedge clk) disable iff (!rst_n) arb_slave_wr_done == write_d_q)
  else $error("write done out of step with the sub-bank write");

  a_read_valid :
  assert property (@(posedge clk) disable iff (!rst_n) arb_slave_rd_valid == read_d_q)
  else $error("read data out of step with the sub-bank read");

  a_read_stage :
  assert property (@(posedge clk) disable iff (!rst_n) arb_read_m == read_m_q)
  else $error("sub-bank read stage out of step with the grant");

  a_reset_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !started_q |-> !arb_read_m && !arb_slave_rd_valid)
  else $error("sub-bank read under way in the first cycle after reset");

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic                 write_lane_m;
    logic                 read_lane_m;
    logic [SUB_BANKS-1:0] write_use_m;
    logic [SUB_BANKS-1:0] read_use_m;

    always_comb begin
      write_lane_m = |arb_lane_wr_mask_m[lane];
      read_lane_m  = arb_lane_rd_req_m[lane];
      write_use_m  = write_lane_m ? SUB_BANKS'(1) << arb_lane_wr_sub_m : '0;
      read_use_m   = read_lane_m ? SUB_BANKS'(1) << arb_lane_rd_sub_m : '0;
    end

    a_core_one_hot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lane_arb_core_use_a[lane]))
    else $error("lane %0d claims more than one sub-bank", lane);

    a_three_banks :
    assert property (@(posedge clk) disable iff (!rst_n)
      ((core_use_m_q[lane] & write_use_m) == '0)
        && ((core_use_m_q[lane] & read_use_m) == '0)
        && ((write_use_m & read_use_m) == '0))
    else $error("lane %0d sub-bank used by two ports in one cycle", lane);
  end

endmodule

bind ils_bank_arb ils_bank_arb_checker #(
  .LANES     (LANES),
  .DMEM_WORDS(DMEM_WORDS),
  .WAIT_W    (WAIT_W)
) u_checker (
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
  .arb_lane_wr_row_m  (arb_lane_wr_row_m),
  .arb_lane_wr_sub_m  (arb_lane_wr_sub_m),
  .arb_lane_wr_mask_m (arb_lane_wr_mask_m),
  .arb_lane_wr_data_m (arb_lane_wr_data_m),
  .arb_lane_rd_row_m  (arb_lane_rd_row_m),
  .arb_lane_rd_sub_m  (arb_lane_rd_sub_m),
  .arb_lane_rd_req_m  (arb_lane_rd_req_m),
  .arb_write_wait     (write_wait_q),
  .arb_read_wait      (read_wait_q),
  .arb_read_m         (read_m)
);
