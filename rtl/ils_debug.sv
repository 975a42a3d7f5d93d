// =============================================================================
// ils_debug.sv : Run control, breakpoint and single step
// =============================================================================

module ils_debug
  import ils_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // commands
  input logic            csr_debug_start,
  input logic            csr_debug_halt,
  input logic            csr_debug_resume,
  input logic            csr_debug_step,
  input logic            csr_debug_abort,
  input logic [PC_W-1:0] csr_debug_start_pc,
  input logic            csr_debug_break_en,
  input logic [PC_W-1:0] csr_debug_break_pc,

  // status
  output run_state_e          debug_csr_state,
  output logic                debug_csr_done,
  output logic                debug_csr_fault,
  output fault_e              debug_csr_fault_cause,
  output logic       [PC_W:0] debug_csr_fault_pc,
  output logic                debug_csr_clear,
  output logic                debug_host_pmem_en,

  // fetch and issue
  output logic              debug_fetch_start,
  output logic   [PC_W-1:0] debug_fetch_start_pc,
  output logic              debug_fetch_flush,
  output logic              debug_issue_enable,
  output logic              debug_issue_flush,
  output logic              debug_issue_start,
  input  logic              issue_debug_head_valid,
  input  logic   [PC_W-1:0] issue_debug_head_pc,
  input  logic              issue_debug_head_fetched,
  input  logic              issue_debug_issued,
  input  logic              issue_debug_end,
  input  logic              issue_debug_fault,
  input  fault_e            issue_debug_fault_cause,
  input  logic   [PC_W-1:0] issue_debug_fault_pc,
  input  logic              issue_debug_busy
);

  // RUNNING is split into issuing and the two drains.
  typedef enum logic [2:0] {
    CTRL_IDLE    = 3'd0,
    CTRL_RUN     = 3'd1,
    CTRL_HALTING = 3'd2,
    CTRL_HALTED  = 3'd3,
    CTRL_ENDING  = 3'd4,
    CTRL_DONE    = 3'd5,
    CTRL_FAULTED = 3'd6
  } ctrl_e;

  localparam logic [PC_W:0] FETCH_END_PC = {1'b1, {PC_W{1'b0}}};

  ctrl_e ctrl_q;
  ctrl_e ctrl_d;
  logic  step_q;
  logic  skip_break_q;
  logic  fault_seen_q;

  // ===========================================================================
  // Issue enable
  // ===========================================================================

  logic  break_hit;

  // A fetch past the last bundle carries pc 0 and must not match.
  assign break_hit = csr_debug_break_en
                  && issue_debug_head_valid
                  && issue_debug_head_fetched
                  && issue_debug_head_pc == csr_debug_break_pc
                  && !skip_break_q;

  assign debug_issue_enable = ctrl_q == CTRL_RUN && !break_hit;

  // ===========================================================================
  // State
  // ===========================================================================

  logic idle_like_q;
  logic idle_like_d;
  logic start_accept;
  logic abort_accept;
  logic run_stop;

  assign idle_like_q  = ctrl_q == CTRL_IDLE || ctrl_q == CTRL_DONE || ctrl_q == CTRL_FAULTED;
  assign idle_like_d  = ctrl_d == CTRL_IDLE || ctrl_d == CTRL_DONE || ctrl_d == CTRL_FAULTED;
  assign start_accept = csr_debug_start && idle_like_q;
  assign abort_accept = csr_debug_abort && ctrl_q == CTRL_HALTED;
  assign run_stop     = ctrl_q == CTRL_RUN && (issue_debug_end || issue_debug_fault);

  // Program end and faults win over halt, step and breakpoint.
  always_comb begin
    ctrl_d = ctrl_q;
    case (ctrl_q)
      CTRL_IDLE, CTRL_DONE, CTRL_FAULTED: begin
        if (csr_debug_start) begin
          ctrl_d = CTRL_RUN;
        end
      end
      CTRL_RUN: begin
        if (issue_debug_end || issue_debug_fault) begin
          ctrl_d = CTRL_ENDING;
        end else if (csr_debug_halt || break_hit || (step_q && issue_debug_issued)) begin
          ctrl_d = CTRL_HALTING;
        end
      end
      CTRL_HALTING: begin
        if (!issue_debug_busy) begin
          ctrl_d = CTRL_HALTED;
        end
      end
      CTRL_HALTED: begin
        if (csr_debug_resume || csr_debug_step) begin
          ctrl_d = CTRL_RUN;
        end else if (csr_debug_abort) begin
          ctrl_d = CTRL_IDLE;
        end
      end
      CTRL_ENDING: begin
        if (!issue_debug_busy) begin
          ctrl_d = fault_seen_q ? CTRL_FAULTED : CTRL_DONE;
        end
      end
      default: begin
        ctrl_d = CTRL_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q <= CTRL_IDLE;
    end else begin
      ctrl_q <= ctrl_d;
    end
  end

  // step and breakpoint
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q       <= 1'b0;
      skip_break_q <= 1'b0;
    end else if (start_accept) begin
      step_q       <= 1'b0;
      skip_break_q <= 1'b0;
    end else if (ctrl_q == CTRL_HALTED && (csr_debug_resume || csr_debug_step)) begin
      step_q       <= csr_debug_step && !csr_debug_resume;
      skip_break_q <= 1'b1;
    end else if (issue_debug_issued) begin
      skip_break_q <= 1'b0;
    end
  end

  // fault record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_seen_q          <= 1'b0;
      debug_csr_fault_cause <= FAULT_NONE;
      debug_csr_fault_pc    <= '0;
    end else if (start_accept) begin
      fault_seen_q          <= 1'b0;
      debug_csr_fault_cause <= FAULT_NONE;
      debug_csr_fault_pc    <= '0;
    end else if (ctrl_q == CTRL_RUN && issue_debug_fault) begin
      fault_seen_q <= 1'b1;
      debug_csr_fault_cause <= issue_debug_fault_cause;
      debug_csr_fault_pc    <= (issue_debug_fault_cause == FAULT_FETCH_END)
                             ? FETCH_END_PC
                             : {1'b0, issue_debug_fault_pc};
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  // Host access turns off with the state change and on one cycle after it,
  // so that a fetch read in flight at a flush never meets a host beat.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      debug_host_pmem_en <= 1'b0;
      debug_fetch_start  <= 1'b0;
      debug_issue_start  <= 1'b0;
      debug_csr_clear    <= 1'b0;
      debug_fetch_flush  <= 1'b0;
      debug_issue_flush  <= 1'b0;
      debug_csr_done     <= 1'b0;
      debug_csr_fault    <= 1'b0;
    end else begin
      debug_host_pmem_en <= idle_like_q && idle_like_d;
      debug_fetch_start  <= start_accept;
      debug_issue_start  <= start_accept;
      debug_csr_clear    <= start_accept;
      debug_fetch_flush  <= run_stop || abort_accept;
      debug_issue_flush  <= run_stop || abort_accept;
      debug_csr_done     <= ctrl_q == CTRL_ENDING && ctrl_d == CTRL_DONE;
      debug_csr_fault    <= ctrl_q == CTRL_ENDING && ctrl_d == CTRL_FAULTED;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      debug_fetch_start_pc <= '0;
    end else if (start_accept) begin
      debug_fetch_start_pc <= csr_debug_start_pc;
    end
  end

  always_comb begin
    case (ctrl_q)
      CTRL_IDLE:                           debug_csr_state = RUN_IDLE;
      CTRL_HALTED:                         debug_csr_state = RUN_HALTED;
      CTRL_DONE:                           debug_csr_state = RUN_DONE;
      CTRL_FAULTED:                        debug_csr_state = RUN_FAULTED;
      CTRL_RUN, CTRL_HALTING, CTRL_ENDING: debug_csr_state = RUN_RUNNING;
      default:                             debug_csr_state = RUN_IDLE;
    endcase
  end

endmodule
