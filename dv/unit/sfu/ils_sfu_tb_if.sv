// =============================================================================
// ils_sfu_tb_if.sv : Special-function unit testbench interface
// =============================================================================

interface ils_sfu_tb_if
  import ils_pkg::*;
(
  input logic clk
);

  logic                    rst_n;
  logic                    valid;
  sfu_ctrl_t               ctrl;
  logic      [VDATA_W-1:0] a;
  logic                    out_valid;
  logic      [VDATA_W-1:0] result;
  flags_t                  flags;

endinterface
