// =============================================================================
// ils_permute_checker.sv : Permute unit issue assertions
// =============================================================================

module ils_permute_checker
  import ils_pkg::*;
#(
  parameter int unsigned LANES = 16
) (
  input logic                           clk,
  input logic                           rst_n,
  input logic                           perm_valid_r,
  input perm_func_e                     perm_func_r,
  input logic       [   LANE_IDX_W-1:0] perm_sel_r,
  input logic       [LAT_PERM_XCHG-1:1] xchg_valid_e,
  input logic       [ LAT_PERM_RED-1:1] red_valid_e
);

  localparam int unsigned LEVELS = $clog2(LANES);

  // ===========================================================================
  // Issue guarantees
  // ===========================================================================

  a_bfly_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    perm_valid_r && perm_func_r == PERM_BFLY |-> perm_sel_r < LANE_IDX_W'(LEVELS))
  else $error("ils_permute: butterfly step %0d with %0d lanes", perm_sel_r, LANES);

  a_result_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(xchg_valid_e[LAT_PERM_XCHG-1] && red_valid_e[LAT_PERM_RED-1]))
  else $error("ils_permute: exchange and reduction results in one cycle");

endmodule

bind ils_permute ils_permute_checker #(
  .LANES(LANES)
) u_permute_checker (
  .clk         (clk),
  .rst_n       (rst_n),
  .perm_valid_r(perm_valid_r),
  .perm_func_r (perm_op_r.func),
  .perm_sel_r  (perm_op_r.sel),
  .xchg_valid_e(xchg_valid_e),
  .red_valid_e (red_valid_e)
);
