// =============================================================================
// ils_loop_seq.sv : Three-level loop stack and loop-end evaluation
// =============================================================================

module ils_loop_seq
  import ils_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic fetch_loop_clear,

  // setup decoded in F2
  input logic                    fetch_loop_push_f2,
  input logic [        PC_W-1:0] fetch_loop_start_f2,
  input logic [        PC_W-1:0] fetch_loop_end_f2,
  input logic [LOOP_COUNT_W-1:0] fetch_loop_count_f2,
  input logic                    fetch_loop_ar_en_f2,
  input logic [      AREG_W-1:0] fetch_loop_ar_f2,

  // register-count setup
  input logic        fetch_loop_park_f2,
  input loop_count_t fetch_loop_count_f1,

  // evaluation
  input  logic     [         PC_W:0] fetch_loop_pc_f1,
  input  logic                       fetch_loop_commit_f1,
  output logic                       loop_fetch_branch_f1,
  output logic     [         PC_W:0] loop_fetch_next_pc_f1,
  output advance_t [LOOP_LEVELS-1:0] loop_fetch_advance_f1,
  output logic                       loop_fetch_inner_end_f1,
  output logic                       loop_fetch_full_f1,

  // innermost active loop
  output logic            loop_fetch_inner_valid_f2,
  output logic [PC_W-1:0] loop_fetch_inner_last_f2
);

  typedef struct packed {
    logic                    valid;
    logic [PC_W-1:0]         start;
    logic [PC_W-1:0]         last;
    logic [LOOP_COUNT_W-1:0] count;
    logic                    ar_en;
    logic [AREG_W-1:0]       ar;
  } loop_t;

  localparam logic [LOOP_COUNT_W-1:0] LAST_PASS = LOOP_COUNT_W'(1'b1);

  // index 0 is the innermost loop
  typedef loop_t [LOOP_LEVELS-1:0] stack_t;

  stack_t loop_q;
  stack_t skip_q;
  loop_t  park_q;
  loop_t  setup;
  stack_t eval_stack;
  stack_t eval_result;

  // ===========================================================================
  // Setup
  // ===========================================================================

  always_comb begin
    setup.valid = 1'b1;
    setup.start = fetch_loop_start_f2;
    setup.last  = fetch_loop_end_f2;
    setup.count = fetch_loop_count_f2;
    setup.ar_en = fetch_loop_ar_en_f2;
    setup.ar    = fetch_loop_ar_f2;
  end

  // An immediate setup joins the stack before the bundle after it is
  // evaluated, so that a one-bundle body already branches on its first pass.
  always_comb begin
    eval_stack = loop_q;
    if (fetch_loop_push_f2) begin
      eval_stack = stack_t'({loop_q[LOOP_LEVELS-2:0], setup});
    end
  end

  // ===========================================================================
  // Loop-end evaluation
  // ===========================================================================

  logic [LOOP_LEVELS-1:0] level_match;
  logic [LOOP_LEVELS-1:0] level_fall;
  logic [LOOP_LEVELS-1:0] level_branch;
  logic                   evaluate;

  always_comb begin
    evaluate = 1'b1;
    for (int unsigned level = 0; level < LOOP_LEVELS; level++) begin
      level_match[level]  = evaluate
                         && eval_stack[level].valid
                         && fetch_loop_pc_f1 == {1'b0, eval_stack[level].last};
      level_fall[level] = level_match[level] && eval_stack[level].count == LAST_PASS;
      level_branch[level] = level_match[level] && !level_fall[level];
      evaluate = level_fall[level];

      loop_fetch_advance_f1[level].valid = level_match[level] && eval_stack[level].ar_en;
      loop_fetch_advance_f1[level].ar    = loop_fetch_advance_f1[level].valid
                                         ? eval_stack[level].ar
                                         : '0;
    end
  end

  // branch target
  always_comb begin
    loop_fetch_branch_f1  = |level_branch;
    loop_fetch_next_pc_f1 = fetch_loop_pc_f1 + 1'b1;
    for (int unsigned level = 0; level < LOOP_LEVELS; level++) begin
      if (level_branch[level]) begin
        loop_fetch_next_pc_f1 = {1'b0, eval_stack[level].start};
      end
    end
  end

  assign loop_fetch_inner_end_f1 = level_match[0];
  assign loop_fetch_full_f1      = eval_stack[LOOP_LEVELS-1].valid;

  // Loops that fell through leave the stack, and the loop that branched
  // becomes the innermost one with one pass less.
  localparam int unsigned POP_W = $clog2(LOOP_LEVELS + 1);

  stack_t             eval_decremented;
  logic   [POP_W-1:0] pops;

  always_comb begin
    eval_decremented = eval_stack;
    for (int unsigned level = 0; level < LOOP_LEVELS; level++) begin
      if (level_branch[level]) begin
        eval_decremented[level].count = eval_stack[level].count - 1'b1;
      end
    end

    pops = '0;
    for (int unsigned level = 0; level < LOOP_LEVELS; level++) begin
      pops += POP_W'(level_fall[level]);
    end

    for (int unsigned level = 0; level < LOOP_LEVELS; level++) begin
      eval_result[level] = '0;
      for (int unsigned source = 0; source < LOOP_LEVELS; source++) begin
        if (source == level + 32'(pops)) begin
          eval_result[level] = eval_decremented[source];
        end
      end
    end
  end

  // ===========================================================================
  // Register-count setup
  // ===========================================================================

  // While fetch waits for the count, both outcomes are kept ready: the stack
  // after a skip is saved here, and a non-zero count pushes the parked setup.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_q <= '0;
      park_q <= '0;
    end else if (fetch_loop_park_f2) begin
      skip_q <= eval_result;
      park_q <= setup;
    end
  end

  loop_t park_counted;

  always_comb begin
    park_counted       = park_q;
    park_counted.count = fetch_loop_count_f1.count;
  end

  // ===========================================================================
  // Stack
  // ===========================================================================

  stack_t loop_d;
  logic   loop_en;

  always_comb begin
    loop_en = 1'b1;
    loop_d  = loop_q;
    if (fetch_loop_clear) begin
      loop_d = '0;
    end else if (fetch_loop_count_f1.valid) begin
      if (fetch_loop_count_f1.zero) begin
        loop_d = skip_q;
      end else begin
        loop_d = stack_t'({loop_q[LOOP_LEVELS-2:0], park_counted});
      end
    end else if (fetch_loop_commit_f1) begin
      loop_d = eval_result;
    end else if (fetch_loop_push_f2) begin
      loop_d = eval_stack;
    end else begin
      loop_en = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_q <= '0;
    end else if (loop_en) begin
      loop_q <= loop_d;
    end
  end

  assign loop_fetch_inner_valid_f2 = loop_q[0].valid;
  assign loop_fetch_inner_last_f2  = loop_q[0].last;

endmodule
