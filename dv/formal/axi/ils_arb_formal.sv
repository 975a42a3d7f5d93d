// =============================================================================
// ils_arb_formal.sv : Grant bound proof harness for the sub-bank arbiter
// =============================================================================

module ils_arb_formal
  import ils_pkg::*;
#(
  parameter  int unsigned LANES      = 2,
  parameter  int unsigned DMEM_WORDS = 256,
  parameter  bit          DMEM_MACRO = 1'b0,
  localparam int unsigned ROW_W      = $clog2(DMEM_WORDS / SUB_BANKS)
) (
  input logic clk,
  input logic rst_n,

  // core claims, one sub-bank per lane at most
  input logic [LANES-1:0][SUB_BANKS-1:0] lane_arb_core_use_a,

  // core accesses one cycle later
  input logic [LANES-1:0]              core_we_m,
  input logic [LANES-1:0][  ROW_W-1:0] core_row_m,
  input logic [LANES-1:0][        1:0] core_mask_m,
  input logic [LANES-1:0][VDATA_W-1:0] core_data_m,

  // head beats of the slave
  input logic                               slave_arb_wr_valid,
  input logic [     ROW_W-1:0]              slave_arb_wr_row,
  input logic [SUB_BANK_W-1:0]              slave_arb_wr_sub,
  input logic [     LANES-1:0][        1:0] slave_arb_wr_halves,
  input logic [     LANES-1:0][VDATA_W-1:0] slave_arb_wr_data,
  input logic                               slave_arb_rd_valid,
  input logic [     ROW_W-1:0]              slave_arb_rd_row,
  input logic [SUB_BANK_W-1:0]              slave_arb_rd_sub,
  input logic [     LANES-1:0]              slave_arb_rd_lanes
);

  // Granted no later than the sixteenth waiting cycle, memory bundles held
  // back from the eighth
  localparam int unsigned WAIT_BOUND = 16;
  localparam int unsigned WITHHOLD_WAIT = 8;

  // Cycles from issue to the sub-bank claim (address stage at t+3)
  localparam int unsigned CLAIM_DELAY = 3;

  localparam int unsigned WAIT_W = 5;

  // ===========================================================================
  // Design
  // ===========================================================================

  logic                                 arb_issue_withhold;
  logic                                 arb_slave_wr_ready;
  logic                                 arb_slave_wr_done;
  logic                                 arb_slave_rd_ready;
  logic                                 arb_slave_rd_valid;
  logic [     LANES-1:0][  VDATA_W-1:0] arb_slave_rd_data;
  logic [     ROW_W-1:0]                arb_lane_wr_row_m;
  logic [SUB_BANK_W-1:0]                arb_lane_wr_sub_m;
  logic [     LANES-1:0][          1:0] arb_lane_wr_mask_m;
  logic [     LANES-1:0][  VDATA_W-1:0] arb_lane_wr_data_m;
  logic [     ROW_W-1:0]                arb_lane_rd_row_m;
  logic [SUB_BANK_W-1:0]                arb_lane_rd_sub_m;
  logic [     LANES-1:0]                arb_lane_rd_req_m;
  logic [     LANES-1:0][  VDATA_W-1:0] lane_arb_rd_data_d;
  logic [     LANES-1:0][  VDATA_W-1:0] core_data_d;
  logic [     LANES-1:0][SUB_BANKS-1:0] core_use_m_q;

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

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [SUB_BANK_W-1:0] core_sub_m;

    always_comb begin
      core_sub_m = '0;
      for (int sub = 0; sub < SUB_BANKS; sub++) begin
        if (core_use_m_q[lane][sub]) begin
          core_sub_m = SUB_BANK_W'(sub);
        end
      end
    end

    ils_dmem #(
      .DMEM_WORDS(DMEM_WORDS),
      .USE_MACRO (DMEM_MACRO)
    ) u_dmem (
      .clk               (clk),
      .rst_n             (rst_n),
      .lsu_dmem_req_m    (|core_use_m_q[lane]),
      .lsu_dmem_we_m     (core_we_m[lane]),
      .lsu_dmem_row_m    (core_row_m[lane]),
      .lsu_dmem_sub_m    (core_sub_m),
      .lsu_dmem_mask_m   (core_mask_m[lane]),
      .lsu_dmem_data_m   (core_data_m[lane]),
      .dmem_lsu_data_d   (core_data_d[lane]),
      .arb_dmem_wr_row_m (arb_lane_wr_row_m),
      .arb_dmem_wr_sub_m (arb_lane_wr_sub_m),
      .arb_dmem_wr_mask_m(arb_lane_wr_mask_m[lane]),
      .arb_dmem_wr_data_m(arb_lane_wr_data_m[lane]),
      .arb_dmem_rd_row_m (arb_lane_rd_row_m),
      .arb_dmem_rd_sub_m (arb_lane_rd_sub_m),
      .arb_dmem_rd_req_m (arb_lane_rd_req_m[lane]),
      .dmem_arb_rd_data_d(lane_arb_rd_data_d[lane])
    );
  end

  // ===========================================================================
  // Harness state
  // ===========================================================================

  logic                                first_q = 1'b1;
  logic                                write_hold_q;
  logic                                read_hold_q;
  logic [      ROW_W-1:0]              write_row_q;
  logic [ SUB_BANK_W-1:0]              write_sub_q;
  logic [      LANES-1:0][        1:0] write_halves_q;
  logic [      LANES-1:0][VDATA_W-1:0] write_data_q;
  logic [      ROW_W-1:0]              read_row_q;
  logic [ SUB_BANK_W-1:0]              read_sub_q;
  logic [      LANES-1:0]              read_lanes_q;
  logic [     WAIT_W-1:0]              write_wait_q;
  logic [     WAIT_W-1:0]              read_wait_q;
  logic [CLAIM_DELAY-1:0]              withhold_history_q;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_hold_q       <= 1'b0;
      read_hold_q        <= 1'b0;
      write_wait_q       <= '0;
      read_wait_q        <= '0;
      withhold_history_q <= '0;
      core_use_m_q       <= '0;
    end else begin
      write_hold_q       <= slave_arb_wr_valid && !arb_slave_wr_ready;
      read_hold_q        <= slave_arb_rd_valid && !arb_slave_rd_ready;
      write_wait_q       <= (slave_arb_wr_valid && !arb_slave_wr_ready) ? write_wait_q + 1'b1 : '0;
      read_wait_q        <= (slave_arb_rd_valid && !arb_slave_rd_ready) ? read_wait_q + 1'b1 : '0;
      withhold_history_q <= {withhold_history_q[CLAIM_DELAY-2:0], arb_issue_withhold};
      core_use_m_q       <= lane_arb_core_use_a;
    end
  end

  always_ff @(posedge clk) begin
    write_row_q    <= slave_arb_wr_row;
    write_sub_q    <= slave_arb_wr_sub;
    write_halves_q <= slave_arb_wr_halves;
    write_data_q   <= slave_arb_wr_data;
    read_row_q     <= slave_arb_rd_row;
    read_sub_q     <= slave_arb_rd_sub;
    read_lanes_q   <= slave_arb_rd_lanes;
  end

  // ===========================================================================
  // Reference view of one cycle
  // ===========================================================================

  logic [LANES-1:0] write_lanes;
  logic             write_blocked;
  logic             read_blocked;
  logic             clash;
  logic             waited_long;

  always_comb begin
    write_blocked = 1'b0;
    read_blocked  = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      write_lanes[lane] = |slave_arb_wr_halves[lane];
      write_blocked |= write_lanes[lane] && lane_arb_core_use_a[lane][slave_arb_wr_sub];
      read_blocked |= slave_arb_rd_lanes[lane] && lane_arb_core_use_a[lane][slave_arb_rd_sub];
    end
    clash = (slave_arb_wr_sub == slave_arb_rd_sub) && |(write_lanes & slave_arb_rd_lanes);
    waited_long = (write_wait_q >= WAIT_W'(WITHHOLD_WAIT))
                  || (read_wait_q >= WAIT_W'(WITHHOLD_WAIT));
  end

  // ===========================================================================
  // Assumptions
  // ===========================================================================

  // Reset in the first cycle only
  always_comb begin
    assume (rst_n == !first_q);
  end

  // The slave holds an offered beat, unchanged, until it is taken
  always_comb begin
    if (!rst_n) begin
      assume (!slave_arb_wr_valid && !slave_arb_rd_valid);
    end
    if (rst_n && write_hold_q) begin
      assume (slave_arb_wr_valid);
      assume (slave_arb_wr_row == write_row_q);
      assume (slave_arb_wr_sub == write_sub_q);
      assume (slave_arb_wr_halves == write_halves_q);
      assume (slave_arb_wr_data == write_data_q);
    end
    if (rst_n && read_hold_q) begin
      assume (slave_arb_rd_valid);
      assume (slave_arb_rd_row == read_row_q);
      assume (slave_arb_rd_sub == read_sub_q);
      assume (slave_arb_rd_lanes == read_lanes_q);
    end
  end

  // A bundle issued in cycle t claims its sub-bank in t+3, and issue holds
  // back memory bundles while the arbiter raises the withhold. A claim is
  // therefore possible only where the withhold was low three cycles earlier,
  // so up to three claims follow the first withheld cycle.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      assume ((lane_arb_core_use_a[lane] & (lane_arb_core_use_a[lane] - 1'b1)) == '0);
      if (withhold_history_q[CLAIM_DELAY-1]) begin
        assume (lane_arb_core_use_a[lane] == '0);
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  always_comb begin
    if (rst_n) begin
      // grant bound
      assert (write_wait_q < WAIT_W'(WAIT_BOUND));
      assert (read_wait_q < WAIT_W'(WAIT_BOUND));

      // issue hold from the eighth waiting cycle
      assert (arb_issue_withhold == waited_long);

      // grant rules
      assert (!arb_slave_wr_ready || slave_arb_wr_valid);
      assert (!arb_slave_rd_ready || slave_arb_rd_valid);
      assert (!arb_slave_wr_ready || !write_blocked);
      assert (!arb_slave_rd_ready || !read_blocked);
      assert (!(arb_slave_wr_ready && arb_slave_rd_ready) || !clash);
    end
  end

  // One port per sub-bank and cycle
  for (genvar lane = 0; lane < LANES; lane++) begin : g_port
    logic [SUB_BANKS-1:0] write_use_m;
    logic [SUB_BANKS-1:0] read_use_m;

    always_comb begin
      write_use_m = (|arb_lane_wr_mask_m[lane]) ? SUB_BANKS'(1) << arb_lane_wr_sub_m : '0;
      read_use_m  = arb_lane_rd_req_m[lane] ? SUB_BANKS'(1) << arb_lane_rd_sub_m : '0;
      if (rst_n) begin
        assert ((core_use_m_q[lane] & write_use_m) == '0);
        assert ((core_use_m_q[lane] & read_use_m) == '0);
        assert ((write_use_m & read_use_m) == '0);
      end
    end
  end

endmodule
