// =============================================================================
// ils_tb_cover_tests.svh : Directed tests for test plan cover points
// =============================================================================

// every producer and consumer class at every issue distance up to the
// producer latency, then late writes and address rings
class ils_test_cover_pairs extends ils_tb_directed;
  localparam int unsigned FIRST_SOURCE = 8;
  localparam int unsigned FIRST_RESULT = 20;
  localparam int unsigned ROTATION = 12;
  localparam int unsigned CLASS_LATENCY[5] = '{
    LAT_LS,
    LAT_CMAC,
    LAT_SFU,
    LAT_PERM_XCHG,
    LAT_PERM_RED
  };

  int unsigned source_index = 0;
  int unsigned result_index = 0;

  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  function int unsigned next_source();
    source_index = (source_index + 1) % ROTATION;
    return FIRST_SOURCE + source_index;
  endfunction

  function int unsigned next_result();
    result_index = (result_index + 1) % ROTATION;
    return FIRST_RESULT + result_index;
  endfunction

  // writes register t: load-store, compute, special function, exchange, reduction
  function void producer(int unsigned class_code, int unsigned t, ref bit [31:0] slots[4]);
    case (class_code)
      0:       slots[1] = asm::mem(L_LD64, t, 7, AMODE_OFFSET, 0);
      1:       slots[2] = add(t, 0, 1);
      2:       slots[3] = asm::cop(C_RCP, t, 0);
      3:       slots[3] = asm::cop(C_BCAST, t, 0, 0);
      default: slots[3] = asm::cop(C_RED, t, 0);
    endcase
  endfunction

  // reads register t into u, in the slot its class uses
  function void consumer(int unsigned class_code, int unsigned t, int unsigned u, bit slot0_busy,
                         ref bit [31:0] slots[4]);
    case (class_code)
      0:       slots[1] = asm::mem(L_ST64, t, 6, AMODE_OFFSET, 0);
      1:       if (slot0_busy) slots[3] = mul(u, t, 1);
 else slots[2] = mul(u, t, 1);
      2:       slots[3] = asm::cop(C_RCP, u, t);
      3:       slots[3] = asm::cop(C_BFLY, u, t, 0, .sub(0));
      default: slots[3] = asm::cop(C_RED, u, t);
    endcase
  endfunction

  // One bundle holds both. A slot that both need is given one operation
  // that reads and writes t.
  function bit same_bundle(int unsigned from, int unsigned to, int unsigned t, int unsigned u,
                           ref bit [31:0] slots[4]);
    foreach (slots[i]) slots[i] = '0;
    if (from == 0 && to == 0) begin
      slots[1] = asm::vmov(t, t);
      return 1'b1;
    end
    if (from >= 2 && to >= 2) begin
      if (from != to) return 1'b0;
      case (from)
        2:       slots[3] = asm::cop(C_RCP, t, t);
        3:       slots[3] = asm::cop(C_BCAST, t, t, 0);
        default: slots[3] = asm::cop(C_RED, t, t);
      endcase
      return 1'b1;
    end
    producer(from, t, slots);
    consumer(to, t, u, from == 1, slots);
    return 1'b1;
  endfunction

  function void emit_slots(bit [31:0] slots[4]);
    void'(code.emit(slots[0], slots[1], slots[2], slots[3]));
  endfunction

  function void emit_pairs();
    bit [31:0] slots[4];
    for (int unsigned from = 0; from < 5; from ++)
    for (int unsigned to = 0; to < 5; to++)
    for (int unsigned distance = 0; distance <= CLASS_LATENCY[from]; distance++) begin
      int unsigned t;
      int unsigned u;
      t = next_source();
      u = next_result();
      if (distance == 0) begin
        if (same_bundle(from, to, t, u, slots)) emit_slots(slots);
        continue;
      end
      foreach (slots[i]) slots[i] = '0;
      producer(from, t, slots);
      emit_slots(slots);
      code.nops(distance - 1);
      foreach (slots[i]) slots[i] = '0;
      consumer(to, t, u, 1'b0, slots);
      emit_slots(slots);
    end
  endfunction

  // writes that would land with or before an earlier write to one register
  function void emit_late_writes();
    for (int unsigned gap = 5; gap <= 6; gap++) begin
      void'(code.emit(.c1(asm::cop(C_RED, 30, 0))));
      code.nops(gap - 1);
      void'(code.emit(.c0(add(30, 0, 1))));
      code.nops(LAT_PERM_RED);
      void'(code.emit(.c1(asm::cop(C_RCP, 0, 0, .dst_acc(1'b1)))));
      code.nops(gap - 1);
      void'(code.emit(.c1(asm::cop(C_BCAST, 0, 0, 0, .dst_acc(1'b1)))));
      code.nops(LAT_SFU);
    end
  endfunction

  // ring [8, 16) with every mode wrapping up and down
  function void emit_rings();
    void'(code.emit(asm::seta(5, AFIELD_MBASE, 8)));
    void'(code.emit(asm::seta(5, AFIELD_MLEN, 8)));
    void'(code.emit(asm::seta(5, AFIELD_PTR, 12)));
    void'(code.emit(.ls(asm::mem(L_LD64, 2, 5, AMODE_OFFSET, 6))));
    void'(code.emit(.ls(asm::mem(L_LD64, 3, 5, AMODE_OFFSET, -6))));
    void'(code.emit(.ls(asm::mem(L_LD64, 4, 5, AMODE_POSTIMM, 4))));
    void'(code.emit(.ls(asm::mem(L_LD64, 5, 5, AMODE_POSTIMM, -2))));
    void'(code.emit(asm::seta(5, AFIELD_STEP, 3)));
    void'(code.emit(.ls(asm::mem(L_LD64, 6, 5, AMODE_POSTSTEP))));
    void'(code.emit(asm::seta(5, AFIELD_STEP, 16'hFFFD)));
    void'(code.emit(.ls(asm::mem(L_LD64, 7, 5, AMODE_POSTSTEP))));
    code.nops(LAT_LS);
    for (int unsigned v = 2; v < 8; v++) void'(code.emit(.ls(store_next(v))));
  endfunction

  virtual task body();
    env.randomize_dmem_image();
    fill_f32(input_base, 16);
    emit_load_inputs(2);
    emit_output_pointer();
    void'(code.emit(asm::seta(7, AFIELD_PTR, input_base)));

    // A same-bundle pair reads the value before the bundle, so every
    // register it names holds one.
    for (int unsigned v = FIRST_SOURCE; v < VREG_N; v++) void'(code.emit(.ls(asm::vmov(v, 0))));
    code.nops(LAT_LS);
    emit_pairs();
    emit_late_writes();
    emit_output_pointer(2);
    emit_rings();
    void'(code.emit(asm::end_op()));
    if (code.cursor > PMEM_DEPTH) ils_tb_log::error("program does not fit");
    execute();
    env.check_dmem(model);
  endtask
