// =============================================================================
// ils_issue_formal.sv : Formal harness of the issue interlock
// =============================================================================

// Every input of the issue unit is a free input of this module. Only the
// assumptions below constrain them.
module ils_issue_formal
  import ils_pkg::*;
#(
  parameter int unsigned LANES = 2
) (
  input logic                                      clk,
  input logic                                      rst_n,
  input logic                                      fetch_decode_valid,
  input fetch_entry_t                              fetch_decode_entry,
  input logic                                      debug_issue_enable,
  input logic                                      debug_issue_flush,
  input logic                                      debug_issue_start,
  input logic                                      arb_issue_withhold,
  input logic         [SEM_N-1:0][SEM_COUNT_W-1:0] csr_issue_sem_count
);

  logic                   decode_fetch_ready;
  loop_count_t            issue_fetch_count;
  logic                   issue_debug_head_valid;
  logic        [PC_W-1:0] issue_debug_head_pc;
  logic                   issue_debug_issued;
  logic                   issue_debug_end;
  logic                   issue_debug_fault;
  fault_e                 issue_debug_fault_cause;
  logic        [PC_W-1:0] issue_debug_fault_pc;
  logic                   issue_debug_busy;
  sem_update_t            issue_csr_sem_take;
  sem_update_t            issue_csr_sem_post;
  logic                   issue_csr_issued;
  stall_e                 issue_csr_stall;
  logic        [     1:0] issue_csr_cops;
  dist_t                  issue_lane_dist_x;

  // ===========================================================================
  // Design and checker
  // ===========================================================================

  ils_issue #(
    .LANES(LANES)
  ) u_issue (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .fetch_decode_valid     (fetch_decode_valid),
    .fetch_decode_entry     (fetch_decode_entry),
    .decode_fetch_ready     (decode_fetch_ready),
    .issue_fetch_count      (issue_fetch_count),
    .debug_issue_enable     (debug_issue_enable),
    .debug_issue_flush      (debug_issue_flush),
    .debug_issue_start      (debug_issue_start),
    .issue_debug_head_valid (issue_debug_head_valid),
    .issue_debug_head_pc    (issue_debug_head_pc),
    .issue_debug_issued     (issue_debug_issued),
    .issue_debug_end        (issue_debug_end),
    .issue_debug_fault      (issue_debug_fault),
    .issue_debug_fault_cause(issue_debug_fault_cause),
    .issue_debug_fault_pc   (issue_debug_fault_pc),
    .issue_debug_busy       (issue_debug_busy),
    .arb_issue_withhold     (arb_issue_withhold),
    .csr_issue_sem_count    (csr_issue_sem_count),
    .issue_csr_sem_take     (issue_csr_sem_take),
    .issue_csr_sem_post     (issue_csr_sem_post),
    .issue_csr_issued       (issue_csr_issued),
    .issue_csr_stall        (issue_csr_stall),
    .issue_csr_cops         (issue_csr_cops),
    .issue_lane_dist_x      (issue_lane_dist_x)
  );

  ils_issue_checker u_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .fetch_decode_valid    (fetch_decode_valid),
    .fetch_decode_entry    (fetch_decode_entry),
    .decode_fetch_ready    (decode_fetch_ready),
    .debug_issue_flush     (debug_issue_flush),
    .issue_debug_head_valid(issue_debug_head_valid),
    .issue_debug_head_pc   (issue_debug_head_pc),
    .issue_debug_issued    (issue_debug_issued)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // The proof starts from reset because nothing in the design relies on
  // initial values. Reset may assert again at any later cycle.
  always_comb begin
    if (!started_q) begin
      m_reset_first : assume (!rst_n);
    end
  end

  // Run control accepts START only in IDLE, DONE or FAULTED. Issue is not
  // enabled in those states, and they are entered only after the issue unit
  // reports nothing in flight.
  always_comb begin
    m_start_stopped : assume (!debug_issue_start || (!debug_issue_enable && !issue_debug_busy));
  end

endmodule
