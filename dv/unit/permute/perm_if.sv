// =============================================================================
// perm_if.sv : Permute unit testbench interface
// =============================================================================

interface perm_if
  import ils_pkg::*;
#(
  parameter int unsigned LANES = 16
) (
  input logic clk
);

  logic                               rst_n;
  dist_cop_t                          issue_perm_cop_x;
  logic      [LANES-1:0][VDATA_W-1:0] lane_perm_operand_r;
  logic                               perm_lane_valid_w;
  logic      [LANES-1:0][VDATA_W-1:0] perm_lane_result_w;
  flags_t                             perm_lane_flags_w;

endinterface
