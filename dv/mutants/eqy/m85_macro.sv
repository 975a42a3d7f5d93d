// =============================================================================
// m85_macro.sv : Write-port stand-in for the 64x64 register file
// =============================================================================

module fakeregfile_64x64 (
  input  logic        rclk,
  input  logic        wclk,
  input  logic        ren_in,
  input  logic [ 5:0] raddr_in,
  output logic [63:0] rdata_out,
  input  logic        wen_in,
  input  logic [ 5:0] waddr_in,
  input  logic [63:0] wdata_in
);

  logic [ 5:0] waddr_q;
  logic [63:0] wdata_q;

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      waddr_q <= waddr_in;
      wdata_q <= wdata_in;
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= wdata_q ^ 64'(waddr_q) ^ 64'(raddr_in);
    end
  end

endmodule
