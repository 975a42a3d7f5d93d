// =============================================================================
// ils_mmse_tb_if.sv : Stream and reset interfaces of the MMSE testbench
// =============================================================================

interface ils_mmse_stream_if (
  input logic clk,
  input logic rst_n
);

  logic [511:0] tdata;
  logic         tvalid;
  logic         tready;
  logic         tlast;
  logic [ 15:0] tuser;

endinterface

interface ils_mmse_reset_if (
  input logic clk
);

  logic rst_n;

endinterface
