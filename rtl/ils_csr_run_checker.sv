// =============================================================================
// ils_csr_run_checker.sv : Run control and debug assertions
// =============================================================================

module ils_csr_run_checker
  import ils_pkg::*;
(
  input logic                  clk,
  input logic                  rst_n,
  input run_state_e            debug_csr_state,
  input logic                  debug_host_pmem_en,
  input logic                  debug_fetch_start,
  input logic                  debug_fetch_flush,
  input logic                  debug_issue_enable,
  input logic                  debug_issue_flush,
  input logic                  debug_issue_start,
  input logic                  debug_csr_clear,
  input logic                  csr_debug_halt,
  input logic                  csr_debug_break_en,
  input logic       [PC_W-1:0] csr_debug_break_pc,
  input logic                  issue_debug_head_valid,
  input logic       [PC_W-1:0] issue_debug_head_pc,
  input logic                  issue_debug_head_fetched,
  input logic                  issue_debug_issued,
  input logic                  issue_debug_end,
  input logic                  issue_debug_fault,
  input logic                  step,
  input logic                  skip_break
);

  // ===========================================================================
  // Issue enable
  // ===========================================================================

  a_enable_running :
  assert property (@(posedge clk) disable iff (!rst_n)
    debug_issue_enable |-> debug_csr_state == RUN_RUNNING)
  else $error("ils_debug: issue enabled outside RUNNING");

  a_issue_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_debug_issued || issue_debug_fault |-> debug_issue_enable)
  else $error("ils_debug: bundle issued or fault taken while issue was disabled");

  a_breakpoint :
  assert property (@(posedge clk) disable iff (!rst_n)
    debug_issue_enable && csr_debug_break_en && issue_debug_head_valid
    && issue_debug_head_fetched && issue_debug_head_pc == csr_debug_break_pc |-> skip_break)
  else $error("ils_debug: issue enabled on the breakpoint bundle %0h", issue_debug_head_pc);

  a_step_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    step && issue_debug_issued |=> !debug_issue_enable)
  else $error("ils_debug: a step enabled a second bundle");

  // ===========================================================================
  // Program end and faults
  // ===========================================================================

  a_end_stops :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_debug_end || issue_debug_fault
    |=> !debug_issue_enable && debug_fetch_flush && debug_issue_flush)
  else $error("ils_debug: issue not stopped and flushed after program end or fault");

  // ===========================================================================
  // HALT meeting an END
  // ===========================================================================

  // After a HALT that met an END, HALTED must not be reached before a new
  // HALT, breakpoint or step stop arrives while RUNNING. The flag survives
  // START, so a halt carried into the next run fails.
  logic halt_meets_end;
  logic break_match;
  logic halt_request;
  logic halt_ending_q;
  logic halt_dropped_q;

  assign halt_meets_end = csr_debug_halt && issue_debug_end && !issue_debug_fault;
  assign break_match    = csr_debug_break_en
                       && issue_debug_head_valid
                       && issue_debug_head_fetched
                       && issue_debug_head_pc == csr_debug_break_pc
                       && !skip_break;
  assign halt_request   = debug_csr_state == RUN_RUNNING
                       && !halt_ending_q
                       && !halt_meets_end
                       && (csr_debug_halt || break_match || (step && issue_debug_issued));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halt_ending_q <= 1'b0;
    end else if (halt_meets_end) begin
      halt_ending_q <= 1'b1;
    end else if (debug_csr_state != RUN_RUNNING) begin
      halt_ending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halt_dropped_q <= 1'b0;
    end else if (halt_meets_end) begin
      halt_dropped_q <= 1'b1;
    end else if (halt_request) begin
      halt_dropped_q <= 1'b0;
    end
  end

  a_halt_end_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    halt_ending_q && debug_csr_state != RUN_RUNNING |-> debug_csr_state == RUN_DONE)
  else
    $error(
      "ils_debug: HALT in the cycle of an END stopped in state %0d, not DONE", debug_csr_state
    );

  a_halt_end_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
    halt_dropped_q |-> debug_csr_state != RUN_HALTED)
  else $error("ils_debug: HALTED reached by a HALT that met an END");

  a_halt_end_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
    halt_dropped_q && debug_issue_start |-> debug_issue_enable || break_match)
  else $error("ils_debug: first cycle after START held back by a HALT that met an END");

  c_halt_meets_end :
  cover property (@(posedge clk) disable iff (!rst_n) halt_meets_end);

  c_halt_end_restart :
  cover property (@(posedge clk) disable iff (!rst_n) halt_dropped_q && debug_issue_start);

  // ===========================================================================
  // Start and host access
  // ===========================================================================

  a_start_together :
  assert property (@(posedge clk) disable iff (!rst_n)
    debug_fetch_start == debug_issue_start && debug_fetch_start == debug_csr_clear)
  else $error("ils_debug: start pulses out of step");

  a_start_running :
  assert property (@(posedge clk) disable iff (!rst_n)
    debug_fetch_start |-> debug_csr_state == RUN_RUNNING && !debug_host_pmem_en)
  else $error("ils_debug: fetch started outside RUNNING or with host access on");

  a_host_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    debug_host_pmem_en |-> debug_csr_state inside {RUN_IDLE, RUN_DONE, RUN_FAULTED})
  else $error("ils_debug: host program memory access while RUNNING or HALTED");

endmodule

bind ils_debug ils_csr_run_checker u_run_checker (
  .clk                     (clk),
  .rst_n                   (rst_n),
  .debug_csr_state         (debug_csr_state),
  .debug_host_pmem_en      (debug_host_pmem_en),
  .debug_fetch_start       (debug_fetch_start),
  .debug_fetch_flush       (debug_fetch_flush),
  .debug_issue_enable      (debug_issue_enable),
  .debug_issue_flush       (debug_issue_flush),
  .debug_issue_start       (debug_issue_start),
  .debug_csr_clear         (debug_csr_clear),
  .csr_debug_halt          (csr_debug_halt),
  .csr_debug_break_en      (csr_debug_break_en),
  .csr_debug_break_pc      (csr_debug_break_pc),
  .issue_debug_head_valid  (issue_debug_head_valid),
  .issue_debug_head_pc     (issue_debug_head_pc),
  .issue_debug_head_fetched(issue_debug_head_fetched),
  .issue_debug_issued      (issue_debug_issued),
  .issue_debug_end         (issue_debug_end),
  .issue_debug_fault       (issue_debug_fault),
  .step                    (step_q),
  .skip_break              (skip_break_q)
);
