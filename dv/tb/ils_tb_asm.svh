// =============================================================================
// ils_tb_asm.svh : Slot encoder calls and program image
// =============================================================================

// Encodings come from ils_encoder_pkg and never from the ils_pkg structs,
// because the RTL decode uses those structs and a wrong field would pass.
class ils_tb_asm;

  // ---------------------------------------------------------------------------
  // Scalar and control slot
  // ---------------------------------------------------------------------------

  static function bit [31:0] alu(int unsigned rd, int unsigned rs1, int unsigned rs2,
                                 alu_func_e func);
    return ils_encoder_pkg::enc_alu(rd, rs1, rs2, 32'(func));
  endfunction

  static function bit [31:0] addi(int unsigned rd, int unsigned rs1, int imm);
    return ils_encoder_pkg::enc_addi(rd, rs1, imm);
  endfunction

  static function bit [31:0] movi(int unsigned rd, int imm);
    return ils_encoder_pkg::enc_movi(rd, imm);
  endfunction

  static function bit [31:0] movhi(int unsigned rd, int unsigned imm);
    return ils_encoder_pkg::enc_movhi(rd, imm);
  endfunction

  static function bit [31:0] seta(int unsigned ar, afield_e field, int unsigned value);
    return ils_encoder_pkg::enc_seta(ar, 32'(field), 1'b0, 0, value);
  endfunction

  static function bit [31:0] seta_sreg(int unsigned ar, afield_e field, int unsigned rs);
    return ils_encoder_pkg::enc_seta(ar, 32'(field), 1'b1, rs, 0);
  endfunction

  static function bit [31:0] loop(int unsigned end_pc, int unsigned count, bit advance = 1'b0,
                                  int unsigned ar = 0);
    return ils_encoder_pkg::enc_loop(end_pc, 1'b0, count, advance, ar);
  endfunction

  static function bit [31:0] loop_sreg(int unsigned end_pc, int unsigned rs, bit advance = 1'b0,
                                       int unsigned ar = 0);
    return ils_encoder_pkg::enc_loop(end_pc, 1'b1, rs & 'hF, advance, ar);
  endfunction

  static function bit [31:0] swait(int unsigned sem, int unsigned count);
    return ils_encoder_pkg::enc_swait(sem, count);
  endfunction

  static function bit [31:0] spost(int unsigned sem, int unsigned count);
    return ils_encoder_pkg::enc_spost(sem, count);
  endfunction

  static function bit [31:0] end_op();
    return ils_encoder_pkg::enc_end();
  endfunction

  static function bit [31:0] lofs(int unsigned value);
    return ils_encoder_pkg::enc_lofs(1'b0, 0, value);
  endfunction

  static function bit [31:0] lofs_sreg(int unsigned rs);
    return ils_encoder_pkg::enc_lofs(1'b1, rs, 0);
  endfunction

  // ---------------------------------------------------------------------------
  // Load-store slot
  // ---------------------------------------------------------------------------

  static function bit [31:0] mem(lop_e op, int unsigned vreg, int unsigned ar, amode_e mode,
                                 int imm = 0, bit lane_offset = 1'b0);
    return ils_encoder_pkg::enc_mem(op, vreg, ar, 32'(mode), lane_offset, imm);
  endfunction

  static function bit [31:0] vmov(int unsigned vd, int unsigned vs);
    return ils_encoder_pkg::enc_vmov(vd, vs);
  endfunction

  static function bit [31:0] splat(int unsigned vd, int unsigned rs_hi, int unsigned rs_lo);
    return ils_encoder_pkg::enc_splat(vd, rs_hi, rs_lo);
  endfunction

  static function bit [31:0] lofsv(int unsigned vs);
    return ils_encoder_pkg::enc_lofsv(vs);
  endfunction

  // ---------------------------------------------------------------------------
  // Compute slots
  // ---------------------------------------------------------------------------

  static function bit [31:0] cop(cop_e op, int unsigned dst, int unsigned a, int unsigned c = 0,
                                 bit fmt = 1'b0, bit dst_acc = 1'b0, bit a_acc = 1'b0,
                                 bit acc_en = 1'b0, int unsigned acc = 0, bit conj_a = 1'b0,
                                 bit conj_c = 1'b0, bit neg = 1'b0, int unsigned sub = 0);
    return ils_encoder_pkg::enc_cop(op, fmt, dst_acc, dst, a_acc, a, c, acc_en, acc, conj_a, conj_c,
                                    neg, sub);
  endfunction

  static function bit [127:0] bundle(bit [31:0] sc = '0, bit [31:0] ls = '0, bit [31:0] c0 = '0,
                                     bit [31:0] c1 = '0);
    return ils_encoder_pkg::enc_bundle(sc, ls, c0, c1);
  endfunction

endclass

// ---------------------------------------------------------------------------
// Program image
// ---------------------------------------------------------------------------

class ils_tb_program;
  bit          [127:0] image    [PMEM_DEPTH];
  bit                  used     [PMEM_DEPTH];
  bit          [ 10:0] start_pc;
  int unsigned         cursor;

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
      C_NOP:                                 return 0;
      C_RCP, C_RSQ, C_Q2F32, C_Q2F16, C_F2Q: return LAT_SFU;
      C_BCAST, C_BFLY:                       return LAT_PERM_XCHG;
      C_RED:                                 return LAT_PERM_RED;
      default:                               return LAT_CMAC;
    endcase
  endfunction

  function int unsigned compute_ops(bit [10:0] pc);
    return int'(image[pc][95:91] != 0) + int'(image[pc][127:123] != 0);
  endfunction
endclass
