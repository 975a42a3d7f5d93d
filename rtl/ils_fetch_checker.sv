// =============================================================================
// ils_fetch_checker.sv : Fetch queue, decode handshake and loop stack assertions
// =============================================================================

module ils_fetch_checker
  import ils_pkg::*;
#(
  parameter  int unsigned QUEUE_DEPTH = 4,
  localparam int unsigned COUNT_W     = $clog2(QUEUE_DEPTH + 1)
) (
  input logic                                             clk,
  input logic                                             rst_n,
  input logic                                             debug_fetch_start,
  input logic                                             debug_fetch_flush,
  input logic                                             fetch_pmem_req_f1,
  input logic                                             fetch_decode_valid,
  input fetch_entry_t                                     fetch_decode_entry,
  input logic                                             decode_fetch_ready,
  input logic                                             issue_count_valid,
  input logic                                             fetch_run_q,
  input logic                                             fetch_wait_q,
  input logic                                             f2_valid_q,
  input fetch_entry_t                                     f2_entry,
  input logic         [    COUNT_W-1:0]                   queue_count,
  input logic         [LOOP_LEVELS-1:0]                   loop_valid,
  input logic         [LOOP_LEVELS-1:0][        PC_W-1:0] loop_start,
  input logic         [LOOP_LEVELS-1:0][        PC_W-1:0] loop_last,
  input logic         [LOOP_LEVELS-1:0][LOOP_COUNT_W-1:0] loop_count
);

  logic clear;
  logic push;
  logic pop;
  logic stop_push;

  assign clear     = debug_fetch_start || debug_fetch_flush;
  assign push      = f2_valid_q && !clear;
  assign pop       = fetch_decode_valid && decode_fetch_ready && !clear;
  assign stop_push = push && (f2_entry.end_live || f2_entry.fault != FAULT_NONE);

  // ===========================================================================
  // Fetch queue
  // ===========================================================================

  a_queue_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= COUNT_W'(QUEUE_DEPTH))
  else $error("ils_fetch: queue count %0d above %0d", queue_count, QUEUE_DEPTH);

  a_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    push && !pop |-> queue_count < COUNT_W'(QUEUE_DEPTH))
  else $error("ils_fetch: push into a full queue");

  a_queue_valid :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_decode_valid == (queue_count != '0))
  else $error("ils_fetch: queue valid disagrees with its count");

  a_queue_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> !fetch_decode_valid && !f2_valid_q)
  else $error("ils_fetch: queue or F2 not empty after a flush or start");

  // ===========================================================================
  // Decode handshake
  // ===========================================================================

  a_decode_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_decode_valid && !decode_fetch_ready && !clear
    |=> fetch_decode_valid && $stable(
    fetch_decode_entry
  ))
  else $error("ils_fetch: head entry changed while decode was not ready");

  a_entry_wait_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
    push && f2_entry.loop_count_wait |-> f2_entry.fault == FAULT_NONE && !f2_entry.end_live)
  else $error("ils_fetch: register-count entry %0h also ends or faults", f2_entry.pc);

  a_entry_fetch_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    push && f2_entry.fault == FAULT_FETCH_END
    |-> f2_entry.pc == '0 && f2_entry.bundle == '0 && f2_entry.advance == '0)
  else $error("ils_fetch: fetch-end entry carries a pc, bundle or advance");

  a_entry_end_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
    push && f2_entry.end_live |-> f2_entry.fault == FAULT_NONE)
  else $error("ils_fetch: live END entry %0h also faults", f2_entry.pc);

  // ===========================================================================
  // Fetch control
  // ===========================================================================

  a_stop :
  assert property (@(posedge clk) disable iff (!rst_n) stop_push |=> !fetch_run_q && !f2_valid_q)
  else $error("ils_fetch: fetch went on after a live END or fault entry");

  a_request_running :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_pmem_req_f1 |-> fetch_run_q && !fetch_wait_q)
  else $error("ils_fetch: program memory read while stopped or waiting");

  a_count_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_count_valid |-> fetch_wait_q && !fetch_decode_valid && !f2_valid_q)
  else $error("ils_fetch: loop count arrived while fetch was not waiting");

  // ===========================================================================
  // Loop stack
  // ===========================================================================

  for (genvar level = 0; level < LOOP_LEVELS; level++) begin : g_level
    a_loop_body :
    assert property (@(posedge clk) disable iff (!rst_n)
      loop_valid[level] |-> loop_start[level] <= loop_last[level] && loop_count[level] != '0)
    else $error("ils_fetch: loop level %0d holds an empty body or a zero count", level);

    if (level > 0) begin : g_outer
      a_loop_thermometer :
      assert property (@(posedge clk) disable iff (!rst_n)
        loop_valid[level] |-> loop_valid[level-1])
      else $error("ils_fetch: loop level %0d active without level %0d", level, level - 1);

      a_loop_nesting :
      assert property (@(posedge clk) disable iff (!rst_n)
        loop_valid[level]
        |-> loop_start[level] < loop_start[level-1] && loop_last[level-1] <= loop_last[level])
      else $error("ils_fetch: loop level %0d does not enclose level %0d", level, level - 1);
    end
  end

endmodule

bind ils_fetch ils_fetch_checker #(
  .QUEUE_DEPTH(QUEUE_DEPTH)
) u_fetch_checker (
  .clk(clk),
  .rst_n(rst_n),
  .debug_fetch_start(debug_fetch_start),
  .debug_fetch_flush(debug_fetch_flush),
  .fetch_pmem_req_f1(fetch_pmem_req_f1),
  .fetch_decode_valid(fetch_decode_valid),
  .fetch_decode_entry(fetch_decode_entry),
  .decode_fetch_ready(decode_fetch_ready),
  .issue_count_valid(issue_fetch_count.valid),
  .fetch_run_q(fetch_run_q),
  .fetch_wait_q(fetch_wait_q),
  .f2_valid_q(f2_valid_q),
  .f2_entry(f2_entry),
  .queue_count(queue_fetch_count),
  .loop_valid({u_loop_seq.loop_q[2].valid, u_loop_seq.loop_q[1].valid, u_loop_seq.loop_q[0].valid}),
  .loop_start({u_loop_seq.loop_q[2].start, u_loop_seq.loop_q[1].start, u_loop_seq.loop_q[0].start}),
  .loop_last({u_loop_seq.loop_q[2].last, u_loop_seq.loop_q[1].last, u_loop_seq.loop_q[0].last}),
  .loop_count({u_loop_seq.loop_q[2].count, u_loop_seq.loop_q[1].count, u_loop_seq.loop_q[0].count})
);
