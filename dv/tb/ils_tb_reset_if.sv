// =============================================================================
// ils_tb_reset_if.sv : Testbench clock view and reset drive
// =============================================================================

interface ils_tb_reset_if (
  input logic clk
);

  logic rst_n;

endinterface
