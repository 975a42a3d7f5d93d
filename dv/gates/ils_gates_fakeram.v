// =============================================================================
// ils_gates_fakeram.v : Program memory macro model for gate simulation
// =============================================================================

// Follows the RAM wrapper's behaviour: a write leaves the read data alone and
// the read data holds while the macro is idle. The platform's own model ORs
// write data into the old word and drives X while idle, so it cannot stand
// in for the macro here. The array starts at X.
module fakeram_256x128 (
  input  wire         clk,
  input  wire         ce_in,
  input  wire         we_in,
  input  wire [  7:0] addr_in,
  input  wire [127:0] wd_in,
  output reg  [127:0] rd_out
);

  localparam integer DEPTH = 256;

  reg     [127:0] mem   [0:DEPTH-1];
  integer         index;

  // Unknown controls corrupt the whole array
  always @(posedge clk) begin
    if (ce_in !== 1'b0 && (ce_in !== 1'b1 || ^we_in === 1'bx || ^addr_in === 1'bx)) begin
      for (index = 0; index < DEPTH; index = index + 1) begin
        mem[index] <= {128{1'bx}};
      end
      rd_out <= {128{1'bx}};
    end else if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
