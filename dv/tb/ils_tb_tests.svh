// =============================================================================
// ils_tb_tests.svh : Directed top-level tests
// =============================================================================

// ===========================================================================
// Smoke
// ===========================================================================

class ils_test_smoke extends ils_tb_directed;
  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  virtual task body();
    env.randomize_dmem_image();
    fill_f32(input_base, 16);
    emit_load_inputs(4, 0, 1'b0);
    emit_output_pointer();
    void'(code.emit(.c0(add(4, 0, 1)), .c1(mul(5, 2, 3))));
    void'(code.emit(.ls(store_next(4)), .c0(asm::cop(C_MAC, 6, 0, 3, .acc_en(1'b0)))));
    void'(code.emit(.ls(store_next(5))));
    void'(code.emit(.ls(store_next(6))));
    void'(code.emit(.ls(asm::mem(L_ST32, 0, 6, AMODE_POSTIMM, 3))));
    void'(code.emit(.ls(asm::mem(L_ST32, 1, 6, AMODE_POSTIMM, 1))));
    void'(code.emit(asm::end_op()));
    execute();
    env.check_dmem(model);
  endtask
endclass

// ===========================================================================
// Loops
// ===========================================================================

// counts of one and zero, immediate and from a register
class ils_test_loop_counts extends ils_tb_directed;
  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  virtual task body();
    int unsigned at;
    env.randomize_dmem_image();
    fill_f32(input_base, 16);
    emit_load_inputs(4);
    emit_output_pointer();
    void'(code.emit(asm::seta(5, AFIELD_STEP, 6)));
    void'(code.emit(asm::seta(5, AFIELD_PTR, output_base + 200)));

    // immediate one
    at = code.cursor;
    void'(code.emit(asm::loop(at + 2, 1)));
    void'(code.emit(.c0(add(4, 0, 1))));
    void'(code.emit(.ls(store_next(4))));

    // immediate zero
    at = code.cursor;
    void'(code.emit(asm::loop(at + 2, 0), .ls(store_next(3))));
    void'(code.emit(.ls(store_next(0))));
    void'(code.emit(.ls(store_next(1))));

    // register zero and one
    void'(code.emit(asm::movi(1, 0)));
    at = code.cursor;
    void'(code.emit(asm::loop_sreg(at + 2, 1)));
    void'(code.emit(.ls(store_next(2))));
    void'(code.emit(.ls(store_next(3))));
    void'(code.emit(asm::movi(2, 1)));
    at = code.cursor;
    void'(code.emit(asm::loop_sreg(at + 1, 2)));
    void'(code.emit(.ls(store_next(2)), .c1(asm::cop(C_SUB, 5, 2, 3))));

    // single-bundle body of count one with an advance
    at = code.cursor;
    void'(code.emit(asm::loop(at + 1, 1, 1'b1, 5)));
    void'(code.emit(.ls(asm::mem(L_ST64, 5, 5, AMODE_OFFSET, 0))));
    void'(code.emit(.ls(asm::mem(L_ST64, 4, 5, AMODE_OFFSET, 0))));

    // register count of three after an immediate zero on the next bundle
    void'(code.emit(asm::movi(3, 3)));
    at = code.cursor;
    void'(code.emit(asm::loop(at + 1, 0)));
    void'(code.emit(.ls(store_next(0))));
    at = code.cursor;
    void'(code.emit(asm::loop_sreg(at + 1, 3, 1'b1, 5)));
    void'(code.emit(.ls(asm::mem(L_ST64, 1, 5, AMODE_POSTIMM, 2))));
    void'(code.emit(.ls(store_next(5))));
    void'(code.emit(asm::end_op()));
    execute();
    env.check_dmem(model);
  endtask
endclass

// a loop whose end is bundle 2047, with END there or falling off the end
class ils_test_loop_end_last extends ils_tb_directed;
  bit with_end;

  function new(string name, bit [63:0] seed, ils_tb_env env, bit with_end);
    super.new(name, seed, env);
    this.with_end = with_end;
  endfunction

  virtual task body();
    env.randomize_dmem_image();
    fill_f32(input_base, 16);
    code.cursor   = PMEM_DEPTH - 14;
    code.start_pc = 11'(code.cursor);
    void'(code.emit(asm::seta(6, AFIELD_STEP, 2)));
    emit_output_pointer();
    emit_load_inputs(2, 0, 1'b0);
    void'(code.emit(asm::loop(PMEM_DEPTH - 1, 3, 1'b1, 6)));
    void'(code.emit(.c0(add(2, 0, 1))));
    void'(code.emit(.c1(mul(3, 0, 1))));
    code.nops(PMEM_DEPTH - 1 - code.cursor);
    void'(code.emit(.ls(asm::mem(L_ST64, 2, 6, AMODE_OFFSET, 0)),
                    .sc(with_end ? asm::end_op() : 32'h0)));
    execute();
    if (with_end && model_result != ils_model_pkg::STEP_DONE)
      ils_tb_log::error("model did not end at bundle 2047");
    if (!with_end && model.fault_cause != 4)
      ils_tb_log::error($sformatf("model fault cause %0d, expected fetch end", model.fault_cause));
    env.check_dmem(model);
  endtask
endclass

// loop-end and last bundles that stall on operands and semaphores
class ils_test_loop_stall extends ils_tb_directed;
  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  virtual task body();
    int unsigned at;
    env.randomize_dmem_image();
    fill_f32(input_base, 16);
    emit_load_inputs(4);
    emit_output_pointer();
    void'(code.emit(asm::seta(6, AFIELD_STEP, 2)));

    // operand stall on the loop end, carried round the loop
    at = code.cursor;
    void'(code.emit(asm::loop(at + 2, 5, 1'b1, 6)));
    void'(code.emit(.c0(mul(4, 0, 1)), .c1(asm::cop(C_RCP, 5, 2))));
    void'(code.emit(.ls(asm::mem(L_ST64, 4, 6, AMODE_OFFSET, 0)), .c0(add(0, 4, 3))));

    // semaphore stall on the loop end
    at = code.cursor;
    void'(code.emit(asm::loop(at + 2, 3, 1'b1, 6)));
    void'(code.emit(asm::spost(1, 2)));
    void'(code.emit(asm::swait(1, 2), .ls(asm::mem(L_ST64, 5, 6, AMODE_OFFSET, 0))));

    // the last bundle waits for a reciprocal square root
    void'(code.emit(.c1(asm::cop(C_RSQ, 6, 3))));
    void'(code.emit(asm::end_op(), .ls(asm::mem(L_ST64, 6, 6, AMODE_OFFSET, 0))));
    execute();
    env.check_dmem(model);
  endtask
endclass

// a load on the loop end sees the old pointer, the next bundle the new one
class ils_test_loop_pointer extends ils_tb_directed;
  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  virtual task body();
    int unsigned at;
    env.randomize_dmem_image();
    void'(code.emit(asm::seta(0, AFIELD_PTR, input_base + 8)));
    void'(code.emit(asm::seta(0, AFIELD_STEP, 2)));
    void'(code.emit(asm::seta(1, AFIELD_PTR, input_base + 40)));
    void'(code.emit(asm::seta(1, AFIELD_STEP, 16'hFFFC)));
    emit_output_pointer();

    at = code.cursor;
    void'(code.emit(asm::loop(at + 3, 4, 1'b1, 0)));
    void'(code.emit(.ls(asm::mem(L_LD64, 1, 0, AMODE_OFFSET, 0))));
    void'(code.emit(.ls(store_next(1))));
    void'(code.emit(.ls(asm::mem(L_LD64, 2, 0, AMODE_OFFSET, 0))));
    void'(code.emit(.ls(asm::mem(L_LD64, 3, 0, AMODE_OFFSET, 0))));
    void'(code.emit(.ls(store_next(2))));
    void'(code.emit(.ls(store_next(3))));

    // post-increment on the loop end, summed with the advance
    at = code.cursor;
    void'(code.emit(asm::loop(at + 2, 3, 1'b1, 1)));
    void'(code.emit(.ls(asm::mem(L_LD64, 4, 1, AMODE_OFFSET, 0))));
    void'(code.emit(.ls(asm::mem(L_LD32, 5, 1, AMODE_POSTIMM, 7))));
    void'(code.emit(.ls(asm::mem(L_LD64, 6, 1, AMODE_OFFSET, 0))));
    void'(code.emit(.ls(store_next(4))));
    void'(code.emit(.ls(store_next(5))));
    void'(code.emit(.ls(store_next(6))));
    void'(code.emit(asm::end_op()));
    execute();
    env.check_dmem(model);
  endtask
endclass

// nested loops sharing one end, inner setups on every outer pass, and no
// cycle spent on any of it
class ils_test_nested_loops extends ils_tb_directed;
  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  function void emit_prologue();
    code = new();
    emit_load_inputs(4);
    emit_output_pointer();
    void'(code.emit(asm::seta(6, AFIELD_MLEN, 128)));
    void'(code.emit(asm::seta(6, AFIELD_MBASE, output_base)));
    void'(code.emit(asm::seta(5, AFIELD_PTR, output_base + 128)));
    void'(code.emit(asm::seta(5, AFIELD_STEP, 2)));
    void'(code.emit(asm::seta(5, AFIELD_MLEN, 64)));
    void'(code.emit(asm::seta(5, AFIELD_MBASE, output_base + 128)));
  endfunction

  function void emit_tail();
    code.nops(LAT_MAX + 4);
    void'(code.emit(asm::end_op()));
  endfunction

  virtual task body();
    counters_t straight;
    longint    straight_drain;
    longint    drain;
    int unsigned at;
    env.randomize_dmem_image();
    fill_f32(input_base, 16);

    // straight code gives the start and drain cost
    emit_prologue();
    code.nops(20);
    emit_tail();
    execute();
    straight        = counters;
    straight_drain = straight.cycles - straight.bundles - straight.stall_empty;

    // three levels on one end bundle
    emit_prologue();
    at = code.cursor;
    void'(code.emit(asm::loop(at + 6, 3, 1'b1, 5)));
    void'(code.emit(.ls(store_next(0))));
    void'(code.emit(asm::loop(at + 6, 4)));
    void'(code.emit(.ls(store_next(1))));
    void'(code.emit(asm::loop(at + 6, 2, 1'b1, 5)));
    void'(code.emit(.ls(store_next(2)), .c0(add(7, 0, 1))));
    void'(code.emit(.ls(asm::mem(L_ST64, 3, 5, AMODE_OFFSET, 0))));
    // single-bundle inner body set up on every pass
    at = code.cursor;
    void'(code.emit(asm::loop(at + 3, 5)));
    void'(code.emit(.ls(store_next(2))));
    void'(code.emit(asm::loop(at + 3, 3)));
    void'(code.emit(.ls(store_next(3))));
    emit_tail();
    execute();
    drain = counters.cycles - counters.bundles - counters.stall_empty;
    if (counters.stall_empty != straight.stall_empty || drain != straight_drain ||
        counters.stall_operand != 0 || counters.stall_order != 0 || counters.stall_memory != 0 ||
        counters.stall_semaphore != 0)
      ils_tb_log::error($sformatf("loops cost cycles: %s, straight code %s",
                                  env.counters_text(counters), env.counters_text(straight)));
    env.check_dmem(model);
  endtask
endclass

// a zero-count inner loop whose end is the outer loop's end
class ils_test_zero_inner extends ils_tb_directed;
  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  virtual task body();
    int unsigned at;
    env.randomize_dmem_image();
    emit_load_inputs(4);
    emit_output_pointer();
    void'(code.emit(asm::seta(5, AFIELD_PTR, input_base + 20)));
    void'(code.emit(asm::seta(5, AFIELD_STEP, 2)));
    void'(code.emit(asm::movi(1, 0)));

    // immediate zero
    at = code.cursor;
    void'(code.emit(asm::loop(at + 4, 3, 1'b1, 5)));
    void'(code.emit(.ls(store_next(0))));
    void'(code.emit(asm::loop(at + 4, 0), .ls(asm::mem(L_LD64, 8, 5, AMODE_OFFSET, 0))));
    void'(code.emit(.ls(store_next(1))));
    void'(code.emit(.ls(store_next(2))));
    void'(code.emit(.ls(store_next(8))));

    // register zero, two levels above it on the same end
    at = code.cursor;
    void'(code.emit(asm::loop(at + 5, 2, 1'b1, 5)));
    void'(code.emit(asm::loop(at + 5, 2)));
    void'(code.emit(.ls(store_next(3))));
    void'(code.emit(asm::loop_sreg(at + 5, 1), .ls(asm::mem(L_LD64, 9, 5, AMODE_OFFSET, 0))));
    void'(code.emit(.ls(store_next(0))));
    void'(code.emit(.ls(store_next(1))));
    void'(code.emit(.ls(store_next(9))));
    void'(code.emit(asm::end_op()));
    execute();
    env.check_dmem(model);
  endtask
endclass

// register-count inner loops on a shared end below an advancing outer loop
class ils_test_register_count extends ils_tb_directed;
  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  virtual task body();
    int unsigned at;
    env.randomize_dmem_image();
    emit_load_inputs(3);
    emit_output_pointer();
    void'(code.emit(asm::seta(4, AFIELD_PTR, input_base + 60)));
    void'(code.emit(asm::seta(4, AFIELD_STEP, 16'hFFFE)));
    void'(code.emit(asm::seta(5, AFIELD_PTR, input_base + 100)));
    void'(code.emit(asm::seta(5, AFIELD_STEP, 4)));
    void'(code.emit(asm::movi(4, 3)));
    void'(code.emit(asm::movi(5, 2)));

    // outer advance only
    at = code.cursor;
    void'(code.emit(asm::loop(at + 5, 4, 1'b1, 4)));
    void'(code.emit(.ls(store_next(0))));
    void'(code.emit(asm::loop_sreg(at + 5, 4)));
    void'(code.emit(.ls(asm::mem(L_LD64, 3, 4, AMODE_OFFSET, 0))));
    void'(code.emit(.ls(store_next(3))));
    void'(code.emit(.ls(store_next(1))));
    void'(code.emit(.ls(asm::mem(L_LD64, 4, 4, AMODE_OFFSET, 0))));
    void'(code.emit(.ls(store_next(4))));

    // both levels advance, the inner from a register count
    at = code.cursor;
    void'(code.emit(asm::loop(at + 4, 3, 1'b1, 4)));
    void'(code.emit(asm::loop_sreg(at + 4, 5, 1'b1, 5)));
    void'(code.emit(.ls(asm::mem(L_LD64, 5, 5, AMODE_OFFSET, 0))));
    void'(code.emit(.ls(asm::mem(L_LD64, 6, 4, AMODE_OFFSET, 0))));
    void'(code.emit(.ls(store_next(5))));
    void'(code.emit(.ls(asm::mem(L_LD64, 7, 4, AMODE_OFFSET, 0))));
    void'(code.emit(.ls(asm::mem(L_LD64, 8, 5, AMODE_OFFSET, 0))));
    void'(code.emit(.ls(store_next(7))));
    void'(code.emit(.ls(store_next(8))));
    void'(code.emit(asm::end_op()));
    execute();
    env.check_dmem(model);
  endtask
endclass

// rings wrapped at both edges with summed steps
class ils_test_modulo extends ils_tb_directed;
  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  task emit_ring(int unsigned ar, int unsigned base, int unsigned length, int unsigned step,
                 int unsigned pointer);
    void'(code.emit(asm::seta(ar, AFIELD_MBASE, base)));
    void'(code.emit(asm::seta(ar, AFIELD_MLEN, length)));
    void'(code.emit(asm::seta(ar, AFIELD_STEP, step)));
    void'(code.emit(asm::seta(ar, AFIELD_PTR, pointer)));
  endtask

  virtual task body();
    int unsigned at;
    int unsigned top;
    env.randomize_dmem_image();
    top = 2 * TB_DMEM_WORDS;
    emit_output_pointer();
    emit_ring(0, 8, 12, 16'hFFFA, 10);
    emit_ring(1, 40, 16, 10, 46);
    emit_ring(2, 16'hFFF0, 16, 16'hFFFE, 16'hFFF2);
    emit_ring(3, top - 8, 8, 4, top - 4);
    emit_ring(4, output_base + 100, 6, 2, output_base + 104);

    at = code.cursor;
    void'(code.emit(asm::loop(at + 6, 9, 1'b1, 0)));
    // offsets across both edges
    void'(code.emit(.ls(asm::mem(L_LD64, 1, 0, AMODE_OFFSET, 13))));
    void'(code.emit(.ls(asm::mem(L_LD64, 2, 0, AMODE_OFFSET, -5))));
    // post-increment summed with the loop advance
    void'(code.emit(.ls(asm::mem(L_LD64, 3, 1, AMODE_POSTIMM, 6))));
    void'(code.emit(.ls(asm::mem(L_LD32, 4, 2, AMODE_POSTSTEP, 0))));
    void'(code.emit(.ls(asm::mem(L_LD64, 5, 3, AMODE_POSTSTEP, 0)), .c0(add(10, 1, 2, 1'b1))));
    void'(code.emit(.ls(asm::mem(L_LD64, 6, 0, AMODE_POSTIMM, 4)), .c1(mul(11, 3, 5, 1'b1))));
    void'(code.emit(.ls(asm::mem(L_ST64, 1, 4, AMODE_POSTIMM, 4))));
    void'(code.emit(.ls(store_next(2))));
    void'(code.emit(.ls(store_next(3))));
    void'(code.emit(.ls(store_next(4))));
    void'(code.emit(.ls(store_next(5))));
    void'(code.emit(.ls(store_next(6))));
    void'(code.emit(.ls(asm::mem(L_ST32, 6, 4, AMODE_POSTIMM, -3))));
    void'(code.emit(asm::end_op()));
    execute();
    env.check_dmem(model);
  endtask
endclass

