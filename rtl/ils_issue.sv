// =============================================================================
// ils_issue.sv : Decode, issue and distribution to the lanes
// =============================================================================

module ils_issue
  import ils_pkg::*;
  import ils_issue_pkg::*;
#(
  parameter int unsigned LANES = 16
) (
  input logic clk,
  input logic rst_n,

  // fetch
  input  logic         fetch_decode_valid,
  input  fetch_entry_t fetch_decode_entry,
  output logic         decode_fetch_ready,
  output loop_count_t  issue_fetch_count,

  // run control
  input  logic              debug_issue_enable,
  input  logic              debug_issue_flush,
  input  logic              debug_issue_start,
  output logic              issue_debug_head_valid,
  output logic   [PC_W-1:0] issue_debug_head_pc,
  output logic              issue_debug_head_fetched,
  output logic              issue_debug_issued,
  output logic              issue_debug_end,
  output logic              issue_debug_fault,
  output fault_e            issue_debug_fault_cause,
  output logic   [PC_W-1:0] issue_debug_fault_pc,
  output logic              issue_debug_busy,

  // memory arbiter, semaphores and counters
  input  logic                                     arb_issue_withhold,
  input  logic        [SEM_N-1:0][SEM_COUNT_W-1:0] csr_issue_sem_count,
  output sem_update_t                              issue_csr_sem_take,
  output sem_update_t                              issue_csr_sem_post,
  output logic                                     issue_csr_issued,
  output stall_e                                   issue_csr_stall,
  output logic        [      1:0]                  issue_csr_cops,

  // lanes
  output dist_t issue_lane_dist_x
);

  // ===========================================================================
  // Decode stage
  // ===========================================================================

  logic          entry_valid_d;
  fetch_entry_t  entry_d;
  issue_bundle_t decode_issue_bundle_d;
  logic          bundle_valid_i;
  issue_bundle_t bundle_i;
  logic          fire_i;
  logic          decode_load;
  logic          issue_load;

  assign decode_fetch_ready = !debug_issue_flush && (!entry_valid_d || !bundle_valid_i || fire_i);
  assign decode_load        = fetch_decode_valid && decode_fetch_ready;
  assign issue_load         = entry_valid_d && (!bundle_valid_i || fire_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_d <= 1'b0;
    end else if (debug_issue_flush) begin
      entry_valid_d <= 1'b0;
    end else if (decode_fetch_ready) begin
      entry_valid_d <= fetch_decode_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (decode_load) begin
      entry_d <= fetch_decode_entry;
    end
  end

  ils_decode #(
    .LANES(LANES)
  ) u_decode (
    .issue_decode_entry_d (entry_d),
    .decode_issue_bundle_d(decode_issue_bundle_d)
  );

  // ===========================================================================
  // Issue stage
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bundle_valid_i <= 1'b0;
    end else if (debug_issue_flush) begin
      bundle_valid_i <= 1'b0;
    end else if (!bundle_valid_i || fire_i) begin
      bundle_valid_i <= entry_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_load) begin
      bundle_i <= decode_issue_bundle_d;
    end
  end

  // ===========================================================================
  // Units
  // ===========================================================================

  logic                  sb_issue_operand_stall_i;
  logic                  sb_issue_order_stall_i;
  fwd_e                  sb_issue_src_fwd_i;
  logic                  sb_issue_lofs_fwd_i;
  fwd_e [           1:0] sb_issue_a_fwd_i;
  fwd_e [           1:0] sb_issue_c_fwd_i;
  logic [           1:0] sb_issue_acc_fwd_i;
  logic                  sb_issue_busy;
  logic [   VDATA_W-1:0] scalar_issue_splat_i;
  logic [LANE_IDX_W-1:0] scalar_issue_lane_i;
  logic [    ADDR_W-1:0] scalar_issue_value_i;
  logic                  scalar_issue_count_zero_i;
  logic [    ADDR_W-1:0] agu_issue_addr_i;
  logic [    ADDR_W-1:0] seta_value_i;

  ils_scoreboard u_scoreboard (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .issue_sb_clear_i        (debug_issue_start),
    .issue_sb_fire_i         (fire_i),
    .issue_sb_hazard_i       (bundle_i.hazard),
    .issue_sb_src_read_i     (bundle_i.ls.src_read),
    .issue_sb_src_i          (bundle_i.ls.src),
    .issue_sb_operand_i      ({bundle_i.cop[1].operand, bundle_i.cop[0].operand}),
    .sb_issue_operand_stall_i(sb_issue_operand_stall_i),
    .sb_issue_order_stall_i  (sb_issue_order_stall_i),
    .sb_issue_src_fwd_i      (sb_issue_src_fwd_i),
    .sb_issue_lofs_fwd_i     (sb_issue_lofs_fwd_i),
    .sb_issue_a_fwd_i        (sb_issue_a_fwd_i),
    .sb_issue_c_fwd_i        (sb_issue_c_fwd_i),
    .sb_issue_acc_fwd_i      (sb_issue_acc_fwd_i),
    .sb_issue_busy           (sb_issue_busy)
  );

  ils_scalar u_scalar (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .issue_scalar_clear_i     (debug_issue_start),
    .issue_scalar_fire_i      (fire_i),
    .issue_scalar_op_i        (bundle_i.sc.alu),
    .issue_scalar_splat_hi_i  (bundle_i.ls.rs_hi),
    .issue_scalar_splat_lo_i  (bundle_i.ls.rs_lo),
    .issue_scalar_lane_reg_i  (bundle_i.cop[1].ctrl.c[SREG_W-1:0]),
    .scalar_issue_splat_i     (scalar_issue_splat_i),
    .scalar_issue_lane_i      (scalar_issue_lane_i),
    .scalar_issue_value_i     (scalar_issue_value_i),
    .scalar_issue_count_zero_i(scalar_issue_count_zero_i)
  );

  assign seta_value_i = bundle_i.sc.from_sreg ? scalar_issue_value_i : bundle_i.sc.value;

  // Loop-end advances of a register-count setup apply for a zero count only.
  // The register select never depends on the count, so the address register
  // read starts at the clock edge. A unit without its advance writes nothing.
  ring_dec_t [RING_UNITS-1:0] ring_i;
  logic                       counted_i;

  assign counted_i = bundle_i.loop_count_wait && !scalar_issue_count_zero_i;

  always_comb begin
    for (int unsigned unit = 0; unit < RING_UNITS; unit++) begin
      ring_i[unit]    = counted_i ? bundle_i.ring_counted[unit] : bundle_i.ring[unit];
      ring_i[unit].ar = bundle_i.ring[unit].ar;
    end
  end

  ils_agu u_agu (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .issue_agu_clear_i     (debug_issue_start),
    .issue_agu_fire_i      (fire_i),
    .issue_agu_ring_i      (ring_i),
    .issue_agu_imm_i       (bundle_i.ls.imm),
    .issue_agu_offset_i    (bundle_i.ls.offset),
    .issue_agu_seta_i      (bundle_i.sc.seta),
    .issue_agu_seta_ar_i   (bundle_i.sc.seta_ar),
    .issue_agu_seta_field_i(bundle_i.sc.seta_field),
    .issue_agu_seta_value_i(seta_value_i),
    .agu_issue_addr_i      (agu_issue_addr_i)
  );

  // ===========================================================================
  // Issue decision
  // ===========================================================================

  logic                             stopped_q;
  logic                             head_i;
  logic                             enabled_i;
  logic                             fault_i;
  logic                             stall_memory_i;
  logic                             stall_semaphore_i;
  logic                             stall_i;

  logic                             stall_hazard_i;
  logic        [   SEM_COUNT_W-1:0] sem_count_i;
  logic                             sem_short_i;
  logic                             sem_behind_i;

  // Posts in flight
  sem_update_t [SEM_POST_DELAY-1:0] post_q;
  logic        [         SEM_N-1:0] post_pending_i;

  always_comb begin
    post_pending_i = '0;
    for (int unsigned stage = 0; stage < SEM_POST_DELAY; stage++) begin
      if (post_q[stage].valid) begin
        post_pending_i[post_q[stage].sem] = 1'b1;
      end
    end
  end

  assign head_i            = bundle_valid_i && !stopped_q;
  assign enabled_i         = debug_issue_enable && !debug_issue_flush && !stopped_q;
  assign fault_i           = bundle_i.fault != FAULT_NONE;
  assign sem_count_i       = csr_issue_sem_count[bundle_i.sc.sem];
  assign stall_hazard_i    = sb_issue_operand_stall_i || sb_issue_order_stall_i;
  assign stall_memory_i    = arb_issue_withhold && bundle_i.mem;

  // A wait also stalls behind an earlier post to its semaphore that has not
  // taken effect, so core updates of one semaphore apply in program order.
  assign sem_short_i       = sem_count_i < SEM_COUNT_W'(bundle_i.sc.sem_count);
  assign sem_behind_i      = (|bundle_i.sc.sem_count) && post_pending_i[bundle_i.sc.sem];
  assign stall_semaphore_i = bundle_i.sc.swait && (sem_short_i || sem_behind_i);
  assign stall_i           = stall_hazard_i || stall_memory_i || stall_semaphore_i;

  assign fire_i            = head_i && enabled_i && !fault_i && !stall_i;

  always_comb begin
    if (!enabled_i) begin
      issue_csr_stall = STALL_NONE;
    end else if (!head_i) begin
      issue_csr_stall = STALL_EMPTY;
    end else if (fault_i) begin
      issue_csr_stall = STALL_NONE;
    end else if (sb_issue_operand_stall_i) begin
      issue_csr_stall = STALL_OPERAND;
    end else if (sb_issue_order_stall_i) begin
      issue_csr_stall = STALL_ORDER;
    end else if (stall_memory_i) begin
      issue_csr_stall = STALL_MEMORY;
    end else if (stall_semaphore_i) begin
      issue_csr_stall = STALL_SEMAPHORE;
    end else begin
      issue_csr_stall = STALL_NONE;
    end
  end

  // After an issued END or a taken fault nothing issues until the flush.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped_q <= 1'b0;
    end else if (debug_issue_flush || debug_issue_start) begin
      stopped_q <= 1'b0;
    end else if ((fire_i && bundle_i.end_live) || issue_debug_fault) begin
      stopped_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Run control and counters
  // ===========================================================================

  assign issue_debug_head_valid   = head_i;
  assign issue_debug_head_pc      = bundle_i.pc;
  assign issue_debug_head_fetched = bundle_i.fetched;
  assign issue_debug_issued       = fire_i;
  assign issue_debug_end          = fire_i && bundle_i.end_live;
  assign issue_debug_fault        = head_i && enabled_i && fault_i;
  assign issue_debug_fault_cause  = bundle_i.fault;
  assign issue_debug_fault_pc     = bundle_i.pc;
  assign issue_debug_busy         = sb_issue_busy;

  assign issue_csr_issued         = fire_i;
  assign issue_csr_cops           = fire_i ? bundle_i.cops : 2'd0;

  assign issue_fetch_count.valid  = fire_i && bundle_i.loop_count_wait;
  assign issue_fetch_count.count  = scalar_issue_value_i;
  assign issue_fetch_count.zero   = scalar_issue_count_zero_i;

  // ===========================================================================
  // Semaphores
  // ===========================================================================

  assign issue_csr_sem_take.valid = fire_i && bundle_i.sc.swait && (|bundle_i.sc.sem_count);
  assign issue_csr_sem_take.sem   = bundle_i.sc.sem;
  assign issue_csr_sem_take.count = bundle_i.sc.sem_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_q <= '0;
    end else begin
      post_q[0].valid <= fire_i && bundle_i.sc.spost && (|bundle_i.sc.sem_count);
      post_q[0].sem   <= bundle_i.sc.sem;
      post_q[0].count <= bundle_i.sc.sem_count;
      for (int unsigned stage = 1; stage < SEM_POST_DELAY; stage++) begin
        post_q[stage] <= post_q[stage-1];
      end
    end
  end

  assign issue_csr_sem_post = post_q[SEM_POST_DELAY-1];

  // ===========================================================================
  // Distribution stage
  // ===========================================================================

  localparam logic [LANE_IDX_W-1:0] LANE_MASK = LANE_IDX_W'(LANES - 1);

  dist_t dist_i;

  always_comb begin
    dist_i.ls.valid    = bundle_i.ls.valid;
    dist_i.ls.func     = bundle_i.ls.func;
    dist_i.ls.dst      = bundle_i.ls.dst;
    dist_i.ls.src      = bundle_i.ls.src;
    dist_i.ls.src_fwd  = sb_issue_src_fwd_i;
    dist_i.ls.addr     = bundle_i.ls.mem ? agu_issue_addr_i : '0;
    dist_i.ls.lofs_en  = bundle_i.ls.lofs_en;
    dist_i.ls.lofs_fwd = sb_issue_lofs_fwd_i;
    dist_i.ls.splat    = bundle_i.ls.splat ? scalar_issue_splat_i : '0;

    dist_i.lofs.valid  = bundle_i.sc.lofs;
    dist_i.lofs.value  = seta_value_i;

    for (int slot = 0; slot < 2; slot++) begin
      dist_i.cop[slot]         = bundle_i.cop[slot].ctrl;
      dist_i.cop[slot].a_fwd   = sb_issue_a_fwd_i[slot];
      dist_i.cop[slot].c_fwd   = sb_issue_c_fwd_i[slot];
      dist_i.cop[slot].acc_fwd = sb_issue_acc_fwd_i[slot];
      if (bundle_i.cop[slot].sel_sreg) begin
        dist_i.cop[slot].sel = scalar_issue_lane_i & LANE_MASK;
      end
    end
  end

  logic  [3:0] dist_valid_x;
  dist_t       dist_payload_x;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dist_valid_x <= '0;
    end else begin
      dist_valid_x[0] <= fire_i && dist_i.ls.valid;
      dist_valid_x[1] <= fire_i && dist_i.lofs.valid;
      dist_valid_x[2] <= fire_i && dist_i.cop[0].valid;
      dist_valid_x[3] <= fire_i && dist_i.cop[1].valid;
    end
  end

  // The payload loads with any bundle at the head, issued or not, so the
  // stall decision stays off its enable. The valid bits mark an issue.
  always_ff @(posedge clk) begin
    if (head_i) begin
      dist_payload_x <= dist_i;
    end
  end

  always_comb begin
    issue_lane_dist_x              = dist_payload_x;
    issue_lane_dist_x.ls.valid     = dist_valid_x[0];
    issue_lane_dist_x.lofs.valid   = dist_valid_x[1];
    issue_lane_dist_x.cop[0].valid = dist_valid_x[2];
    issue_lane_dist_x.cop[1].valid = dist_valid_x[3];
  end

endmodule
