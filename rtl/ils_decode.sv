// =============================================================================
// ils_decode.sv : Bundle decode and legality check
// =============================================================================

module ils_decode
  import ils_pkg::*;
  import ils_issue_pkg::*;
#(
  parameter int unsigned LANES = 16
) (
  input  fetch_entry_t  issue_decode_entry_d,
  output issue_bundle_t decode_issue_bundle_d
);

  localparam int unsigned LANE_LOG2 = $clog2(LANES);
  localparam logic [LANE_IDX_W-1:0] LANE_MASK = LANE_IDX_W'(LANES - 1);
  localparam int unsigned ADDI_IMM_W = 15;

  bundle_t bundle;

  assign bundle = issue_decode_entry_d.bundle;

  // ===========================================================================
  // Scalar and control slot
  // ===========================================================================

  // Each view of the slot word reads only its own fields.
  /* verilator lint_off UNUSEDSIGNAL */
  s_alu_t  sc_alu;
  s_movi_t sc_movi;
  s_seta_t sc_seta;
  s_loop_t sc_loop;
  s_sem_t  sc_sem;
  /* verilator lint_on UNUSEDSIGNAL */
  sc_dec_t sc_dec;
  logic    sc_illegal;

  assign sc_alu  = s_alu_t'(bundle.sc);
  assign sc_movi = s_movi_t'(bundle.sc);
  assign sc_seta = s_seta_t'(bundle.sc);
  assign sc_loop = s_loop_t'(bundle.sc);
  assign sc_sem  = s_sem_t'(bundle.sc);

  always_comb begin
    sc_dec              = '0;
    sc_illegal          = 1'b0;
    sc_dec.alu.rd       = sc_alu.rd;
    sc_dec.alu.rs1      = sc_alu.rs1;
    sc_dec.alu.alu_func = sc_alu.func;
    sc_dec.seta_ar      = sc_seta.ar;
    sc_dec.seta_field   = sc_seta.field;
    sc_dec.from_sreg    = sc_seta.from_sreg;
    sc_dec.value        = sc_seta.imm;
    sc_dec.sem          = sc_sem.sem;
    sc_dec.sem_count    = sc_sem.count;

    case (sc_alu.op)
      S_NOP: begin
        sc_illegal = |bundle.sc;
      end

      S_ALU: begin
        sc_dec.alu.sreg_we = 1'b1;
        sc_dec.alu.func    = SC_ALU;
        sc_dec.alu.rs2     = sc_alu.rs2;
        sc_illegal         = (|sc_alu.zero) || (sc_alu.func > ALU_MAX);
      end

      // unused bits [18:15]
      S_ADDI: begin
        sc_dec.alu.sreg_we = 1'b1;
        sc_dec.alu.func = SC_ADDI;
        sc_dec.alu.imm = {
          {(SDATA_W - ADDI_IMM_W) {bundle.sc[ADDI_IMM_W-1]}}, bundle.sc[ADDI_IMM_W-1:0]
        };
        sc_illegal = |bundle.sc[SREG_W+ADDI_IMM_W-1:ADDI_IMM_W];
      end

      S_MOVI: begin
        sc_dec.alu.sreg_we = 1'b1;
        sc_dec.alu.func    = SC_MOVI;
        sc_dec.alu.imm     = {{(SDATA_W - 16) {sc_movi.imm[15]}}, sc_movi.imm};
        sc_illegal         = |sc_movi.zero;
      end

      S_MOVHI: begin
        sc_dec.alu.sreg_we = 1'b1;
        sc_dec.alu.func    = SC_MOVHI;
        sc_dec.alu.rs1     = sc_movi.rd;
        sc_dec.alu.imm     = {sc_movi.imm, 16'h0000};
        sc_illegal         = |sc_movi.zero;
      end

      S_SETA: begin
        sc_dec.seta = 1'b1;
        sc_dec.alu.rs2 = sc_seta.rs;
        sc_illegal  = sc_seta.zero
                   || (sc_seta.from_sreg && (|sc_seta.imm))
                   || (!sc_seta.from_sreg && (|sc_seta.rs));
      end

      S_LOFS: begin
        sc_dec.lofs = 1'b1;
        sc_dec.alu.rs2 = sc_seta.rs;
        sc_illegal  = sc_seta.zero
                   || (|sc_seta.ar)
                   || (sc_seta.field != AFIELD_PTR)
                   || (sc_seta.from_sreg && (|sc_seta.imm))
                   || (!sc_seta.from_sreg && (|sc_seta.rs));
      end

      S_LOOP: begin
        sc_dec.alu.rs2 = sc_loop.count[SREG_W-1:0];
        sc_illegal = sc_loop.zero
                  || (sc_loop.count_sreg && (|sc_loop.count[9:SREG_W]))
                  || (!sc_loop.ar_en && (|sc_loop.ar));
      end

      S_SWAIT: begin
        sc_dec.swait = 1'b1;
        sc_illegal   = |sc_sem.zero;
      end

      S_SPOST: begin
        sc_dec.spost = 1'b1;
        sc_illegal   = |sc_sem.zero;
      end

      S_END: begin
        sc_illegal = |bundle.sc[26:0];
      end

      default: begin
        sc_illegal = 1'b1;
      end
    endcase
  end

  // ===========================================================================
  // Load-store slot
  // ===========================================================================

  // Each view of the slot word reads only its own fields.
  /* verilator lint_off UNUSEDSIGNAL */
  l_mem_t   ls_mem;
  l_move_t  ls_move;
  l_splat_t ls_splat;
  /* verilator lint_on UNUSEDSIGNAL */
  ls_dec_t  ls_dec;
  logic     ls_illegal;
  logic     ls_vreg_write;
  logic     ls_lofs_write;
  logic     ls_store;
  logic     ls_post;

  assign ls_mem   = l_mem_t'(bundle.ls);
  assign ls_move  = l_move_t'(bundle.ls);
  assign ls_splat = l_splat_t'(bundle.ls);

  always_comb begin
    ls_dec        = '0;
    ls_illegal    = 1'b0;
    ls_vreg_write = 1'b0;
    ls_lofs_write = 1'b0;
    ls_store      = 1'b0;
    ls_dec.ar     = ls_mem.ar;
    ls_dec.imm    = ls_mem.imm;
    ls_dec.rs_hi  = ls_splat.rs_hi;
    ls_dec.rs_lo  = ls_splat.rs_lo;

    case (ls_mem.op)
      L_NOP: begin
        ls_illegal = |bundle.ls;
      end

      L_LD64, L_LD32, L_ST64, L_ST32: begin
        ls_dec.valid   = 1'b1;
        ls_dec.mem     = 1'b1;
        ls_dec.offset  = ls_mem.mode == AMODE_OFFSET;
        ls_dec.lofs_en = ls_mem.lofs_en;
        ls_store       = (ls_mem.op == L_ST64) || (ls_mem.op == L_ST32);
        if (ls_store) begin
          ls_dec.src      = ls_mem.vreg;
          ls_dec.src_read = 1'b1;
        end else begin
          ls_dec.dst    = ls_mem.vreg;
          ls_vreg_write = 1'b1;
        end
        ls_illegal = ls_mem.zero
                  || (&ls_mem.mode)
                  || ((ls_mem.mode == AMODE_POSTSTEP) && (|ls_mem.imm));
      end

      L_VMOV: begin
        ls_dec.valid    = 1'b1;
        ls_dec.dst      = ls_move.vd;
        ls_dec.src      = ls_move.vs;
        ls_dec.src_read = 1'b1;
        ls_vreg_write   = 1'b1;
        ls_illegal      = |ls_move.zero;
      end

      L_SPLAT: begin
        ls_dec.valid  = 1'b1;
        ls_dec.splat  = 1'b1;
        ls_dec.dst    = ls_splat.vd;
        ls_vreg_write = 1'b1;
        ls_illegal    = |ls_splat.zero;
      end

      L_LOFSV: begin
        ls_dec.valid    = 1'b1;
        ls_dec.src      = ls_move.vs;
        ls_dec.src_read = 1'b1;
        ls_lofs_write   = 1'b1;
        ls_illegal      = (|ls_move.vd) || (|ls_move.zero);
      end

      default: begin
        ls_illegal = 1'b1;
      end
    endcase

    case (ls_mem.op)
      L_LD32:  ls_dec.func = LS_LD32;
      L_ST64:  ls_dec.func = LS_ST64;
      L_ST32:  ls_dec.func = LS_ST32;
      L_VMOV:  ls_dec.func = LS_VMOV;
      L_SPLAT: ls_dec.func = LS_SPLAT;
      L_LOFSV: ls_dec.func = LS_LOFSV;
      default: ls_dec.func = LS_LD64;
    endcase
  end

  assign ls_post = ls_dec.mem && !ls_dec.offset;

  // ===========================================================================
  // Compute slots
  // ===========================================================================

  c_slot_t     [1:0] cop_word;
  cop_dec_t    [1:0] cop_dec;
  logic        [1:0] cop_illegal;
  logic        [1:0] cop_vreg_write;
  int unsigned       c1_latency;

  assign cop_word[0] = c_slot_t'(bundle.c0);
  assign cop_word[1] = c_slot_t'(bundle.c1);

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      logic       use_c_reg;
      logic       use_c_lane;
      logic       use_acc;
      logic       use_modifiers;
      logic [2:0] sub_used;
      logic       fmt_fixed;
      logic       fmt_value;
      logic       slot1_only;

      use_c_reg                  = 1'b0;
      use_c_lane                 = 1'b0;
      use_acc                    = 1'b0;
      use_modifiers              = 1'b0;
      sub_used                   = 3'b000;
      fmt_fixed                  = 1'b0;
      fmt_value                  = 1'b0;
      slot1_only                 = 1'b0;

      cop_dec[slot]              = '0;
      cop_illegal[slot]          = 1'b0;
      cop_dec[slot].ctrl.valid   = cop_word[slot].op != C_NOP;
      cop_dec[slot].ctrl.fmt     = cop_word[slot].fmt;
      cop_dec[slot].ctrl.dst_acc = cop_word[slot].dst_acc;
      cop_dec[slot].ctrl.dst     = cop_word[slot].dst;
      cop_dec[slot].ctrl.a_acc   = cop_word[slot].a_acc;
      cop_dec[slot].ctrl.a       = cop_word[slot].a;
      cop_dec[slot].ctrl.c       = cop_word[slot].c;
      cop_dec[slot].ctrl.acc_en  = cop_word[slot].acc_en;
      cop_dec[slot].ctrl.acc     = cop_word[slot].acc;
      cop_dec[slot].ctrl.conj_a  = cop_word[slot].conj_a;
      cop_dec[slot].ctrl.conj_c  = cop_word[slot].conj_c;
      cop_dec[slot].ctrl.neg     = cop_word[slot].neg;

      case (cop_word[slot].op)
        C_NOP: begin
          cop_illegal[slot] = |cop_word[slot];
        end

        C_MUL, C_ADD, C_SUB: begin
          use_c_reg     = 1'b1;
          use_modifiers = 1'b1;
        end

        C_MAC: begin
          use_c_reg     = 1'b1;
          use_acc       = 1'b1;
          use_modifiers = 1'b1;
        end

        C_MOV: begin
          fmt_fixed = 1'b1;
        end

        C_RCP, C_RSQ, C_F2Q, C_RED: begin
          slot1_only = 1'b1;
        end

        C_Q2F32: begin
          slot1_only = 1'b1;
          fmt_fixed  = 1'b1;
          sub_used   = 3'b001;
        end

        C_Q2F16: begin
          slot1_only = 1'b1;
          fmt_fixed  = 1'b1;
          fmt_value  = 1'b1;
        end

        C_BCAST: begin
          slot1_only = 1'b1;
          fmt_fixed  = 1'b1;
          use_c_lane = 1'b1;
          sub_used   = 3'b001;
        end

        C_BFLY: begin
          slot1_only = 1'b1;
          fmt_fixed  = 1'b1;
          sub_used   = 3'b111;
        end

        default: begin
          cop_illegal[slot] = 1'b1;
        end
      endcase

      case (cop_word[slot].op)
        C_MAC:   cop_dec[slot].ctrl.func = CF_MAC;
        C_ADD:   cop_dec[slot].ctrl.func = CF_ADD;
        C_SUB:   cop_dec[slot].ctrl.func = CF_SUB;
        C_MOV:   cop_dec[slot].ctrl.func = CF_MOV;
        C_RCP:   cop_dec[slot].ctrl.func = CF_RCP;
        C_RSQ:   cop_dec[slot].ctrl.func = CF_RSQ;
        C_Q2F32: cop_dec[slot].ctrl.func = CF_Q2F32;
        C_Q2F16: cop_dec[slot].ctrl.func = CF_Q2F16;
        C_F2Q:   cop_dec[slot].ctrl.func = CF_F2Q;
        C_BCAST: cop_dec[slot].ctrl.func = CF_BCAST;
        C_BFLY:  cop_dec[slot].ctrl.func = CF_BFLY;
        C_RED:   cop_dec[slot].ctrl.func = CF_RED;
        default: cop_dec[slot].ctrl.func = CF_MUL;
      endcase

      // unused fields, formats and register forms
      if (cop_dec[slot].ctrl.valid) begin
        if (!use_c_reg && !use_c_lane && (|cop_word[slot].c)) begin
          cop_illegal[slot] = 1'b1;
        end
        if (use_c_lane && cop_word[slot].c[VREG_W-1]) begin
          cop_illegal[slot] = 1'b1;
        end
        if (!use_acc && cop_word[slot].acc_en) begin
          cop_illegal[slot] = 1'b1;
        end
        if (!cop_word[slot].acc_en && (|cop_word[slot].acc)) begin
          cop_illegal[slot] = 1'b1;
        end
        if (!use_modifiers && (cop_word[slot].conj_a || cop_word[slot].conj_c
                               || cop_word[slot].neg)) begin
          cop_illegal[slot] = 1'b1;
        end
        if (|(cop_word[slot].sub & ~sub_used)) begin
          cop_illegal[slot] = 1'b1;
        end
        if (fmt_fixed && (cop_word[slot].fmt != fmt_value)) begin
          cop_illegal[slot] = 1'b1;
        end
        if (cop_word[slot].dst_acc && (|cop_word[slot].dst[VREG_W-1:ACC_W])) begin
          cop_illegal[slot] = 1'b1;
        end
        if (cop_word[slot].a_acc && (|cop_word[slot].a[VREG_W-1:ACC_W])) begin
          cop_illegal[slot] = 1'b1;
        end
        if (slot1_only && (slot == 0)) begin
          cop_illegal[slot] = 1'b1;
        end
        if ((cop_word[slot].op == C_BFLY) && (32'(cop_word[slot].sub) >= LANE_LOG2)) begin
          cop_illegal[slot] = 1'b1;
        end
      end

      // lane or element select
      case (cop_word[slot].op)
        C_BCAST: cop_dec[slot].ctrl.sel = cop_word[slot].c[LANE_IDX_W-1:0] & LANE_MASK;
        C_BFLY:  cop_dec[slot].ctrl.sel = LANE_IDX_W'(cop_word[slot].sub);
        C_Q2F32: cop_dec[slot].ctrl.sel = LANE_IDX_W'(cop_word[slot].sub[0]);
        default: cop_dec[slot].ctrl.sel = '0;
      endcase
      cop_dec[slot].sel_sreg           = (cop_word[slot].op == C_BCAST) && cop_word[slot].sub[0];

      cop_dec[slot].operand.a_read     = cop_dec[slot].ctrl.valid && !cop_word[slot].a_acc;
      cop_dec[slot].operand.a_acc_read = cop_dec[slot].ctrl.valid && cop_word[slot].a_acc;
      cop_dec[slot].operand.a          = cop_word[slot].a;
      cop_dec[slot].operand.c_read     = use_c_reg;
      cop_dec[slot].operand.c          = cop_word[slot].c;
      cop_dec[slot].operand.acc_read   = cop_word[slot].acc_en;
      cop_dec[slot].operand.acc        = cop_word[slot].acc;
      cop_vreg_write[slot]             = cop_dec[slot].ctrl.valid && !cop_word[slot].dst_acc;
    end
  end

  assign c1_latency = cfunc_latency(cop_dec[1].ctrl.func);

  // ===========================================================================
  // Bundle rules
  // ===========================================================================

  logic seta_conflict;
  logic dst_conflict;
  logic lofs_conflict;

  always_comb begin
    seta_conflict = sc_dec.seta && ls_dec.mem && (ls_dec.ar == sc_dec.seta_ar);
    for (int unsigned level = 0; level < LOOP_LEVELS; level++) begin
      if (sc_dec.seta && issue_decode_entry_d.advance[level].valid
          && (issue_decode_entry_d.advance[level].ar == sc_dec.seta_ar)) begin
        seta_conflict = 1'b1;
      end
    end
  end

  assign dst_conflict = (ls_vreg_write && cop_vreg_write[0]
                         && (ls_dec.dst == cop_dec[0].ctrl.dst))
                     || (ls_vreg_write && cop_vreg_write[1]
                         && (ls_dec.dst == cop_dec[1].ctrl.dst))
                     || (cop_vreg_write[0] && cop_vreg_write[1]
                         && (cop_dec[0].ctrl.dst == cop_dec[1].ctrl.dst));

  assign lofs_conflict = sc_dec.lofs && ls_lofs_write;

  // ===========================================================================
  // Address generation
  // ===========================================================================

  // Unit 0 serves the load-store register and units 1 to 3 the loop levels.
  // Units naming one register compute the same sum, so any of them may write.
  logic      [    AREG_N-1:0][STEPS_W-1:0] reg_steps;
  logic      [    AREG_N-1:0]              reg_imm;
  ring_dec_t [RING_UNITS-1:0]              ring_dec;
  ring_dec_t [RING_UNITS-1:0]              ring_counted_dec;

  always_comb begin
    for (int unsigned areg = 0; areg < AREG_N; areg++) begin
      reg_steps[areg] = '0;
      reg_imm[areg]   = 1'b0;
      if (ls_post && (32'(ls_dec.ar) == areg)) begin
        reg_steps[areg] = STEPS_W'(ls_mem.mode == AMODE_POSTSTEP);
        reg_imm[areg]   = ls_mem.mode == AMODE_POSTIMM;
      end
      for (int unsigned level = 0; level < LOOP_LEVELS; level++) begin
        if (issue_decode_entry_d.advance[level].valid
            && (32'(issue_decode_entry_d.advance[level].ar) == areg)) begin
          reg_steps[areg] = reg_steps[areg] + 1'b1;
        end
      end
    end

    ring_dec[0].ar              = ls_dec.ar;
    ring_dec[0].steps           = ls_dec.offset ? '0 : reg_steps[ls_dec.ar];
    ring_dec[0].imm_add         = ls_dec.offset || reg_imm[ls_dec.ar];
    ring_dec[0].write           = ls_post ? AREG_N'(1) << ls_dec.ar : '0;
    // A register-count setup carries the advances of a zero count, which
    // apply only when the count read at issue turns out to be zero.
    ring_counted_dec            = '0;
    ring_counted_dec[0].ar      = ls_dec.ar;
    ring_counted_dec[0].steps   = (ls_post && ls_mem.mode == AMODE_POSTSTEP) ? STEPS_W'(1) : '0;
    ring_counted_dec[0].imm_add = ls_dec.offset || (ls_post && ls_mem.mode == AMODE_POSTIMM);
    ring_counted_dec[0].write   = ring_dec[0].write;

    for (int unsigned level = 0; level < LOOP_LEVELS; level++) begin
      ring_dec[level+1].ar = issue_decode_entry_d.advance[level].ar;
      ring_dec[level+1].steps = reg_steps[issue_decode_entry_d.advance[level].ar];
      ring_dec[level+1].imm_add = reg_imm[issue_decode_entry_d.advance[level].ar];
      ring_dec[level+1].write   = issue_decode_entry_d.advance[level].valid
                                ? AREG_N'(1) << issue_decode_entry_d.advance[level].ar
                                : '0;
    end
  end

  // ===========================================================================
  // Hazard sets
  // ===========================================================================

  hazard_dec_t hazard;

  always_comb begin
    hazard = '0;

    // reads
    if (ls_dec.src_read) begin
      hazard.vreg_read[ls_dec.src] = 1'b1;
    end
    for (int slot = 0; slot < 2; slot++) begin
      operand_dec_t operand;
      operand = cop_dec[slot].operand;
      if (operand.a_read) begin
        hazard.vreg_read[operand.a] = 1'b1;
      end
      if (operand.c_read) begin
        hazard.vreg_read[operand.c] = 1'b1;
      end
      if (operand.a_acc_read) begin
        hazard.acc_read[slot][operand.a[ACC_W-1:0]] = 1'b1;
      end
      if (operand.acc_read) begin
        hazard.acc_read[slot][operand.acc] = 1'b1;
      end
      if (cop_dec[slot].ctrl.valid && cop_dec[slot].ctrl.dst_acc) begin
        hazard.acc_write[slot][cop_dec[slot].ctrl.dst[ACC_W-1:0]] = 1'b1;
      end
    end
    hazard.lofs_read = ls_dec.mem && ls_dec.lofs_en;

    // writes
    if (ls_vreg_write) begin
      hazard.vreg_write_ls[ls_dec.dst] = 1'b1;
    end
    if (cop_vreg_write[0]) begin
      hazard.vreg_write_c0[cop_dec[0].ctrl.dst] = 1'b1;
    end
    if (cop_vreg_write[1]) begin
      hazard.vreg_write_c1[cop_dec[1].ctrl.dst] = 1'b1;
    end
    hazard.lofs_write = sc_dec.lofs || ls_lofs_write;

    // slot 1 result path
    hazard.c1_result  = cop_dec[1].ctrl.valid;
    hazard.c1_land    = cop_dec[1].ctrl.valid ? LAND_W'(1) << c1_latency : '0;
    hazard.c1_pending = land_pending(c1_latency);

    // completion: results are written DIST_STAGES after landing, stores
    // and posts reach the sub-banks SEM_POST_DELAY after issue
    if (ls_dec.valid && !ls_store) begin
      hazard.busy_span |= busy_mask(LAT_LS + DIST_STAGES);
    end
    if (ls_store || sc_dec.spost) begin
      hazard.busy_span |= busy_mask(SEM_POST_DELAY);
    end
    if (sc_dec.lofs) begin
      hazard.busy_span |= busy_mask(LAT_LS + DIST_STAGES);
    end
    if (cop_dec[0].ctrl.valid) begin
      hazard.busy_span |= busy_mask(LAT_CMAC + DIST_STAGES);
    end
    if (cop_dec[1].ctrl.valid) begin
      hazard.busy_span |= busy_mask(c1_latency + DIST_STAGES);
    end
  end

  // ===========================================================================
  // Decoded bundle
  // ===========================================================================

  logic illegal;

  assign illegal = sc_illegal
                || ls_illegal
                || (|cop_illegal)
                || seta_conflict
                || dst_conflict
                || lofs_conflict;

  always_comb begin
    decode_issue_bundle_d.pc              = issue_decode_entry_d.pc;
    decode_issue_bundle_d.fetched         = issue_decode_entry_d.fault != FAULT_FETCH_END;
    decode_issue_bundle_d.end_live        = issue_decode_entry_d.end_live;
    decode_issue_bundle_d.loop_count_wait = issue_decode_entry_d.loop_count_wait;
    decode_issue_bundle_d.sc              = sc_dec;
    decode_issue_bundle_d.ls              = ls_dec;
    decode_issue_bundle_d.cop             = cop_dec;
    decode_issue_bundle_d.ring            = ring_dec;
    decode_issue_bundle_d.ring_counted    = ring_counted_dec;
    decode_issue_bundle_d.hazard          = hazard;
    decode_issue_bundle_d.mem             = ls_dec.mem;
    decode_issue_bundle_d.cops            = 2'(cop_dec[0].ctrl.valid) + 2'(cop_dec[1].ctrl.valid);

    // A fetch-end entry holds no bundle, so it outranks the encoding check.
    // The loop depth and nesting tags from fetch rank below an illegal encoding.
    if (issue_decode_entry_d.fault == FAULT_FETCH_END) begin
      decode_issue_bundle_d.fault = FAULT_FETCH_END;
    end else if (illegal) begin
      decode_issue_bundle_d.fault = FAULT_ILLEGAL;
    end else begin
      decode_issue_bundle_d.fault = issue_decode_entry_d.fault;
    end
  end

endmodule
