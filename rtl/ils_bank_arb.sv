// =============================================================================
// ils_bank_arb.sv : Host access arbiter for the data memory sub-banks
// =============================================================================

module ils_bank_arb
  import ils_pkg::*;
  import ils_axi_pkg::*;
#(
  parameter  int unsigned LANES      = 16,
  parameter  int unsigned DMEM_WORDS = 1024,
  localparam int unsigned ROW_W      = $clog2(DMEM_WORDS / SUB_BANKS)
) (
  input logic clk,
  input logic rst_n,

  // core claims and issue hold
  input  logic [LANES-1:0][SUB_BANKS-1:0] lane_arb_core_use_a,
  output logic                            arb_issue_withhold,

  // head write beat
  input  logic                               slave_arb_wr_valid,
  input  logic [     ROW_W-1:0]              slave_arb_wr_row,
  input  logic [SUB_BANK_W-1:0]              slave_arb_wr_sub,
  input  logic [     LANES-1:0][        1:0] slave_arb_wr_halves,
  input  logic [     LANES-1:0][VDATA_W-1:0] slave_arb_wr_data,
  output logic                               arb_slave_wr_ready,
  output logic                               arb_slave_wr_done,

  // head read beat
  input  logic                               slave_arb_rd_valid,
  input  logic [     ROW_W-1:0]              slave_arb_rd_row,
  input  logic [SUB_BANK_W-1:0]              slave_arb_rd_sub,
  input  logic [     LANES-1:0]              slave_arb_rd_lanes,
  output logic                               arb_slave_rd_ready,
  output logic                               arb_slave_rd_valid,
  output logic [     LANES-1:0][VDATA_W-1:0] arb_slave_rd_data,

  // sub-bank ports of the lanes
  output logic [     ROW_W-1:0]              arb_lane_wr_row_m,
  output logic [SUB_BANK_W-1:0]              arb_lane_wr_sub_m,
  output logic [     LANES-1:0][        1:0] arb_lane_wr_mask_m,
  output logic [     LANES-1:0][VDATA_W-1:0] arb_lane_wr_data_m,
  output logic [     ROW_W-1:0]              arb_lane_rd_row_m,
  output logic [SUB_BANK_W-1:0]              arb_lane_rd_sub_m,
  output logic [     LANES-1:0]              arb_lane_rd_req_m,
  input  logic [     LANES-1:0][VDATA_W-1:0] lane_arb_rd_data_d
);

  // A waiting beat is granted within 16 cycles, so its count stays below 16
  // and needs no saturation. The bound checker flags a count that wraps.
  localparam int unsigned WAIT_BOUND = 16;
  localparam int unsigned WAIT_W = $clog2(WAIT_BOUND);
  localparam logic [WAIT_W-1:0] WAIT_HOLD = WAIT_W'(ARB_WITHHOLD_WAIT);

  // ===========================================================================
  // Grant
  // ===========================================================================

  logic      [LANES-1:0] write_lanes;
  logic      [LANES-1:0] write_core_hit;
  logic      [LANES-1:0] read_core_hit;
  logic                  write_eligible;
  logic                  read_eligible;
  logic                  clash;
  logic                  contest;
  logic                  write_grant;
  logic                  read_grant;
  axi_turn_e             turn_q;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      write_lanes[lane] = |slave_arb_wr_halves[lane];
      write_core_hit[lane] = write_lanes[lane] && lane_arb_core_use_a[lane][slave_arb_wr_sub];
      read_core_hit[lane] = slave_arb_rd_lanes[lane] && lane_arb_core_use_a[lane][slave_arb_rd_sub];
    end

    write_eligible = slave_arb_wr_valid && !(|write_core_hit);
    read_eligible  = slave_arb_rd_valid && !(|read_core_hit);

    clash          = (slave_arb_wr_sub == slave_arb_rd_sub) && |(write_lanes & slave_arb_rd_lanes);
    contest        = write_eligible && read_eligible && clash;

    write_grant    = write_eligible && !(contest && (turn_q == TURN_READ));
    read_grant     = read_eligible && !(contest && (turn_q == TURN_WRITE));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q <= TURN_WRITE;
    end else if (contest) begin
      turn_q <= write_grant ? TURN_READ : TURN_WRITE;
    end
  end

  assign arb_slave_wr_ready = write_grant;
  assign arb_slave_rd_ready = read_grant;

  // ===========================================================================
  // Wait counters
  // ===========================================================================

  logic [WAIT_W-1:0] write_wait_q;
  logic [WAIT_W-1:0] read_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_wait_q <= '0;
      read_wait_q  <= '0;
    end else begin
      if (slave_arb_wr_valid && !write_grant) begin
        write_wait_q <= write_wait_q + 1'b1;
      end else begin
        write_wait_q <= '0;
      end
      if (slave_arb_rd_valid && !read_grant) begin
        read_wait_q <= read_wait_q + 1'b1;
      end else begin
        read_wait_q <= '0;
      end
    end
  end

  assign arb_issue_withhold = (write_wait_q >= WAIT_HOLD) || (read_wait_q >= WAIT_HOLD);

  // ===========================================================================
  // M stage: sub-bank access
  // ===========================================================================

  logic write_m;
  logic read_m;
  logic write_done_q;
  logic read_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_m            <= 1'b0;
      read_m             <= 1'b0;
      arb_lane_wr_mask_m <= '0;
      arb_lane_rd_req_m  <= '0;
    end else begin
      write_m            <= write_grant;
      read_m             <= read_grant;
      arb_lane_wr_mask_m <= write_grant ? slave_arb_wr_halves : '0;
      arb_lane_rd_req_m  <= read_grant ? slave_arb_rd_lanes : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (write_grant) begin
      arb_lane_wr_row_m  <= slave_arb_wr_row;
      arb_lane_wr_sub_m  <= slave_arb_wr_sub;
      arb_lane_wr_data_m <= slave_arb_wr_data;
    end
    if (read_grant) begin
      arb_lane_rd_row_m <= slave_arb_rd_row;
      arb_lane_rd_sub_m <= slave_arb_rd_sub;
    end
  end

  // ===========================================================================
  // Completion
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_done_q <= 1'b0;
      read_d       <= 1'b0;
    end else begin
      write_done_q <= write_m;
      read_d       <= read_m;
    end
  end

  assign arb_slave_wr_done  = write_done_q;
  assign arb_slave_rd_valid = read_d;
  assign arb_slave_rd_data  = lane_arb_rd_data_d;

endmodule
