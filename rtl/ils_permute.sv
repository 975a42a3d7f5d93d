// =============================================================================
// ils_permute.sv : Cross-lane broadcast, butterfly and reduction
// =============================================================================

module ils_permute
  import ils_pkg::*;
#(
  parameter int unsigned LANES = 16
) (
  input  logic                               clk,
  input  logic                               rst_n,
  // Only valid, func, fmt and sel of the compute slot bus concern this unit.
  /* verilator lint_off UNUSEDSIGNAL */
  input  dist_cop_t                          issue_perm_cop_x,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic      [LANES-1:0][VDATA_W-1:0] lane_perm_operand_r,
  output logic                               perm_lane_valid_w,
  output logic      [LANES-1:0][VDATA_W-1:0] perm_lane_result_w,
  output flags_t                             perm_lane_flags_w
);

  localparam int unsigned LEVELS = $clog2(LANES);
  localparam int unsigned NODES = 2 * LANES - 1;
  localparam int unsigned NODE_DEPTH = 3;
  localparam int unsigned ROOT_STAGE = NODE_DEPTH * LEVELS + 1;
  localparam int unsigned XCHG_LAST = LAT_PERM_XCHG - 1;
  localparam int unsigned RED_LAST = LAT_PERM_RED - 1;
  localparam int unsigned XCHG_DELAYS = XCHG_LAST - 2;
  localparam int unsigned RED_DELAYS = RED_LAST - ROOT_STAGE;

  if (LANES < 2 || LANES > 16 || LANES != 2 ** LEVELS) begin : g_lanes_check
    $error("ils_permute: LANES must be 2, 4, 8 or 16");
  end

  // ===========================================================================
  // Control decode and operand read stage
  // ===========================================================================

  typedef struct packed {
    perm_func_e            func;
    logic                  fmt;
    logic [LANE_IDX_W-1:0] sel;
  } perm_op_t;

  logic     perm_valid_x;
  perm_op_t perm_op_x;
  logic     perm_valid_r;
  perm_op_t perm_op_r;

  always_comb begin
    perm_valid_x  = issue_perm_cop_x.valid;
    perm_op_x.fmt = issue_perm_cop_x.fmt;
    perm_op_x.sel = issue_perm_cop_x.sel;
    case (issue_perm_cop_x.func)
      CF_BCAST: perm_op_x.func = PERM_BCAST;
      CF_BFLY:  perm_op_x.func = PERM_BFLY;
      CF_RED:   perm_op_x.func = PERM_RED;
      default: begin
        perm_op_x.func = PERM_BCAST;
        perm_valid_x   = 1'b0;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perm_valid_r <= 1'b0;
    end else begin
      perm_valid_r <= perm_valid_x;
    end
  end

  always_ff @(posedge clk) begin
    if (perm_valid_x) begin
      perm_op_r <= perm_op_x;
    end
  end

  // ===========================================================================
  // Control pipeline
  // ===========================================================================

  // Index k of each vector is the stage k cycles after the operand read.
  logic [   XCHG_LAST:1] xchg_valid_e;
  logic [    RED_LAST:1] red_valid_e;
  logic [  ROOT_STAGE:1] red_fmt_e;
  logic                  xchg_bcast_e1;
  logic [LANE_IDX_W-1:0] xchg_sel_e1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xchg_valid_e <= '0;
      red_valid_e  <= '0;
    end else begin
      xchg_valid_e <= {xchg_valid_e[XCHG_LAST-1:1], perm_valid_r && perm_op_r.func != PERM_RED};
      red_valid_e  <= {red_valid_e[RED_LAST-1:1], perm_valid_r && perm_op_r.func == PERM_RED};
    end
  end

  always_ff @(posedge clk) begin
    if (perm_valid_r) begin
      xchg_bcast_e1 <= perm_op_r.func == PERM_BCAST;
      xchg_sel_e1   <= perm_op_r.sel;
      red_fmt_e[1]  <= perm_op_r.fmt;
    end
    for (int stage = 2; stage <= ROOT_STAGE; stage++) begin
      if (red_valid_e[stage-1]) begin
        red_fmt_e[stage] <= red_fmt_e[stage-1];
      end
    end
  end

  // ===========================================================================
  // Operand capture
  // ===========================================================================

  logic [LANES-1:0][VDATA_W-1:0] operand_e1;

  always_ff @(posedge clk) begin
    if (perm_valid_r) begin
      operand_e1 <= lane_perm_operand_r;
    end
  end

  // ===========================================================================
  // Broadcast and butterfly
  // ===========================================================================

  logic [VDATA_W-1:0]              bcast_data_e1;
  logic [  LANES-1:0][VDATA_W-1:0] bfly_data_e1;
  logic [  LANES-1:0][VDATA_W-1:0] xchg_data_e2;

  // Each lane sees only LEVELS butterfly partners, so one shared broadcast
  // mux and a small partner mux per lane replace a full crossbar.
  always_comb begin
    bcast_data_e1 = operand_e1[xchg_sel_e1[LEVELS-1:0]];
    for (int lane = 0; lane < LANES; lane++) begin
      bfly_data_e1[lane] = operand_e1[lane^1];
      for (int step = 1; step < LEVELS; step++) begin
        if (xchg_sel_e1 == LANE_IDX_W'(step)) begin
          bfly_data_e1[lane] = operand_e1[lane^(1<<step)];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (xchg_valid_e[1]) begin
      for (int lane = 0; lane < LANES; lane++) begin
        xchg_data_e2[lane] <= xchg_bcast_e1 ? bcast_data_e1 : bfly_data_e1[lane];
      end
    end
  end

  // latency padding
  logic [XCHG_DELAYS:0][LANES-1:0][VDATA_W-1:0] xchg_delay_data;

  assign xchg_delay_data[0] = xchg_data_e2;

  for (genvar delay = 1; delay <= XCHG_DELAYS; delay++) begin : g_xchg_delay
    always_ff @(posedge clk) begin
      if (xchg_valid_e[delay+1]) begin
        xchg_delay_data[delay] <= xchg_delay_data[delay-1];
      end
    end
  end

  // ===========================================================================
  // Reduction tree
  // ===========================================================================

  // Each level takes NODE_DEPTH stages. Registers after the root pad every
  // lane count to LAT_PERM_RED, which issue assumes for all builds.
  //
  // Nodes are numbered as a heap: node n adds nodes 2n+1 and 2n+2, and the
  // leaves LANES-1 onwards hold the lanes in order.
  logic   [NODES-1:0][VDATA_W-1:0] tree_sum;
  flags_t [NODES-1:0]              tree_flags;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_leaf
    assign tree_sum[LANES-1+lane]   = operand_e1[lane];
    assign tree_flags[LANES-1+lane] = '0;
  end

  for (genvar node = 0; node < LANES - 1; node++) begin : g_node
    localparam int unsigned LEVEL = LEVELS + 1 - $clog2(node + 2);
    localparam int unsigned STAGE = NODE_DEPTH * (LEVEL - 1) + 1;

    flags_t child_flags;

    assign child_flags = tree_flags[2*node+1] | tree_flags[2*node+2];

    ils_permute_node u_node (
      .clk               (clk),
      .tree_node_valid_s0(red_valid_e[STAGE]),
      .tree_node_valid_s1(red_valid_e[STAGE+1]),
      .tree_node_valid_s2(red_valid_e[STAGE+2]),
      .tree_node_fmt_s0  (red_fmt_e[STAGE]),
      .tree_node_fmt_s1  (red_fmt_e[STAGE+1]),
      .tree_node_fmt_s2  (red_fmt_e[STAGE+2]),
      .tree_node_fmt_s3  (red_fmt_e[STAGE+3]),
      .tree_node_left_s0 (tree_sum[2*node+1]),
      .tree_node_right_s0(tree_sum[2*node+2]),
      .tree_node_flags_s0(child_flags),
      .node_tree_sum_s3  (tree_sum[node]),
      .node_tree_flags_s3(tree_flags[node])
    );
  end

  // latency padding
  logic   [RED_DELAYS:0][VDATA_W-1:0] red_delay_sum;
  flags_t [RED_DELAYS:0]              red_delay_flags;

  assign red_delay_sum[0]   = tree_sum[0];
  assign red_delay_flags[0] = tree_flags[0];

  for (genvar delay = 1; delay <= RED_DELAYS; delay++) begin : g_red_delay
    always_ff @(posedge clk) begin
      if (red_valid_e[ROOT_STAGE+delay-1]) begin
        red_delay_sum[delay]   <= red_delay_sum[delay-1];
        red_delay_flags[delay] <= red_delay_flags[delay-1];
      end
    end
  end

  // ===========================================================================
  // Result registers
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perm_lane_valid_w <= 1'b0;
    end else begin
      perm_lane_valid_w <= xchg_valid_e[XCHG_LAST] || red_valid_e[RED_LAST];
    end
  end

  always_ff @(posedge clk) begin
    if (xchg_valid_e[XCHG_LAST]) begin
      perm_lane_result_w <= xchg_delay_data[XCHG_DELAYS];
      perm_lane_flags_w  <= '0;
    end else if (red_valid_e[RED_LAST]) begin
      for (int lane = 0; lane < LANES; lane++) begin
        perm_lane_result_w[lane] <= red_delay_sum[RED_DELAYS];
      end
      perm_lane_flags_w <= red_delay_flags[RED_DELAYS];
    end
  end

endmodule
