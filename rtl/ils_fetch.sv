// =============================================================================
// ils_fetch.sv : Two-stage fetch with loop predecode
// =============================================================================

module ils_fetch
  import ils_pkg::*;
#(
  parameter int unsigned QUEUE_DEPTH = 4
) (
  input logic clk,
  input logic rst_n,

  // run control
  input logic            debug_fetch_start,
  input logic [PC_W-1:0] debug_fetch_start_pc,
  input logic            debug_fetch_flush,

  // program memory
  output logic               fetch_pmem_req_f1,
  output logic    [PC_W-1:0] fetch_pmem_addr_f1,
  input  bundle_t            pmem_fetch_bundle_f2,

  // decode
  output logic         fetch_decode_valid,
  output fetch_entry_t fetch_decode_entry,
  input  logic         decode_fetch_ready,
  input  loop_count_t  issue_fetch_count
);

  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // The extra pc bit marks a fetch past the last bundle.
  localparam int unsigned FETCH_PC_W = PC_W + 1;

  logic                       fetch_run_q;
  logic                       fetch_wait_q;
  logic     [ FETCH_PC_W-1:0] fetch_pc_f1_q;
  logic     [ FETCH_PC_W-1:0] fetch_skip_pc_q;
  logic     [    COUNT_W-1:0] queue_fetch_count;
  logic                       fetch_clear;

  logic                       f2_valid_q;
  logic     [ FETCH_PC_W-1:0] f2_pc_q;
  logic                       f2_branch_q;
  advance_t [LOOP_LEVELS-1:0] f2_advance_q;
  logic                       f2_inner_end_q;
  logic                       f2_full_q;

  assign fetch_clear = debug_fetch_start || debug_fetch_flush;

  // ===========================================================================
  // F1
  // ===========================================================================

  logic fetch_fire_f1;
  logic fetch_kill_f1;
  logic fetch_commit_f1;

  // Credit counts the F2 entry as already queued, so that pmem read data
  // always finds room and the request never waits on the decode handshake.
  assign fetch_fire_f1 = fetch_run_q
                      && !fetch_wait_q
                      && ({1'b0, queue_fetch_count} + (COUNT_W + 1)'(f2_valid_q))
                         < (COUNT_W + 1)'(QUEUE_DEPTH);

  assign fetch_commit_f1 = fetch_fire_f1 && !fetch_kill_f1 && !fetch_clear;

  assign fetch_pmem_req_f1 = fetch_fire_f1 && !fetch_pc_f1_q[PC_W];
  assign fetch_pmem_addr_f1 = fetch_pc_f1_q[PC_W-1:0];

  // ===========================================================================
  // F2 predecode
  // ===========================================================================

  // The must-be-zero bit of LOOP is checked by decode.
  /* verilator lint_off UNUSEDSIGNAL */
  s_loop_t                    f2_loop;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       f2_past_end;
  logic                       f2_is_loop;
  logic                       f2_is_end;
  logic                       f2_depth_fault;
  logic                       f2_nest_fault;
  fault_e                     f2_fault;
  logic                       f2_end_live;
  logic                       f2_setup_ok;
  logic                       f2_setup_imm;
  logic                       f2_setup_reg;
  logic    [LOOP_COUNT_W-1:0] f2_count;
  logic                       f2_skip;
  logic                       f2_stop;

  logic                       loop_fetch_inner_valid_f2;
  logic    [        PC_W-1:0] loop_fetch_inner_last_f2;

  assign f2_loop = s_loop_t'(pmem_fetch_bundle_f2.sc);
  assign f2_past_end = f2_pc_q[PC_W];
  assign f2_is_loop = f2_valid_q && !f2_past_end && f2_loop.op == S_LOOP;
  assign f2_is_end = f2_valid_q && !f2_past_end && f2_loop.op == S_END;
  assign f2_count = LOOP_COUNT_W'(f2_loop.count);

  // Checks use the loops active before this bundle's own loop-end evaluation.
  // A setup on the end bundle of the innermost loop always breaks nesting,
  // because its end would lie past the end of that loop.
  assign f2_depth_fault = f2_full_q;
  assign f2_nest_fault  = f2_inner_end_q
                       || f2_loop.end_pc <= f2_pc_q[PC_W-1:0]
                       || (loop_fetch_inner_valid_f2 && f2_loop.end_pc > loop_fetch_inner_last_f2);

  always_comb begin
    f2_fault = FAULT_NONE;
    if (f2_valid_q && f2_past_end) begin
      f2_fault = FAULT_FETCH_END;
    end else if (f2_is_loop && f2_depth_fault) begin
      f2_fault = FAULT_LOOP_DEPTH;
    end else if (f2_is_loop && f2_nest_fault) begin
      f2_fault = FAULT_LOOP_NEST;
    end
  end

  assign f2_setup_ok   = f2_is_loop && !f2_depth_fault && !f2_nest_fault;
  assign f2_setup_imm  = f2_setup_ok && !f2_loop.count_sreg;
  assign f2_setup_reg  = f2_setup_ok && f2_loop.count_sreg;
  assign f2_skip       = f2_setup_imm && f2_count == '0;
  assign f2_end_live   = f2_is_end && !f2_branch_q;
  assign f2_stop       = f2_fault != FAULT_NONE || f2_end_live;

  // A skip or a register-count setup redirects fetch, and a stop ends it, so
  // the read issued behind them is dropped.
  assign fetch_kill_f1 = f2_stop || f2_skip || f2_setup_reg;

  // ===========================================================================
  // Loop sequencer
  // ===========================================================================

  logic        [         PC_W:0] fetch_loop_pc_f1;
  loop_count_t                   fetch_loop_count_f1;
  logic                          loop_fetch_branch_f1;
  logic        [         PC_W:0] loop_fetch_next_pc_f1;
  advance_t    [LOOP_LEVELS-1:0] loop_fetch_advance_f1;
  logic                          loop_fetch_inner_end_f1;
  logic                          loop_fetch_full_f1;

  // A setup that may skip its body evaluates the loops around its end bundle
  // in place of the bundle in F1.
  assign fetch_loop_pc_f1 = (f2_skip || f2_setup_reg) ? {1'b0, f2_loop.end_pc} : fetch_pc_f1_q;

  always_comb begin
    fetch_loop_count_f1       = issue_fetch_count;
    fetch_loop_count_f1.valid = issue_fetch_count.valid && fetch_wait_q && !fetch_clear;
  end

  ils_loop_seq u_loop_seq (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .fetch_loop_clear         (fetch_clear),
    .fetch_loop_push_f2       (f2_setup_imm && !f2_skip),
    .fetch_loop_start_f2      (f2_pc_q[PC_W-1:0] + 1'b1),
    .fetch_loop_end_f2        (f2_loop.end_pc),
    .fetch_loop_count_f2      (f2_count),
    .fetch_loop_ar_en_f2      (f2_loop.ar_en),
    .fetch_loop_ar_f2         (f2_loop.ar),
    .fetch_loop_park_f2       (f2_setup_reg && !fetch_clear),
    .fetch_loop_count_f1      (fetch_loop_count_f1),
    .fetch_loop_pc_f1         (fetch_loop_pc_f1),
    .fetch_loop_commit_f1     ((fetch_commit_f1 || f2_skip) && !fetch_clear),
    .loop_fetch_branch_f1     (loop_fetch_branch_f1),
    .loop_fetch_next_pc_f1    (loop_fetch_next_pc_f1),
    .loop_fetch_advance_f1    (loop_fetch_advance_f1),
    .loop_fetch_inner_end_f1  (loop_fetch_inner_end_f1),
    .loop_fetch_full_f1       (loop_fetch_full_f1),
    .loop_fetch_inner_valid_f2(loop_fetch_inner_valid_f2),
    .loop_fetch_inner_last_f2 (loop_fetch_inner_last_f2)
  );

  // ===========================================================================
  // Fetch control
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_run_q  <= 1'b0;
      fetch_wait_q <= 1'b0;
    end else if (debug_fetch_start) begin
      fetch_run_q  <= 1'b1;
      fetch_wait_q <= 1'b0;
    end else if (debug_fetch_flush) begin
      fetch_run_q  <= 1'b0;
      fetch_wait_q <= 1'b0;
    end else begin
      if (f2_stop) begin
        fetch_run_q <= 1'b0;
      end
      if (f2_setup_reg) begin
        fetch_wait_q <= 1'b1;
      end else if (fetch_loop_count_f1.valid) begin
        fetch_wait_q <= 1'b0;
      end
    end
  end

  // program counter
  logic                  fetch_pc_en;
  logic [FETCH_PC_W-1:0] fetch_pc_d;

  always_comb begin
    fetch_pc_en = 1'b1;
    fetch_pc_d  = fetch_pc_f1_q;
    if (debug_fetch_start) begin
      fetch_pc_d = {1'b0, debug_fetch_start_pc};
    end else if (debug_fetch_flush) begin
      fetch_pc_en = 1'b0;
    end else if (fetch_loop_count_f1.valid && fetch_loop_count_f1.zero) begin
      fetch_pc_d = fetch_skip_pc_q;
    end else if (f2_skip || fetch_commit_f1) begin
      fetch_pc_d = loop_fetch_next_pc_f1;
    end else begin
      fetch_pc_en = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_pc_f1_q <= '0;
    end else if (fetch_pc_en) begin
      fetch_pc_f1_q <= fetch_pc_d;
    end
  end

  // skip target of a register-count setup
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_skip_pc_q <= '0;
    end else if (f2_setup_reg) begin
      fetch_skip_pc_q <= loop_fetch_next_pc_f1;
    end
  end

  // ===========================================================================
  // F2 registers
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f2_valid_q <= 1'b0;
    end else begin
      f2_valid_q <= fetch_commit_f1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f2_pc_q        <= '0;
      f2_branch_q    <= 1'b0;
      f2_advance_q   <= '0;
      f2_inner_end_q <= 1'b0;
      f2_full_q      <= 1'b0;
    end else if (fetch_commit_f1) begin
      f2_pc_q        <= fetch_pc_f1_q;
      f2_branch_q    <= loop_fetch_branch_f1;
      f2_advance_q   <= loop_fetch_advance_f1;
      f2_inner_end_q <= loop_fetch_inner_end_f1;
      f2_full_q      <= loop_fetch_full_f1;
    end
  end

  // ===========================================================================
  // Fetch queue
  // ===========================================================================

  fetch_entry_t f2_entry;

  // The advances of a setup that may skip belong to the setup bundle itself.
  // For a register count they apply only if the count turns out zero.
  always_comb begin
    f2_entry.pc              = f2_past_end ? '0 : f2_pc_q[PC_W-1:0];
    f2_entry.bundle          = f2_past_end ? '0 : pmem_fetch_bundle_f2;
    f2_entry.advance         = f2_advance_q;
    f2_entry.end_live        = f2_end_live;
    f2_entry.loop_count_wait = f2_setup_reg;
    f2_entry.fault           = f2_fault;
    if (f2_skip || f2_setup_reg) begin
      f2_entry.advance = loop_fetch_advance_f1;
    end else if (f2_fault != FAULT_NONE) begin
      f2_entry.advance = '0;
    end
  end

  ils_fetch_queue #(
    .DEPTH(QUEUE_DEPTH)
  ) u_queue (
    .clk                 (clk),
    .rst_n               (rst_n),
    .fetch_queue_flush   (fetch_clear),
    .fetch_queue_push_f2 (f2_valid_q),
    .fetch_queue_entry_f2(f2_entry),
    .queue_fetch_count   (queue_fetch_count),
    .queue_decode_valid  (fetch_decode_valid),
    .queue_decode_entry  (fetch_decode_entry),
    .decode_queue_ready  (decode_fetch_ready)
  );

endmodule