// a lane-offset write followed at once by a load that uses it
class ils_test_lane_offset extends ils_tb_directed;
  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  virtual task body();
    env.randomize_dmem_image();
    emit_load_inputs(4);
    emit_output_pointer();
    void'(code.emit(asm::seta(0, AFIELD_PTR, input_base + 16)));
    void'(code.emit(asm::movi(2, 5)));

    void'(code.emit(asm::lofs(6)));
    void'(code.emit(.ls(asm::mem(L_LD64, 4, 0, AMODE_OFFSET, 0, 1'b1))));
    void'(code.emit(.ls(asm::mem(L_ST64, 4, 6, AMODE_POSTIMM, 2, 1'b1))));
    void'(code.emit(.ls(asm::lofsv(3))));
    void'(code.emit(.ls(asm::mem(L_ST64, 1, 6, AMODE_POSTIMM, 2, 1'b1))));
    // same bundle uses the old offset, the next one the new
    void'(code.emit(asm::lofs_sreg(2), .ls(asm::mem(L_LD64, 5, 0, AMODE_OFFSET, 2, 1'b1))));
    void'(code.emit(.ls(asm::mem(L_LD32, 6, 0, AMODE_OFFSET, 3, 1'b1))));
    void'(code.emit(.ls(asm::lofsv(2))));
    void'(code.emit(.ls(asm::mem(L_LD64, 7, 0, AMODE_OFFSET, 4, 1'b1))));
    void'(code.emit(.ls(store_next(5))));
    void'(code.emit(.ls(store_next(6))));
    void'(code.emit(.ls(store_next(7))));
    void'(code.emit(asm::end_op()));
    execute();
    env.check_dmem(model);
  endtask
endclass

// ===========================================================================
// Arithmetic corners
// ===========================================================================

// add, subtract, multiply and move with infinities, signed zeros and NaNs
class ils_test_fp_specials extends ils_tb_directed;
  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  function bit [31:0] special_f32();
    bit [31:0] table32[12];
    table32 = '{32'h0000_0000, 32'h8000_0000, 32'h7F80_0000, 32'hFF80_0000, 32'h7FC0_0001,
                32'hFFC0_0000, 32'h7F80_0001, 32'h3F80_0000, 32'hBF80_0000, 32'h7F7F_FFFF,
                32'h0000_0001, 32'h0080_0000};
    return table32[rng.below(12)];
  endfunction

  function bit [15:0] special_f16();
    bit [15:0] table16[11];
    table16 = '{16'h0000, 16'h8000, 16'h7C00, 16'hFC00, 16'h7E01, 16'hFE00, 16'h7C01, 16'h3C00,
                16'hBC00, 16'h7BFF, 16'h0001};
    return table16[rng.below(11)];
  endfunction

  virtual task body();
    int unsigned at;
    env.randomize_dmem_image();
    for (int unsigned lane = 0; lane < TB_LANES; lane++)
      for (int unsigned addr32 = input_base; addr32 < input_base + 256; addr32 += 4) begin
        env.dmem_image[lane][addr32]     = special_f32();
        env.dmem_image[lane][addr32 + 1] = special_f32();
        env.dmem_image[lane][addr32 + 2] = {special_f16(), special_f16()};
        env.dmem_image[lane][addr32 + 3] = {special_f16(), special_f16()};
      end
    void'(code.emit(asm::seta(7, AFIELD_PTR, input_base)));
    emit_output_pointer();
    void'(code.emit(asm::seta(6, AFIELD_MLEN, 256)));
    void'(code.emit(asm::seta(6, AFIELD_MBASE, output_base)));
    at = code.cursor;
    void'(code.emit(asm::loop(at + 10, 32)));
    void'(code.emit(.ls(asm::mem(L_LD64, 0, 7, AMODE_POSTIMM, 2))));
    void'(code.emit(.ls(asm::mem(L_LD64, 1, 7, AMODE_POSTIMM, 2))));
    void'(code.emit(.ls(asm::mem(L_LD64, 2, 7, AMODE_POSTIMM, 2))));
    void'(code.emit(.ls(asm::mem(L_LD64, 3, 7, AMODE_POSTIMM, 2))));
    void'(code.emit(.c0(add(4, 0, 1)), .c1(asm::cop(C_SUB, 5, 0, 1, .conj_c(1'b1)))));
    void'(code.emit(.c0(add(6, 2, 3, 1'b1)), .c1(asm::cop(C_SUB, 7, 2, 3, 1'b1, .neg(1'b1)))));
    void'(code.emit(.c0(asm::cop(C_MOV, 8, 1)), .c1(mul(9, 0, 1))));
    void'(code.emit(.ls(store_next(4)), .c0(mul(10, 2, 3, 1'b1)),
                    .c1(asm::cop(C_MAC, 11, 1, 0, .conj_a(1'b1)))));
    void'(code.emit(.ls(store_next(5)), .c0(asm::cop(C_SUB, 12, 1, 0, .neg(1'b1)))));
    void'(code.emit(.ls(store_next(6)), .c1(asm::cop(C_MOV, 13, 3))));
    void'(code.emit(.ls(store_next(7))));
    void'(code.emit(.ls(store_next(8))));
    void'(code.emit(.ls(store_next(9))));
    void'(code.emit(.ls(store_next(10))));
    void'(code.emit(.ls(store_next(11))));
    void'(code.emit(.ls(store_next(12))));
    void'(code.emit(.ls(store_next(13))));
    void'(code.emit(asm::end_op()));
    code.put(at, asm::bundle(asm::loop(code.cursor - 2, 32)));
    execute();
    env.check_dmem(model);
  endtask
endclass

// binary16 accumulation that overflows and keeps going
class ils_test_f16_overflow extends ils_tb_directed;
  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  virtual task body();
    int unsigned at;
    env.randomize_dmem_image();
    // magnitudes of 128 to 255 make products near 2^15
    for (int unsigned lane = 0; lane < TB_LANES; lane++)
      for (int unsigned addr32 = input_base; addr32 < input_base + 16; addr32++)
        env.dmem_image[lane][addr32] = {1'(rng.below(4) == 0), 5'd22, 10'(rng.next32()),
                                        1'(rng.below(4) == 0), 5'd22, 10'(rng.next32())};
    emit_load_inputs(4);
    emit_output_pointer();
    void'(code.emit(.c0(asm::cop(C_MUL, 0, 0, 1, 1'b1, .dst_acc(1'b1))),
                    .c1(asm::cop(C_MUL, 1, 2, 3, 1'b1, .dst_acc(1'b1)))));
    at = code.cursor;
    void'(code.emit(asm::loop(at + 2, 6)));
    void'(code.emit(.c0(asm::cop(C_MAC, 0, 0, 1, 1'b1, .dst_acc(1'b1), .acc_en(1'b1), .acc(0))),
                    .c1(asm::cop(C_MAC, 1, 2, 3, 1'b1, .dst_acc(1'b1), .acc_en(1'b1), .acc(1),
                                 .conj_c(1'b1)))));
    void'(code.emit(.c0(asm::cop(C_MOV, 4, 0, .a_acc(1'b1))),
                    .c1(asm::cop(C_MOV, 5, 1, .a_acc(1'b1)))));
    void'(code.emit(.ls(store_next(4)),
                    .c0(asm::cop(C_ADD, 6, 0, 4, 1'b1, .a_acc(1'b1)))));
    void'(code.emit(.ls(store_next(5))));
    void'(code.emit(.ls(store_next(6))));
    void'(code.emit(asm::end_op()));
    execute();
    env.check_dmem(model);
  endtask
endclass

// ===========================================================================
// Permute
// ===========================================================================

// broadcast, butterfly and reduction, with slot 1 result-path and
// write-after-write stalls against the multiply and special-function units
class ils_test_permute extends ils_tb_directed;
  localparam int unsigned RED_F32_CASES = 6;
  localparam int unsigned RED_F16_CASES = 4;

  int unsigned red_base;

  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
    red_base = input_base + 32;
  endfunction

  // ---------------------------------------------------------------------------
  // Data
  // ---------------------------------------------------------------------------

  function bit [31:0] special_f32();
    bit [31:0] table32[12];
    table32 = '{32'h0000_0000, 32'h8000_0000, 32'h7F80_0000, 32'hFF80_0000, 32'h7FC0_0001,
                32'hFFC0_0000, 32'h7F80_0001, 32'h3F80_0000, 32'hBF80_0000, 32'h7F7F_FFFF,
                32'h8000_0001, 32'h0080_0000};
    return table32[rng.below(12)];
  endfunction

  function bit [15:0] special_f16();
    bit [15:0] table16[11];
    table16 = '{16'h0000, 16'h8000, 16'h7C00, 16'hFC00, 16'h7E01, 16'hFE00, 16'h7C01, 16'h3C00,
                16'hBC00, 16'h7BFF, 16'h8001};
    return table16[rng.below(11)];
  endfunction

  // one component of register case number index in every lane
  function void put_f32(int unsigned index, int unsigned lane, bit imag, bit [31:0] value);
    env.dmem_image[lane][red_base+2*index+imag] = value;
  endfunction

  function void put_f16(int unsigned index, int unsigned lane, int unsigned element, bit imag,
                        bit [15:0] value);
    int unsigned addr32;
    addr32 = red_base + 2 * index + element;
    if (imag) env.dmem_image[lane][addr32][31:16] = value;
    else env.dmem_image[lane][addr32][15:0] = value;
  endfunction

  function bit [15:0] get_f16(int unsigned index, int unsigned lane, int unsigned element,
                              bit imag);
    bit [31:0] word;
    word = env.dmem_image[lane][red_base+2*index+element];
    return imag ? word[31:16] : word[15:0];
  endfunction

  function void fill_reductions();
    int unsigned half;
    int unsigned last;
    int unsigned index;
    half = TB_LANES / 2;
    last = TB_LANES - 1;
    fill_f32(red_base, 2 * RED_F32_CASES);
    fill_f16(red_base + 2 * RED_F32_CASES, 2 * RED_F16_CASES);

    // binary32 opposite infinities, at the first level and at the top
    put_f32(0, 0, 1'b0, 32'h7F80_0000);
    put_f32(0, 1, 1'b0, 32'hFF80_0000);
    put_f32(0, 0, 1'b1, 32'hFF80_0000);
    put_f32(0, half, 1'b1, 32'h7F80_0000);

    // quiet NaN beside an infinity, signaling NaN
    put_f32(1, 0, 1'b0, 32'hFF80_0000);
    put_f32(1, 1, 1'b0, 32'h7FC0_0001);
    put_f32(1, last, 1'b1, 32'h7FA0_0000);

    // upper half cancels the lower half, negative zeros
    for (int unsigned lane = 0; lane < TB_LANES; lane++) begin
      if (lane >= half)
        put_f32(2, lane, 1'b0, env.dmem_image[lane-half][red_base+4] ^ 32'h8000_0000);
      put_f32(2, lane, 1'b1, 32'h8000_0000);
    end

    // subnormals, and a normal minus a subnormal
    for (int unsigned lane = 0; lane < TB_LANES; lane++) begin
      put_f32(3, lane, 1'b0, {1'(rng.below(2)), 8'd0, 23'(rng.next32())});
      put_f32(3, lane, 1'b1, 32'h8000_0000);
    end
    put_f32(3, 0, 1'b1, 32'h0080_0000);
    put_f32(3, 1, 1'b1, 32'h8000_0001);

    // overflow of both signs
    for (int unsigned lane = 0; lane < TB_LANES; lane++) put_f32(4, lane, 1'b0, 32'h7F7F_FFFF);
    put_f32(4, 0, 1'b1, 32'hFF7F_FFFF);
    put_f32(4, 1, 1'b1, 32'hFF00_0000);

    for (int unsigned lane = 0; lane < TB_LANES; lane++) begin
      put_f32(5, lane, 1'b0, special_f32());
      put_f32(5, lane, 1'b1, special_f32());
    end

    // binary16 infinities and NaNs
    index = RED_F32_CASES;
    put_f16(index, 0, 0, 1'b0, 16'h7C00);
    put_f16(index, 1, 0, 1'b0, 16'hFC00);
    put_f16(index, 0, 0, 1'b1, 16'hFC00);
    put_f16(index, half, 0, 1'b1, 16'h7C00);
    put_f16(index, last, 1, 1'b0, 16'h7E01);
    put_f16(index, 1, 1, 1'b1, 16'h7C01);

    // binary16 cancellation, negative zeros and subnormals
    index = RED_F32_CASES + 1;
    for (int unsigned lane = 0; lane < TB_LANES; lane++) begin
      if (lane >= half)
        put_f16(index, lane, 0, 1'b0, get_f16(index, lane - half, 0, 1'b0) ^ 16'h8000);
      put_f16(index, lane, 0, 1'b1, 16'h8000);
      put_f16(index, lane, 1, 1'b0, {1'(rng.below(2)), 5'd0, 10'(rng.next32())});
      put_f16(index, lane, 1, 1'b1, 16'h8000);
    end
    put_f16(index, 0, 1, 1'b1, 16'h0400);
    put_f16(index, 1, 1, 1'b1, 16'h8001);

    // binary16 overflow of both signs
    index = RED_F32_CASES + 2;
    for (int unsigned lane = 0; lane < TB_LANES; lane++) begin
      put_f16(index, lane, 0, 1'b0, 16'h7BFF);
      put_f16(index, lane, 1, 1'b0, 16'h7800);
    end
    put_f16(index, 0, 0, 1'b1, 16'hFBFF);
    put_f16(index, 1, 0, 1'b1, 16'hF800);

    index = RED_F32_CASES + 3;
    for (int unsigned lane = 0; lane < TB_LANES; lane++)
      for (int unsigned element = 0; element < 2; element++) begin
        put_f16(index, lane, element, 1'b0, special_f16());
        put_f16(index, lane, element, 1'b1, special_f16());
      end
  endfunction

  // ---------------------------------------------------------------------------
  // Code
  // ---------------------------------------------------------------------------

  // a compute slot 1 operation of the given latency
  function bit [31:0] slot1_op(int unsigned latency, int unsigned dst, int unsigned a,
                               int unsigned variant);
    case (latency)
      LAT_PERM_XCHG:
      return variant[0] ? asm::cop(C_BFLY, dst, a, .sub(variant % $clog2(TB_LANES))) :
          asm::cop(C_BCAST, dst, a, variant % 16);
      LAT_CMAC:
      return variant[0] ? asm::cop(C_MAC, dst, a, 5) : mul(dst, a, 3);
      LAT_SFU: return asm::cop(C_RCP, dst, a);
      default: return asm::cop(C_RED, dst, a, .fmt(variant[0]));
    endcase
  endfunction

  // A longer slot 1 operation, then after gap bundles a shorter one. Slot 0
  // multiplies in between to show that its own result path is separate.
  function void emit_pair(int unsigned first, int unsigned second, int unsigned gap,
                          int unsigned variant);
    void'(code.emit(.c1(slot1_op(first, 28, variant % 4, variant))));
    for (int unsigned i = 1; i < gap; i++)
    void'(code.emit(.c0(i[0] ? mul(27, 1, 2) : asm::cop(C_MAC, 27, 0, 5))));
    void'(code.emit(.c0(mul(26, 2, 0)), .c1(slot1_op(second, 29, (variant + 1) % 4, variant + 1))));
  endfunction

  virtual task body();
    int unsigned lane_bits;
    int unsigned latency[4];
    int unsigned variant;
    int unsigned gap;
    lane_bits = $clog2(TB_LANES);
    latency   = '{LAT_PERM_RED, LAT_SFU, LAT_CMAC, LAT_PERM_XCHG};

    env.randomize_dmem_image();
    fill_f32(input_base, 8);
    fill_reductions();
    emit_load_inputs(4, 0, 1'b0);
    emit_load_inputs(RED_F32_CASES + RED_F16_CASES, 16, 1'b0);
    emit_output_pointer();

    // lane selectors, wider than four bits on purpose
    void'(code.emit(asm::movi(1, 0)));
    void'(code.emit(asm::movi(2, 3)));
    void'(code.emit(asm::movi(3, 6)));
    void'(code.emit(asm::movi(4, 15)));
    void'(code.emit(asm::movi(5, -1)));
    void'(code.emit(asm::movi(6, 'h12A)));
    void'(code.emit(asm::movi(7, -7)));
    void'(code.emit(asm::movhi(8, 16'h4000)));
    void'(code.emit(asm::movhi(9, 16'hBF00)));
    void'(code.emit(.ls(asm::splat(5, 9, 8))));
    code.nops(LAT_LS);

    // broadcast from an immediate lane
    for (int unsigned lane = 0; lane < 16; lane++)
    void'(code.emit(.c0(lane % 4 == 0 ? mul(26, 2, 3) : 32'h0),
                    .c1(asm::cop(C_BCAST, 8 + lane % 8, lane % 2, lane))));

    // broadcast from a scalar lane
    for (int unsigned rs = 1; rs < 8; rs++)
    void'(code.emit(.c1(asm::cop(C_BCAST, 8 + rs, rs[0] ? 2 : 5, rs, .sub(1)))));

    // broadcast of a slot 1 accumulator
    void'(code.emit(.c1(asm::cop(C_MUL, 0, 0, 5, .dst_acc(1'b1)))));
    void'(code.emit(.c1(asm::cop(C_BCAST, 15, 0, TB_LANES - 1, .a_acc(1'b1)))));
    void'(code.emit(.c1(asm::cop(C_MAC, 14, 1, 2, .acc_en(1'b1), .acc(0)))));

    // butterflies, then a chain through forwarding
    for (int unsigned k = 0; k < lane_bits; k++)
    void'(code.emit(.c1(asm::cop(C_BFLY, 8 + k, 3, .sub(k)))));
    void'(code.emit(.c1(asm::cop(C_BFLY, 12, 8, .sub(lane_bits - 1)))));
    void'(code.emit(.c1(asm::cop(C_BCAST, 13, 12, 1))));
    void'(code.emit(.c1(asm::cop(C_BFLY, 11, 13, .sub(0)))));

    // reductions back to back, then a broadcast of the first
    for (int unsigned i = 0; i < RED_F32_CASES + RED_F16_CASES; i++)
    void'(code.emit(.c0(i[0] ? asm::cop(C_MAC, 27, 2, 3) : 32'h0),
                    .c1(asm::cop(C_RED, 16 + i, 16 + i, .fmt(i >= RED_F32_CASES)))));
    void'(code.emit(.c1(asm::cop(C_BCAST, 10, 16, 0))));

    // Slot 1 results of different latencies one cycle either side of a
    // shared landing cycle, then the shorter operation first.
    variant = 0;
    for (int unsigned i = 0; i < 4; i++)
      for (int unsigned j = i + 1; j < 4; j++) begin
        for (int unsigned offset = 0; offset < 3; offset++) begin
          gap = latency[i] - latency[j] + offset - 1;
          if (gap == 0) continue;
          emit_pair(latency[i], latency[j], gap, variant);
          variant++;
        end
        emit_pair(latency[j], latency[i], 1, variant);
        variant++;
      end

    // one register written by different latencies in consecutive bundles
    void'(code.emit(.c1(asm::cop(C_RED, 30, 0))));
    void'(code.emit(.c0(mul(30, 1, 2))));
    void'(code.emit(.c1(asm::cop(C_RCP, 31, 1))));
    void'(code.emit(.c1(asm::cop(C_BCAST, 31, 2, 1))));
    void'(code.emit(.c0(asm::cop(C_MAC, 30, 0, 3))));
    void'(code.emit(.c1(asm::cop(C_BFLY, 30, 3, .sub(0)))));
    void'(code.emit(.c1(asm::cop(C_BFLY, 31, 0, .sub(lane_bits - 1)))));
    void'(code.emit(.c0(mul(31, 2, 3))));
    void'(code.emit(.c1(asm::cop(C_RED, 31, 1))));
    void'(code.emit(.ls(asm::mem(L_LD64, 31, 7, AMODE_OFFSET, 0))));
    void'(code.emit(.c1(mul(30, 0, 1))));
    void'(code.emit(.c1(asm::cop(C_RCP, 30, 2))));
    void'(code.emit(.c1(asm::cop(C_BCAST, 30, 3, 2))));
    void'(code.emit(.c0(asm::cop(C_MAC, 30, 1, 1))));
    void'(code.emit(.c1(asm::cop(C_RED, 31, 2, .fmt(1'b1)))));
    void'(code.emit(.c1(asm::cop(C_RCP, 31, 3))));
    void'(code.emit(.c1(asm::cop(C_MAC, 31, 0, 1))));
    void'(code.emit(.c1(asm::cop(C_BCAST, 30, 1, 3))));
    void'(code.emit(.c1(asm::cop(C_RED, 30, 2))));
    void'(code.emit(.c1(asm::cop(C_BFLY, 30, 0, .sub(0)))));
    void'(code.emit(.c1(asm::cop(C_RED, 29, 0))));
    void'(code.emit(.c1(asm::cop(C_BCAST, 28, 29, TB_LANES - 1))));

    // results
    for (int unsigned vs = 8; vs < 32; vs++) void'(code.emit(.ls(store_next(vs))));
    void'(code.emit(asm::end_op()));
    execute();
    env.check_dmem(model);
  endtask