endclass

// every run-control command in every run state
class ils_test_cover_run_control extends ils_tb_directed;
  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  // the state is read first, so the command is taken in a known state
  task ignored(bit [31:0] command, run_state_e state, string when);
    expect_state(state, {when, ", before"});
    env.reg_write(REG_CONTROL, command);
    env.clocks(20);
    expect_state(state, when);
  endtask

  task ignore_all_but(bit [31:0] accepted, run_state_e state);
    bit [31:0] commands[5] = '{CMD_START, CMD_HALT, CMD_RESUME, CMD_STEP, CMD_ABORT};
    foreach (commands[i])
      if (commands[i] != accepted)
        ignored(commands[i], state, $sformatf("command 0x%02x in %s", commands[i], state.name()));
  endtask

  function void emit_short(bit fault);
    code = new();
    emit_load_inputs(4, 0, 1'b0);
    emit_output_pointer();
    void'(code.emit(.c0(add(4, 0, 1)), .c1(asm::cop(C_RCP, 5, 2))));
    void'(code.emit(.ls(store_next(4))));
    if (fault) code.put(code.cursor, '1);
    else void'(code.emit(.ls(store_next(5)), .sc(asm::end_op())));
  endfunction

  virtual task body();
    env.randomize_dmem_image();
    fill_f32(input_base, 16);

    // IDLE, then RUNNING and HALTED on a long program
    ignore_all_but(CMD_START, RUN_IDLE);
    emit_long_loop(20, 30);
    prepare_model(1'b1);
    run_model();
    load_all();
    launch();
    wait_issued(100);
    ignore_all_but(CMD_HALT, RUN_RUNNING);
    env.reg_write(REG_CONTROL, CMD_HALT);
    wait_state(RUN_HALTED);
    ignored(CMD_START, RUN_HALTED, "START in HALTED");
    ignored(CMD_HALT, RUN_HALTED, "HALT in HALTED");
    env.reg_write(REG_CONTROL, CMD_STEP);
    wait_state(RUN_HALTED);
    env.reg_write(REG_CONTROL, CMD_RESUME);
    finish_run();
    check_run();
    env.check_dmem(model);

    // DONE, then START into a fault
    ignore_all_but(CMD_START, RUN_DONE);
    emit_short(1'b1);
    execute();

    // FAULTED, then START into a normal end
    ignore_all_but(CMD_START, RUN_FAULTED);
    emit_short(1'b0);
    execute();
    env.check_dmem(model);
  endtask
endclass

// loop nests of every depth and count, special-function inputs of both
// formats, Q15 saturation, binary16 overflow in both compute slots, and
// FIXED bursts
class ils_test_cover_edges extends ils_tb_directed;
  localparam int unsigned SPECIAL_BASE = 32;
  localparam int unsigned HALF_BASE = 48;
  localparam int unsigned OVERFLOW_BASE = 64;
  localparam int unsigned Q15_SINGLE_BASE = 80;
  localparam int unsigned Q15_HALF_BASE = 96;
  localparam int unsigned Q15_SINGLE_COUNT = 7;
  localparam int unsigned Q15_HALF_COUNT = 4;

  localparam bit [31:0] SINGLE_SPECIALS[7] = '{
    32'h0000_0000,
    32'h8000_0000,
    32'h7F80_0000,
    32'hFF80_0000,
    32'h0000_0001,
    32'h7FC0_0000,
    32'h7F80_0001
  };
  localparam bit [15:0] HALF_SPECIALS[7] = '{
    16'h0000,
    16'h8000,
    16'h7C00,
    16'hFC00,
    16'h0001,
    16'h7E00,
    16'h7C01
  };

  // F2Q operands, imaginary part in the upper word
  localparam bit [63:0] Q15_SINGLE_INPUTS[Q15_SINGLE_COUNT] = '{
    {32'hFF80_0000, 32'h7F80_0000},  // -inf, +inf
    {32'h7F80_0001, 32'h7FC0_0000},  // signaling and quiet NaN
    {32'hBF80_0000, 32'h3F80_0000},  // -1.0, +1.0
    {32'hC000_0000, 32'h4000_0000},  // -2.0, +2.0
    {32'hBF80_0001, 32'h3F80_0001},  // one ulp beyond -1.0 and +1.0
    {32'hFF7F_FFFF, 32'h7F7F_FFFF},  // largest finite values
    {32'hBF7F_FFFF, 32'h3F7F_FFFF}  // one ulp inside -1.0 and +1.0
  };
  localparam bit [63:0] Q15_HALF_INPUTS[Q15_HALF_COUNT] = '{
    {16'h7C01, 16'h7E00, 16'hFC00, 16'h7C00},
    {16'hC000, 16'h4000, 16'hBC00, 16'h3C00},
    {16'hBC01, 16'h3C01, 16'hFBFF, 16'h7BFF},
    {16'hBBFF, 16'h3BFF, 16'h8400, 16'h0400}
  };

  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  function void fill_specials();
    for (int unsigned lane = 0; lane < TB_LANES; lane++) begin
      for (int unsigned i = 0; i < 7; i++) begin
        env.dmem_image[lane][SPECIAL_BASE+2*i]   = SINGLE_SPECIALS[i];
        env.dmem_image[lane][SPECIAL_BASE+2*i+1] = 32'h0;
        env.dmem_image[lane][HALF_BASE+2*i]      = {16'h0, HALF_SPECIALS[i]};
        env.dmem_image[lane][HALF_BASE+2*i+1]    = {16'h0, HALF_SPECIALS[(i+1)%7]};
      end
      // largest binary16 values, then ones
      env.dmem_image[lane][OVERFLOW_BASE]   = 32'h7BFF_7BFF;
      env.dmem_image[lane][OVERFLOW_BASE+1] = 32'h7BFF_7BFF;
      env.dmem_image[lane][OVERFLOW_BASE+2] = 32'h3C00_3C00;
      env.dmem_image[lane][OVERFLOW_BASE+3] = 32'h3C00_3C00;
      for (int unsigned i = 0; i < Q15_SINGLE_COUNT; i++) begin
        env.dmem_image[lane][Q15_SINGLE_BASE+2*i]   = Q15_SINGLE_INPUTS[i][31:0];
        env.dmem_image[lane][Q15_SINGLE_BASE+2*i+1] = Q15_SINGLE_INPUTS[i][63:32];
      end
      for (int unsigned i = 0; i < Q15_HALF_COUNT; i++) begin
        env.dmem_image[lane][Q15_HALF_BASE+2*i]   = Q15_HALF_INPUTS[i][31:0];
        env.dmem_image[lane][Q15_HALF_BASE+2*i+1] = Q15_HALF_INPUTS[i][63:32];
      end
    end
  endfunction

  // depth 1 to 3 with counts 0, 1 and more, and loops sharing one end
  function void emit_loops();
    int unsigned base;
    base = code.cursor;
    void'(code.emit(asm::loop(base + 5, 2)));
    void'(code.emit(asm::loop(base + 5, 1)));
    void'(code.emit(asm::loop(base + 3, 0)));
    void'(code.emit(.c0(add(20, 0, 1))));
    void'(code.emit(asm::loop(base + 5, 3)));
    void'(code.emit(.c0(add(21, 0, 1))));
    void'(code.emit(asm::loop(base + 9, 1)));
    void'(code.emit(asm::loop(base + 9, 0)));
    void'(code.emit(.c0(add(22, 0, 1))));
    void'(code.emit(.c0(add(23, 0, 1))));
    void'(code.emit(asm::loop(base + 11, 0)));
    void'(code.emit(.c0(add(24, 0, 1))));
    void'(code.emit(asm::loop(base + 16, 2)));
    void'(code.emit(asm::loop(base + 16, 2)));
    void'(code.emit(asm::loop(base + 15, 1)));
    void'(code.emit(.c0(add(25, 0, 1))));
    void'(code.emit(.c1(mul(26, 25, 1))));
    code.nops(LAT_CMAC);
    void'(code.emit(.ls(store_next(21))));
    void'(code.emit(.ls(store_next(25))));
    void'(code.emit(.ls(store_next(26))));
  endfunction

  // RCP and RSQ of every special class, binary32 from one table and
  // binary16 from the other
  function void emit_specials(int unsigned first, bit half);
    void'(code.emit(asm::seta(4, AFIELD_PTR, first)));
    for (int unsigned i = 0; i < 7; i++)
    void'(code.emit(.ls(asm::mem(L_LD64, 2 + i, 4, AMODE_POSTIMM, 2))));
    code.nops(LAT_LS);
    for (int unsigned i = 0; i < 7; i++) begin
      void'(code.emit(.c1(asm::cop(C_RCP, 10 + i, 2 + i, 0, half))));
      void'(code.emit(.c1(asm::cop(C_RSQ, 17 + i, 2 + i, 0, half))));
    end
    code.nops(LAT_SFU);
    for (int unsigned v = 10; v < 24; v++) void'(code.emit(.ls(store_next(v))));
  endfunction

  // F2Q of infinities, NaNs and values at and beyond +1.0 and -1.0
  function void emit_q15(int unsigned first, int unsigned count, bit half);
    void'(code.emit(asm::seta(4, AFIELD_PTR, first)));
    for (int unsigned i = 0; i < count; i++)
    void'(code.emit(.ls(asm::mem(L_LD64, 2 + i, 4, AMODE_POSTIMM, 2))));
    code.nops(LAT_LS);
    for (int unsigned i = 0; i < count; i++)
    void'(code.emit(.c1(asm::cop(C_F2Q, 10 + i, 2 + i, 0, half))));
    code.nops(LAT_SFU);
    for (int unsigned i = 0; i < count; i++) void'(code.emit(.ls(store_next(10 + i))));
  endfunction

  // A binary16 MAC onto an accumulator of ones overflows in each slot.
  function void emit_overflow();
    void'(code.emit(asm::seta(4, AFIELD_PTR, OVERFLOW_BASE)));
    void'(code.emit(.ls(asm::mem(L_LD64, 2, 4, AMODE_POSTIMM, 2))));
    void'(code.emit(.ls(asm::mem(L_LD64, 3, 4, AMODE_POSTIMM, 2))));
    code.nops(LAT_LS);
    void'(code.emit(
      .c0(asm::cop(C_MOV, 1, 3, .dst_acc(1'b1))), .c1(asm::cop(C_MOV, 1, 3, .dst_acc(1'b1)))
    ));
    code.nops(LAT_CMAC);
    void'(code.emit(
      .c0(asm::cop(C_MAC, 4, 2, 2, 1'b1, .acc_en(1'b1), .acc(1))),
      .c1(asm::cop(C_MAC, 5, 2, 2, 1'b1, .acc_en(1'b1), .acc(1)))
    ));
    code.nops(LAT_CMAC);
    void'(code.emit(.ls(store_next(4))));
    void'(code.emit(.ls(store_next(5))));
  endfunction

  // FIXED bursts of eight beats at every size, before the program loads
  task host_fixed_bursts();
    for (int unsigned size = 0; (1 << size) <= TB_AXI_BYTES; size++) begin
      ils_axi_txn txn;
      txn = env.axi.post(env.axi.make(1'b0, 32'h100, 8, size, AXI_BURST_FIXED));
      env.axi.wait_done(txn);
      foreach (txn.rresp[beat])
      if (txn.rresp[beat] != AXI_RESP_OKAY)
        ils_tb_log::error($sformatf("FIXED read of size %0d answered %b", size, txn.rresp[beat]));
      if (size < 2) continue;
      txn = env.axi.make(1'b1, 32'h100, 8, size, AXI_BURST_FIXED);
      for (int unsigned beat = 0; beat < 8; beat++) begin
        txn.data.push_back({TB_AXI_DATA_W / 32{rng.next32()}});
        txn.strb.push_back(txn.beat_lanes(beat));
      end
      void'(env.axi.post(txn));
      env.axi.wait_done(txn);
      if (txn.bresp != AXI_RESP_OKAY)
        ils_tb_log::error($sformatf("FIXED write of size %0d answered %b", size, txn.bresp));
    end
  endtask

  virtual task body();
    host_fixed_bursts();
    env.randomize_dmem_image();
    fill_f32(input_base, 16);
    fill_specials();
    emit_load_inputs(2);
    emit_output_pointer();
    emit_loops();
    emit_specials(SPECIAL_BASE, 1'b0);
    emit_specials(HALF_BASE, 1'b1);
    emit_q15(Q15_SINGLE_BASE, Q15_SINGLE_COUNT, 1'b0);
    emit_q15(Q15_HALF_BASE, Q15_HALF_COUNT, 1'b1);
    emit_overflow();
    void'(code.emit(asm::end_op()));
    execute();
    env.check_dmem(model);
  endtask
endclass
