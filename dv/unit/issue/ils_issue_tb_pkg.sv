// =============================================================================
// ils_issue_tb_pkg.sv : Bundle encoder for the issue unit testbench
// =============================================================================

package ils_issue_tb_pkg;

  import ils_pkg::*;

  // ===========================================================================
  // Scalar and control slot
  // ===========================================================================

  function automatic logic [31:0] sc_alu(int rd, int rs1, int rs2, int func);
    return {5'h01, 4'(rd), 4'(rs1), 4'(rs2), 11'b0, 4'(func)};
  endfunction

  function automatic logic [31:0] sc_addi(int rd, int rs1, int imm);
    return {5'h02, 4'(rd), 4'(rs1), 4'b0, 15'(imm)};
  endfunction

  function automatic logic [31:0] sc_movi(int rd, int imm);
    return {5'h03, 4'(rd), 7'b0, 16'(imm)};
  endfunction

  function automatic logic [31:0] sc_movhi(int rd, int imm);
    return {5'h04, 4'(rd), 7'b0, 16'(imm)};
  endfunction

  function automatic logic [31:0] sc_seta(int ar, int field, int imm);
    return {5'h05, 3'(ar), 2'(field), 1'b0, 1'b0, 4'b0, 16'(imm)};
  endfunction

  function automatic logic [31:0] sc_seta_reg(int ar, int field, int rs);
    return {5'h05, 3'(ar), 2'(field), 1'b1, 1'b0, 4'(rs), 16'b0};
  endfunction

  function automatic logic [31:0] sc_loop(int end_pc, int count, int aren, int ar);
    return {5'h06, 11'(end_pc), 1'b0, 10'(count), 1'(aren), 3'(ar), 1'b0};
  endfunction

  function automatic logic [31:0] sc_loop_reg(int end_pc, int rs, int aren, int ar);
    return {5'h06, 11'(end_pc), 1'b1, 6'b0, 4'(rs), 1'(aren), 3'(ar), 1'b0};
  endfunction

  function automatic logic [31:0] sc_swait(int sem, int count);
    return {5'h07, 2'(sem), 17'b0, 8'(count)};
  endfunction

  function automatic logic [31:0] sc_spost(int sem, int count);
    return {5'h08, 2'(sem), 17'b0, 8'(count)};
  endfunction

  function automatic logic [31:0] sc_end();
    return {5'h09, 27'b0};
  endfunction

  function automatic logic [31:0] sc_lofs(int imm);
    return {5'h0A, 3'b0, 2'b0, 1'b0, 1'b0, 4'b0, 16'(imm)};
  endfunction

  function automatic logic [31:0] sc_lofs_reg(int rs);
    return {5'h0A, 3'b0, 2'b0, 1'b1, 1'b0, 4'(rs), 16'b0};
  endfunction

  // ===========================================================================
  // Load-store slot
  // ===========================================================================

  localparam int LD64 = 1;
  localparam int LD32 = 2;
  localparam int ST64 = 3;
  localparam int ST32 = 4;
  localparam int VMOV = 5;
  localparam int SPLAT = 6;
  localparam int LOFSV = 7;

  function automatic logic [31:0] ls_mem(int op, int vreg, int ar, int mode, int lofs, int imm);
    return {5'(op), 5'(vreg), 3'(ar), 2'(mode), 1'(lofs), 1'b0, 15'(imm)};
  endfunction

  function automatic logic [31:0] ls_vmov(int vd, int vs);
    return {5'(VMOV), 5'(vd), 17'b0, 5'(vs)};
  endfunction

  function automatic logic [31:0] ls_splat(int vd, int rs_hi, int rs_lo);
    return {5'(SPLAT), 5'(vd), 14'b0, 4'(rs_hi), 4'(rs_lo)};
  endfunction

  function automatic logic [31:0] ls_lofsv(int vs);
    return {5'(LOFSV), 5'b0, 17'b0, 5'(vs)};
  endfunction

  // ===========================================================================
  // Compute slots
  // ===========================================================================

  localparam int MUL = 'h01;
  localparam int MAC = 'h02;
  localparam int ADD = 'h03;
  localparam int SUB = 'h04;
  localparam int MOV = 'h05;
  localparam int RCP = 'h08;
  localparam int RSQ = 'h09;
  localparam int Q2F32 = 'h0A;
  localparam int Q2F16 = 'h0B;
  localparam int F2Q = 'h0C;
  localparam int BCAST = 'h10;
  localparam int BFLY = 'h11;
  localparam int RED = 'h12;

  typedef struct {
    int op;
    int fmt;
    int dacc;
    int dst;
    int aacc;
    int a;
    int c;
    int acc_en;
    int acc;
    int conj_a;
    int conj_c;
    int neg;
    int sub;
  } cop_fields_t;

  function automatic cop_fields_t cop_none();
    cop_fields_t fields;
    fields = '{default: 0};
    return fields;
  endfunction

  function automatic logic [31:0] cop_encode(cop_fields_t f);
    return {
      5'(f.op),
      1'(f.fmt),
      1'(f.dacc),
      5'(f.dst),
      1'(f.aacc),
      5'(f.a),
      5'(f.c),
      1'(f.acc_en),
      2'(f.acc),
      1'(f.conj_a),
      1'(f.conj_c),
      1'(f.neg),
      3'(f.sub)
    };
  endfunction

  // operation with vector operands a and c
  function automatic logic [31:0] cop_vv(int op, int dst, int a, int c);
    cop_fields_t fields;
    fields     = cop_none();
    fields.op  = op;
    fields.dst = dst;
    fields.a   = a;
    fields.c   = c;
    return cop_encode(fields);
  endfunction

  // operation with operand a only
  function automatic logic [31:0] cop_v(int op, int dst, int a, int fmt = 0);
    cop_fields_t fields;
    fields     = cop_none();
    fields.op  = op;
    fields.fmt = fmt;
    fields.dst = dst;
    fields.a   = a;
    return cop_encode(fields);
  endfunction

  function automatic logic [31:0] cop_mac(int dacc, int dst, int aacc, int a, int c, int acc_en,
                                          int acc);
    cop_fields_t fields;
    fields        = cop_none();
    fields.op     = MAC;
    fields.dacc   = dacc;
    fields.dst    = dst;
    fields.aacc   = aacc;
    fields.a      = a;
    fields.c      = c;
    fields.acc_en = acc_en;
    fields.acc    = acc;
    return cop_encode(fields);
  endfunction

  // ===========================================================================
  // Bundles and fetch entries
  // ===========================================================================

  function automatic bundle_t bundle(logic [31:0] sc, logic [31:0] ls, logic [31:0] c0,
                                     logic [31:0] c1);
    return bundle_t'({c1, c0, ls, sc});
  endfunction

  function automatic fetch_entry_t entry(int pc, bundle_t bits);
    fetch_entry_t fetched;
    fetched        = '0;
    fetched.pc     = PC_W'(pc);
    fetched.bundle = bits;
    fetched.fault  = FAULT_NONE;
    return fetched;
  endfunction

endpackage
