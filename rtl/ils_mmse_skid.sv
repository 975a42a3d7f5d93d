// =============================================================================
// ils_mmse_skid.sv : Two-entry register slice with registered ready
// =============================================================================

module ils_mmse_skid #(
  parameter type entry_t = logic
) (
  input logic clk,
  input logic rst_n,

  input  logic   in_valid,
  input  entry_t in_data,
  output logic   in_ready,
  input  logic   in_open,

  output logic   out_valid,
  output entry_t out_data,
  input  logic   out_ready
);

  entry_t head_q;
  entry_t tail_q;
  logic   head_valid_q;
  logic   tail_valid_q;
  logic   in_ready_q;
  logic   head_valid_next;
  logic   tail_valid_next;
  logic   head_load;
  logic   head_from_tail;
  logic   tail_load;
  logic   push;
  logic   pop;

  assign push = in_valid && in_ready_q;
  assign pop  = head_valid_q && out_ready;

  // ===========================================================================
  // Entry moves
  // ===========================================================================

  // The head is always the older entry, so the output needs no multiplexer.
  always_comb begin
    head_valid_next = head_valid_q;
    tail_valid_next = tail_valid_q;
    head_load       = 1'b0;
    head_from_tail  = 1'b0;
    tail_load       = 1'b0;
    if (pop && tail_valid_q) begin
      head_load       = 1'b1;
      head_from_tail  = 1'b1;
      tail_load       = push;
      tail_valid_next = push;
    end else if (pop || !head_valid_q) begin
      head_load       = push;
      head_valid_next = push;
    end else if (push) begin
      tail_load       = 1'b1;
      tail_valid_next = 1'b1;
    end
  end

  // ===========================================================================
  // Flags
  // ===========================================================================

  // Ready has a flop of its own that resets low, so the port it drives needs
  // no gate with the reset. It follows in_open one cycle late.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      tail_valid_q <= 1'b0;
      in_ready_q   <= 1'b0;
    end else begin
      head_valid_q <= head_valid_next;
      tail_valid_q <= tail_valid_next;
      in_ready_q   <= in_open && !tail_valid_next;
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (head_load) begin
      head_q <= head_from_tail ? tail_q : in_data;
    end
    if (tail_load) begin
      tail_q <= in_data;
    end
  end

  assign in_ready  = in_ready_q;
  assign out_valid = head_valid_q;
  assign out_data  = head_q;

endmodule
