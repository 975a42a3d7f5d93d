// =============================================================================
// ils_issue_checker.sv : Bound issue interlock tracker and properties
// =============================================================================

// The tracker and the properties in this file are also the checker of the
// issue interlock proof, so they stay within what the formal front end reads.
// The reset both clears the tracker and disables the properties.
/* verilator lint_off SYNCASYNCNET */
module ils_issue_checker
  import ils_pkg::*;
(
  input logic                    clk,
  input logic                    rst_n,
  input logic                    fetch_decode_valid,
  // only the address, bundle and loop-end advances are tracked
  /* verilator lint_off UNUSEDSIGNAL */
  input fetch_entry_t            fetch_decode_entry,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                    decode_fetch_ready,
  input logic                    debug_issue_flush,
  input logic                    issue_debug_head_valid,
  input logic         [PC_W-1:0] issue_debug_head_pc,
  input logic                    issue_debug_issued
);
  /* verilator lint_on SYNCASYNCNET */

  // ===========================================================================
  // Landing tracker
  // ===========================================================================

  // Every accepted fetch entry is queued here and decoded when it issues, from
  // the bundle encoding alone, with the latencies of the specification rather
  // than the package constants. The tracker shares nothing with the design's
  // scoreboard, and the proof in the formal harness uses exactly this logic.
  localparam int unsigned QUEUE_DEPTH = 3;
  localparam int unsigned QUEUE_COUNT_W = 2;
  localparam int unsigned REMAIN_W = 4;
  localparam int unsigned LATENCY_W = 5;

  localparam logic [LATENCY_W-1:0] SPEC_LAT_SCALAR = 5'd1;
  localparam logic [LATENCY_W-1:0] SPEC_LAT_LS = 5'd4;
  localparam logic [LATENCY_W-1:0] SPEC_LAT_CMAC = 5'd8;
  localparam logic [LATENCY_W-1:0] SPEC_LAT_SFU = 5'd10;
  localparam logic [LATENCY_W-1:0] SPEC_LAT_PERM_XCHG = 5'd4;
  localparam logic [LATENCY_W-1:0] SPEC_LAT_PERM_RED = 5'd14;

  localparam int unsigned VREG_READS = 5;
  localparam int unsigned ACC_READS = 2;
  localparam int unsigned SREG_READS = 5;
  localparam int unsigned AREG_READS = LOOP_LEVELS + 1;

  typedef logic [REMAIN_W-1:0] remain_t;

  typedef struct packed {
    logic [PC_W-1:0]            pc;
    bundle_t                    bundle;
    advance_t [LOOP_LEVELS-1:0] advance;
  } queued_t;

  // one register read or write of the issued bundle
  typedef struct packed {
    logic              valid;
    logic [VREG_W-1:0] index;
  } port_t;

  typedef struct packed {
    logic                 valid;
    logic [VREG_W-1:0]    index;
    logic                 acc;      // compute slot accumulator, not a vector register
    logic [LATENCY_W-1:0] latency;
  } write_t;

  // ---------------------------------------------------------------------------
  // Entry queue
  // ---------------------------------------------------------------------------

  queued_t [  QUEUE_DEPTH-1:0] queue_q;
  logic    [QUEUE_COUNT_W-1:0] queue_count_q;
  logic                        queue_push;
  logic                        queue_pop;
  logic                        queue_full;
  logic                        bundle_issued;
  queued_t                     head;
  queued_t                     arriving;

  assign queue_push       = fetch_decode_valid && decode_fetch_ready && !debug_issue_flush;
  assign bundle_issued    = issue_debug_issued && (queue_count_q != '0);
  assign queue_pop        = bundle_issued;
  assign queue_full       = queue_count_q == QUEUE_COUNT_W'(QUEUE_DEPTH);
  assign head             = queue_q[0];

  assign arriving.pc      = fetch_decode_entry.pc;
  assign arriving.bundle  = fetch_decode_entry.bundle;
  assign arriving.advance = fetch_decode_entry.advance;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
    end else if (debug_issue_flush) begin
      queue_count_q <= '0;
    end else if (queue_push != queue_pop) begin
      queue_count_q <= queue_push ? queue_count_q + 1'b1 : queue_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < QUEUE_DEPTH; index++) begin
      if (queue_push && (QUEUE_COUNT_W'(index) == queue_count_q - QUEUE_COUNT_W'(queue_pop))) begin
        queue_q[index] <= arriving;
      end else if (queue_pop && (index + 1 < QUEUE_DEPTH)) begin
        queue_q[index] <= queue_q[index+1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Decode of the issued bundle
  // ---------------------------------------------------------------------------

  // views of the issued slots, each read only in its own fields
  /* verilator lint_off UNUSEDSIGNAL */
  s_alu_t                                   sc_alu;
  s_seta_t                                  sc_seta;
  s_loop_t                                  sc_loop;
  l_mem_t                                   ls_mem;
  l_splat_t                                 ls_splat;
  l_move_t                                  ls_move;
  c_slot_t  [           1:0]                cop;

  port_t    [VREG_READS-1:0]                vreg_read;
  port_t    [           1:0][ACC_READS-1:0] acc_read;
  logic                                     lofs_read;
  port_t    [SREG_READS-1:0]                sreg_read;
  port_t    [AREG_READS-1:0]                areg_read;

  write_t                                   ls_write;
  /* verilator lint_on UNUSEDSIGNAL */
  write_t   [           1:0]                cop_write;
  logic                                     lofs_write_sc;
  logic                                     lofs_write_ls;
  port_t                                    sreg_write;
  port_t                                    areg_write_seta;
  logic     [    AREG_N-1:0]                areg_write_step;
  logic                                     opcode_defined;

  assign sc_alu   = s_alu_t'(head.bundle.sc);
  assign sc_seta  = s_seta_t'(head.bundle.sc);
  assign sc_loop  = s_loop_t'(head.bundle.sc);
  assign ls_mem   = l_mem_t'(head.bundle.ls);
  assign ls_splat = l_splat_t'(head.bundle.ls);
  assign ls_move  = l_move_t'(head.bundle.ls);
  assign cop[0]   = c_slot_t'(head.bundle.c0);
  assign cop[1]   = c_slot_t'(head.bundle.c1);

  always_comb begin
    vreg_read       = '0;
    acc_read        = '0;
    lofs_read       = 1'b0;
    sreg_read       = '0;
    areg_read       = '0;
    ls_write        = '0;
    cop_write       = '0;
    lofs_write_sc   = 1'b0;
    lofs_write_ls   = 1'b0;
    sreg_write      = '0;
    areg_write_seta = '0;
    areg_write_step = '0;
    opcode_defined  = 1'b1;

    // scalar and control slot
    case (sc_alu.op)
      S_NOP, S_SWAIT, S_SPOST, S_END: ;
      S_ALU: begin
        sreg_write   = '{valid: 1'b1, index: VREG_W'(sc_alu.rd)};
        sreg_read[0] = '{valid: 1'b1, index: VREG_W'(sc_alu.rs1)};
        sreg_read[1] = '{valid: 1'b1, index: VREG_W'(sc_alu.rs2)};
      end
      S_ADDI: begin
        sreg_write   = '{valid: 1'b1, index: VREG_W'(sc_alu.rd)};
        sreg_read[0] = '{valid: 1'b1, index: VREG_W'(sc_alu.rs1)};
      end
      S_MOVI: begin
        sreg_write = '{valid: 1'b1, index: VREG_W'(sc_alu.rd)};
      end
      // MOVHI keeps the low half of its destination
      S_MOVHI: begin
        sreg_write   = '{valid: 1'b1, index: VREG_W'(sc_alu.rd)};
        sreg_read[0] = '{valid: 1'b1, index: VREG_W'(sc_alu.rd)};
      end
      S_SETA: begin
        areg_write_seta = '{valid: 1'b1, index: VREG_W'(sc_seta.ar)};
        sreg_read[0]    = '{valid: sc_seta.from_sreg, index: VREG_W'(sc_seta.rs)};
      end
      S_LOOP: begin
        sreg_read[0] = '{valid: sc_loop.count_sreg, index: VREG_W'(sc_loop.count[SREG_W-1:0])};
      end
      S_LOFS: begin
        lofs_write_sc = 1'b1;
        sreg_read[0]  = '{valid: sc_seta.from_sreg, index: VREG_W'(sc_seta.rs)};
      end
      default:                        opcode_defined = 1'b0;
    endcase

    // load-store slot
    case (ls_mem.op)
      L_NOP:   ;
      L_LD64, L_LD32, L_ST64, L_ST32: begin
        if (ls_mem.op inside {L_LD64, L_LD32}) begin
          ls_write = '{valid: 1'b1, index: ls_mem.vreg, acc: 1'b0, latency: SPEC_LAT_LS};
        end else begin
          vreg_read[0] = '{valid: 1'b1, index: ls_mem.vreg};
        end
        areg_read[LOOP_LEVELS] = '{valid: 1'b1, index: VREG_W'(ls_mem.ar)};
        lofs_read              = ls_mem.lofs_en;
        if (ls_mem.mode != AMODE_OFFSET) begin
          areg_write_step[ls_mem.ar] = 1'b1;
        end
      end
      L_VMOV: begin
        ls_write     = '{valid: 1'b1, index: ls_move.vd, acc: 1'b0, latency: SPEC_LAT_LS};
        vreg_read[0] = '{valid: 1'b1, index: ls_move.vs};
      end
      L_SPLAT: begin
        ls_write     = '{valid: 1'b1, index: ls_splat.vd, acc: 1'b0, latency: SPEC_LAT_LS};
        sreg_read[2] = '{valid: 1'b1, index: VREG_W'(ls_splat.rs_hi)};
        sreg_read[3] = '{valid: 1'b1, index: VREG_W'(ls_splat.rs_lo)};
      end
      L_LOFSV: begin
        lofs_write_ls = 1'b1;
        vreg_read[0]  = '{valid: 1'b1, index: ls_move.vs};
      end
      default: opcode_defined = 1'b0;
    endcase

    // loop-end pointer advances
    for (int level = 0; level < LOOP_LEVELS; level++) begin
      if (head.advance[level].valid) begin
        areg_read[level] = '{valid: 1'b1, index: VREG_W'(head.advance[level].ar)};
        areg_write_step[head.advance[level].ar] = 1'b1;
      end
    end

    // compute slots, operations from 0x08 on only in slot 1
    for (int slot = 0; slot < 2; slot++) begin
      logic                 reads_a;
      logic                 reads_c;
      logic [LATENCY_W-1:0] latency;
      reads_a = 1'b1;
      reads_c = 1'b0;
      latency = '0;
      case (cop[slot].op)
        C_MUL, C_MAC, C_ADD, C_SUB: begin
          reads_c = 1'b1;
          latency = SPEC_LAT_CMAC;
        end
        C_MOV:                                 latency = SPEC_LAT_CMAC;
        C_RCP, C_RSQ, C_Q2F32, C_Q2F16, C_F2Q: latency = SPEC_LAT_SFU;
        C_BCAST, C_BFLY:                       latency = SPEC_LAT_PERM_XCHG;
        C_RED:                                 latency = SPEC_LAT_PERM_RED;
        default:                               reads_a = 1'b0;
      endcase
      if ((cop[slot].op != C_NOP) && ((latency == '0) || ((slot == 0) && (cop[slot].op >= C_RCP)))) begin
        opcode_defined = 1'b0;
      end

      if (reads_a) begin
        if (cop[slot].a_acc) begin
          acc_read[slot][0] = '{valid: 1'b1, index: VREG_W'(cop[slot].a[ACC_W-1:0])};
        end else begin
          vreg_read[1+2*slot] = '{valid: 1'b1, index: cop[slot].a};
        end
        cop_write[slot] = '{
          valid: 1'b1,
          index: cop[slot].dst_acc ? VREG_W'(cop[slot].dst[ACC_W-1:0]) : cop[slot].dst,
          acc: cop[slot].dst_acc,
          latency: latency
        };
      end
      if (reads_c) begin
        vreg_read[2+2*slot] = '{valid: 1'b1, index: cop[slot].c};
      end
      if ((cop[slot].op == C_MAC) && cop[slot].acc_en) begin
        acc_read[slot][1] = '{valid: 1'b1, index: VREG_W'(cop[slot].acc)};
      end
      // BCAST takes its lane from scalar register c[3:0] when sub[0] is set
      if ((cop[slot].op == C_BCAST) && cop[slot].sub[0]) begin
        sreg_read[4] = '{valid: 1'b1, index: VREG_W'(cop[slot].c[SREG_W-1:0])};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cycles until the newest write of each register lands
  // ---------------------------------------------------------------------------

  remain_t [VREG_N-1:0]            vreg_remain_q;
  remain_t [       1:0][ACC_N-1:0] acc_remain_q;
  remain_t                         lofs_remain_q;
  remain_t [SREG_N-1:0]            sreg_remain_q;
  remain_t [AREG_N-1:0]            areg_remain_q;

  function automatic remain_t remain_next(remain_t remain, logic written,
                                          logic [LATENCY_W-1:0] latency);
    if (written) begin
      return REMAIN_W'(latency - 1'b1);
    end
    return (remain == '0) ? '0 : remain - 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vreg_remain_q <= '0;
      acc_remain_q  <= '0;
      lofs_remain_q <= '0;
      sreg_remain_q <= '0;
      areg_remain_q <= '0;
    end else begin
      for (int vreg = 0; vreg < VREG_N; vreg++) begin
        logic                 written;
        logic [LATENCY_W-1:0] latency;
        written = 1'b0;
        latency = '0;
        if (ls_write.valid && (ls_write.index == VREG_W'(vreg))) begin
          written = 1'b1;
          latency = ls_write.latency;
        end
        for (int slot = 0; slot < 2; slot++) begin
          if (cop_write[slot].valid && !cop_write[slot].acc
              && (cop_write[slot].index == VREG_W'(vreg)) && (cop_write[slot].latency > latency)) begin
            written = 1'b1;
            latency = cop_write[slot].latency;
          end
        end
        vreg_remain_q[vreg] <= remain_next(vreg_remain_q[vreg], bundle_issued && written, latency);
      end

      for (int slot = 0; slot < 2; slot++) begin
        for (int acc = 0; acc < ACC_N; acc++) begin
          acc_remain_q[slot][acc] <= remain_next(
            acc_remain_q[slot][acc],
            bundle_issued && cop_write[slot].valid && cop_write[slot].acc
                && (cop_write[slot].index == VREG_W'(acc)),
            cop_write[slot].latency
          );
        end
      end

      lofs_remain_q <= remain_next(
        lofs_remain_q, bundle_issued && (lofs_write_sc || lofs_write_ls), SPEC_LAT_LS
      );

      for (int sreg = 0; sreg < SREG_N; sreg++) begin
        sreg_remain_q[sreg] <= remain_next(
          sreg_remain_q[sreg],
          bundle_issued && sreg_write.valid && (sreg_write.index == VREG_W'(sreg)),
          SPEC_LAT_SCALAR
        );
      end

      for (int areg = 0; areg < AREG_N; areg++) begin
        areg_remain_q[areg] <= remain_next(
          areg_remain_q[areg],
          bundle_issued && (areg_write_step[areg]
              || (areg_write_seta.valid && (areg_write_seta.index == VREG_W'(areg)))),
          SPEC_LAT_SCALAR
        );
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks at issue
  // ---------------------------------------------------------------------------

  logic read_in_flight;
  logic write_out_of_order;
  logic write_twice;

  always_comb begin
    read_in_flight     = 1'b0;
    write_out_of_order = 1'b0;
    write_twice        = 1'b0;

    // sources must have landed, a write exactly at its latency is forwarded
    for (int port = 0; port < VREG_READS; port++) begin
      if (vreg_read[port].valid && (vreg_remain_q[vreg_read[port].index] != '0)) begin
        read_in_flight = 1'b1;
      end
    end
    for (int slot = 0; slot < 2; slot++) begin
      for (int port = 0; port < ACC_READS; port++) begin
        if (acc_read[slot][port].valid
            && (acc_remain_q[slot][acc_read[slot][port].index[ACC_W-1:0]] != '0)) begin
          read_in_flight = 1'b1;
        end
      end
    end
    if (lofs_read && (lofs_remain_q != '0)) begin
      read_in_flight = 1'b1;
    end
    for (int port = 0; port < SREG_READS; port++) begin
      if (sreg_read[port].valid && (sreg_remain_q[sreg_read[port].index[SREG_W-1:0]] != '0)) begin
        read_in_flight = 1'b1;
      end
    end
    for (int port = 0; port < AREG_READS; port++) begin
      if (areg_read[port].valid && (areg_remain_q[areg_read[port].index[AREG_W-1:0]] != '0)) begin
        read_in_flight = 1'b1;
      end
    end

    // each write lands after the newest earlier write to its register
    if (ls_write.valid && (ls_write.latency <= LATENCY_W'(vreg_remain_q[ls_write.index]))) begin
      write_out_of_order = 1'b1;
    end
    for (int slot = 0; slot < 2; slot++) begin
      if (cop_write[slot].valid) begin
        if (cop_write[slot].acc) begin
          if (cop_write[slot].latency
              <= LATENCY_W'(acc_remain_q[slot][cop_write[slot].index[ACC_W-1:0]])) begin
            write_out_of_order = 1'b1;
          end
        end else if (cop_write[slot].latency <= LATENCY_W'(vreg_remain_q[cop_write[slot].index])) begin
          write_out_of_order = 1'b1;
        end
      end
    end
    if ((lofs_write_sc || lofs_write_ls) && (SPEC_LAT_LS <= LATENCY_W'(lofs_remain_q))) begin
      write_out_of_order = 1'b1;
    end
    if (sreg_write.valid
        && (SPEC_LAT_SCALAR <= LATENCY_W'(sreg_remain_q[sreg_write.index[SREG_W-1:0]]))) begin
      write_out_of_order = 1'b1;
    end
    for (int areg = 0; areg < AREG_N; areg++) begin
      if ((areg_write_step[areg]
           || (areg_write_seta.valid && (areg_write_seta.index == VREG_W'(areg))))
          && (SPEC_LAT_SCALAR <= LATENCY_W'(areg_remain_q[areg]))) begin
        write_out_of_order = 1'b1;
      end
    end

    // two writes of one bundle to one register
    if (ls_write.valid) begin
      for (int slot = 0; slot < 2; slot++) begin
        if (cop_write[slot].valid && !cop_write[slot].acc
            && (cop_write[slot].index == ls_write.index)) begin
          write_twice = 1'b1;
        end
      end
    end
    if (cop_write[0].valid && !cop_write[0].acc && cop_write[1].valid && !cop_write[1].acc
        && (cop_write[0].index == cop_write[1].index)) begin
      write_twice = 1'b1;
    end
    if (lofs_write_sc && lofs_write_ls) begin
      write_twice = 1'b1;
    end
    if (areg_write_seta.valid && areg_write_step[areg_write_seta.index[AREG_W-1:0]]) begin
      write_twice = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Reads at the forwarding point
  // ---------------------------------------------------------------------------

  logic [VREG_N-1:0]            vreg_landing_q;
  logic [       1:0][ACC_N-1:0] acc_landing_q;
  logic                         lofs_landing_q;
  logic                         vreg_read_landing;
  logic                         acc_read_landing;
  logic                         lofs_read_landing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vreg_landing_q <= '0;
      acc_landing_q  <= '0;
      lofs_landing_q <= 1'b0;
    end else begin
      for (int vreg = 0; vreg < VREG_N; vreg++) begin
        vreg_landing_q[vreg] <= vreg_remain_q[vreg] == REMAIN_W'(1);
      end
      for (int slot = 0; slot < 2; slot++) begin
        for (int acc = 0; acc < ACC_N; acc++) begin
          acc_landing_q[slot][acc] <= acc_remain_q[slot][acc] == REMAIN_W'(1);
        end
      end
      lofs_landing_q <= lofs_remain_q == REMAIN_W'(1);
    end
  end

  always_comb begin
    vreg_read_landing = 1'b0;
    acc_read_landing  = 1'b0;
    for (int port = 0; port < VREG_READS; port++) begin
      if (vreg_read[port].valid && vreg_landing_q[vreg_read[port].index]) begin
        vreg_read_landing = 1'b1;
      end
    end
    for (int slot = 0; slot < 2; slot++) begin
      for (int port = 0; port < ACC_READS; port++) begin
        if (acc_read[slot][port].valid && acc_landing_q[slot][acc_read[slot][port].index[ACC_W-1:0]]) begin
          acc_read_landing = 1'b1;
        end
      end
    end
    lofs_read_landing = lofs_read && lofs_landing_q;
  end

  // Single-expression properties, so that the formal front end takes them too.
  a_issue_tracked :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(issue_debug_issued && (queue_count_q == '0)))
  else $error("issue: bundle issued that fetch never delivered");

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) !(queue_push && queue_full && !queue_pop))
  else $error("issue: more entries held than the tracker queue");

  a_head_pc :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(issue_debug_head_valid && ((queue_count_q == '0) || (issue_debug_head_pc != head.pc))))
  else $error("issue: head program counter differs from the oldest delivered entry");

  a_issue_defined :
  assert property (@(posedge clk) disable iff (!rst_n) !(bundle_issued && !opcode_defined))
  else $error("issue: bundle with an undefined opcode issued");

  a_operand_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) !(bundle_issued && read_in_flight))
  else $error("issue: bundle issued while a source it reads is in flight");

  a_write_landing :
  assert property (@(posedge clk) disable iff (!rst_n) !(bundle_issued && write_out_of_order))
  else $error("issue: write lands at or before an earlier write to its register");

  a_write_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(bundle_issued && write_twice))
  else $error("issue: two writes of one bundle to one register");

  c_vreg_forwarded :
  cover property (@(posedge clk) disable iff (!rst_n) bundle_issued && vreg_read_landing);

  c_acc_forwarded :
  cover property (@(posedge clk) disable iff (!rst_n) bundle_issued && acc_read_landing);

  c_lofs_forwarded :
  cover property (@(posedge clk) disable iff (!rst_n) bundle_issued && lofs_read_landing);

endmodule

// The proof harness instantiates the checker itself, so the bind stays out of
// the formal build.
`ifndef FORMAL
bind ils_issue ils_issue_checker u_issue_checker (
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
`endif
