// =============================================================================
// ils_encoder_pkg.sv : Bundle and slot encoders for test programs
// =============================================================================

package ils_encoder_pkg;

  // ===========================================================================
  // Opcodes and field values
  // ===========================================================================

  // Scalar and control slot
  localparam bit [4:0] ENC_S_NOP = 5'h00;
  localparam bit [4:0] ENC_S_ALU = 5'h01;
  localparam bit [4:0] ENC_S_ADDI = 5'h02;
  localparam bit [4:0] ENC_S_MOVI = 5'h03;
  localparam bit [4:0] ENC_S_MOVHI = 5'h04;
  localparam bit [4:0] ENC_S_SETA = 5'h05;
  localparam bit [4:0] ENC_S_LOOP = 5'h06;
  localparam bit [4:0] ENC_S_SWAIT = 5'h07;
  localparam bit [4:0] ENC_S_SPOST = 5'h08;
  localparam bit [4:0] ENC_S_END = 5'h09;
  localparam bit [4:0] ENC_S_LOFS = 5'h0A;

  // Scalar ALU functions
  localparam int unsigned ENC_ALU_ADD = 'h0;
  localparam int unsigned ENC_ALU_SUB = 'h1;
  localparam int unsigned ENC_ALU_AND = 'h2;
  localparam int unsigned ENC_ALU_OR = 'h3;
  localparam int unsigned ENC_ALU_XOR = 'h4;
  localparam int unsigned ENC_ALU_SLL = 'h5;
  localparam int unsigned ENC_ALU_SRL = 'h6;
  localparam int unsigned ENC_ALU_SRA = 'h7;
  localparam int unsigned ENC_ALU_SLT = 'h8;
  localparam int unsigned ENC_ALU_SLTU = 'h9;
  localparam int unsigned ENC_ALU_MIN = 'hA;
  localparam int unsigned ENC_ALU_MAX = 'hB;

  // Address register fields
  localparam int unsigned ENC_FIELD_POINTER = 0;
  localparam int unsigned ENC_FIELD_STEP = 1;
  localparam int unsigned ENC_FIELD_BASE = 2;
  localparam int unsigned ENC_FIELD_LENGTH = 3;

  // Load-store slot
  localparam bit [4:0] ENC_L_NOP = 5'h00;
  localparam bit [4:0] ENC_L_LD64 = 5'h01;
  localparam bit [4:0] ENC_L_LD32 = 5'h02;
  localparam bit [4:0] ENC_L_ST64 = 5'h03;
  localparam bit [4:0] ENC_L_ST32 = 5'h04;
  localparam bit [4:0] ENC_L_VMOV = 5'h05;
  localparam bit [4:0] ENC_L_SPLAT = 5'h06;
  localparam bit [4:0] ENC_L_LOFSV = 5'h07;

  // Addressing modes
  localparam int unsigned ENC_MODE_OFFSET = 0;
  localparam int unsigned ENC_MODE_POST = 1;
  localparam int unsigned ENC_MODE_STEP = 2;

  // Compute slots
  localparam bit [4:0] ENC_C_NOP = 5'h00;
  localparam bit [4:0] ENC_C_MUL = 5'h01;
  localparam bit [4:0] ENC_C_MAC = 5'h02;
  localparam bit [4:0] ENC_C_ADD = 5'h03;
  localparam bit [4:0] ENC_C_SUB = 5'h04;
  localparam bit [4:0] ENC_C_MOV = 5'h05;
  localparam bit [4:0] ENC_C_RCP = 5'h08;
  localparam bit [4:0] ENC_C_RSQ = 5'h09;
  localparam bit [4:0] ENC_C_Q2F32 = 5'h0A;
  localparam bit [4:0] ENC_C_Q2F16 = 5'h0B;
  localparam bit [4:0] ENC_C_F2Q = 5'h0C;
  localparam bit [4:0] ENC_C_BCAST = 5'h10;
  localparam bit [4:0] ENC_C_BFLY = 5'h11;
  localparam bit [4:0] ENC_C_RED = 5'h12;

  // ===========================================================================
  // Field insertion
  // ===========================================================================
  // Values are truncated to the field, so a negative immediate lands as two's
  // complement.

  function automatic bit [31:0] field(int msb, int lsb, bit [31:0] value);
    bit [31:0] mask = (msb - lsb == 31) ? 32'hFFFF_FFFF : ((32'd1 << (msb - lsb + 1)) - 1);
    return (value & mask) << lsb;
  endfunction

  function automatic bit [31:0] flag(int position, bit value);
    return {31'b0, value} << position;
  endfunction

  function automatic bit [31:0] opcode(bit [4:0] op);
    return {op, 27'b0};
  endfunction

  // ===========================================================================
  // Scalar and control slot
  // ===========================================================================

  function automatic bit [31:0] enc_nop();
    /* verilator no_inline_task */
    return 32'b0;
  endfunction

  function automatic bit [31:0] enc_alu(int unsigned rd, int unsigned rs1, int unsigned rs2,
                                        int unsigned func);
    /* verilator no_inline_task */
    return opcode(
      ENC_S_ALU
    ) | field(
      26, 23, rd
    ) | field(
      22, 19, rs1
    ) | field(
      18, 15, rs2
    ) | field(
      3, 0, func
    );
  endfunction

  function automatic bit [31:0] enc_addi(int unsigned rd, int unsigned rs1, int imm);
    /* verilator no_inline_task */
    return opcode(ENC_S_ADDI) | field(26, 23, rd) | field(22, 19, rs1) | field(14, 0, imm);
  endfunction

  function automatic bit [31:0] enc_movi(int unsigned rd, int imm);
    /* verilator no_inline_task */
    return opcode(ENC_S_MOVI) | field(26, 23, rd) | field(15, 0, imm);
  endfunction

  function automatic bit [31:0] enc_movhi(int unsigned rd, int unsigned imm);
    /* verilator no_inline_task */
    return opcode(ENC_S_MOVHI) | field(26, 23, rd) | field(15, 0, imm);
  endfunction

  function automatic bit [31:0] enc_seta(int unsigned ar, int unsigned field_index, bit sreg,
                                         int unsigned rs, int unsigned imm);
    /* verilator no_inline_task */
    return opcode(
      ENC_S_SETA
    ) | field(
      26, 24, ar
    ) | field(
      23, 22, field_index
    ) | flag(
      21, sreg
    ) | field(
      19, 16, rs
    ) | field(
      15, 0, imm
    );
  endfunction

  // With creg set, count is the scalar register index
  function automatic bit [31:0] enc_loop(int unsigned end_pc, bit creg, int unsigned count,
                                         bit aren, int unsigned ar);
    /* verilator no_inline_task */
    return opcode(
      ENC_S_LOOP
    ) | field(
      26, 16, end_pc
    ) | flag(
      15, creg
    ) | field(
      14, 5, count
    ) | flag(
      4, aren
    ) | field(
      3, 1, ar
    );
  endfunction

  function automatic bit [31:0] enc_swait(int unsigned sem, int unsigned count);
    /* verilator no_inline_task */
    return opcode(ENC_S_SWAIT) | field(26, 25, sem) | field(7, 0, count);
  endfunction

  function automatic bit [31:0] enc_spost(int unsigned sem, int unsigned count);
    /* verilator no_inline_task */
    return opcode(ENC_S_SPOST) | field(26, 25, sem) | field(7, 0, count);
  endfunction

  function automatic bit [31:0] enc_end();
    /* verilator no_inline_task */
    return opcode(ENC_S_END);
  endfunction

  function automatic bit [31:0] enc_lofs(bit sreg, int unsigned rs, int unsigned imm);
    /* verilator no_inline_task */
    return opcode(ENC_S_LOFS) | flag(21, sreg) | field(19, 16, rs) | field(15, 0, imm);
  endfunction

  // ===========================================================================
  // Load-store slot
  // ===========================================================================

  function automatic bit [31:0] enc_mem(bit [4:0] op, int unsigned vreg, int unsigned ar,
                                        int unsigned mode, bit lofs, int imm);
    /* verilator no_inline_task */
    return opcode(
      op
    ) | field(
      26, 22, vreg
    ) | field(
      21, 19, ar
    ) | field(
      18, 17, mode
    ) | flag(
      16, lofs
    ) | field(
      14, 0, imm
    );
  endfunction

  function automatic bit [31:0] enc_ld64(int unsigned vd, int unsigned ar, int unsigned mode,
                                         bit lofs, int imm);
    /* verilator no_inline_task */
    return enc_mem(ENC_L_LD64, vd, ar, mode, lofs, imm);
  endfunction

  function automatic bit [31:0] enc_ld32(int unsigned vd, int unsigned ar, int unsigned mode,
                                         bit lofs, int imm);
    /* verilator no_inline_task */
    return enc_mem(ENC_L_LD32, vd, ar, mode, lofs, imm);
  endfunction

  function automatic bit [31:0] enc_st64(int unsigned vs, int unsigned ar, int unsigned mode,
                                         bit lofs, int imm);
    /* verilator no_inline_task */
    return enc_mem(ENC_L_ST64, vs, ar, mode, lofs, imm);
  endfunction

  function automatic bit [31:0] enc_st32(int unsigned vs, int unsigned ar, int unsigned mode,
                                         bit lofs, int imm);
    /* verilator no_inline_task */
    return enc_mem(ENC_L_ST32, vs, ar, mode, lofs, imm);
  endfunction

  function automatic bit [31:0] enc_vmov(int unsigned vd, int unsigned vs);
    /* verilator no_inline_task */
    return opcode(ENC_L_VMOV) | field(26, 22, vd) | field(4, 0, vs);
  endfunction

  function automatic bit [31:0] enc_splat(int unsigned vd, int unsigned rs_hi, int unsigned rs_lo);
    /* verilator no_inline_task */
    return opcode(ENC_L_SPLAT) | field(26, 22, vd) | field(7, 4, rs_hi) | field(3, 0, rs_lo);
  endfunction

  function automatic bit [31:0] enc_lofsv(int unsigned vs);
    /* verilator no_inline_task */
    return opcode(ENC_L_LOFSV) | field(4, 0, vs);
  endfunction

  // ===========================================================================
  // Compute slots
  // ===========================================================================

  function automatic bit [31:0] enc_cop(
    bit [4:0] op, bit fmt, bit dacc, int unsigned dst, bit aacc, int unsigned a, int unsigned c,
    bit acc_en, int unsigned acc, bit conj_a, bit conj_c, bit neg, int unsigned sub);
    /* verilator no_inline_task */
    return opcode(
      op
    ) | flag(
      26, fmt
    ) | flag(
      25, dacc
    ) | field(
      24, 20, dst
    ) | flag(
      19, aacc
    ) | field(
      18, 14, a
    ) | field(
      13, 9, c
    ) | flag(
      8, acc_en
    ) | field(
      7, 6, acc
    ) | flag(
      5, conj_a
    ) | flag(
      4, conj_c
    ) | flag(
      3, neg
    ) | field(
      2, 0, sub
    );
  endfunction

  // ===========================================================================
  // Bundle
  // ===========================================================================

  function automatic bit [127:0] enc_bundle(bit [31:0] sc, bit [31:0] ls, bit [31:0] c0,
                                            bit [31:0] c1);
    /* verilator no_inline_task */
    return {c1, c0, ls, sc};
  endfunction

  // ===========================================================================
  // Disassembly for logs
  // ===========================================================================

  function automatic string dis_scalar(bit [31:0] op);
    /* verilator no_inline_task */
    string alu_names[12] = '{
      "add",
      "sub",
      "and",
      "or",
      "xor",
      "sll",
      "srl",
      "sra",
      "slt",
      "sltu",
      "min",
      "max"
    };
    string value = op[21] ? $sformatf("s%0d", op[19:16]) : $sformatf("0x%h", op[15:0]);
    case (op[31:27])
      ENC_S_NOP: return (op == 0) ? "nop" : $sformatf("?%h", op);
      ENC_S_ALU:
      return $sformatf(
        "%s s%0d, s%0d, s%0d",
        (op[3:0] < 12) ? alu_names[op[3:0]] : "alu?",
        op[26:23],
        op[22:19],
        op[18:15]
      );
      ENC_S_ADDI:
      return $sformatf("addi s%0d, s%0d, %0d", op[26:23], op[22:19], int'($signed(op[14:0])));
      ENC_S_MOVI: return $sformatf("movi s%0d, %0d", op[26:23], int'($signed(op[15:0])));
      ENC_S_MOVHI: return $sformatf("movhi s%0d, 0x%h", op[26:23], op[15:0]);
      ENC_S_SETA: return $sformatf("seta a%0d.%0d, %s", op[26:24], op[23:22], value);
      ENC_S_LOOP:
      return $sformatf(
        "loop %0d, %s%s",
        op[26:16],
        op[15] ? $sformatf(
          "s%0d", op[8:5]
        ) : $sformatf(
          "%0d", op[14:5]
        ),
        op[4] ? $sformatf(
          ", a%0d", op[3:1]
        ) : ""
      );
      ENC_S_SWAIT: return $sformatf("swait %0d, %0d", op[26:25], op[7:0]);
      ENC_S_SPOST: return $sformatf("spost %0d, %0d", op[26:25], op[7:0]);
      ENC_S_END: return "end";
      ENC_S_LOFS: return $sformatf("lofs %s", value);
      default: return $sformatf("?%h", op);
    endcase
  endfunction

  function automatic string dis_ls(bit [31:0] op);
    /* verilator no_inline_task */
    string names[5] = '{"", "ld64", "ld32", "st64", "st32"};
    string modes[4] = '{"", "+imm", "+step", "?"};
    case (op[31:27])
      ENC_L_NOP: return (op == 0) ? "nop" : $sformatf("?%h", op);
      ENC_L_LD64, ENC_L_LD32, ENC_L_ST64, ENC_L_ST32:
      return $sformatf(
        "%s v%0d, a%0d%s %0d%s",
        names[op[29:27]],
        op[26:22],
        op[21:19],
        modes[op[18:17]],
        int'($signed(
          op[14:0]
        )),
        op[16] ? " lofs" : ""
      );
      ENC_L_VMOV: return $sformatf("vmov v%0d, v%0d", op[26:22], op[4:0]);
      ENC_L_SPLAT: return $sformatf("splat v%0d, s%0d:s%0d", op[26:22], op[7:4], op[3:0]);
      ENC_L_LOFSV: return $sformatf("lofsv v%0d", op[4:0]);
      default: return $sformatf("?%h", op);
    endcase
  endfunction

  function automatic string dis_compute(bit [31:0] op);
    /* verilator no_inline_task */
    string name;
    string dst = op[25] ? $sformatf("acc%0d", op[21:20]) : $sformatf("v%0d", op[24:20]);
    string a = op[19] ? $sformatf("acc%0d", op[15:14]) : $sformatf("v%0d", op[18:14]);
    string modifiers = "";
    case (op[31:27])
      ENC_C_NOP:   return (op == 0) ? "nop" : $sformatf("?%h", op);
      ENC_C_MUL:   name = "mul";
      ENC_C_MAC:   name = "mac";
      ENC_C_ADD:   name = "add";
      ENC_C_SUB:   name = "sub";
      ENC_C_MOV:   name = "mov";
      ENC_C_RCP:   name = "rcp";
      ENC_C_RSQ:   name = "rsq";
      ENC_C_Q2F32: name = "q2f32";
      ENC_C_Q2F16: name = "q2f16";
      ENC_C_F2Q:   name = "f2q";
      ENC_C_BCAST: name = "bcast";
      ENC_C_BFLY:  name = "bfly";
      ENC_C_RED:   name = "red";
      default:     return $sformatf("?%h", op);
    endcase
    if (op[8]) modifiers = {modifiers, $sformatf(" +acc%0d", op[7:6])};
    if (op[5]) modifiers = {modifiers, " conj_a"};
    if (op[4]) modifiers = {modifiers, " conj_c"};
    if (op[3]) modifiers = {modifiers, " neg"};
    if (op[2:0] != 0) modifiers = {modifiers, $sformatf(" sub%0d", op[2:0])};
    return $sformatf("%s%s %s, %s, v%0d%s", name, op[26] ? ".h" : "", dst, a, op[13:9], modifiers);
  endfunction

  function automatic string dis_bundle(bit [127:0] bundle);
    /* verilator no_inline_task */
    return $sformatf(
      "%s | %s | %s | %s",
      dis_scalar(
        bundle[31:0]
      ),
      dis_ls(
        bundle[63:32]
      ),
      dis_compute(
        bundle[95:64]
      ),
      dis_compute(
        bundle[127:96]
      )
    );
  endfunction

endpackage
