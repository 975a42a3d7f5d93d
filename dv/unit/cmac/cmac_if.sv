// =============================================================================
// cmac_if.sv : Complex MAC testbench interface
// =============================================================================

interface cmac_if
  import ils_pkg::*;
(
  input logic clk
);

  logic                          rst_n;
  logic                          valid;
  cmac_ctrl_t                    ctrl;
  logic            [VDATA_W-1:0] a;
  logic            [VDATA_W-1:0] c;
  logic            [VDATA_W-1:0] acc;
  logic                          result_valid;
  logic            [VDATA_W-1:0] result;
  flags_t                        flags;

  // rising edges since time zero
  longint unsigned               cycle;

  initial cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

endinterface
