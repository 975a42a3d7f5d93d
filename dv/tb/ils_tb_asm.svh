// =============================================================================
// ils_tb_asm.svh : Slot encoders and program image for directed tests
// =============================================================================

class ils_tb_asm;

  // ---------------------------------------------------------------------------
  // Scalar and control slot
  // ---------------------------------------------------------------------------

  static function bit [31:0] alu(int unsigned rd, int unsigned rs1, int unsigned rs2,
                                 alu_func_e func);
    s_alu_t slot;
    slot      = '0;
    slot.op   = S_ALU;
    slot.rd   = SREG_W'(rd);
    slot.rs1  = SREG_W'(rs1);
    slot.rs2  = SREG_W'(rs2);
    slot.func = func;
    return slot;
  endfunction

  static function bit [31:0] addi(int unsigned rd, int unsigned rs1, int imm);
    s_addi_t slot;
    slot     = '0;
    slot.op  = S_ADDI;
    slot.rd  = SREG_W'(rd);
    slot.rs1 = SREG_W'(rs1);
    slot.imm = 15'(imm);
    return slot;
  endfunction

  static function bit [31:0] movi(int unsigned rd, int imm);
    s_movi_t slot;
    slot     = '0;
    slot.op  = S_MOVI;
    slot.rd  = SREG_W'(rd);
    slot.imm = 16'(imm);
    return slot;
  endfunction

  static function bit [31:0] movhi(int unsigned rd, int unsigned imm);
    s_movi_t slot;
    slot     = '0;
    slot.op  = S_MOVHI;
    slot.rd  = SREG_W'(rd);
    slot.imm = 16'(imm);
    return slot;
  endfunction

  static function bit [31:0] seta(int unsigned ar, afield_e field, int unsigned value);
    s_seta_t slot;
    slot       = '0;
    slot.op    = S_SETA;
    slot.ar    = AREG_W'(ar);
    slot.field = field;
    slot.imm   = 16'(value);
    return slot;
  endfunction

  static function bit [31:0] seta_sreg(int unsigned ar, afield_e field, int unsigned rs);
    s_seta_t slot;
    slot           = '0;
    slot.op        = S_SETA;
    slot.ar        = AREG_W'(ar);
    slot.field     = field;
    slot.from_sreg = 1'b1;
    slot.rs        = SREG_W'(rs);
    return slot;
  endfunction

  static function bit [31:0] loop(int unsigned end_pc, int unsigned count,
                                  bit advance = 1'b0, int unsigned ar = 0);
    s_loop_t slot;
    slot        = '0;
    slot.op     = S_LOOP;
    slot.end_pc = PC_W'(end_pc);
    slot.count  = 10'(count);
    slot.ar_en  = advance;
    slot.ar     = AREG_W'(ar);
    return slot;
  endfunction

  static function bit [31:0] loop_sreg(int unsigned end_pc, int unsigned rs,
                                       bit advance = 1'b0, int unsigned ar = 0);
    s_loop_t slot;
    slot            = '0;
    slot.op         = S_LOOP;
    slot.end_pc     = PC_W'(end_pc);
    slot.count_sreg = 1'b1;
    slot.count      = 10'(rs & 4'hF);
    slot.ar_en      = advance;
    slot.ar         = AREG_W'(ar);
    return slot;
  endfunction

  static function bit [31:0] swait(int unsigned sem, int unsigned count);
    s_sem_t slot;
    slot       = '0;
    slot.op    = S_SWAIT;
    slot.sem   = SEM_IDX_W'(sem);
    slot.count = 8'(count);
    return slot;
  endfunction

  static function bit [31:0] spost(int unsigned sem, int unsigned count);
    s_sem_t slot;
    slot       = '0;
    slot.op    = S_SPOST;
    slot.sem   = SEM_IDX_W'(sem);
    slot.count = 8'(count);
    return slot;
  endfunction

  static function bit [31:0] end_op();
    return {S_END, 27'd0};
  endfunction

  static function bit [31:0] lofs(int unsigned value);
    s_seta_t slot;
    slot     = '0;
    slot.op  = S_LOFS;
    slot.imm = 16'(value);
    return slot;
  endfunction

  static function bit [31:0] lofs_sreg(int unsigned rs);
    s_seta_t slot;
    slot           = '0;
    slot.op        = S_LOFS;
    slot.from_sreg = 1'b1;
    slot.rs        = SREG_W'(rs);
    return slot;
  endfunction

  // ---------------------------------------------------------------------------
  // Load-store slot
  // ---------------------------------------------------------------------------

  static function bit [31:0] mem(lop_e op, int unsigned vreg, int unsigned ar, amode_e mode,
                                 int imm = 0, bit lane_offset = 1'b0);
    l_mem_t slot;
    slot         = '0;
    slot.op      = op;
    slot.vreg    = VREG_W'(vreg);
    slot.ar      = AREG_W'(ar);
    slot.mode    = mode;
    slot.lofs_en = lane_offset;
    slot.imm     = 15'(imm);
    return slot;
  endfunction

  static function bit [31:0] vmov(int unsigned vd, int unsigned vs);
    l_move_t slot;
    slot    = '0;
    slot.op = L_VMOV;
    slot.vd = VREG_W'(vd);
    slot.vs = VREG_W'(vs);
    return slot;
  endfunction

  static function bit [31:0] splat(int unsigned vd, int unsigned rs_hi, int unsigned rs_lo);
    l_splat_t slot;
    slot       = '0;
    slot.op    = L_SPLAT;
    slot.vd    = VREG_W'(vd);
    slot.rs_hi = SREG_W'(rs_hi);
    slot.rs_lo = SREG_W'(rs_lo);
    return slot;
  endfunction

  static function bit [31:0] lofsv(int unsigned vs);
    l_move_t slot;
    slot    = '0;
    slot.op = L_LOFSV;
    slot.vs = VREG_W'(vs);
    return slot;
  endfunction

  // ---------------------------------------------------------------------------
  // Compute slots
  // ---------------------------------------------------------------------------

  static function bit [31:0] cop(cop_e op, int unsigned dst, int unsigned a, int unsigned c = 0,
                                 bit fmt = 1'b0, bit dst_acc = 1'b0, bit a_acc = 1'b0,
                                 bit acc_en = 1'b0, int unsigned acc = 0, bit conj_a = 1'b0,
                                 bit conj_c = 1'b0, bit neg = 1'b0, int unsigned sub = 0);
    c_slot_t slot;
    slot         = '0;
    slot.op      = op;
    slot.fmt     = fmt;
    slot.dst_acc = dst_acc;
    slot.dst     = VREG_W'(dst);
    slot.a_acc   = a_acc;
    slot.a       = VREG_W'(a);
    slot.c       = VREG_W'(c);
    slot.acc_en  = acc_en;
    slot.acc     = ACC_W'(acc);
    slot.conj_a  = conj_a;
    slot.conj_c  = conj_c;
    slot.neg     = neg;
    slot.sub     = 3'(sub);
    return slot;
  endfunction

  static function bit [127:0] bundle(bit [31:0] sc = '0, bit [31:0] ls = '0, bit [31:0] c0 = '0,
                                     bit [31:0] c1 = '0);
    return {c1, c0, ls, sc};
  endfunction

endclass

// ---------------------------------------------------------------------------
// Program image
// ---------------------------------------------------------------------------

class ils_tb_program;
  bit [127:0]  image [PMEM_DEPTH];
  bit          used  [PMEM_DEPTH];
  bit [10:0]   start_pc;
  int unsigned cursor;

  function new();
    foreach (image[i]) begin
      image[i] = '0;
      used[i]  = 1'b0;
    end
    start_pc = '0;
    cursor   = 0;
  endfunction

  function void put(int unsigned pc, bit [127:0] value);
    image[pc] = value;
    used[pc]  = 1'b1;
  endfunction

  // place at the cursor and return the bundle address
  function int unsigned emit(bit [31:0] sc = '0, bit [31:0] ls = '0, bit [31:0] c0 = '0,
                             bit [31:0] c1 = '0);
    int unsigned pc;
    pc = cursor;
    put(pc, ils_tb_asm::bundle(sc, ls, c0, c1));
    cursor++;
    return pc;
  endfunction

  function void nops(int unsigned count);
    repeat (count) void'(emit());
  endfunction

  // compute slot 1 latency of a bundle, zero when slot 1 is empty
  function int unsigned slot1_latency(bit [10:0] pc);
    cop_e op;
    op = cop_e'(image[pc][127:123]);
    case (op)
      C_NOP:                                  return 0;
      C_RCP, C_RSQ, C_Q2F32, C_Q2F16, C_F2Q:  return LAT_SFU;
      C_BCAST, C_BFLY:                        return LAT_PERM_XCHG;
      C_RED:                                  return LAT_PERM_RED;
      default:                                return LAT_CMAC;
    endcase
  endfunction

  function int unsigned compute_ops(bit [10:0] pc);
    return int'(image[pc][95:91] != 0) + int'(image[pc][127:123] != 0);
  endfunction
endclass