endclass

// ===========================================================================
// Program end and faults
// ===========================================================================

// a stalled END followed by an illegal bundle ends DONE with every store
class ils_test_stalled_end extends ils_tb_directed;
  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  virtual task body();
    env.randomize_dmem_image();
    fill_f32(input_base, 16);
    emit_load_inputs(4);
    emit_output_pointer();
    void'(code.emit(.ls(store_next(0)), .c1(asm::cop(C_RCP, 5, 1))));
    void'(code.emit(.ls(store_next(1)), .c0(mul(4, 2, 3))));
    void'(code.emit(asm::end_op(), .ls(store_next(5))));
    code.put(code.cursor, '1);
    code.put(code.cursor + 1, '1);
    execute();
    env.check_dmem(model);
  endtask
endclass

class ils_test_end_last extends ils_tb_directed;
  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  virtual task body();
    env.randomize_dmem_image();
    fill_f32(input_base, 16);
    code.cursor   = PMEM_DEPTH - 9;
    code.start_pc = 11'(code.cursor);
    emit_load_inputs(2, 0, 1'b0);
    emit_output_pointer();
    void'(code.emit(.c0(mul(2, 0, 1))));
    void'(code.emit(.ls(store_next(0))));
    void'(code.emit(.ls(store_next(1))));
    void'(code.emit(.c1(asm::cop(C_RSQ, 3, 0))));
    void'(code.emit(asm::end_op(), .ls(store_next(3))));
    if (code.cursor != PMEM_DEPTH) ils_tb_log::error("END is not on bundle 2047");
    execute();
    env.check_dmem(model);
  endtask
endclass

// one run per fault, each after a few legal bundles, START from FAULTED
class ils_test_faults extends ils_tb_directed;
  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  function void begin_case();
    code = new();
    emit_load_inputs(2, 0, 1'b0);
    emit_output_pointer();
    void'(code.emit(.c1(mul(2, 0, 1))));
    void'(code.emit(.ls(store_next(0))));
  endfunction

  task finish_case(string what, int unsigned cause);
    void'(code.emit(.ls(store_next(2))));
    void'(code.emit(asm::end_op()));
    execute(1'b0);
    if (model.fault_cause != cause)
      ils_tb_log::error($sformatf("%s: model fault cause %0d, expected %0d", what,
                                  model.fault_cause, cause));
  endtask

  virtual task body();
    int unsigned at;
    env.randomize_dmem_image();
    fill_f32(input_base, 16);
    env.load_dmem();
    prepare_model(1'b1);

    begin_case();
    void'(code.emit({S_ALU, 23'd0, 4'hC}));
    finish_case("ALU function 0xC", 1);

    begin_case();
    void'(code.emit(.ls(asm::mem(L_LD64, 3, 7, amode_e'(2'd3), 0))));
    finish_case("address mode 3", 1);

    begin_case();
    void'(code.emit(.c0(asm::cop(C_RCP, 3, 0))));
    finish_case("RCP in slot 0", 1);

    begin_case();
    void'(code.emit(.ls(asm::mem(L_LD64, 3, 7, AMODE_OFFSET, 0)), .c0(add(3, 0, 1))));
    finish_case("two slots on v3", 1);

    begin_case();
    void'(code.emit(asm::seta(7, AFIELD_STEP, 2), .ls(asm::mem(L_LD64, 3, 7, AMODE_OFFSET, 0))));
    finish_case("SETA and use of a7", 1);

    begin_case();
    void'(code.emit(asm::lofs(1), .ls(asm::lofsv(0))));
    finish_case("LOFS with LOFSV", 1);

    begin_case();
    void'(code.emit(.c1(asm::cop(C_BFLY, 3, 0, .sub($clog2(TB_LANES))))));
    finish_case("BFLY past the lanes", 1);

    begin_case();
    void'(code.emit(.c1({C_NOP, 26'd0, 1'b1})));
    finish_case("stray bit in a NOP slot", 1);

    begin_case();
    at = code.cursor;
    void'(code.emit(asm::loop(at + 8, 2)));
    void'(code.emit(asm::loop(at + 8, 2)));
    void'(code.emit(asm::loop(at + 8, 2)));
    void'(code.emit(asm::loop(at + 8, 0)));
    code.nops(5);
    finish_case("fourth loop level", 2);

    begin_case();
    at = code.cursor;
    void'(code.emit(asm::loop(at + 4, 2)));
    void'(code.emit(asm::loop(at + 5, 0)));
    code.nops(5);
    finish_case("inner loop past the outer end", 3);

    begin_case();
    at = code.cursor;
    void'(code.emit(asm::loop(at, 1)));
    finish_case("loop ending on its own bundle", 3);
  endtask
endclass

// An illegal LOOP bundle that would also fault on loop depth or nesting
// must report the illegal encoding. Each case starts from reset.
class ils_test_fault_priority extends ils_tb_directed;
  localparam int unsigned FIRST = 'h12C;
  localparam int unsigned LAST = 'h137;

  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  // Slot 0 words from FIRST on, no-operations up to END at LAST. The words
  // are also held against the encodings written out in the case.
  function void place(bit [31:0] scalar[$], bit [31:0] written[$], bit [31:0] slot1 = '0);
    code          = new();
    code.start_pc = 11'(FIRST);
    for (int unsigned pc = FIRST; pc < LAST; pc++) code.put(pc, '0);
    foreach (scalar[i]) begin
      code.put(FIRST + i, asm::bundle(.sc(scalar[i]), .c1(i == scalar.size() - 1 ? slot1 : '0)));
      if (scalar[i] != written[i])
        ils_tb_log::error(
          $sformatf(
          "encoder gave 0x%08x at 0x%03x, expected 0x%08x", scalar[i], FIRST + i, written[i]));
    end
    code.put(LAST, asm::bundle(asm::end_op()));
  endfunction

  task run_case(string what, bit [31:0] fault_expected);
    bit [31:0] fault;
    model = null;
    prepare_model(1'b0);
    run_model();
    if (model_result != ils_model_pkg::STEP_FAULT || model.fault_cause != fault_expected[2:0] ||
        model.fault_pc != fault_expected[27:16])
      ils_tb_log::error($sformatf(
                        "%s: model result %0d cause %0d at 0x%03x, expected FAULT 0x%08x",
                        what,
                        model_result,
                        model.fault_cause,
                        model.fault_pc,
                        fault_expected
                        ));
    load_all(1'b0);
    launch();
    finish_run();
    expect_state(RUN_FAULTED, what);
    env.reg_read(REG_FAULT, fault);
    if (fault != fault_expected)
      ils_tb_log::error($sformatf("%s: FAULT 0x%08x, expected 0x%08x", what, fault, fault_expected
                        ));
    check_run();
  endtask

  // Reset on a falling edge, away from the rising edge the core uses
  task reset_between();
    @(negedge env.reset_vif.clk);
    prologue();
  endtask

  virtual task body();
    bit [31:0] scalar[$];

    // three loops active, then a fourth setup with bit 0 set
    scalar = '{asm::loop('h136, 2), asm::loop('h135, 2), asm::loop('h134, 2)};
    scalar.push_back(asm::loop('h133, 2) | 32'h1);
    place(scalar, '{32'h3136_0040, 32'h3135_0040, 32'h3134_0040, 32'h3133_0041});
    run_case("illegal fourth setup", 32'h012F_0001);

    // a legal fourth setup with compute slot 1 all ones
    reset_between();
    scalar[3] = asm::loop('h133, 2);
    place(scalar, '{32'h3136_0040, 32'h3135_0040, 32'h3134_0040, 32'h3133_0040}, 32'hFFFF_FFFF);
    run_case("fourth setup with an illegal slot 1", 32'h012F_0001);

    // an illegal setup that ends past the outer loop
    reset_between();
    scalar = '{asm::loop('h12F, 2), asm::loop('h131, 2) | 32'h1};
    place(scalar, '{32'h312F_0040, 32'h3131_0041});
    run_case("illegal setup past the outer end", 32'h012D_0001);
  endtask
endclass

// ===========================================================================
// Run control
// ===========================================================================

// HALT, STEP and RESUME keep the loop state and the full program result
class ils_test_halt_step extends ils_tb_directed;
  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  virtual task body();
    counters_t earlier;
    counters_t later;
    env.randomize_dmem_image();
    fill_f32(input_base, 16);
    emit_long_loop(20, 30);
    prepare_model(1'b1);
    run_model();
    load_all();
    launch();
    wait_issued(200);
    env.reg_write(REG_CONTROL, CMD_HALT);
    wait_state(RUN_HALTED);
    for (int unsigned i = 0; i < 4; i++) begin
      env.read_counters(earlier);
      env.reg_write(REG_CONTROL, CMD_STEP);
      wait_state(RUN_HALTED);
      env.read_counters(later);
      if (later.bundles != earlier.bundles + 1)
        ils_tb_log::error($sformatf("STEP issued %0d bundles", later.bundles - earlier.bundles));
    end
    env.reg_write(REG_CONTROL, CMD_RESUME);
    finish_run();
    check_run();
    env.check_dmem(model);
  endtask
endclass

// HALT then ABORT, then a new program from IDLE
class ils_test_halt_abort extends ils_tb_directed;
  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  virtual task body();
    env.randomize_dmem_image();
    fill_f32(input_base, 16);
    emit_long_loop(20, 30);
    prepare_model(1'b1);
    run_model();
    load_all();
    launch();
    wait_issued(300);
    env.reg_write(REG_CONTROL, CMD_HALT);
    wait_state(RUN_HALTED);
    env.reg_write(REG_CONTROL, CMD_ABORT);
    wait_state(RUN_IDLE);

    // what issued before the halt completed in full
    scoreboard           = new_scoreboard();
    scoreboard.seq_limit = ils_monitor_hub::issues.size();
    scoreboard.compare_all();

    // the sticky flags of the partial run are left out of the new model
    for (int unsigned lane = 0; lane < TB_LANES; lane++)
      env.reg_write(REG_FLAGS + 12'(4 * lane), 32'h1F);
    model = null;
    code  = new();
    env.randomize_dmem_image();
    fill_f32(input_base, 16);
    emit_load_inputs(4, 0, 1'b0);
    emit_output_pointer();
    void'(code.emit(.c0(add(4, 0, 1)), .c1(asm::cop(C_RCP, 5, 2))));
    void'(code.emit(.ls(store_next(4))));
    void'(code.emit(.ls(store_next(5)), .sc(asm::end_op())));
    execute();
    env.check_dmem(model);
  endtask
endclass

// START is ignored while RUNNING and while HALTED
class ils_test_start_ignored extends ils_tb_directed;
  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  virtual task body();
    env.randomize_dmem_image();
    fill_f32(input_base, 16);
    emit_long_loop(10, 30);
    prepare_model(1'b1);
    run_model();
    load_all();
    launch();
    wait_issued(100);
    env.reg_write(REG_START_PC, 32'h5);
    env.reg_write(REG_CONTROL, CMD_START);
    expect_state(RUN_RUNNING, "START while running");
    env.reg_write(REG_CONTROL, CMD_HALT);
    wait_state(RUN_HALTED);
    env.reg_write(REG_CONTROL, CMD_START);
    env.clocks(30);
    expect_state(RUN_HALTED, "START while halted");
    env.reg_write(REG_CONTROL, CMD_START | CMD_RESUME);
    env.clocks(30);
    expect_state(RUN_HALTED, "two command bits");
    env.reg_write(REG_CONTROL, CMD_RESUME);
    finish_run();
    check_run();
    env.check_dmem(model);
  endtask
endclass

// a breakpoint inside a loop halts before every pass but the resumed one
class ils_test_breakpoint extends ils_tb_directed;
  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  virtual task body();
    int unsigned break_pc;
    int unsigned halts;
    int unsigned passes;
    run_state_e  state;
    bit [31:0]   data;
    env.randomize_dmem_image();
    fill_f32(input_base, 16);
    emit_long_loop(3, 4);
    break_pc = code.cursor - 4;
    prepare_model(1'b1);
    run_model();
    passes = 0;
    foreach (model.issues[i]) if (model.issues[i].pc == break_pc) passes++;
    load_all();
    env.reg_write(REG_BREAK, 32'h8000_0000 | break_pc);
    launch();
    halts = 0;
    for (int unsigned poll = 0; poll < 4000; poll++) begin
      env.read_state(state);
      if (state == RUN_DONE || state == RUN_FAULTED) break;
      if (state != RUN_HALTED) continue;
      halts++;
      stops++;
      env.reg_expect(REG_PC, break_pc, "PC at the breakpoint", 32'h7FF);
      if (ils_monitor_hub::issues.size() != 0 && ils_monitor_hub::issues[$].pc == break_pc)
        ils_tb_log::error("the breakpoint bundle issued before the halt");
      env.reg_write(REG_CONTROL, CMD_RESUME);
    end
    if (halts != passes)
      ils_tb_log::error($sformatf("%0d halts at the breakpoint, the bundle issues %0d times",
                                  halts, passes));
    env.reg_write(REG_BREAK, 32'h0);
    finish_run();
    check_run();
  endtask
endclass

// BREAK and START_PC written while the core runs and while it is halted
class ils_test_debug_writes extends ils_tb_directed;
  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  virtual task body();
    int unsigned break_pc;
    int unsigned later_pc;
    run_state_e  state;

    env.randomize_dmem_image();
    fill_f32(input_base, 16);
    emit_long_loop(16, 4);
    break_pc = code.cursor - 4;
    later_pc = 32'h123;
    prepare_model(1'b1);
    run_model();
    load_all();
    launch();

    // written while running
    wait_issued(40);
    expect_state(RUN_RUNNING, "before the BREAK write");
    env.reg_write(REG_START_PC, 32'(later_pc));
    env.reg_write(REG_BREAK, 32'h8000_0000 | break_pc);
    wait_stopped(state);
    if (state != RUN_HALTED) begin
      ils_tb_log::error($sformatf("BREAK written while running: STATUS %s, expected HALTED",
                                  state.name()));
      return;
    end
    stops++;
    env.reg_expect(REG_PC, break_pc, "PC at the breakpoint written while running", 32'h7FF);
    if (ils_monitor_hub::issues[$].pc == break_pc)
      ils_tb_log::error("the breakpoint bundle issued before the halt");
    env.reg_expect(REG_START_PC, later_pc, "START_PC written while running", 32'h7FF);

    // written while halted
    env.reg_write(REG_BREAK, 32'h0);
    env.reg_write(REG_START_PC, 32'(code.start_pc));
    env.reg_expect(REG_START_PC, code.start_pc, "START_PC written while halted", 32'h7FF);
    env.reg_expect(REG_BREAK, 32'h0, "BREAK written while halted");
    env.reg_write(REG_CONTROL, CMD_RESUME);
    finish_run();
    check_run();
    env.check_dmem(model);
  endtask
endclass

// SWAIT released by the host after its data write has been answered
class ils_test_semaphore_host extends ils_tb_directed;
  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  virtual task body();
    bit [31:0] fresh[$];
    bit [31:0] data;
    bit [1:0]  resp;
    int unsigned shared_word;
    counters_t waiting;

    shared_word = input_base + 64;
    env.randomize_dmem_image();
    fill_f32(input_base, 16);
    emit_load_inputs(2);
    emit_output_pointer();
    void'(code.emit(asm::seta(0, AFIELD_PTR, shared_word)));
    void'(code.emit(asm::swait(2, 3)));
    void'(code.emit(.ls(asm::mem(L_LD64, 2, 0, AMODE_OFFSET, 0))));
    void'(code.emit(.ls(store_next(2)), .c0(add(3, 2, 0))));
    void'(code.emit(.ls(store_next(3)), .sc(asm::spost(3, 200))));
    void'(code.emit(asm::end_op()));

    prepare_model(1'b1);
    model.start(code.start_pc);
    model_result = model.run(model_limit);
    if (model_result != ils_model_pkg::STEP_BLOCKED)
      ils_tb_log::error($sformatf("model did not block on SWAIT (%0d)", model_result));
    load_all();
    launch();
    env.clocks(100);
    expect_state(RUN_RUNNING, "waiting on the semaphore");

    // semaphore arithmetic while the core waits
    env.reg_write(REG_SEM_SUB + 12'(16 * 2), 5);
    env.reg_expect(REG_STATUS, 32'h100, "STATUS after a host underflow", 32'h100);
    env.reg_write(REG_STATUS, 32'h100);
    env.reg_expect(REG_STATUS, 32'h000, "STATUS after clearing the error", 32'h100);
    env.reg_write(REG_SEM_ADD + 12'(16 * 3), 16'hFF80);
    env.reg_write(REG_SEM_ADD + 12'(16 * 2), 2);
    env.clocks(20);
    expect_state(RUN_RUNNING, "two of three posted");

    // new data, answered, then the third count
    for (int unsigned lane = 0; lane < TB_LANES; lane++) begin
      fresh.push_back(rng.next32());
      fresh.push_back(rng.next32());
      env.dmem_image[lane][shared_word]     = fresh[2 * lane];
      env.dmem_image[lane][shared_word + 1] = fresh[2 * lane + 1];
      model.dmem_write32(lane, shared_word, fresh[2 * lane]);
      model.dmem_write32(lane, shared_word + 1, fresh[2 * lane + 1]);
    end
    env.axi.write_words(dmem_byte_address(0, shared_word), fresh, resp);
    if (resp != AXI_RESP_OKAY) ils_tb_log::error($sformatf("shared data write answered %b", resp));
    env.read_counters(waiting);
    env.reg_write(REG_SEM_ADD + 12'(16 * 2), 1);
    model.sem_host_sub(2, 5);
    model.semaphore_error = 1'b0;
    model.sem_host_add(3, 16'hFF80);
    model.sem_host_add(2, 3);
    model_result = model.run(model_limit);
    finish_run();
    if (waiting.stall_semaphore < 50)
      ils_tb_log::error($sformatf("only %0d semaphore stall cycles", waiting.stall_semaphore));
    check_run();
    env.reg_write(REG_STATUS, 32'h100);
  endtask
endclass

// ===========================================================================
// Host port
// ===========================================================================

// an AXI4 write to the word the core loads every cycle, and AXI4 reads of
// the word it stores every few cycles
class ils_test_axi_contention extends ils_tb_directed;
  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  virtual task body();
    int unsigned load_word;
    int unsigned store_word;
    int unsigned at;
    int unsigned second_loop;
    bit [31:0]   fresh[$];
    bit [31:0]   seen[$];
    bit [31:0]   reads[TB_LANES][$];
    bit [1:0]    resp;
    ils_axi_txn  txn;
    longint      posted;

    load_word  = input_base + 32;
    store_word = output_base + 32;
    env.randomize_dmem_image();
    fill_f32(input_base, 16);
    emit_load_inputs(4);
    void'(code.emit(asm::seta(0, AFIELD_PTR, load_word)));
    void'(code.emit(asm::seta(1, AFIELD_PTR, store_word)));
    at = code.cursor;
    void'(code.emit(asm::loop(at + 1, 600)));
    void'(code.emit(.ls(asm::mem(L_LD64, 10, 0, AMODE_OFFSET, 0))));
    second_loop = code.cursor;
    void'(code.emit(asm::loop(second_loop + 2, 300)));
    void'(code.emit(.c0(add(0, 0, 1))));
    void'(code.emit(.ls(asm::mem(L_ST64, 0, 1, AMODE_OFFSET, 0))));
    void'(code.emit(asm::end_op()));

    prepare_model(1'b1);
    run_model();
    load_all();
    launch();

    // new data for the loaded word in every lane, in one burst
    wait_issued(40);
    for (int unsigned lane = 0; lane < TB_LANES; lane++) begin
      fresh.push_back(rng.next32());
      fresh.push_back(rng.next32());
    end
    posted = ils_monitor_hub::cycle;
    env.axi.write_words(dmem_byte_address(0, load_word), fresh, resp);
    if (resp != AXI_RESP_OKAY) ils_tb_log::error($sformatf("write answered %b", resp));
    if (ils_monitor_hub::cycle - posted > 64)
      ils_tb_log::error($sformatf("write took %0d cycles against core loads",
                                  ils_monitor_hub::cycle - posted));

    // reads of the stored word while the second loop runs
    while (ils_monitor_hub::issues.size() != 0 &&
           ils_monitor_hub::issues[$].pc < second_loop) env.clocks(1);
    for (int unsigned n = 0; n < 20; n++) begin
      env.axi.read_words(dmem_byte_address(0, store_word), 2 * TB_LANES, seen, resp);
      if (resp != AXI_RESP_OKAY) ils_tb_log::error($sformatf("read answered %b", resp));
      for (int unsigned lane = 0; lane < TB_LANES; lane++) reads[lane].push_back(seen[2 * lane]);
      env.clocks(rng.below(20));
    end
    finish_run();

    // v10: the old word, then the new one, and nothing else
    for (int unsigned lane = 0; lane < TB_LANES; lane++) begin
      bit [63:0] old_value;
      bit [63:0] new_value;
      bit        switched;
      int unsigned count;
      old_value = {env.dmem_image[lane][load_word + 1], env.dmem_image[lane][load_word]};
      new_value = {fresh[2 * lane + 1], fresh[2 * lane]};
      switched  = 1'b0;
      count     = 0;
      foreach (ils_monitor_hub::writes[i]) begin
        write_event_t w;
        w = ils_monitor_hub::writes[i];
        if (w.lane != lane || w.kind != ils_model_pkg::DST_VREG || w.index != 10) continue;
        count++;
        if (w.value == new_value) switched = 1'b1;
        else if (w.value != old_value || switched)
          ils_tb_log::error($sformatf("lane %0d load %0d of the contended word gave 0x%016x",
                                      lane, count, w.value));
      end
      if (count != 600 || !switched)
        ils_tb_log::error($sformatf("lane %0d: %0d loads of the contended word, new value seen %0d",
                                    lane, count, switched));
      model.dmem_write32(lane, load_word, fresh[2 * lane]);
      model.dmem_write32(lane, load_word + 1, fresh[2 * lane + 1]);
    end

    // every read of the stored word gave the initial value or a stored one
    for (int unsigned lane = 0; lane < TB_LANES; lane++) begin
      foreach (reads[lane][n]) begin
        bit known;
        known = reads[lane][n] == env.dmem_image[lane][store_word];
        foreach (model.stores[i])
          if (model.stores[i].lane == lane && model.stores[i].addr32 == store_word &&
              model.stores[i].data[31:0] == reads[lane][n]) known = 1'b1;
        if (!known)
          ils_tb_log::error($sformatf("lane %0d read %0d of the stored word gave 0x%08x", lane, n,
                                      reads[lane][n]));
      end
    end

    scoreboard = new_scoreboard();
    scoreboard.skip_vreg[10] = 1'b1;
    scoreboard.compare_all();
    check_end_state();
    env.check_dmem(model);
  endtask
endclass

// Narrow INCR bursts of 17 to 256 beats at every size below the bus width,
// while the core loads and stores on the same sub-banks in other rows
class ils_test_axi_long_incr extends ils_tb_directed;
  localparam int unsigned RING_WORDS = 64;
  localparam int unsigned INNER_COUNT = 200;

  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  // core accesses to a lane and sub-bank of the burst while it was outstanding
  function int unsigned core_contention(ils_tb_traffic_item item);
    ils_axi_txn  txn;
    bit          covered[TB_LANES][SUB_BANKS];
    longint      first;
    longint      last;
    int unsigned bytes;
    int unsigned count;

    txn   = item.txn;
    bytes = 1 << txn.size;
    for (int unsigned beat = 0; beat <= txn.len; beat++) begin
      bit [31:0] base;
      base = (txn.beat_address(beat) / bytes) * bytes;
      for (int unsigned offset = 0; offset < bytes; offset += 8) begin
        int unsigned word;
        word                                            = (base + offset) >> 3;
        covered[word%TB_LANES][(word/TB_LANES)%SUB_BANKS] = 1'b1;
      end
    end

    // the hub counts its own cycles, so the port times are taken from the post
    first = item.posted_cycle + (txn.address_cycle - txn.queue_cycle);
    last  = item.posted_cycle + (txn.done_cycle - txn.queue_cycle);
    count = 0;
    foreach (ils_monitor_hub::loads[i]) begin
      memory_event_t access;
      access = ils_monitor_hub::loads[i];
      if (access.cycle >= first && access.cycle <= last &&
          covered[access.lane][(access.addr32>>1)%SUB_BANKS])
        count++;
    end
    foreach (ils_monitor_hub::stores[i]) begin
      memory_event_t access;
      access = ils_monitor_hub::stores[i];
      if (access.cycle >= first && access.cycle <= last &&
          covered[access.lane][(access.addr32>>1)%SUB_BANKS])
        count++;
    end
    return count;
  endfunction

  virtual task body();
    ils_tb_traffic traffic;
    bit [31:0]     host_low;
    bit [31:0]     host_high;
    int unsigned   total_beats;
    int unsigned   outer_count;
    int unsigned   loop_end;

    // host bursts between the load ring and the store ring
    host_low  = dmem_byte_address(0, input_base + RING_WORDS);
    host_high = dmem_byte_address(0, output_base);
    traffic   = new(env, seed + 13, host_low, host_high);
    traffic.post_percent = 0;

    // the longest burst that fits and one of random length, per size and
    // direction. Writes start at word size, as in the random traffic.
    for (int unsigned size = 0; (1 << size) < TB_AXI_BYTES; size++) begin
      for (int unsigned write = 0; write < 2; write++) begin
        if (write == 1 && size < 2) continue;
        traffic.queue_burst(write[0], size, traffic.long_beats(size));
        traffic.queue_burst(write[0], size, rng.range(17, traffic.long_beats(size)));
      end
    end
    total_beats = 0;
    foreach (traffic.queued[i]) total_beats += traffic.queued[i].beats;

    // Loads walk every sub-bank and stores stay on sub-bank 0. The program
    // runs about four cycles per host beat, so it outlasts the traffic.
    env.randomize_dmem_image();
    fill_f32(input_base, RING_WORDS);
    emit_load_inputs(4);
    emit_output_pointer();
    void'(code.emit(asm::seta(6, AFIELD_MLEN, RING_WORDS)));
    void'(code.emit(asm::seta(6, AFIELD_MBASE, output_base)));
    void'(code.emit(asm::seta(0, AFIELD_PTR, input_base)));
    void'(code.emit(asm::seta(0, AFIELD_MLEN, RING_WORDS)));
    void'(code.emit(asm::seta(0, AFIELD_MBASE, input_base)));
    outer_count = 2 * total_beats / INNER_COUNT + 1;
    if (outer_count > 1023) outer_count = 1023;
    loop_end = code.cursor + 3;
    void'(code.emit(asm::loop(loop_end, outer_count)));
    void'(code.emit(asm::loop(loop_end, INNER_COUNT)));
    void'(code.emit(.ls(asm::mem(L_LD64, 8, 0, AMODE_POSTIMM, 2)), .c0(add(4, 0, 1))));
    void'(code.emit(.ls(asm::mem(L_ST64, 2, 6, AMODE_POSTIMM, 8))));
    void'(code.emit(asm::end_op()));

    prepare_model(1'b1);
    run_model();
    load_all();
    launch();
    fork
      traffic.run();
    join_none
    traffic.finish();
    if (env.axil_vif.irq) ils_tb_log::error("program ended before the host bursts");
    finish_run();
    ils_tb_log::info($sformatf("host traffic: %0d reads, %0d writes, %0d beats", traffic.reads,
                               traffic.writes, traffic.beats));

    foreach (traffic.queued_items[i]) begin
      int unsigned count;
      count = core_contention(traffic.queued_items[i]);
      if (count == 0)
        ils_tb_log::error($sformatf("%s met no core access on its sub-banks",
                                    traffic.queued_items[i].txn.describe()));
      else
        ils_tb_log::info($sformatf("%s met %0d core accesses on its sub-banks",
                                   traffic.queued_items[i].txn.describe(), count));
    end

    check_run();
    env.check_dmem(model, 0, host_low);
    env.check_dmem(null, host_low, host_high);
    env.check_dmem(model, host_high, DMEM_BYTES);
  endtask
endclass

// RREADY low with writes and core traffic going on
class ils_test_rready_low extends ils_tb_directed;
  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  virtual task body();
    ils_axi_txn  reads[$];
    ils_axi_txn  txn;
    int unsigned at;
    bit [31:0]   host_base;
    longint      latency;
    longint      worst;

    env.randomize_dmem_image();
    fill_f32(input_base, 16);
    emit_load_inputs(4);
    emit_output_pointer();
    void'(code.emit(asm::seta(0, AFIELD_PTR, input_base)));
    void'(code.emit(asm::seta(0, AFIELD_MLEN, 64)));
    void'(code.emit(asm::seta(6, AFIELD_MLEN, 64)));
    void'(code.emit(asm::seta(6, AFIELD_MBASE, output_base)));
    at = code.cursor;
    void'(code.emit(asm::loop(at + 2, 800)));
    void'(code.emit(.ls(asm::mem(L_LD64, 8, 0, AMODE_POSTIMM, 2))));
    void'(code.emit(.ls(store_next(1))));
    void'(code.emit(asm::end_op()));

    prepare_model(1'b1);
    run_model();
    load_all();
    env.axi.rready_hold_low = 1'b1;
    env.axi.bready_percent  = 100;
    launch();
    wait_issued(20);

    // reads pile up behind RREADY, their addresses away from the program
    host_base = dmem_byte_address(0, input_base + 128);
    for (int unsigned n = 0; n < 12; n++)
      reads.push_back(env.axi.post(env.axi.make(1'b0, host_base + n * TB_AXI_BYTES * 4, 4,
                                                $clog2(TB_AXI_BYTES), AXI_BURST_INCR, n)));

    // single-beat writes one after another, each granted in bounded time
    worst = 0;
    for (int unsigned n = 0; n < 40 && core_running(); n++) begin
      bit [31:0] address;
      address = dmem_byte_address(0, output_base + 128) + (n % 16) * TB_AXI_BYTES;
      txn = env.axi.make(1'b1, address, 1, $clog2(TB_AXI_BYTES), AXI_BURST_INCR, n);
      txn.data.push_back({TB_AXI_DATA_W / 32 {rng.next32()}});
      txn.strb.push_back('1);
      for (int unsigned unit = 0; unit < TB_AXI_BYTES / 4; unit++)
        env.dmem_image[dmem_lane_of(address + unit * 4)][dmem_addr32_of(address + unit * 4)] =
          txn.data[0][unit*32+:32];
      void'(env.axi.post(txn));
      env.axi.wait_done(txn);
      latency = txn.done_cycle - (txn.wbeat_cycle[0] > txn.address_cycle ? txn.wbeat_cycle[0]
                                                                          : txn.address_cycle);
      if (latency > worst) worst = latency;
      if (txn.bresp != AXI_RESP_OKAY)
        ils_tb_log::error($sformatf("write %0d answered %b", n, txn.bresp));
    end
    if (worst > 16 + 8)
      ils_tb_log::error($sformatf("a write beat waited %0d cycles for its response", worst));

    // the program ends with RREADY still low
    finish_run();
    env.axi.rready_hold_low = 1'b0;
    foreach (reads[n]) begin
      env.axi.wait_done(reads[n]);
      foreach (reads[n].data[beat]) begin
        for (int unsigned unit = 0; unit < TB_AXI_BYTES / 4; unit++) begin
          bit [31:0] address;
          bit [31:0] expected;
          address  = reads[n].address + beat * TB_AXI_BYTES + unit * 4;
          expected = env.dmem_image[dmem_lane_of(address)][dmem_addr32_of(address)];
          if (reads[n].data[beat][unit*32+:32] != expected || reads[n].rresp[beat] != 0)
            ils_tb_log::error($sformatf("held read 0x%05x gave 0x%08x (%b), expected 0x%08x",
                                        address, reads[n].data[beat][unit*32+:32],
                                        reads[n].rresp[beat], expected));
        end
      end
    end
    check_run();
  endtask

  function bit core_running();
    return !env.axil_vif.irq;
  endfunction
endclass

// partial strobes and narrow writes of data memory
class ils_test_axi_strobes extends ils_tb_directed;
  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  virtual task body();
    ils_tb_traffic traffic;
    env.randomize_dmem_image();
    env.load_dmem();
    traffic = new(env, seed + 11, 0, DMEM_BYTES);
    traffic.partial_percent  = 40;
    traffic.unmapped_percent = 0;
    fork
      traffic.run();
    join_none
    env.clocks(4000);
    traffic.finish();
    ils_tb_log::info($sformatf("host traffic: %0d reads, %0d writes, %0d beats", traffic.reads,
                               traffic.writes, traffic.beats));
    env.check_dmem(null);
  endtask
endclass

// a partial bundle is not written and answers SLVERR, whole bundles are
class ils_test_pmem_strobes extends ils_tb_directed;
  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  virtual task body();
    bit [31:0] words[$];
    bit [1:0]  resp;
    for (int unsigned pc = 0; pc < 64; pc++) code.put(pc, {rng.next64(), rng.next64()});
    env.load_program(code, 0, 64);
    for (int unsigned pass = 0; pass < 8; pass++) begin
      ils_axi_txn  txn;
      int unsigned pc;
      int unsigned offset;
      axi_data_t   data;
      axi_strb_t   strb;
      pc     = rng.below(60);
      offset = (PMEM_BASE + pc * 16) % TB_AXI_BYTES;
      txn    = env.axi.make(1'b1, PMEM_BASE + pc * 16, 1, 4, AXI_BURST_INCR, pass);
      data   = '0;
      strb   = '0;
      for (int unsigned word = 0; word < TB_AXI_DATA_W / 64; word++)
        data[word*64+:64] = rng.next64();
      strb[offset+:16] = pass[0] ? 16'hFFFF : 16'h0FF0;
      txn.data.push_back(data);
      txn.strb.push_back(strb);
      void'(env.axi.post(txn));
      env.axi.wait_done(txn);
      if (txn.bresp != (pass[0] ? AXI_RESP_OKAY : AXI_RESP_SLVERR))
        ils_tb_log::error($sformatf("program memory write of bundle %0d, strobes %04x, answered %b",
                                    pc, strb[offset+:16], txn.bresp));
      if (pass[0]) code.image[pc] = data[offset*8+:128];
    end
    env.axi.read_words(PMEM_BASE, 64 * 4, words, resp);
    if (resp != AXI_RESP_OKAY)
      ils_tb_log::error($sformatf("program memory read answered %b", resp));
    for (int unsigned pc = 0; pc < 64; pc++)
      if ({words[4*pc+3], words[4*pc+2], words[4*pc+1], words[4*pc]} != code.image[pc])
        ils_tb_log::error($sformatf("bundle %0d reads 0x%032x, expected 0x%032x", pc,
                                    {words[4*pc+3], words[4*pc+2], words[4*pc+1], words[4*pc]},
                                    code.image[pc]));
  endtask
endclass

// unmapped AXI4 addresses and unlisted registers
class ils_test_axi_decerr extends ils_tb_directed;
  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  virtual task body();
    bit [31:0] unmapped[$];
    bit [31:0] data;
    env.randomize_dmem_image();
    env.load_dmem();
    unmapped = '{32'h0002_8000, 32'h0003_0040, 32'h8000_0000, 32'hFFFF_F000};
    if (DMEM_BYTES < 32'h2_0000) begin
      unmapped.push_back(DMEM_BYTES);
      unmapped.push_back(32'h0001_F000);
    end
    foreach (unmapped[i]) begin
      ils_axi_txn write_txn;
      ils_axi_txn read_txn;
      write_txn = env.axi.make(1'b1, unmapped[i], 2, $clog2(TB_AXI_BYTES), AXI_BURST_INCR, i);
      repeat (2) begin
        write_txn.data.push_back({TB_AXI_DATA_W / 32 {rng.next32()}});
        write_txn.strb.push_back('1);
      end
      read_txn = env.axi.make(1'b0, unmapped[i], 3, $clog2(TB_AXI_BYTES), AXI_BURST_INCR, i);
      void'(env.axi.post(write_txn));
      void'(env.axi.post(read_txn));
      env.axi.wait_done(write_txn);
      env.axi.wait_done(read_txn);
      if (write_txn.bresp != AXI_RESP_DECERR)
        ils_tb_log::error($sformatf("write to 0x%08x answered %b", unmapped[i], write_txn.bresp));
      foreach (read_txn.data[beat])
        if (read_txn.rresp[beat] != AXI_RESP_DECERR || read_txn.data[beat] != '0)
          ils_tb_log::error($sformatf("read of 0x%08x beat %0d answered %b with data %0s",
                                      unmapped[i], beat, read_txn.rresp[beat],
                                      read_txn.data[beat] == '0 ? "zero" : "not zero"));
    end
    env.check_dmem(null);

    // registers
    env.reg_read(12'h02C, data, AXI_RESP_SLVERR);
    if (data != 0) ils_tb_log::error("unlisted register read returned data");
    env.reg_write(12'h200, 32'hFFFF_FFFF, AXI_RESP_SLVERR);
    env.reg_read(12'hFFC, data, AXI_RESP_SLVERR);
    env.reg_write(REG_START_PC, 32'h0000_07FF);
    env.reg_expect(REG_START_PC, 32'h7FF, "START_PC", 32'h7FF);
  endtask
endclass

// program memory answers SLVERR while RUNNING or HALTED
class ils_test_pmem_running extends ils_tb_directed;
  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  task try_pmem(string when);
    ils_axi_txn write_txn;
    ils_axi_txn read_txn;
    write_txn = env.axi.make(1'b1, PMEM_BASE + 1000 * 16, 1, 4, AXI_BURST_INCR, 1);
    write_txn.data.push_back({TB_AXI_DATA_W / 32 {32'hFFFF_FFFF}});
    write_txn.strb.push_back(write_txn.beat_lanes(0));
    read_txn = env.axi.make(1'b0, PMEM_BASE + 16 * code.start_pc, 2, 4, AXI_BURST_INCR, 2);
    void'(env.axi.post(write_txn));
    env.axi.wait_done(write_txn);
    void'(env.axi.post(read_txn));
    env.axi.wait_done(read_txn);
    if (write_txn.bresp != AXI_RESP_SLVERR)
      ils_tb_log::error($sformatf("%s: program memory write answered %b", when, write_txn.bresp));
    foreach (read_txn.data[beat])
      if (read_txn.rresp[beat] != AXI_RESP_SLVERR || read_txn.data[beat] != '0)
        ils_tb_log::error($sformatf("%s: program memory read answered %b", when,
                                    read_txn.rresp[beat]));
  endtask

  virtual task body();
    bit [31:0] words[$];
    bit [1:0]  resp;
    env.randomize_dmem_image();
    fill_f32(input_base, 16);
    emit_long_loop(10, 30);
    prepare_model(1'b1);
    run_model();
    load_all();
    launch();
    wait_issued(50);
    try_pmem("running");
    env.reg_write(REG_CONTROL, CMD_HALT);
    wait_state(RUN_HALTED);
    try_pmem("halted");
    env.reg_write(REG_CONTROL, CMD_RESUME);
    finish_run();
    check_run();
    env.axi.read_words(PMEM_BASE + 1000 * 16, 4, words, resp);
    if (resp != AXI_RESP_OKAY || {words[3], words[2], words[1], words[0]} != code.image[1000])
      ils_tb_log::error("program memory changed by a write while running");
  endtask
endclass

// reset in the middle of traffic, then an access in the first cycle
class ils_test_reset_traffic extends ils_tb_directed;
  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  virtual task body();
    ils_tb_traffic traffic;
    ils_axi_txn    write_txn;
    ils_axi_txn    read_txn;
    bit [31:0]     data;
    bit [1:0]      resp;
    counters_t     zero;

    env.randomize_dmem_image();
    fill_f32(input_base, 16);
    emit_long_loop(10, 30);
    load_all();
    launch();
    traffic = new(env, seed + 5, dmem_byte_address(0, output_base + 128), DMEM_BYTES);
    fork
      traffic.run();
    join_none
    env.clocks(200 + rng.below(200));

    // Reset on a falling edge, away from the rising edge the core uses. The
    // traffic drains during reset, so nothing but the accesses below is
    // presented after release.
    traffic.stop = 1'b1;
    @(negedge env.reset_vif.clk);
    env.reset_vif.rst_n = 1'b0;
    env.clocks(5);
    traffic.finish();
    env.axi.address_delay_max  = 0;
    env.axi.beat_gap_max       = 0;
    env.axi.bready_percent     = 100;
    env.axi.data_after_address = 1'b0;
    env.axil.delay_max         = 0;
    @(negedge env.reset_vif.clk);
    env.reset_vif.rst_n = 1'b1;
    fork
      watch_first_handshakes(FIRST_HANDSHAKE_EDGE + 8);
    join_none

    // accesses presented at once, each due in the first normal cycle
    write_txn = env.axi.make(1'b1, 0, 1, $clog2(TB_AXI_BYTES), AXI_BURST_INCR, 3);
    write_txn.data.push_back({TB_AXI_DATA_W / 32 {32'h1234_5678}});
    write_txn.strb.push_back('1);
    void'(env.axi.post(write_txn));
    read_txn = env.axi.make(1'b0, 32'h40, 1, $clog2(TB_AXI_BYTES), AXI_BURST_INCR, 4);
    void'(env.axi.post(read_txn));
    env.axil.read(REG_ID, data, resp);
    if (resp != AXI_RESP_OKAY || data != ID_VALUE)
      ils_tb_log::error($sformatf("first register read after reset gave 0x%08x (%b)", data, resp));
    env.axi.wait_done(write_txn);
    env.axi.wait_done(read_txn);
    env.clocks(FIRST_HANDSHAKE_EDGE + 8);
    check_first_handshakes('{CHANNEL_AXI_AW, CHANNEL_AXI_W, CHANNEL_AXI_AR, CHANNEL_AXIL_AR});
    if (write_txn.bresp != AXI_RESP_OKAY || read_txn.rresp[0] != AXI_RESP_OKAY)
      ils_tb_log::error($sformatf("accesses after reset answered %b and %b", write_txn.bresp,
                                  read_txn.rresp[0]));
    read_txn = env.axi.make(1'b0, 0, 1, $clog2(TB_AXI_BYTES), AXI_BURST_INCR, 4);
    void'(env.axi.post(read_txn));
    env.axi.wait_done(read_txn);
    if (write_txn.bresp != AXI_RESP_OKAY || read_txn.data[0] != write_txn.data[0])
      ils_tb_log::error("data memory write in the first cycle after reset did not land");
    env.axi.address_delay_max = 3;
    env.axi.beat_gap_max      = 2;
    env.axi.bready_percent    = 70;
    env.axil.delay_max        = 3;

    // state that reset clears
    expect_state(RUN_IDLE, "after reset");
    env.reg_expect(REG_IRQ_STATUS, 0, "IRQ_STATUS after reset");
    for (int unsigned lane = 0; lane < TB_LANES; lane++)
      env.reg_expect(REG_FLAGS + 12'(4 * lane), 0, $sformatf("FLAGS %0d after reset", lane));
    for (int unsigned sem = 0; sem < SEM_N; sem++)
      env.reg_expect(REG_SEM + 12'(16 * sem), 0, $sformatf("SEM %0d after reset", sem));
    env.read_counters(zero);
    if (zero.cycles != 0 || zero.bundles != 0 || zero.compute_ops != 0)
      ils_tb_log::error($sformatf("counters after reset: %s", env.counters_text(zero)));

    // memories are undefined after reset, so everything is loaded again
    code = new();
    env.randomize_dmem_image();
    fill_f32(input_base, 16);
    emit_load_inputs(4, 0, 1'b0);
    emit_output_pointer();
    void'(code.emit(.c0(add(4, 0, 1)), .c1(mul(5, 2, 3))));
    void'(code.emit(.ls(store_next(4))));
    void'(code.emit(.ls(store_next(5)), .sc(asm::end_op())));
    execute();
    env.check_dmem(model);
  endtask
endclass

// ===========================================================================
// Registers
// ===========================================================================

// reset values, access kinds, ignored address bits and unlisted offsets
class ils_test_registers extends ils_tb_directed;
  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  virtual task body();
    bit [11:0] counter_regs[$];
    bit [11:0] write_only[$];
    bit [11:0] unlisted[$];
    bit [31:0] data;

    // reset values
    env.reg_expect(REG_STATUS, 32'h0, "STATUS after reset");
    env.reg_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after reset");
    env.reg_expect(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE after reset");
    for (int unsigned lane = 0; lane < TB_LANES; lane++)
      env.reg_expect(REG_FLAGS + 12'(4 * lane), 32'h0, $sformatf("FLAGS %0d after reset", lane));
    for (int unsigned sem = 0; sem < SEM_N; sem++)
      env.reg_expect(REG_SEM + 12'(16 * sem), 32'h0, $sformatf("SEM %0d after reset", sem));
    counter_regs = '{REG_CYCLES, REG_BUNDLES, REG_STALL_EMPTY, REG_STALL_OPERAND,
                     REG_STALL_ORDER, REG_STALL_MEMORY, REG_STALL_SEMAPHORE, REG_COMPUTE_OPS,
                     REG_READ_BEATS, REG_WRITE_BEATS};
    env.reg_write(REG_SNAPSHOT, 32'h1);
    foreach (counter_regs[i]) begin
      env.reg_expect(counter_regs[i], 32'h0, $sformatf("counter 0x%03x after reset",
                                                       counter_regs[i]));
      env.reg_expect(counter_regs[i] + 12'h4, 32'h0, $sformatf("counter 0x%03x after reset",
                                                               counter_regs[i] + 12'h4));
    end

    // PC has no reset value, so only its unused bits are checked
    env.reg_expect(REG_START_PC, 32'h0, "START_PC after reset");
    env.reg_expect(REG_BREAK, 32'h0, "BREAK after reset");
    env.reg_expect(REG_FAULT, 32'h0, "FAULT after reset");
    env.reg_expect(REG_PC, 32'h0, "PC unused bits", 32'hFFFF_F800);

    // write-only registers read as zero
    write_only = '{REG_CONTROL, REG_SNAPSHOT};
    for (int unsigned sem = 0; sem < SEM_N; sem++) begin
      write_only.push_back(REG_SEM_ADD + 12'(16 * sem));
      write_only.push_back(REG_SEM_SUB + 12'(16 * sem));
    end
    foreach (write_only[i])
      env.reg_expect(write_only[i], 32'h0, $sformatf("write-only 0x%03x", write_only[i]));

    // read-write registers keep their fields only
    env.reg_write(REG_START_PC, 32'hFFFF_FFFF);
    env.reg_expect(REG_START_PC, 32'h7FF, "START_PC all ones");
    env.reg_write(REG_BREAK, 32'hFFFF_FFFF);
    env.reg_expect(REG_BREAK, 32'h8000_07FF, "BREAK all ones");
    env.reg_write(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
    env.reg_expect(REG_IRQ_ENABLE, 32'h3, "IRQ_ENABLE all ones");
    env.reg_write(REG_START_PC, 32'h0000_0555);
    env.reg_expect(REG_START_PC, 32'h555, "START_PC pattern");
    env.reg_write(REG_BREAK, 32'h0000_02AA);
    env.reg_expect(REG_BREAK, 32'h2AA, "BREAK pattern");
    env.reg_write(REG_IRQ_ENABLE, 32'h2);
    env.reg_expect(REG_IRQ_ENABLE, 32'h2, "IRQ_ENABLE pattern");
    env.reg_write(REG_IRQ_ENABLE, 32'h0);
    env.reg_write(REG_BREAK, 32'h0);

    // address bits [1:0] are ignored
    env.reg_expect(REG_ID + 12'h1, ID_VALUE, "ID at offset 0x001");
    env.reg_expect(REG_ID + 12'h3, ID_VALUE, "ID at offset 0x003");
    env.reg_write(REG_START_PC + 12'h2, 32'h0000_0123);
    env.reg_expect(REG_START_PC, 32'h123, "START_PC written at offset 0x00E");

    // read-only registers answer OKAY and keep their value
    env.reg_write(REG_ID, 32'h0);
    env.reg_expect(REG_ID, ID_VALUE, "ID after a write");
    env.reg_write(REG_CONFIG, 32'h0);
    env.reg_expect(REG_CONFIG, {8'd0, 8'($clog2(TB_AXI_BYTES)), 8'($clog2(TB_DMEM_WORDS)),
                                8'(TB_LANES)}, "CONFIG after a write");
    env.reg_write(REG_STATUS, 32'hFFFF_FEFF);
    env.reg_expect(REG_STATUS, 32'h0, "STATUS after a write to its read-only bits");
    env.reg_write(REG_FAULT, 32'hFFFF_FFFF);
    env.reg_expect(REG_FAULT, 32'h0, "FAULT unused bits after a write", 32'hF000_FFF8);
    env.reg_write(REG_PC, 32'hFFFF_FFFF);
    env.reg_expect(REG_PC, 32'h0, "PC unused bits after a write", 32'hFFFF_F800);
    env.reg_write(REG_SEM + 12'(16 * 2), 32'hFFFF);
    env.reg_expect(REG_SEM + 12'(16 * 2), 32'h0, "SEM 2 after a write");
    env.reg_write(REG_BUNDLES, 32'hFFFF_FFFF);
    env.reg_write(REG_SNAPSHOT, 32'h1);
    env.reg_expect(REG_BUNDLES, 32'h0, "BUNDLES after a write");

    // semaphore add and subtract, W1C of the error bit
    env.reg_write(REG_SEM_ADD + 12'(16 * 1), 32'hABCD_0123);
    env.reg_expect(REG_SEM + 12'(16 * 1), 32'h0123, "SEM 1 after an add");
    env.reg_write(REG_SEM_SUB + 12'(16 * 1), 32'h0000_0023);
    env.reg_expect(REG_SEM + 12'(16 * 1), 32'h0100, "SEM 1 after a subtract");
    env.reg_expect(REG_STATUS, 32'h0, "STATUS without saturation");
    env.reg_write(REG_SEM_SUB + 12'(16 * 1), 32'h0000_0101);
    env.reg_expect(REG_SEM + 12'(16 * 1), 32'h0, "SEM 1 after a subtract below zero");
    env.reg_expect(REG_STATUS, 32'h100, "STATUS after a subtract below zero");
    env.reg_write(REG_STATUS, 32'h0);
    env.reg_expect(REG_STATUS, 32'h100, "STATUS after writing zero to the error bit");
    env.reg_write(REG_STATUS, 32'h100);
    env.reg_expect(REG_STATUS, 32'h0, "STATUS after clearing the error bit");
    env.reg_write(REG_SEM_ADD + 12'(16 * 3), 32'hFFF0);
    env.reg_write(REG_SEM_ADD + 12'(16 * 3), 32'h0020);
    env.reg_expect(REG_SEM + 12'(16 * 3), 32'hFFFF, "SEM 3 after an add above the limit");
    env.reg_expect(REG_STATUS, 32'h100, "STATUS after an add above the limit");
    env.reg_write(REG_SEM_SUB + 12'(16 * 3), 32'hFFFF);
    env.reg_write(REG_STATUS, 32'h100);

    // W1C registers with nothing set
    env.reg_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    env.reg_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after a clear");
    env.reg_write(REG_FLAGS, 32'hFFFF_FFFF);
    env.reg_expect(REG_FLAGS, 32'h0, "FLAGS 0 after a clear");

    // unlisted offsets
    unlisted = '{12'h028, 12'h02C, 12'h034, 12'h03C, 12'h08C, 12'h0FC, 12'h150, 12'h158, 12'h800};
    foreach (unlisted[i]) begin
      env.reg_read(unlisted[i], data, AXI_RESP_SLVERR);
      if (data != 0)
        ils_tb_log::error($sformatf("unlisted offset 0x%03x returned 0x%08x", unlisted[i], data));
      env.reg_write(unlisted[i], 32'hFFFF_FFFF, AXI_RESP_SLVERR);
    end
    expect_state(RUN_IDLE, "after the register accesses");
    if (env.axil_vif.irq) ils_tb_log::error("interrupt high after the register accesses");
  endtask
endclass

// A write with any strobe but 4'hF answers SLVERR and changes nothing, for
// every kind of register. The full-strobe write that follows still works.
class ils_test_lite_strobes extends ils_tb_directed;
  bit [3:0] strobes[$];

  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  task partial(bit [11:0] address, bit [31:0] data);
    foreach (strobes[i]) env.reg_write_strobe(address, data, strobes[i], AXI_RESP_SLVERR);
  endtask

  virtual task body();
    longint bundles_first;
    bit [31:0] data;

    strobes = '{4'h0, 4'h1, 4'h8, 4'h7, 4'hE};
    strobes.push_back(4'(rng.range(1, 14)));

    // program: flags in every lane, then END
    env.randomize_dmem_image();
    fill_f32(input_base, 16);
    void'(code.emit());
    emit_load_inputs(2, 0, 1'b0);
    void'(code.emit(.ls(asm::splat(4, 0, 0))));
    code.nops(LAT_LS);
    void'(code.emit(.c1(asm::cop(C_RCP, 5, 4)), .c0(add(6, 0, 1))));
    emit_output_pointer();
    void'(code.emit(.ls(store_next(5))));
    void'(code.emit(.ls(store_next(6)), .sc(asm::end_op())));
    prepare_model(1'b1);
    load_all();

    // read-write registers
    env.reg_write(REG_START_PC, 32'h0);
    partial(REG_START_PC, 32'h7FF);
    env.reg_expect(REG_START_PC, 32'h0, "START_PC after partial writes");
    env.reg_write(REG_BREAK, 32'h0000_0123);
    partial(REG_BREAK, 32'h8000_0002);
    env.reg_expect(REG_BREAK, 32'h123, "BREAK after partial writes");
    env.reg_write(REG_BREAK, 32'h0);
    env.reg_write(REG_IRQ_ENABLE, 32'h0);
    partial(REG_IRQ_ENABLE, 32'h3);
    env.reg_expect(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE after partial writes");

    // read-only register
    partial(REG_ID, 32'h0);
    env.reg_expect(REG_ID, ID_VALUE, "ID after partial writes");

    // semaphore add and subtract
    env.reg_write(REG_SEM_ADD + 12'(16 * 1), 32'h40);
    partial(REG_SEM_ADD + 12'(16 * 1), 32'h0101_0101);
    partial(REG_SEM_SUB + 12'(16 * 1), 32'h0101_0101);
    env.reg_expect(REG_SEM + 12'(16 * 1), 32'h40, "SEM 1 after partial adds and subtracts");
    env.reg_write(REG_SEM_SUB + 12'(16 * 1), 32'h40);
    env.reg_expect(REG_SEM + 12'(16 * 1), 32'h0, "SEM 1 after a full subtract");

    // semaphore error bit
    env.reg_write(REG_SEM_SUB + 12'(16 * 2), 32'h1);
    partial(REG_STATUS, 32'h0000_0100);
    env.reg_expect(REG_STATUS, 32'h100, "STATUS error bit after partial clears", 32'h100);
    env.reg_write(REG_STATUS, 32'h100);
    env.reg_expect(REG_STATUS, 32'h0, "STATUS error bit after a full clear", 32'h100);

    // command while IDLE
    env.reg_write(REG_START_PC, 32'h0);
    partial(REG_CONTROL, CMD_START);
    env.clocks(20);
    expect_state(RUN_IDLE, "partial START");

    // first run from bundle 0, its counters captured by the check
    execute(1'b0);
    bundles_first = counters.bundles;

    // second run from bundle 1, so it issues one bundle fewer
    code.start_pc = 11'd1;
    run_model();
    launch();
    finish_run();

    // sticky flags, IRQ_STATUS, command and SNAPSHOT
    env.reg_read(REG_FLAGS, data);
    if (data[4:0] == 0) ils_tb_log::error("no sticky flag to clear in lane 0");
    partial(REG_FLAGS, 32'h1F);
    partial(REG_IRQ_STATUS, 32'h3);
    partial(REG_CONTROL, CMD_START);
    env.clocks(20);
    expect_state(RUN_DONE, "partial START while DONE");
    partial(REG_SNAPSHOT, 32'h1);
    env.reg_read(REG_BUNDLES, data);
    if (longint'(data) != bundles_first)
      ils_tb_log::error($sformatf("BUNDLES %0d after partial SNAPSHOT writes, first run %0d",
                                  data, bundles_first));

    // the full checks see every register unchanged, then clear with full writes
    check_run();
    if (counters.bundles != bundles_first - 1)
      ils_tb_log::error($sformatf("second run issued %0d bundles, first %0d", counters.bundles,
                                  bundles_first));
    env.reg_write(REG_FLAGS, 32'h1F);
    env.reg_expect(REG_FLAGS, 32'h0, "FLAGS 0 after a full clear", 32'h1F);
  endtask
endclass

// ===========================================================================
// Semaphore order
// ===========================================================================

// SWAIT on the bundle after an SPOST to the same semaphore, and a few
// bundles later. From 0xFFFD the post saturates first and sets the error
// bit; a wait that went first would leave 0xFFFE and no error.
class ils_test_sem_order extends ils_tb_directed;
  int unsigned gaps[SEM_N] = '{0, 1, 3, 5};
  int unsigned post_pc[SEM_N];
  int unsigned wait_pc[SEM_N];

  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  task check_timing(string when);
    longint least;
    least = 0;
    for (int unsigned sem = 0; sem < SEM_N; sem++) begin
      longint posted;
      longint waited;
      posted = issue_cycle(post_pc[sem]);
      waited = issue_cycle(wait_pc[sem]);
      if (posted < 0 || waited < 0)
        ils_tb_log::error($sformatf("%s: semaphore %0d pair did not issue", when, sem));
      else if (waited - posted < SEM_POST_DELAY)
        ils_tb_log::error($sformatf("%s: SWAIT on semaphore %0d issued %0d cycles after its SPOST",
                                    when, sem, waited - posted));
      if (gaps[sem] + 1 < SEM_POST_DELAY) least += SEM_POST_DELAY - 1 - gaps[sem];
    end
    if (counters.stall_semaphore < least)
      ils_tb_log::error($sformatf("%s: STALL_SEMAPHORE %0d, at least %0d expected", when,
                                  counters.stall_semaphore, least));
  endtask

  virtual task body();
    env.randomize_dmem_image();
    code.nops(4);
    for (int unsigned sem = 0; sem < SEM_N; sem++) begin
      post_pc[sem] = code.emit(asm::spost(sem, 5));
      code.nops(gaps[sem]);
      wait_pc[sem] = code.emit(asm::swait(sem, 4));
    end
    void'(code.emit(asm::end_op()));

    // near the limit, the order decides saturation
    prepare_model(1'b1);
    for (int unsigned sem = 0; sem < SEM_N; sem++) begin
      env.reg_write(REG_SEM_ADD + 12'(16 * sem), 16'hFFFD);
      model.sem_host_add(sem, 16'hFFFD);
    end
    run_model();
    if (model.sem_value(0) != 16'hFFFB || !model.semaphore_error)
      ils_tb_log::error($sformatf("model gives 0x%04x, error %0d", model.sem_value(0),
                                  model.semaphore_error));
    load_all(1'b0);
    launch();
    finish_run();
    check_run();
    check_timing("near the limit");

    // from zero, each wait needs its post
    for (int unsigned sem = 0; sem < SEM_N; sem++) begin
      bit [31:0] value;
      env.reg_read(REG_SEM + 12'(16 * sem), value);
      env.reg_write(REG_SEM_SUB + 12'(16 * sem), value);
      model.sem_host_sub(sem, model.sem_value(sem));
    end
    env.reg_write(REG_STATUS, 32'h100);
    model.semaphore_error = 1'b0;
    run_model();
    launch();
    finish_run();
    check_run();
    check_timing("from zero");
  endtask
endclass

// Host buffer write under core contention, BRESP, then a post that
// releases the program's load. Then a program store and post, after which
// the host reads the buffer under contention again.
class ils_test_sem_data extends ils_tb_directed;
  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  virtual task body();
    // 32-bit word addresses, all in sub-bank 0
    int unsigned buffer_in = 64;
    int unsigned buffer_out = 80;
    int unsigned busy = 128;
    int unsigned first_loop;
    int unsigned second_loop;
    int unsigned at;
    bit [31:0]   fresh[$];
    bit [31:0]   words[$];
    bit [1:0]    resp;
    bit [31:0]   data;

    env.randomize_dmem_image();
    fill_f32(input_base, 16);
    emit_load_inputs(4);
    emit_output_pointer();
    void'(code.emit(asm::seta(0, AFIELD_PTR, buffer_in)));
    void'(code.emit(asm::seta(1, AFIELD_PTR, busy)));
    void'(code.emit(asm::seta(2, AFIELD_PTR, buffer_out)));

    // sub-bank 0 busy in every cycle
    at = code.cursor;
    first_loop = at + 1;
    void'(code.emit(asm::loop(at + 2, 300)));
    void'(code.emit(.ls(asm::mem(L_LD64, 8, 1, AMODE_OFFSET, 0))));
    void'(code.emit(.ls(asm::mem(L_ST64, 0, 1, AMODE_OFFSET, 8))));

    // host data in
    void'(code.emit(asm::swait(0, 1)));
    void'(code.emit(.ls(asm::mem(L_LD64, 10, 0, AMODE_OFFSET, 0))));
    void'(code.emit(.ls(asm::mem(L_LD64, 11, 0, AMODE_OFFSET, 8))));
    void'(code.emit(.ls(store_next(10))));
    void'(code.emit(.ls(store_next(11)), .c0(add(12, 0, 1))));

    // program data out
    void'(code.emit(.ls(asm::mem(L_ST64, 12, 2, AMODE_OFFSET, 0))));
    void'(code.emit(.ls(asm::mem(L_ST64, 3, 2, AMODE_OFFSET, 8))));
    void'(code.emit(asm::spost(1, 1)));
    at = code.cursor;
    second_loop = at + 1;
    void'(code.emit(asm::loop(at + 2, 400)));
    void'(code.emit(.ls(asm::mem(L_LD64, 8, 1, AMODE_OFFSET, 0))));
    void'(code.emit(.ls(asm::mem(L_ST64, 1, 1, AMODE_OFFSET, 8))));
    void'(code.emit(asm::end_op()));

    prepare_model(1'b1);
    model.start(code.start_pc);
    model_result = model.run(model_limit);
    if (model_result != ils_model_pkg::STEP_BLOCKED)
      ils_tb_log::error($sformatf("model did not block on SWAIT (%0d)", model_result));
    load_all();
    launch();
    wait_issued(40);

    // new buffer, answered while the first loop holds the sub-bank
    for (int unsigned half = 0; half < 2; half++) begin
      fresh.delete();
      for (int unsigned word = 0; word < 2 * TB_LANES; word++) fresh.push_back(rng.next32());
      for (int unsigned lane = 0; lane < TB_LANES; lane++)
        for (int unsigned unit = 0; unit < 2; unit++) begin
          env.dmem_image[lane][buffer_in + 8 * half + unit] = fresh[2 * lane + unit];
          model.dmem_write32(lane, buffer_in + 8 * half + unit, fresh[2 * lane + unit]);
        end
      env.axi.write_words(dmem_byte_address(0, buffer_in + 8 * half), fresh, resp);
      if (resp != AXI_RESP_OKAY) ils_tb_log::error($sformatf("buffer write answered %b", resp));
    end
    if (issue_cycle(first_loop + 1, 299) >= 0)
      ils_tb_log::error("the first loop ended before the buffer write was answered");
    env.reg_write(REG_SEM_ADD, 32'h1);
    model.sem_host_add(0, 1);
    model_result = model.run(model_limit);

    // the post, then the buffer
    for (int unsigned poll = 0; poll < 2000; poll++) begin
      env.reg_read(REG_SEM + 12'(16 * 1), data);
      if (data != 0) break;
    end
    if (data != 1) ils_tb_log::error($sformatf("SEM 1 reads %0d, the program posts 1", data));
    env.axi.read_words(dmem_byte_address(0, buffer_out), 2 * TB_LANES, words, resp);
    fresh = words;
    env.axi.read_words(dmem_byte_address(0, buffer_out + 8), 2 * TB_LANES, words, resp);
    if (env.axil_vif.irq)
      ils_tb_log::error("the second loop ended before the buffer read was answered");
    for (int unsigned lane = 0; lane < TB_LANES; lane++)
      for (int unsigned unit = 0; unit < 2; unit++) begin
        if (fresh[2 * lane + unit] != model.dmem_read32(lane, buffer_out + unit))
          ils_tb_log::error($sformatf("lane %0d buffer word %0d reads 0x%08x, stored 0x%08x", lane,
                                      unit, fresh[2 * lane + unit],
                                      model.dmem_read32(lane, buffer_out + unit)));
        if (words[2 * lane + unit] != model.dmem_read32(lane, buffer_out + 8 + unit))
          ils_tb_log::error($sformatf("lane %0d buffer word %0d reads 0x%08x, stored 0x%08x", lane,
                                      8 + unit, words[2 * lane + unit],
                                      model.dmem_read32(lane, buffer_out + 8 + unit)));
      end
    finish_run();
    check_run();
    if (counters.stall_memory == 0)
      ils_tb_log::error("no cycle withheld for an AXI4 beat against a busy sub-bank");
    env.check_dmem(model);
  endtask
endclass

// ===========================================================================
// Beat counters
// ===========================================================================

// Bursts of known length while RUNNING count, and bursts while IDLE,
// HALTED or DONE do not. START clears both counters.
class ils_test_beat_counters extends ils_tb_directed;
  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  // bursts of the given lengths, all answered before this returns
  task bursts(int unsigned read_lengths[$], int unsigned write_lengths[$], bit [31:0] host_low,
              bit unmapped = 1'b0);
    ils_axi_txn posted[$];
    bit [31:0] address;
    address = host_low;
    foreach (write_lengths[i]) begin
      posted.push_back(post_write(address, write_lengths[i]));
      address += write_lengths[i] * TB_AXI_BYTES;
    end
    foreach (read_lengths[i])
      posted.push_back(post_read(host_low + i * TB_AXI_BYTES, read_lengths[i]));
    if (unmapped) begin
      posted.push_back(post_read(32'h0003_0000, 3));
      posted.push_back(post_write(32'h0003_0000, 2));
    end
    foreach (posted[i]) env.axi.wait_done(posted[i]);
  endtask

  virtual task body();
    bit [31:0] host_low;
    longint    read_beats;
    longint    write_beats;
    longint    host_reads;
    longint    host_writes;

    env.randomize_dmem_image();
    fill_f32(input_base, 16);
    emit_long_loop(10, 30);
    host_low = dmem_byte_address(0, output_base + 128);
    prepare_model(1'b1);
    run_model();
    load_all();

    // before START
    bursts('{3, 1}, '{2, 2}, host_low);

    // while RUNNING, including two unmapped bursts
    launch();
    wait_issued(20);
    host_reads  = env.axi.read_beats;
    host_writes = env.axi.write_beats;
    bursts('{2, 8, 32}, '{1, 4, 16}, host_low, 1'b1);
    host_reads  = env.axi.read_beats - host_reads;
    host_writes = env.axi.write_beats - host_writes;
    if (host_reads != 2 + 8 + 32 + 3 || host_writes != 1 + 4 + 16 + 2)
      ils_tb_log::error($sformatf("host counted %0d read and %0d write beats", host_reads,
                                  host_writes));
    if (env.axil_vif.irq) ils_tb_log::error("the program ended before the bursts were answered");

    // while HALTED
    env.reg_write(REG_CONTROL, CMD_HALT);
    wait_state(RUN_HALTED);
    bursts('{4}, '{4}, host_low);
    env.reg_write(REG_CONTROL, CMD_RESUME);
    finish_run();

    // after DONE
    bursts('{5}, '{3}, host_low);
    env.read_beats(read_beats, write_beats);
    if (read_beats != host_reads || write_beats != host_writes)
      ils_tb_log::error($sformatf("READ_BEATS %0d WRITE_BEATS %0d, %0d and %0d sent while RUNNING",
                                  read_beats, write_beats, host_reads, host_writes));
    check_run();
    env.check_dmem(model, 0, host_low);
    env.check_dmem(null, host_low, DMEM_BYTES);

    // START clears them
    code = new();
    emit_load_inputs(2, 0, 1'b0);
    void'(code.emit(asm::end_op()));
    execute(1'b0);
    env.read_beats(read_beats, write_beats);
    if (read_beats != 0 || write_beats != 0)
      ils_tb_log::error($sformatf("READ_BEATS %0d WRITE_BEATS %0d after a run without traffic",
                                  read_beats, write_beats));
  endtask
endclass

// ===========================================================================
// Debug stops
// ===========================================================================

// A breakpoint at bundle 0 never matches the fetch past bundle 2047, which
// faults. Bundle 0 holds END, so a wrapped fetch would show.
class ils_test_break_fetch_end extends ils_tb_directed;
  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  virtual task body();
    run_state_e state;
    env.randomize_dmem_image();
    fill_f32(input_base, 16);
    code.put(0, asm::bundle(asm::end_op()));
    code.cursor   = PMEM_DEPTH - 8;
    code.start_pc = 11'(code.cursor);
    emit_load_inputs(2, 0, 1'b0);
    emit_output_pointer();
    void'(code.emit(.c0(add(2, 0, 1))));
    void'(code.emit(.ls(store_next(0))));
    void'(code.emit(.ls(store_next(1))));
    // the last bundle waits for the add
    void'(code.emit(.ls(store_next(2))));
    if (code.cursor != PMEM_DEPTH) ils_tb_log::error("program does not end at bundle 2047");
    prepare_model(1'b1);
    run_model();
    if (model.fault_cause != 4 || model.fault_pc != 32'h800)
      ils_tb_log::error($sformatf("model fault cause %0d at 0x%0x", model.fault_cause,
                                  model.fault_pc));
    load_all();
    env.reg_write(REG_BREAK, 32'h8000_0000);
    launch();
    for (int unsigned n = 0; n < 4; n++) begin
      wait_stopped(state);
      if (state != RUN_HALTED) break;
      ils_tb_log::error($sformatf("halted with PC at the fetch past the end (%0d issued)",
                                  ils_monitor_hub::issues.size()));
      stops++;
      env.reg_write(REG_CONTROL, CMD_RESUME);
    end
    finish_run();
    check_run();
    env.reg_write(REG_BREAK, 32'h0);
    env.check_dmem(model);
  endtask
endclass

// Breakpoint and STEP on a loop-end bundle, on a bundle stalled on an
// operand and on a semaphore wait, and HALT while a wait is stalled.
class ils_test_debug_stops extends ils_tb_directed;
  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  task expect_pc(int unsigned pc, string when);
    env.reg_expect(REG_PC, pc, $sformatf("PC %s", when), 32'h7FF);
  endtask

  task step_once(string when);
    int unsigned earlier;
    earlier = ils_monitor_hub::issues.size();
    env.reg_write(REG_CONTROL, CMD_STEP);
    wait_state(RUN_HALTED);
    if (ils_monitor_hub::issues.size() != earlier + 1)
      ils_tb_log::error($sformatf("STEP %s issued %0d bundles", when,
                                  ils_monitor_hub::issues.size() - earlier));
  endtask

  virtual task body();
    int unsigned body_start;
    int unsigned loop_end;
    int unsigned stalled;
    int unsigned wait_break;
    int unsigned wait_halt;

    env.randomize_dmem_image();
    fill_f32(input_base, 16);
    emit_load_inputs(4);
    emit_output_pointer();
    void'(code.emit(asm::seta(5, AFIELD_PTR, output_base + 64)));
    void'(code.emit(asm::seta(5, AFIELD_STEP, 2)));
    body_start = code.cursor + 1;
    loop_end   = code.cursor + 2;
    void'(code.emit(asm::loop(loop_end, 3, 1'b1, 5)));
    void'(code.emit(.c0(mul(4, 0, 1))));
    void'(code.emit(.ls(asm::mem(L_ST64, 0, 5, AMODE_OFFSET, 0)), .c1(add(5, 1, 2))));
    void'(code.emit(.c1(asm::cop(C_RSQ, 6, 2))));
    stalled = code.emit(.ls(store_next(6)));
    void'(code.emit());
    wait_break = code.emit(asm::swait(1, 1), .ls(store_next(4)));
    wait_halt  = code.emit(asm::swait(2, 1), .ls(store_next(5)));
    void'(code.emit(asm::end_op()));

    prepare_model(1'b1);
    model.start(code.start_pc);
    model_result = model.run(model_limit);
    load_all();
    env.reg_write(REG_BREAK, 32'h8000_0000 | loop_end);
    launch();

    // loop end: step on the first pass, resume on the second, step the last
    for (int unsigned pass = 0; pass < 3; pass++) begin
      wait_state(RUN_HALTED);
      expect_pc(loop_end, $sformatf("at the loop-end breakpoint, pass %0d", pass));
      if (issue_cycle(loop_end, pass) >= 0 || (pass > 0 && issue_cycle(loop_end, pass - 1) < 0))
        ils_tb_log::error($sformatf("loop end issued a wrong number of times before pass %0d",
                                    pass));
      if (pass == 1) begin
        env.reg_write(REG_CONTROL, CMD_RESUME);
        continue;
      end
      step_once("on the loop end");
      expect_pc(pass == 0 ? body_start : loop_end + 1, "after the loop-end step");
      if (pass == 0) env.reg_write(REG_CONTROL, CMD_RESUME);
    end

    // operand stall
    env.reg_write(REG_BREAK, 32'h8000_0000 | stalled);
    env.reg_write(REG_CONTROL, CMD_RESUME);
    wait_state(RUN_HALTED);
    expect_pc(stalled, "at the stalled breakpoint");
    if (issued(stalled)) ils_tb_log::error("the stalled bundle issued before its breakpoint");
    step_once("on the stalled bundle");
    expect_pc(stalled + 1, "after the stalled step");

    // semaphore wait, stepped and released by the host
    env.reg_write(REG_BREAK, 32'h8000_0000 | wait_break);
    env.reg_write(REG_CONTROL, CMD_RESUME);
    wait_state(RUN_HALTED);
    expect_pc(wait_break, "at the semaphore wait breakpoint");
    env.reg_write(REG_CONTROL, CMD_STEP);
    env.clocks(60);
    expect_state(RUN_RUNNING, "STEP on a waiting SWAIT");
    if (issued(wait_break)) ils_tb_log::error("SWAIT issued with its semaphore at zero");
    env.reg_write(REG_SEM_ADD + 12'(16 * 1), 1);
    model.sem_host_add(1, 1);
    model_result = model.run(model_limit);
    wait_state(RUN_HALTED);
    expect_pc(wait_halt, "after the semaphore step");

    // HALT while a wait is stalled
    env.reg_write(REG_BREAK, 32'h0);
    env.reg_write(REG_CONTROL, CMD_RESUME);
    env.clocks(60);
    expect_state(RUN_RUNNING, "waiting on semaphore 2");
    env.reg_write(REG_CONTROL, CMD_HALT);
    wait_state(RUN_HALTED);
    expect_pc(wait_halt, "after HALT on the waiting SWAIT");
    if (issued(wait_halt)) ils_tb_log::error("SWAIT issued with its semaphore at zero");
    env.reg_write(REG_CONTROL, CMD_RESUME);
    env.clocks(20);
    expect_state(RUN_RUNNING, "resumed wait on semaphore 2");
    env.reg_write(REG_SEM_ADD + 12'(16 * 2), 1);
    model.sem_host_add(2, 1);
    model_result = model.run(model_limit);
    finish_run();
    check_run();
    env.check_dmem(model);
  endtask
endclass

// STEP onto END and onto an illegal bundle, and a breakpoint on the bundle
// after an END that waits for its operand.
class ils_test_end_stops extends ils_tb_directed;
  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  function int unsigned emit_case(bit [127:0] last);
    code = new();
    emit_load_inputs(2, 0, 1'b0);
    emit_output_pointer();
    void'(code.emit(.c1(asm::cop(C_RSQ, 2, 0))));
    void'(code.emit(.ls(store_next(1))));
    code.put(code.cursor, last);
    code.cursor++;
    code.put(code.cursor, '1);
    return code.cursor - 1;
  endfunction

  // breakpoint at the given address, then STEP from it
  task step_onto(int unsigned pc, run_state_e wanted, string what);
    run_state_e state;
    prepare_model(1'b0);
    run_model();
    load_all(1'b0);
    env.reg_write(REG_BREAK, 32'h8000_0000 | pc);
    launch();
    wait_state(RUN_HALTED);
    env.reg_expect(REG_PC, pc, $sformatf("PC before the step onto %s", what), 32'h7FF);
    env.reg_write(REG_CONTROL, CMD_STEP);
    wait_stopped(state);
    if (state != wanted)
      ils_tb_log::error($sformatf("step onto %s ends %s, expected %s", what, state.name(),
                                  wanted.name()));
    env.reg_write(REG_BREAK, 32'h0);
    finish_run();
    check_run();
  endtask

  virtual task body();
    int unsigned at;
    run_state_e state;
    env.randomize_dmem_image();
    fill_f32(input_base, 16);
    env.load_dmem();
    prepare_model(1'b1);

    at = emit_case(asm::bundle(asm::end_op(), store_next(2)));
    step_onto(at, RUN_DONE, "END");

    at = emit_case(asm::bundle({S_ALU, 23'd0, 4'hD}));
    step_onto(at, RUN_FAULTED, "an illegal bundle");
    if (model.fault_cause != 1 || model.fault_pc != at)
      ils_tb_log::error($sformatf("model fault cause %0d at 0x%0x", model.fault_cause,
                                  model.fault_pc));

    // the stalled END holds the bundle after it in the fetch queue
    at = emit_case(asm::bundle(asm::end_op(), store_next(2)));
    code.put(at + 1, '0);
    prepare_model(1'b0);
    run_model();
    load_all(1'b0);
    env.reg_write(REG_BREAK, 32'h8000_0000 | (at + 1));
    launch();
    wait_stopped(state);
    if (state != RUN_DONE)
      ils_tb_log::error($sformatf("breakpoint after END: %s, expected DONE", state.name()));
    if (state == RUN_HALTED) begin
      stops++;
      env.reg_write(REG_CONTROL, CMD_RESUME);
    end
    env.reg_write(REG_BREAK, 32'h0);
    finish_run();
    check_run();
    env.check_dmem(model);
  endtask
endclass

// HALT written at every cycle offset of a short program with a loop, an
// operand stall and END. Some offsets must halt at the loop end and at the
// stalled bundle. A halt that lands before the END halts there, one that
// lands with it or later is dropped, and the run ends DONE either way.
class ils_test_halt_end extends ils_tb_directed;
  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  virtual task body();
    int unsigned loop_end;
    int unsigned stalled;
    int unsigned end_pc;
    int unsigned halted;
    int unsigned ended;
    int unsigned at_loop_end;
    int unsigned at_stalled;
    run_state_e  state;
    bit [31:0]   pc;

    env.randomize_dmem_image();
    fill_f32(input_base, 16);
    emit_load_inputs(2, 0, 1'b0);
    emit_output_pointer();
    loop_end = code.cursor + 2;
    void'(code.emit(asm::loop(loop_end, 3)));
    void'(code.emit(.c0(add(2, 0, 1))));
    void'(code.emit(.ls(store_next(0))));
    void'(code.emit(.c1(asm::cop(C_RSQ, 3, 1))));
    stalled = code.emit(.ls(store_next(3)));
    end_pc  = code.emit(asm::end_op(), .ls(store_next(2)));
    prepare_model(1'b1);
    load_all();
    env.axil.delay_max = 0;
    halted      = 0;
    ended       = 0;
    at_loop_end = 0;
    at_stalled  = 0;
    for (int unsigned offset = 0; offset < 40; offset++) begin
      run_model();
      launch();
      env.clocks(offset);
      env.reg_write(REG_CONTROL, CMD_HALT);
      wait_stopped(state);
      if (state == RUN_HALTED) begin
        halted++;
        stops++;
        env.reg_read(REG_PC, pc);
        if (pc[10:0] == loop_end) at_loop_end++;
        if (pc[10:0] == stalled) at_stalled++;
        if (issued(end_pc))
          ils_tb_log::error($sformatf("HALTED after END issued (offset %0d)", offset));
        env.reg_write(REG_CONTROL, CMD_RESUME);
      end else if (state == RUN_DONE) begin
        ended++;
      end else begin
        ils_tb_log::error($sformatf("HALT at offset %0d: %s", offset, state.name()));
      end
      finish_run();
      check_run();
      if (ils_tb_log::errors != 0) break;
    end
    env.axil.delay_max = 3;
    ils_tb_log::info($sformatf("halts %0d (%0d at the loop end, %0d stalled), dropped %0d", halted,
                               at_loop_end, at_stalled, ended));
    if (halted == 0 || ended == 0) ils_tb_log::error("the offsets did not cross the END");
    if (at_loop_end == 0 || at_stalled == 0)
      ils_tb_log::error("no halt at the loop end or at the stalled bundle");
  endtask
endclass

// ===========================================================================
// Interrupts
// ===========================================================================

// completion and every fault cause, each with its enable bit clear first
class ils_test_interrupts extends ils_tb_directed;
  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  function void begin_case();
    code = new();
    emit_load_inputs(2, 0, 1'b0);
    emit_output_pointer();
    void'(code.emit(.ls(store_next(0))));
  endfunction

  task run_case(string what, bit [31:0] other_enable);
    run_state_e state;
    bit [31:0]  wanted;
    prepare_model(1'b0);
    run_model();
    load_all(1'b0);
    wanted = model_result == ils_model_pkg::STEP_FAULT ? 32'h2 : 32'h1;
    ils_monitor_hub::clear();
    ils_monitor_hub::armed = 1'b1;
    env.reg_write(REG_IRQ_ENABLE, other_enable);
    env.start(code.start_pc);
    wait_stopped(state);
    env.clocks(2);
    if (env.axil_vif.irq)
      ils_tb_log::error($sformatf("%s: interrupt high with enable 0x%0x", what, other_enable));
    env.reg_expect(REG_IRQ_STATUS, wanted, $sformatf("%s: IRQ_STATUS while masked", what));
    env.reg_write(REG_IRQ_ENABLE, 32'h3);
    env.clocks(2);
    if (!env.axil_vif.irq) ils_tb_log::error($sformatf("%s: interrupt low once enabled", what));
    check_run();
  endtask

  virtual task body();
    int unsigned at;
    env.randomize_dmem_image();
    fill_f32(input_base, 16);
    env.load_dmem();
    prepare_model(1'b1);

    begin_case();
    void'(code.emit(asm::end_op()));
    run_case("completion", 32'h0);
    run_case("completion", 32'h2);

    begin_case();
    void'(code.emit({S_ALU, 23'd0, 4'hF}));
    run_case("illegal", 32'h1);

    begin_case();
    at = code.cursor;
    for (int unsigned level = 0; level < 4; level++) void'(code.emit(asm::loop(at + 8, 2)));
    code.nops(8);
    run_case("loop depth", 32'h1);

    begin_case();
    at = code.cursor;
    void'(code.emit(asm::loop(at + 3, 2)));
    void'(code.emit(asm::loop(at + 4, 2)));
    code.nops(6);
    run_case("loop nesting", 32'h0);

    code = new();
    code.cursor   = PMEM_DEPTH - 3;
    code.start_pc = 11'(code.cursor);
    emit_load_inputs(2, 0, 1'b0);
    run_case("fetch end", 32'h1);
  endtask
endclass

// ===========================================================================
// Semaphore races
// ===========================================================================

// A host update written at every cycle offset across a core post or wait
// on the same semaphore. Where the host write was answered before the core
// update, or accepted after it, the order is known and so is the outcome.
class ils_test_sem_race extends ils_tb_directed;
  int unsigned post_pc;
  int unsigned wait_pc;

  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  task preset(int unsigned sem, int unsigned value);
    bit [31:0] data;
    env.reg_read(REG_SEM + 12'(16 * sem), data);
    env.reg_write(REG_SEM_SUB + 12'(16 * sem), data);
    env.reg_write(REG_SEM_ADD + 12'(16 * sem), value);
  endtask

  // host write, with the cycles of its data handshake and response
  task host_write(bit [11:0] address, bit [31:0] value, output longint accepted,
                  output longint answered);
    accepted = -1;
    answered = -1;
    fork
      env.reg_write(address, value);
      begin
        while (answered < 0) begin
          @(posedge env.axil_vif.clk);
          if (accepted < 0 && env.axil_vif.wvalid && env.axil_vif.wready)
            accepted = ils_monitor_hub::cycle;
          if (env.axil_vif.bvalid && env.axil_vif.bready) answered = ils_monitor_hub::cycle;
        end
      end
    join
  endtask

  // One sweep. sem is raced by the host, which writes value to address.
  // first_value and first_error are the outcome when the host goes first,
  // last_value and last_error when the core does.
  task sweep(string what, int unsigned sem, int unsigned start_value, int unsigned other_value,
             bit [11:0] address, int unsigned value, int unsigned first_value, bit first_error,
             int unsigned last_value, bit last_error, bit is_post);
    int unsigned host_first;
    int unsigned core_first;
    int unsigned unknown;
    for (int unsigned offset = 0; offset < 36; offset++) begin
      run_state_e state;
      bit [31:0]  status;
      bit [31:0]  got;
      longint     accepted;
      longint     answered;
      longint     update;
      preset(sem, start_value);
      preset(1 - sem, other_value);
      env.reg_write(REG_STATUS, 32'h100);
      ils_monitor_hub::clear();
      ils_monitor_hub::armed = 1'b1;
      env.start(0);
      env.clocks(offset);
      host_write(address, value, accepted, answered);
      wait_stopped(state);
      if (state != RUN_DONE) ils_tb_log::error($sformatf("%s: run ends %s", what, state.name()));
      update = is_post ? issue_cycle(post_pc) + SEM_POST_DELAY : issue_cycle(wait_pc);
      env.reg_read(REG_SEM + 12'(16 * sem), got);
      env.reg_read(REG_STATUS, status);
      if (answered < update - 1) begin
        host_first++;
        if (got != first_value || status[8] != first_error)
          ils_tb_log::error($sformatf("%s offset %0d, host first: 0x%04x error %0d", what, offset,
                                      got, status[8]));
      end else if (accepted > update + 1) begin
        core_first++;
        if (got != last_value || status[8] != last_error)
          ils_tb_log::error($sformatf("%s offset %0d, core first: 0x%04x error %0d", what, offset,
                                      got, status[8]));
      end else begin
        unknown++;
        if (!((got == first_value && status[8] == first_error) ||
              (got == last_value && status[8] == last_error)))
          ils_tb_log::error($sformatf("%s offset %0d, meeting: 0x%04x error %0d", what, offset,
                                      got, status[8]));
      end
      env.reg_write(REG_IRQ_STATUS, 32'h3);
    end
    ils_tb_log::info($sformatf("%s: host first %0d, core first %0d, meeting %0d", what,
                               host_first, core_first, unknown));
    if (host_first == 0 || core_first == 0)
      ils_tb_log::error($sformatf("%s: the offsets did not cross the core update", what));
  endtask

  virtual task body();
    code.nops(6);
    post_pc = code.emit(asm::spost(0, 5));
    code.nops(3);
    wait_pc = code.emit(asm::swait(1, 3));
    code.nops(8);
    void'(code.emit(asm::end_op()));
    env.load_program(code);
    env.axil.delay_max = 0;
    env.reg_write(REG_IRQ_ENABLE, 32'h3);

    // A meeting in one cycle sums exactly, so it gives the host-first result.
    sweep("host subtract against a post", 0, 16'hFFFD, 3, REG_SEM_SUB + 12'(16 * 0), 4, 16'hFFFE,
          1'b0, 16'hFFFB, 1'b1, 1'b1);

    // A meeting in one cycle gives 0xFFFE without error, as does core first.
    sweep("host add against a wait", 1, 16'hFFFF, 0, REG_SEM_ADD + 12'(16 * 1), 2, 16'hFFFC, 1'b1,
          16'hFFFE, 1'b0, 1'b0);
    env.axil.delay_max = 3;
    env.reg_write(REG_STATUS, 32'h100);
  endtask
endclass

// Reset while a long program runs and while a write and a read burst are
// each part way through. AXI4 and AXI4-Lite requests wait at release, and
// each must be taken in the first cycle after the synchronized reset ends.
class ils_test_reset_burst extends ils_tb_directed;
  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  virtual task body();
    ils_axi_txn write_txn;
    ils_axi_txn read_txn;
    bit [1:0]   resp;
    counters_t  zero;

    env.randomize_dmem_image();
    fill_f32(input_base, 16);
    emit_long_loop(10, 30);
    load_all();
    env.axi.address_delay_max  = 0;
    env.axi.beat_gap_max       = 0;
    env.axi.data_after_address = 1'b0;
    env.axil.delay_max         = 0;

    // both bursts part way through while the program runs
    launch();
    wait_issued(100);
    write_txn = post_write(dmem_byte_address(0, output_base + 128), 32);
    read_txn  = post_read(dmem_byte_address(0, input_base), 32);
    for (int unsigned i = 0; i < 2000; i++) begin
      if (write_txn.wbeat_cycle.size() >= 2 && read_txn.data.size() >= 2) break;
      env.clocks(1);
    end
    if (write_txn.done || read_txn.done || write_txn.wbeat_cycle.size() < 2 ||
        read_txn.data.size() < 2)
      ils_tb_log::error($sformatf("bursts not part way at reset: %0d write and %0d read beats",
                                  write_txn.wbeat_cycle.size(), read_txn.data.size()));
    if (env.axil_vif.irq) ils_tb_log::error("the program ended before the reset");

    @(negedge env.reset_vif.clk);
    env.reset_vif.rst_n = 1'b0;
    env.clocks(4);
    @(negedge env.reset_vif.clk);
    env.reset_vif.rst_n = 1'b1;
    fork
      watch_first_handshakes(FIRST_HANDSHAKE_EDGE + 8);
    join_none
    if (!write_txn.lost || !read_txn.lost)
      ils_tb_log::error("a burst cut by reset was answered in full");

    // every request channel waits at release
    write_txn = post_write(dmem_byte_address(0, output_base + 136), 1);
    read_txn  = post_read(dmem_byte_address(0, output_base + 144), 1);
    env.axil.write(REG_IRQ_ENABLE, 32'h0, resp);
    if (resp != AXI_RESP_OKAY)
      ils_tb_log::error($sformatf("register write at release answered %b", resp));
    env.axi.wait_done(write_txn);
    env.axi.wait_done(read_txn);
    env.clocks(FIRST_HANDSHAKE_EDGE + 8);
    check_first_handshakes('{CHANNEL_AXI_AW, CHANNEL_AXI_W, CHANNEL_AXI_AR, CHANNEL_AXIL_AW,
                             CHANNEL_AXIL_W});
    if (write_txn.bresp != AXI_RESP_OKAY || read_txn.rresp[0] != AXI_RESP_OKAY)
      ils_tb_log::error($sformatf("accesses at release answered %b and %b", write_txn.bresp,
                                  read_txn.rresp[0]));
    env.axi.address_delay_max = 3;
    env.axi.beat_gap_max      = 2;
    env.axil.delay_max        = 3;

    // state that reset clears
    env.reg_expect(REG_STATUS, 32'h0, "STATUS after reset");
    env.reg_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after reset");
    if (env.axil_vif.irq) ils_tb_log::error("interrupt high after reset");
    env.read_counters(zero);
    if (zero.cycles != 0 || zero.bundles != 0)
      ils_tb_log::error($sformatf("counters after reset: %s", env.counters_text(zero)));

    // memories are undefined after reset, so everything is loaded again
    code = new();
    env.randomize_dmem_image();
    fill_f32(input_base, 16);
    emit_load_inputs(4, 0, 1'b0);
    emit_output_pointer();
    void'(code.emit(.c0(add(4, 0, 1))));
    void'(code.emit(.ls(store_next(4)), .sc(asm::end_op())));
    execute();
    env.check_dmem(model);
  endtask
endclass

// ===========================================================================
// Random programs
// ===========================================================================

// Generated programs on a random initial state, with AXI4 traffic on the
// quarter of data memory that the program never touches.
class ils_test_random extends ils_tb_directed;
  bit with_traffic;

  function new(string name, bit [63:0] seed, ils_tb_env env, bit with_traffic);
    super.new(name, seed, env);
    this.with_traffic = with_traffic;
  endfunction

  virtual task body();
    ils_progen_pkg::ils_progen generator;
    ils_tb_traffic traffic;
    bit [31:0]     host_low;

    generator                = new(TB_LANES, TB_DMEM_WORDS, seed);
    generator.start_pc       = rng.below(4) == 0 ? 0 : rng.below(512);
    generator.body_items     = rng.range(100, 250);
    generator.hazard_percent = rng.range(20, 90);
    generator.build();
    if (generator.start_pc + generator.bundles.size() > PMEM_DEPTH)
      ils_tb_log::error($sformatf("generated program of %0d bundles does not fit",
                                  generator.bundles.size()));

    // junk after the program must never issue
    for (int unsigned pc = 0; pc < PMEM_DEPTH; pc++) code.put(pc, {rng.next64(), rng.next64()});
    foreach (generator.bundles[i]) code.put(generator.start_pc + i, generator.bundles[i]);
    code.start_pc = 11'(generator.start_pc);

    env.randomize_dmem_image();
    foreach (generator.dmem_image[lane, addr32])
      env.dmem_image[lane][addr32] = generator.dmem_image[lane][addr32];
    host_low = dmem_byte_address(0, generator.dmem_limit32);

    // Semaphores start low, anywhere, or within a post of the limit, so
    // that generated posts saturate and set the error bit.
    prepare_model(1'b1);
    for (int unsigned sem = 0; sem < SEM_N; sem++) begin
      int unsigned value;
      case (rng.below(4))
        0:       value = rng.below(16);
        1:       value = rng.below(32'h1_0000);
        default: value = 16'hFFFF - rng.below(rng.chance(50) ? 8 : 300);
      endcase
      env.reg_write(REG_SEM_ADD + 12'(16 * sem), value);
      model.sem_host_add(sem, value);
    end
    ils_tb_log::info($sformatf("semaphores start at 0x%04x 0x%04x 0x%04x 0x%04x",
                               model.sem_value(0), model.sem_value(1), model.sem_value(2),
                               model.sem_value(3)));
    run_model();
    ils_tb_log::info($sformatf("semaphores end at 0x%04x 0x%04x 0x%04x 0x%04x, error %0d",
                               model.sem_value(0), model.sem_value(1), model.sem_value(2),
                               model.sem_value(3), model.semaphore_error));
    load_all();
    launch();
    if (with_traffic) begin
      traffic = new(env, seed + 3, host_low, DMEM_BYTES);
      fork
        traffic.run();
      join_none
    end
    finish_run();
    if (with_traffic) begin
      traffic.finish();
      ils_tb_log::info($sformatf("host traffic: %0d reads, %0d writes, %0d beats", traffic.reads,
                                 traffic.writes, traffic.beats));
    end
    check_run();
    env.check_dmem(model, 0, host_low);
    env.check_dmem(null, host_low, DMEM_BYTES);
  endtask
endclass

// ===========================================================================
// Checker self-test
// ===========================================================================

// Runs a short program, then corrupts one expected or observed record at a
// time. Every corruption must make the scoreboard report.
class ils_test_selfcheck extends ils_tb_directed;
  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  function int unsigned find_write(ils_model_pkg::dst_kind_e kind);
    foreach (model.writes[i]) if (model.writes[i].kind == kind) return i;
    ils_tb_log::error($sformatf("program has no write of kind %s", kind.name()));
    return 0;
  endfunction

  function bit caught(string what);
    int unsigned      earlier;
    ils_tb_scoreboard board;
    earlier              = ils_tb_log::errors;
    board                = new_scoreboard();
    board.category_limit = 0;
    board.compare_all();
    if (ils_tb_log::errors == earlier) begin
      ils_tb_log::error($sformatf("scoreboard missed: %s", what));
      return 1'b0;
    end
    ils_tb_log::errors = earlier;
    if (earlier == 0) ils_tb_log::first_error = "";
    return 1'b1;
  endfunction

  virtual task body();
    ils_model_pkg::write_rec_t write_saved;
    ils_model_pkg::store_rec_t store_saved;
    write_event_t  event_saved;
    memory_event_t memory_saved;
    flag_event_t   flag_saved;
    int unsigned   index;

    env.randomize_dmem_image();
    fill_f32(input_base, 16);
    emit_load_inputs(4, 0, 1'b0);
    emit_output_pointer();
    void'(code.emit(.c0(add(4, 0, 1)), .c1(asm::cop(C_RCP, 5, 2))));
    void'(code.emit(.c0(asm::cop(C_MUL, 1, 0, 3, .dst_acc(1'b1))),
                    .c1(asm::cop(C_MUL, 2, 1, 2, .dst_acc(1'b1)))));
    void'(code.emit(.ls(store_next(4))));
    void'(code.emit(.ls(store_next(5))));
    void'(code.emit(.ls(asm::mem(L_ST32, 0, 6, AMODE_POSTIMM, 1)), .sc(asm::end_op())));
    execute();
    if (ils_tb_log::errors != 0) return;

    index = 3;
    model.issues[index].pc ^= 11'h1;
    void'(caught("issue pc"));
    model.issues[index].pc ^= 11'h1;

    index = find_write(ils_model_pkg::DST_VREG);
    model.writes[index].value ^= 64'h1;
    void'(caught("register value"));
    model.writes[index].value ^= 64'h1;

    index = find_write(ils_model_pkg::DST_ACC0);
    model.writes[index].value ^= 64'h8000_0000_0000_0000;
    void'(caught("slot 0 accumulator value"));
    model.writes[index].value ^= 64'h8000_0000_0000_0000;

    index = find_write(ils_model_pkg::DST_ACC1);
    model.writes[index].index ^= 1;
    void'(caught("slot 1 accumulator index"));
    model.writes[index].index ^= 1;

    event_saved = ils_monitor_hub::writes[2];
    ils_monitor_hub::writes.delete(2);
    void'(caught("lost register write"));
    ils_monitor_hub::writes.insert(2, event_saved);

    ils_monitor_hub::writes.insert(2, event_saved);
    void'(caught("duplicated register write"));
    ils_monitor_hub::writes.delete(2);

    ils_monitor_hub::writes[$].cycle++;
    void'(caught("register write one cycle late"));
    ils_monitor_hub::writes[$].cycle--;

    model.stores[1].data ^= model.stores[1].mask[0] ? 64'h10 : 64'h10_0000_0000;
    void'(caught("store data"));
    model.stores[1].data ^= model.stores[1].mask[0] ? 64'h10 : 64'h10_0000_0000;

    model.stores[$].mask = ~model.stores[$].mask;
    void'(caught("store half"));
    model.stores[$].mask = ~model.stores[$].mask;

    model.stores[0].addr32 += 2;
    void'(caught("store address"));
    model.stores[0].addr32 -= 2;

    memory_saved = ils_monitor_hub::stores[0];
    ils_monitor_hub::stores.delete(0);
    void'(caught("lost store"));
    ils_monitor_hub::stores.insert(0, memory_saved);

    model.flag_contrib[0].flags ^= 5'h1;
    void'(caught("flag contribution"));
    model.flag_contrib[0].flags ^= 5'h1;

    flag_saved = ils_monitor_hub::flags[$];
    ils_monitor_hub::flags.delete(ils_monitor_hub::flags.size() - 1);
    void'(caught("lost flag contribution"));
    ils_monitor_hub::flags.push_back(flag_saved);

    ils_monitor_hub::flags[0].cycle -= 2;
    void'(caught("flag contribution two cycles early"));
    ils_monitor_hub::flags[0].cycle += 2;

    // restored records compare clean again
    scoreboard = new_scoreboard();
    scoreboard.compare_all();
  endtask
endclass

`include "ils_tb_mutant_tests.svh"

// ===========================================================================
// Test table
// ===========================================================================

`define ILS_TB_CASE(test_name, class_name) \
  test_name: begin \
    class_name test; \
    test = new(name, seed, env); \
    return test; \
  end

function automatic ils_tb_test create_test(string name, bit [63:0] seed, ils_tb_env env);
  case (name)
    `ILS_TB_CASE("smoke", ils_test_smoke)
    `ILS_TB_CASE("selfcheck", ils_test_selfcheck)
    `ILS_TB_CASE("loop_counts", ils_test_loop_counts)
    `ILS_TB_CASE("loop_stall", ils_test_loop_stall)
    `ILS_TB_CASE("loop_pointer", ils_test_loop_pointer)
    `ILS_TB_CASE("nested_loops", ils_test_nested_loops)
    `ILS_TB_CASE("zero_inner", ils_test_zero_inner)
    `ILS_TB_CASE("register_count", ils_test_register_count)
    `ILS_TB_CASE("modulo", ils_test_modulo)
    `ILS_TB_CASE("lane_offset", ils_test_lane_offset)
    `ILS_TB_CASE("fp_specials", ils_test_fp_specials)
    `ILS_TB_CASE("f16_overflow", ils_test_f16_overflow)
    `ILS_TB_CASE("permute", ils_test_permute)
    `ILS_TB_CASE("stalled_end", ils_test_stalled_end)
    `ILS_TB_CASE("end_last", ils_test_end_last)
    `ILS_TB_CASE("faults", ils_test_faults)
    `ILS_TB_CASE("fault_priority", ils_test_fault_priority)
    `ILS_TB_CASE("halt_step", ils_test_halt_step)
    `ILS_TB_CASE("halt_abort", ils_test_halt_abort)
    `ILS_TB_CASE("breakpoint", ils_test_breakpoint)
    `ILS_TB_CASE("debug_writes", ils_test_debug_writes)
    `ILS_TB_CASE("semaphore_host", ils_test_semaphore_host)
    `ILS_TB_CASE("start_ignored", ils_test_start_ignored)
    `ILS_TB_CASE("axi_contention", ils_test_axi_contention)
    `ILS_TB_CASE("axi_long_incr", ils_test_axi_long_incr)
    `ILS_TB_CASE("rready_low", ils_test_rready_low)
    `ILS_TB_CASE("axi_strobes", ils_test_axi_strobes)
    `ILS_TB_CASE("pmem_strobes", ils_test_pmem_strobes)
    `ILS_TB_CASE("axi_decerr", ils_test_axi_decerr)
    `ILS_TB_CASE("pmem_running", ils_test_pmem_running)
    `ILS_TB_CASE("reset_traffic", ils_test_reset_traffic)
    `ILS_TB_CASE("registers", ils_test_registers)
    `ILS_TB_CASE("lite_strobes", ils_test_lite_strobes)
    `ILS_TB_CASE("sem_order", ils_test_sem_order)
    `ILS_TB_CASE("sem_data", ils_test_sem_data)
    `ILS_TB_CASE("sem_race", ils_test_sem_race)
    `ILS_TB_CASE("beat_counters", ils_test_beat_counters)
    `ILS_TB_CASE("break_fetch_end", ils_test_break_fetch_end)
    `ILS_TB_CASE("debug_stops", ils_test_debug_stops)
    `ILS_TB_CASE("end_stops", ils_test_end_stops)
    `ILS_TB_CASE("halt_end", ils_test_halt_end)
    `ILS_TB_CASE("interrupts", ils_test_interrupts)
    `ILS_TB_CASE("reset_burst", ils_test_reset_burst)
    `ILS_TB_CASE("kernel", ils_test_kernel)
    `ILS_TB_CASE("stream", ils_test_stream)
    `ILS_TB_CASE("cover_pairs", ils_test_cover_pairs)
    `ILS_TB_CASE("cover_run_control", ils_test_cover_run_control)
    `ILS_TB_CASE("cover_edges", ils_test_cover_edges)
    `ILS_TB_CASE("fault_record", ils_test_fault_record)
    "loop_end_last": begin
      ils_test_loop_end_last test;
      test = new(name, seed, env, 1'b1);
      return test;
    end
    "random": begin
      ils_test_random test;
      test = new(name, seed, env, 1'b1);
      return test;
    end
    "random_quiet": begin
      ils_test_random test;
      test = new(name, seed, env, 1'b0);
      return test;
    end
    "fetch_end": begin
      ils_test_loop_end_last test;
      test = new(name, seed, env, 1'b0);
      return test;
    end
    default: return null;
  endcase
endfunction

`undef ILS_TB_CASE

task automatic run_test(string name, bit [63:0] seed, ils_tb_env env);
  ils_tb_test test;
  bit finished;
  ils_tb_log::clear();
  ils_monitor_hub::cycle = 0;
  ils_monitor_hub::armed = 1'b0;
  ils_monitor_hub::clear();
  finished = 1'b0;
  test     = create_test(name, seed, env);
  if (test == null) begin
    $display("FAIL %s seed %0d: no such test", name, seed);
    return;
  end
  env.start_agents();
  fork
    begin
      test.prologue();
      test.body();
      finished = 1'b1;
    end
    begin
      repeat (test.watchdog_cycles) @(posedge env.axi_vif.clk);
    end
  join_any
  if (!finished)
    ils_tb_log::error($sformatf("watchdog: test still running after %0d cycles",
                                test.watchdog_cycles));
  if (ils_tb_log::errors == 0) $display("PASS %s seed %0d", name, seed);
  else $display("FAIL %s seed %0d: %0d errors, first: %s", name, seed, ils_tb_log::errors,
                ils_tb_log::first_error);
endtask
