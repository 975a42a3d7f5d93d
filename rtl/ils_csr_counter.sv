// =============================================================================
// ils_csr_counter.sv : Split event counter with snapshot register
// =============================================================================

module ils_csr_counter
  import ils_pkg::*;
#(
  parameter int unsigned WIDTH       = COUNTER_W,
  parameter int unsigned INCREMENT_W = 1
) (
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   csr_counter_clear,
  input  logic [INCREMENT_W-1:0] csr_counter_increment,
  input  logic                   csr_counter_snapshot,
  output logic [      WIDTH-1:0] counter_csr_value
);

  localparam int unsigned PART_W = WIDTH / 2;

  // The upper half adds the carry of the lower half one cycle later, so that
  // no carry chain spans the full width.
  logic [PART_W-1:0] low_q;
  logic [PART_W-1:0] high_q;
  logic              carry_q;
  logic [  PART_W:0] low_sum;
  logic [PART_W-1:0] high_sum;

  assign low_sum  = {1'b0, low_q} + (PART_W + 1)'(csr_counter_increment);
  assign high_sum = high_q + PART_W'(carry_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q   <= '0;
      carry_q <= 1'b0;
      high_q  <= '0;
    end else if (csr_counter_clear) begin
      low_q   <= '0;
      carry_q <= 1'b0;
      high_q  <= '0;
    end else begin
      if (csr_counter_increment != '0) begin
        low_q <= low_sum[PART_W-1:0];
      end
      carry_q <= low_sum[PART_W];
      if (carry_q) begin
        high_q <= high_sum;
      end
    end
  end

  // A pending carry is folded in here, so the snapshot is exact in any cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_csr_value <= '0;
    end else if (csr_counter_snapshot) begin
      counter_csr_value <= {high_sum, low_q};
    end
  end

endmodule
