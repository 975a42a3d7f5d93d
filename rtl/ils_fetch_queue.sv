// =============================================================================
// ils_fetch_queue.sv : Fetch queue between F2 and decode
// =============================================================================

module ils_fetch_queue
  import ils_pkg::*;
#(
  parameter  int unsigned DEPTH   = 4,
  localparam int unsigned PTR_W   = $clog2(DEPTH),
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
  input  logic                       clk,
  input  logic                       rst_n,
  input  logic                       fetch_queue_flush,
  input  logic                       fetch_queue_push_f2,
  input  fetch_entry_t               fetch_queue_entry_f2,
  output logic         [COUNT_W-1:0] queue_fetch_count,
  output logic                       queue_decode_valid,
  output fetch_entry_t               queue_decode_entry,
  input  logic                       decode_queue_ready
);

  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);

  fetch_entry_t               entry_q     [DEPTH];
  logic         [  PTR_W-1:0] write_ptr_q;
  logic         [  PTR_W-1:0] read_ptr_q;
  logic         [COUNT_W-1:0] count_q;
  logic                       push;
  logic                       pop;

  assign push = fetch_queue_push_f2 && !fetch_queue_flush;
  assign pop  = queue_decode_valid && decode_queue_ready && !fetch_queue_flush;

  // ===========================================================================
  // Pointers
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else if (fetch_queue_flush) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == LAST_PTR) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == LAST_PTR) ? '0 : read_ptr_q + 1'b1;
      end
      if (push != pop) begin
        count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (push) begin
      entry_q[write_ptr_q] <= fetch_queue_entry_f2;
    end
  end

  assign queue_fetch_count  = count_q;
  assign queue_decode_valid = count_q != '0;
  assign queue_decode_entry = entry_q[read_ptr_q];

endmodule
