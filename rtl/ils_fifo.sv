// =============================================================================
// ils_fifo.sv : Flop FIFO with registered ready and valid
// =============================================================================

module ils_fifo #(
  parameter  type         entry_t = logic,
  parameter  int unsigned DEPTH   = 2,
  localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
  input logic clk,
  input logic rst_n,

  input  logic   in_valid,
  input  entry_t in_data,
  output logic   in_ready,

  output logic   out_valid,
  output entry_t out_data,
  input  logic   out_ready
);

  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  entry_t               entry_q     [DEPTH];
  logic   [  PTR_W-1:0] write_ptr_q;
  logic   [  PTR_W-1:0] read_ptr_q;
  logic   [COUNT_W-1:0] count_q;
  logic   [COUNT_W-1:0] count_next;
  logic                 in_ready_q;
  logic                 out_valid_q;
  logic                 push;
  logic                 pop;

  assign push = in_valid && in_ready_q;
  assign pop  = out_valid_q && out_ready;

  always_comb begin
    count_next = count_q;
    if (push && !pop) begin
      count_next = count_q + 1'b1;
    end else if (pop && !push) begin
      count_next = count_q - 1'b1;
    end
  end

  // ===========================================================================
  // Pointers and flags
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
      in_ready_q  <= 1'b1;
      out_valid_q <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == LAST_PTR) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == LAST_PTR) ? '0 : read_ptr_q + 1'b1;
      end
      count_q     <= count_next;
      in_ready_q  <= count_next != FULL_COUNT;
      out_valid_q <= count_next != '0;
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (push) begin
      entry_q[write_ptr_q] <= in_data;
    end
  end

  // Ready resets high, so an empty queue takes a request in the first cycle
  // after reset. A host port masks it with the reset itself.
  assign in_ready  = in_ready_q;
  assign out_valid = out_valid_q;
  assign out_data  = entry_q[read_ptr_q];

endmodule
