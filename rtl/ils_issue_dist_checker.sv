// =============================================================================
// ils_issue_dist_checker.sv : Bound issue distribution and run-control assertions
// =============================================================================

// The reset both clears the shadow state and disables the properties.
/* verilator lint_off SYNCASYNCNET */
module ils_issue_dist_checker
  import ils_pkg::*;
#(
  parameter int unsigned LANES = 16
) (
  input logic                                      clk,
  input logic                                      rst_n,
  input logic                                      fetch_decode_valid,
  input fetch_entry_t                              fetch_decode_entry,
  input logic                                      decode_fetch_ready,
  // only the valid bit of the loop count is checked
  /* verilator lint_off UNUSEDSIGNAL */
  input loop_count_t                               issue_fetch_count,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                                      debug_issue_enable,
  input logic                                      debug_issue_flush,
  input logic                                      debug_issue_start,
  input logic                                      issue_debug_head_valid,
  input logic                                      issue_debug_issued,
  input logic                                      issue_debug_end,
  input logic                                      issue_debug_fault,
  input logic                                      issue_debug_busy,
  input logic         [SEM_N-1:0][SEM_COUNT_W-1:0] csr_issue_sem_count,
  input sem_update_t                               issue_csr_sem_take,
  input logic                                      issue_csr_issued,
  input stall_e                                    issue_csr_stall,
  input logic         [      1:0]                  issue_csr_cops,
  input dist_t                                     issue_lane_dist_x
);
  /* verilator lint_on SYNCASYNCNET */

  // ===========================================================================
  // Shadow landing model
  // ===========================================================================

  // Rebuilt from the distribution bus alone. A bundle seen there in cycle c
  // issued in c - 1, and a result of latency L lands at issue time + L.
  localparam int NEVER = -1024;
  localparam int C1_VEC_W = 2 * LAT_MAX;
  localparam int LATENCY_LS = int'(LAT_LS);

  int                   cycle_q;
  int                   vreg_land_q [VREG_N];
  fwd_e                 vreg_path_q [VREG_N];
  int                   acc_land_q  [     2] [ACC_N];
  int                   lofs_land_q;
  logic  [C1_VEC_W-1:0] c1_taken_q;

  int                   issue_time;
  dist_t                bus;

  assign issue_time = cycle_q - 1;
  assign bus        = issue_lane_dist_x;

  function automatic logic ls_reads_src(ls_func_e func);
    return func inside {LS_ST64, LS_ST32, LS_VMOV, LS_LOFSV};
  endfunction

  function automatic logic ls_writes_vreg(ls_func_e func);
    return func inside {LS_LD64, LS_LD32, LS_VMOV, LS_SPLAT};
  endfunction

  function automatic logic ls_memory(ls_func_e func);
    return func inside {LS_LD64, LS_LD32, LS_ST64, LS_ST32};
  endfunction

  function automatic logic cop_reads_c(cfunc_e func);
    return func inside {CF_MUL, CF_MAC, CF_ADD, CF_SUB};
  endfunction

  function automatic int cop_latency(int slot, cfunc_e func);
    return int'((slot == 0) ? LAT_CMAC : cfunc_latency(func));
  endfunction

  // read checks: an operand must have landed, and a landing in this very
  // cycle must be forwarded from its own path
  logic operand_early;
  logic forward_wrong;
  logic order_wrong;
  logic slot1_double;
  logic dst_twice;

  always_comb begin
    operand_early = 1'b0;
    forward_wrong = 1'b0;
    order_wrong   = 1'b0;
    slot1_double  = 1'b0;
    dst_twice     = 1'b0;

    if (bus.ls.valid && ls_reads_src(bus.ls.func)) begin
      if (vreg_land_q[bus.ls.src] > issue_time) begin
        operand_early = 1'b1;
      end
      if (bus.ls.src_fwd != ((vreg_land_q[bus.ls.src] == issue_time)
                              ? vreg_path_q[bus.ls.src] : FWD_RF)) begin
        forward_wrong = 1'b1;
      end
    end
    if (bus.ls.valid && ls_memory(bus.ls.func) && bus.ls.lofs_en) begin
      if (lofs_land_q > issue_time) begin
        operand_early = 1'b1;
      end
      if (bus.ls.lofs_fwd != (lofs_land_q == issue_time)) begin
        forward_wrong = 1'b1;
      end
    end

    for (int slot = 0; slot < 2; slot++) begin
      // modifiers and selects are not checked here
      /* verilator lint_off UNUSEDSIGNAL */
      dist_cop_t op;
      /* verilator lint_on UNUSEDSIGNAL */
      fwd_e      own;
      op  = bus.cop[slot];
      own = (slot == 0) ? FWD_C0 : FWD_C1;
      if (op.valid) begin
        if (op.a_acc) begin
          if (acc_land_q[slot][op.a[ACC_W-1:0]] > issue_time) begin
            operand_early = 1'b1;
          end
          if (op.a_fwd != ((acc_land_q[slot][op.a[ACC_W-1:0]] == issue_time) ? own : FWD_RF)) begin
            forward_wrong = 1'b1;
          end
        end else begin
          if (vreg_land_q[op.a] > issue_time) begin
            operand_early = 1'b1;
          end
          if (op.a_fwd != ((vreg_land_q[op.a] == issue_time) ? vreg_path_q[op.a] : FWD_RF)) begin
            forward_wrong = 1'b1;
          end
        end
        if (cop_reads_c(op.func)) begin
          if (vreg_land_q[op.c] > issue_time) begin
            operand_early = 1'b1;
          end
          if (op.c_fwd != ((vreg_land_q[op.c] == issue_time) ? vreg_path_q[op.c] : FWD_RF)) begin
            forward_wrong = 1'b1;
          end
        end
        if (op.acc_en) begin
          if (acc_land_q[slot][op.acc] > issue_time) begin
            operand_early = 1'b1;
          end
          if (op.acc_fwd != (acc_land_q[slot][op.acc] == issue_time)) begin
            forward_wrong = 1'b1;
          end
        end

        // write order against earlier bundles
        if (op.dst_acc) begin
          if (acc_land_q[slot][op.dst[ACC_W-1:0]] >= issue_time + cop_latency(slot, op.func)) begin
            order_wrong = 1'b1;
          end
        end else if (vreg_land_q[op.dst] >= issue_time + cop_latency(slot, op.func)) begin
          order_wrong = 1'b1;
        end
      end
    end

    if (bus.ls.valid && ls_writes_vreg(
        bus.ls.func
      ) && (vreg_land_q[bus.ls.dst] >= issue_time + LATENCY_LS)) begin
      order_wrong = 1'b1;
    end
    if ((bus.lofs.valid || (bus.ls.valid && (bus.ls.func == LS_LOFSV)))
        && (lofs_land_q >= issue_time + LATENCY_LS)) begin
      order_wrong = 1'b1;
    end

    // slot 1 result path
    if (bus.cop[1].valid && c1_taken_q[cop_latency(1, bus.cop[1].func)]) begin
      slot1_double = 1'b1;
    end

    // one destination per bundle
    if (bus.ls.valid && ls_writes_vreg(bus.ls.func)) begin
      for (int slot = 0; slot < 2; slot++) begin
        if (bus.cop[slot].valid && !bus.cop[slot].dst_acc
            && (bus.cop[slot].dst == bus.ls.dst)) begin
          dst_twice = 1'b1;
        end
      end
    end
    if (bus.cop[0].valid && !bus.cop[0].dst_acc && bus.cop[1].valid
        && !bus.cop[1].dst_acc && (bus.cop[0].dst == bus.cop[1].dst)) begin
      dst_twice = 1'b1;
    end
    if (bus.lofs.valid && bus.ls.valid && (bus.ls.func == LS_LOFSV)) begin
      dst_twice = 1'b1;
    end
  end

  // shadow update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q     <= 0;
      lofs_land_q <= NEVER;
      c1_taken_q  <= '0;
      for (int vreg = 0; vreg < VREG_N; vreg++) begin
        vreg_land_q[vreg] <= NEVER;
        vreg_path_q[vreg] <= FWD_RF;
      end
      for (int slot = 0; slot < 2; slot++) begin
        for (int acc = 0; acc < ACC_N; acc++) begin
          acc_land_q[slot][acc] <= NEVER;
        end
      end
    end else begin
      logic [C1_VEC_W-1:0] taken;
      cycle_q <= cycle_q + 1;

      if (bus.ls.valid && ls_writes_vreg(bus.ls.func)) begin
        vreg_land_q[bus.ls.dst] <= issue_time + LATENCY_LS;
        vreg_path_q[bus.ls.dst] <= FWD_LS;
      end
      if (debug_issue_start) begin
        lofs_land_q <= NEVER;
      end else if (bus.lofs.valid || (bus.ls.valid && (bus.ls.func == LS_LOFSV))) begin
        lofs_land_q <= issue_time + LATENCY_LS;
      end
      for (int slot = 0; slot < 2; slot++) begin
        if (bus.cop[slot].valid) begin
          if (bus.cop[slot].dst_acc) begin
            acc_land_q[slot][bus.cop[slot].dst[ACC_W-1:0]] <= issue_time +
              cop_latency(slot, bus.cop[slot].func);
          end else begin
            vreg_land_q[bus.cop[slot].dst] <= issue_time + cop_latency(slot, bus.cop[slot].func);
            vreg_path_q[bus.cop[slot].dst] <= (slot == 0) ? FWD_C0 : FWD_C1;
          end
        end
      end

      taken = c1_taken_q;
      if (bus.cop[1].valid) begin
        taken[cop_latency(1, bus.cop[1].func)] = 1'b1;
      end
      c1_taken_q <= taken >> 1;
    end
  end

  // ===========================================================================
  // Landing rules
  // ===========================================================================

  a_operand_landed :
  assert property (@(posedge clk) disable iff (!rst_n) !operand_early)
  else $error("issue: operand read before its write landed");

  a_forward_select :
  assert property (@(posedge clk) disable iff (!rst_n) !forward_wrong)
  else $error("issue: wrong forwarding select");

  a_write_order :
  assert property (@(posedge clk) disable iff (!rst_n) !order_wrong)
  else $error("issue: write lands at or before an earlier write to its register");

  a_slot1_path :
  assert property (@(posedge clk) disable iff (!rst_n) !slot1_double)
  else $error("issue: slot 1 result path booked twice");

  a_one_destination :
  assert property (@(posedge clk) disable iff (!rst_n) !dst_twice)
  else $error("issue: two slots write one destination");

  // ===========================================================================
  // Fetch handshake
  // ===========================================================================

  logic         fetch_waiting;
  logic         fetch_changed;
  fetch_entry_t fetch_entry_q;

  assign fetch_waiting = fetch_decode_valid && !decode_fetch_ready && !debug_issue_flush;
  assign fetch_changed = fetch_decode_entry != fetch_entry_q;

  always_ff @(posedge clk) begin
    fetch_entry_q <= fetch_decode_entry;
  end

  a_fetch_hold_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_waiting |=> debug_issue_flush || fetch_decode_valid)
  else $error("issue: fetch entry withdrawn while waiting");

  a_fetch_hold_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_waiting |=> debug_issue_flush || !fetch_changed)
  else $error("issue: fetch entry changed while waiting");

  a_flush_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) debug_issue_flush |-> !decode_fetch_ready)
  else $error("issue: entry accepted during flush");

  a_count_with_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_fetch_count.valid |-> issue_debug_issued)
  else $error("issue: loop count sent without an issue");

  // ===========================================================================
  // Run control
  // ===========================================================================

  logic stopped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped_q <= 1'b0;
    end else if (debug_issue_flush || debug_issue_start) begin
      stopped_q <= 1'b0;
    end else if (issue_debug_end || issue_debug_fault) begin
      stopped_q <= 1'b1;
    end
  end

  a_issue_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_debug_issued |-> debug_issue_enable && issue_debug_head_valid)
  else $error("issue: bundle issued without enable or head");

  a_fault_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_debug_fault |-> debug_issue_enable && issue_debug_head_valid && !issue_debug_issued)
  else $error("issue: fault taken outside an enabled head");

  a_end_issued :
  assert property (@(posedge clk) disable iff (!rst_n) issue_debug_end |-> issue_debug_issued)
  else $error("issue: END without an issue");

  a_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
    stopped_q && !debug_issue_flush && !debug_issue_start
    |-> !issue_debug_issued && !issue_debug_fault)
  else $error("issue: activity after END or fault");

  a_counters_agree :
  assert property (@(posedge clk) disable iff (!rst_n) issue_csr_issued == issue_debug_issued)
  else $error("issue: issued pulses disagree");

  a_stall_not_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_csr_issued |-> issue_csr_stall == STALL_NONE)
  else $error("issue: stall cause reported with an issue");

  a_take_with_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_csr_sem_take.valid |-> issue_debug_issued
      && csr_issue_sem_count[issue_csr_sem_take.sem] >= SEM_COUNT_W'(issue_csr_sem_take.count))
  else $error("issue: semaphore taken without an issue or below its count");

  // ===========================================================================
  // Distribution stage
  // ===========================================================================

  logic dist_any;

  assign dist_any = bus.ls.valid || bus.lofs.valid || bus.cop[0].valid || bus.cop[1].valid;

  a_dist_issued :
  assert property (@(posedge clk) disable iff (!rst_n) dist_any |-> $past(issue_csr_issued))
  else $error("issue: distribution without an issued bundle");

  a_dist_cops :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_csr_issued |=> 2'(bus.cop[0].valid) + 2'(bus.cop[1].valid) == $past(
    issue_csr_cops
  ))
  else $error("issue: compute operation count disagrees with the bus");

  a_lane_select :
  assert property (@(posedge clk) disable iff (!rst_n)
    bus.cop[1].valid && (bus.cop[1].func == CF_BCAST) |-> 32'(bus.cop[1].sel) < LANES)
  else $error("issue: broadcast lane outside the lanes");

  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) dist_any |-> issue_debug_busy)
  else $error("issue: not busy with operations on the bus");

endmodule

bind ils_issue ils_issue_dist_checker #(
  .LANES(LANES)
) u_issue_dist_checker (
  .clk                   (clk),
  .rst_n                 (rst_n),
  .fetch_decode_valid    (fetch_decode_valid),
  .fetch_decode_entry    (fetch_decode_entry),
  .decode_fetch_ready    (decode_fetch_ready),
  .issue_fetch_count     (issue_fetch_count),
  .debug_issue_enable    (debug_issue_enable),
  .debug_issue_flush     (debug_issue_flush),
  .debug_issue_start     (debug_issue_start),
  .issue_debug_head_valid(issue_debug_head_valid),
  .issue_debug_issued    (issue_debug_issued),
  .issue_debug_end       (issue_debug_end),
  .issue_debug_fault     (issue_debug_fault),
  .issue_debug_busy      (issue_debug_busy),
  .csr_issue_sem_count   (csr_issue_sem_count),
  .issue_csr_sem_take    (issue_csr_sem_take),
  .issue_csr_issued      (issue_csr_issued),
  .issue_csr_stall       (issue_csr_stall),
  .issue_csr_cops        (issue_csr_cops),
  .issue_lane_dist_x     (issue_lane_dist_x)
);
