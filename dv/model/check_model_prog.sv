// =============================================================================
// check_model_prog.sv : Encoder, model programs and generator checks
// =============================================================================

// Checks compare every value as a longint, so narrower arguments are expected.
/* verilator lint_off WIDTHEXPAND */

module check_model_prog;

  import ils_model_pkg::*;
  import ils_encoder_pkg::*;
  import ils_progen_pkg::*;

  localparam int unsigned LANES = 4;
  localparam int unsigned DMEM_WORDS = 256;
  localparam int unsigned REPORT_LIMIT = 30;

  int unsigned passed;
  int unsigned failed;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= REPORT_LIMIT) $display("FAIL %s", what);
    end
  endfunction

  function automatic void check_value(longint got, longint expected, string what);
    check(got == expected, $sformatf("%s: got 0x%0h, expected 0x%0h", what, got, expected));
  endfunction

  // ===========================================================================
  // Program helpers
  // ===========================================================================

  bit [127:0] prog[$];

  function automatic void put(bit [31:0] sc = 0, bit [31:0] ls = 0, bit [31:0] c0 = 0,
                              bit [31:0] c1 = 0);
    prog.push_back(enc_bundle(sc, ls, c0, c1));
  endfunction

  function automatic ils_model load(int unsigned base = 0);
    ils_model m = new(LANES, DMEM_WORDS);
    foreach (prog[i]) m.pmem_write(base + i, prog[i]);
    return m;
  endfunction

  function automatic bit [31:0] cop(bit [4:0] op, bit fmt, int unsigned dst, int unsigned a,
                                    int unsigned c, bit conj_a = 0, bit conj_c = 0, bit neg = 0);
    return enc_cop(op, fmt, 0, dst, 0, a, c, 0, 0, conj_a, conj_c, neg, 0);
  endfunction

  // Last value written to vector register index in lane
  function automatic bit [63:0] last_vreg(ils_model m, int unsigned lane, int unsigned index);
    for (int i = m.writes.size() - 1; i >= 0; i--) begin
      if (m.writes[i].kind == DST_VREG && m.writes[i].lane == lane && m.writes[i].index == index)
        return m.writes[i].value;
    end
    return 64'hDEAD_DEAD_DEAD_DEAD;
  endfunction

  // ===========================================================================
  // Encoder against fields decoded by hand from the tables
  // ===========================================================================

  task automatic test_encoder();
    check_value(enc_alu(3, 5, 7, ENC_ALU_SUB), 32'h09AB_8001, "enc_alu");
    check_value(enc_addi(15, 1, -1), 32'h1788_7FFF, "enc_addi");
    check_value(enc_movi(2, -2), 32'h1900_FFFE, "enc_movi");
    check_value(enc_movhi(9, 16'h3F80), 32'h2480_3F80, "enc_movhi");
    check_value(enc_seta(5, ENC_FIELD_LENGTH, 1, 12, 0), 32'h2DEC_0000, "enc_seta register");
    check_value(enc_seta(1, ENC_FIELD_POINTER, 0, 0, 16'h1234), 32'h2900_1234,
                "enc_seta immediate");
    check_value(enc_loop(11'h7FF, 0, 1023, 1, 7), 32'h37FF_7FFE, "enc_loop immediate");
    check_value(enc_loop(5, 1, 9, 0, 0), 32'h3005_8120, "enc_loop register");
    check_value(enc_swait(3, 200), 32'h3E00_00C8, "enc_swait");
    check_value(enc_spost(1, 1), 32'h4200_0001, "enc_spost");
    check_value(enc_end(), 32'h4800_0000, "enc_end");
    check_value(enc_lofs(0, 0, 16'h0100), 32'h5000_0100, "enc_lofs immediate");
    check_value(enc_lofs(1, 4, 0), 32'h5024_0000, "enc_lofs register");
    check_value(enc_ld64(31, 7, ENC_MODE_POST, 1, -3), 32'h0FFB_7FFD, "enc_ld64");
    check_value(enc_ld32(1, 2, ENC_MODE_OFFSET, 0, 5), 32'h1050_0005, "enc_ld32");
    check_value(enc_st64(4, 3, ENC_MODE_STEP, 0, 0), 32'h191C_0000, "enc_st64");
    check_value(enc_st32(0, 0, ENC_MODE_OFFSET, 1, 16'h3FFF), 32'h2001_3FFF, "enc_st32");
    check_value(enc_vmov(10, 21), 32'h2A80_0015, "enc_vmov");
    check_value(enc_splat(3, 15, 14), 32'h30C0_00FE, "enc_splat");
    check_value(enc_lofsv(31), 32'h3800_001F, "enc_lofsv");
    check_value(enc_cop(ENC_C_MAC, 1, 1, 3, 1, 2, 17, 1, 3, 1, 0, 1, 0), 32'h1638_A3E8,
                "enc_cop mac");
    check_value(enc_cop(ENC_C_BFLY, 0, 0, 31, 0, 31, 0, 0, 0, 0, 0, 0, 3), 32'h89F7_C003,
                "enc_cop bfly");
    check_value(enc_cop(ENC_C_RED, 1, 0, 0, 0, 1, 0, 0, 0, 0, 0, 0, 0), 32'h9400_4000,
                "enc_cop red");
    check_value(enc_cop(ENC_C_ADD, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 0, 0), 32'h1800_0010,
                "enc_cop conj_c");
    check(enc_bundle(32'h1111_1111, 32'h2222_2222, 32'h3333_3333, 32'h4444_4444
          ) == 128'h4444_4444_3333_3333_2222_2222_1111_1111, "enc_bundle");
  endtask

  // ===========================================================================
  // Loops with counts 0, 1 and N, shared ends and a register count
  // ===========================================================================

  task automatic test_loops();
    ils_model m;
    int       code;
    int       expected_tail[4] = '{12, 13, 13, 16};

    prog.delete();
    put(enc_movi(1, 0));  // 0
    put(enc_loop(2, 0, 5, 0, 0));  // 1
    put(enc_addi(1, 1, 1));  // 2
    put(enc_loop(4, 0, 0, 0, 0));  // 3
    put(enc_addi(1, 1, 100));  // 4
    put(enc_loop(6, 0, 1, 0, 0));  // 5
    put(enc_addi(1, 1, 10));  // 6
    put(enc_movi(3, 3));  // 7
    put(enc_loop(11, 1, 3, 0, 0));  // 8
    put(enc_loop(11, 0, 4, 0, 0));  // 9
    put(enc_addi(2, 2, 1));  // 10
    put(enc_addi(4, 4, 1));  // 11
    put(enc_loop(15, 0, 2, 0, 0));  // 12
    put(enc_loop(15, 0, 0, 0, 0));  // 13
    put(enc_addi(5, 5, 1));  // 14
    put(enc_addi(6, 6, 1));  // 15
    put(enc_end());  // 16
    m = load();
    m.start(0);
    code = m.run(1000);
    check_value(code, STEP_DONE, "loops: run result");
    check_value(m.sreg[1], 15, "loops: counts 5, 0 and 1");
    check_value(m.sreg[2], 12, "loops: shared end inner body");
    check_value(m.sreg[4], 12, "loops: shared end bundle");
    check_value(m.sreg[5] | m.sreg[6], 0, "loops: zero count at a shared end");
    check_value(m.issues.size(), 43, "loops: bundles issued");
    if (m.issues.size() == 43) begin
      for (int i = 0; i < 4; i++)
      check_value(m.issues[39+i].pc, expected_tail[i], "loops: zero count branch");
      check_value(m.issues[42].seq, 42, "loops: sequence numbers");
    end
    check_value(m.step(), STEP_DONE, "loops: step after done");

    // END on a loop end that branches back
    prog.delete();
    put(enc_loop(1, 0, 3, 0, 0));
    put(enc_end(), enc_splat(0, 1, 1));
    put(enc_addi(1, 1, 100));
    m = load();
    m.start(0);
    check_value(m.run(100), STEP_DONE, "end in loop: run result");
    check_value(m.issues.size(), 4, "end in loop: bundles issued");
    check_value(m.writes.size(), 3 * LANES, "end in loop: writes of the end bundle");
    check_value(m.sreg[1], 0, "end in loop: bundle after the loop");

    // Pointer advances on every pass, also at a skipped inner loop
    prog.delete();
    put(enc_seta(2, ENC_FIELD_STEP, 0, 0, 5));
    put(enc_loop(3, 0, 3, 1, 2));
    put(enc_loop(3, 0, 0, 1, 3));
    put(enc_nop());
    put(enc_end());
    m = load();
    m.start(0);
    check_value(m.run(100), STEP_DONE, "advance: run result");
    check_value(m.areg[2].pointer, 15, "advance: outer pointer after a zero-count inner loop");
    check_value(m.areg[3].pointer, 0, "advance: skipped loop does not advance");
    check_value(m.issues.size(), 6, "advance: bundles issued");
  endtask

  // ===========================================================================
  // Faults, semaphores and fetch end
  // ===========================================================================

  task automatic expect_fault(int unsigned cause, int unsigned at, string what,
                              int unsigned base = 0);
    ils_model m = load(base);
    int       code;
    m.start(11'(base));
    code = m.run(100);
    check_value(code, STEP_FAULT, {what, ": run result"});
    check_value(m.fault_cause, cause, {what, ": cause"});
    check_value(m.fault_pc, at, {what, ": program counter"});
  endtask

  task automatic test_faults();
    ils_model m;

    prog.delete();
    put(enc_movi(1, 1));
    put(0, enc_vmov(1, 2), enc_cop(ENC_C_MOV, 0, 0, 1, 0, 3, 0, 0, 0, 0, 0, 0, 0));
    expect_fault(CAUSE_ILLEGAL, 1, "two slots, one destination");

    prog.delete();
    put(enc_alu(1, 1, 1, 12));
    expect_fault(CAUSE_ILLEGAL, 0, "alu function 0xC");

    prog.delete();
    put(enc_addi(1, 1, 0) | 32'h0000_8000);
    expect_fault(CAUSE_ILLEGAL, 0, "addi with unused bits set");

    prog.delete();
    put(0, enc_ld64(1, 0, 3, 0, 0));
    expect_fault(CAUSE_ILLEGAL, 0, "address mode 3");

    prog.delete();
    put(0, enc_st32(1, 0, ENC_MODE_STEP, 0, 1));
    expect_fault(CAUSE_ILLEGAL, 0, "step mode with an immediate");

    prog.delete();
    put(enc_movi(1, 1));
    put(0, 0, 0, enc_cop(ENC_C_MOV, 1, 0, 1, 0, 2, 0, 0, 0, 0, 0, 0, 0));
    expect_fault(CAUSE_ILLEGAL, 1, "binary16 move");

    prog.delete();
    put(enc_seta(2, ENC_FIELD_STEP, 0, 0, 1), enc_ld64(0, 2, ENC_MODE_OFFSET, 0, 0));
    expect_fault(CAUSE_ILLEGAL, 0, "seta and load on one register");

    prog.delete();
    put(enc_loop(2, 0, 2, 1, 4));
    put(enc_nop());
    put(enc_seta(4, ENC_FIELD_POINTER, 0, 0, 1));
    put(enc_end());
    expect_fault(CAUSE_ILLEGAL, 2, "seta on an advancing loop end");

    prog.delete();
    put(enc_lofs(0, 0, 1), enc_lofsv(3));
    expect_fault(CAUSE_ILLEGAL, 0, "lofs and lofsv");

    prog.delete();
    put(0, 0, enc_cop(ENC_C_RCP, 0, 0, 1, 0, 2, 0, 0, 0, 0, 0, 0, 0));
    expect_fault(CAUSE_ILLEGAL, 0, "special function in compute slot 0");

    prog.delete();
    put(0, 0, 0, enc_cop(ENC_C_BFLY, 0, 0, 1, 0, 2, 0, 0, 0, 0, 0, 0, 2));
    expect_fault(CAUSE_ILLEGAL, 0, "butterfly beyond the lanes");

    prog.delete();
    put(enc_loop(5, 0, 2, 0, 0));
    put(enc_loop(5, 0, 2, 0, 0));
    put(enc_loop(5, 0, 2, 0, 0));
    put(enc_loop(5, 0, 2, 0, 0));
    expect_fault(CAUSE_LOOP_DEPTH, 3, "loop depth");

    prog.delete();
    put(enc_loop(0, 0, 2, 0, 0));
    expect_fault(CAUSE_LOOP_NEST, 0, "loop ending at itself");

    prog.delete();
    put(enc_loop(3, 0, 2, 0, 0));
    put(enc_loop(4, 0, 0, 0, 0));
    expect_fault(CAUSE_LOOP_NEST, 1, "loop beyond its enclosing end, zero count");

    prog.delete();
    put(enc_nop());
    put(enc_nop());
    expect_fault(CAUSE_FETCH_END, 12'h800, "fetch end", 2046);

    // A fault after END is dropped
    prog.delete();
    put(enc_end());
    put(enc_alu(1, 1, 1, 15));
    m = load();
    m.start(0);
    check_value(m.run(10), STEP_DONE, "fault after end");

    // Semaphore wait, post and saturation
    prog.delete();
    put(enc_swait(1, 2));
    put(enc_spost(2, 5));
    put(enc_swait(3, 0));
    put(enc_end());
    m = load();
    m.start(0);
    check_value(m.step(), STEP_BLOCKED, "swait: blocked");
    check_value(m.issues.size(), 0, "swait: nothing issued while blocked");
    m.sem_host_add(1, 3);
    check_value(m.run(10), STEP_DONE, "swait: run result");
    check_value(m.sem_value(1), 1, "swait: count taken");
    check_value(m.sem_value(2), 5, "spost: count added");
    check_value(m.semaphore_error, 0, "semaphore: no error");
    m.sem_host_add(2, 16'hFFFF);
    check_value(m.sem_value(2), 16'hFFFF, "semaphore: saturation");
    check_value(m.semaphore_error, 1, "semaphore: error bit");

    // A post that saturates, then waits on the saturated value
    prog.delete();
    put(enc_spost(0, 200));
    put(enc_swait(0, 150));
    put(enc_swait(0, 50));
    put(enc_end());
    m = load();
    m.sem_host_add(0, 16'hFFF0);
    m.start(0);
    check_value(m.run(10), STEP_DONE, "saturating post: run result");
    check_value(m.sem_value(0), 16'hFF37, "saturating post: value");
    check_value(m.semaphore_error, 1, "saturating post: error bit");
  endtask

  // ===========================================================================
  // Address rings, lane offsets and wrap to the lane memory
  // ===========================================================================

  task automatic test_addresses();
    ils_model    m;
    int unsigned ring_addr[6] = '{10, 13, 8, 11, 14, 9};

    prog.delete();
    put(enc_seta(0, ENC_FIELD_BASE, 0, 0, 8));  // 0
    put(enc_seta(0, ENC_FIELD_LENGTH, 0, 0, 8));  // 1
    put(enc_seta(0, ENC_FIELD_POINTER, 0, 0, 10));  // 2
    put(enc_seta(0, ENC_FIELD_STEP, 0, 0, 3));  // 3
    put(enc_movi(1, 7));  // 4
    put(enc_movi(2, 9));  // 5
    put(0, enc_splat(1, 2, 1));  // 6
    put(enc_loop(8, 0, 6, 0, 0));  // 7
    put(0, enc_st32(1, 0, ENC_MODE_STEP, 0, 0));  // 8
    put(0, enc_st32(1, 0, ENC_MODE_OFFSET, 0, -5));  // 9
    put(0, enc_st64(1, 0, ENC_MODE_POST, 0, 7));  // 10
    put(enc_lofs(0, 0, 100));  // 11
    put(0, enc_st32(1, 0, ENC_MODE_OFFSET, 1, 0));  // 12
    put(enc_seta(1, ENC_FIELD_POINTER, 0, 0, 3 * 2 * DMEM_WORDS + 5));  // 13
    put(enc_lofs(0, 0, 16'hFFFF), enc_st32(1, 1, ENC_MODE_OFFSET, 0, 0));  // 14
    put(0, enc_st32(1, 1, ENC_MODE_OFFSET, 1, 0));  // 15
    put(0, enc_ld64(2, 0, ENC_MODE_OFFSET, 0, 0));  // 16
    put(enc_end());  // 17
    m = load();
    m.start(0);
    check_value(m.run(100), STEP_DONE, "addresses: run result");
    check_value(m.stores.size(), 11 * LANES, "addresses: stores");
    if (m.stores.size() != 11 * LANES) return;

    // Ring by step, then offset with a wrap below the base
    for (int i = 0; i < 6; i++) begin
      store_rec_t s = m.stores[i*LANES];
      check_value(s.addr32, ring_addr[i], $sformatf("addresses: step store %0d", i));
      check_value(s.mask, ring_addr[i][0] ? 2'b10 : 2'b01, $sformatf(
                  "addresses: step store %0d mask", i));
      check_value(s.data, ring_addr[i][0] ? 64'h7_0000_0000 : 64'h7, $sformatf(
                  "addresses: step store %0d data", i));
    end
    check_value(m.stores[6*LANES].addr32, 15, "addresses: offset below the base");
    check_value(m.stores[7*LANES].addr32, 12, "addresses: 64-bit store");
    check_value(m.stores[7*LANES].mask, 2'b11, "addresses: 64-bit mask");
    check_value(m.stores[7*LANES].data, 64'h9_0000_0007, "addresses: 64-bit data");
    for (int lane = 0; lane < LANES; lane++) begin
      check_value(m.stores[8*LANES+lane].addr32, 11 + 100 * lane, $sformatf(
                  "addresses: lane offset lane %0d", lane));
      check_value(m.stores[9*LANES+lane].addr32, 5, $sformatf("addresses: alias wrap lane %0d", lane
                  ));
      check_value(m.stores[10*LANES+lane].addr32, 5 - lane, $sformatf(
                  "addresses: negative offset lane %0d", lane));
    end
    check_value(m.areg[0].pointer, 11, "addresses: pointer after post-increment wrap");
    check_value(m.dmem_read32(2, 211), 7, "addresses: memory written");
    for (int lane = 0; lane < LANES; lane++)
      check_value(last_vreg(m, lane, 2), 64'h7_0000_0007, "addresses: load");
  endtask

  // ===========================================================================
  // Reads before writes in a bundle, summed pointer steps, accumulators
  // ===========================================================================

  task automatic test_bundle_order();
    ils_model m;

    prog.delete();
    put(enc_movi(1, 16'h1111));  // 0
    put(enc_movi(2, 16'h2222));  // 1
    put(enc_seta(0, ENC_FIELD_LENGTH, 0, 0, 10));  // 2
    put(enc_seta(0, ENC_FIELD_POINTER, 0, 0, 8));  // 3
    put(enc_seta(0, ENC_FIELD_STEP, 0, 0, 3), enc_splat(1, 2, 1));  // 4
    put(0, enc_splat(2, 1, 2));  // 5
    put(0, enc_st32(1, 0, ENC_MODE_OFFSET, 0, -7));  // 6
    put(0, enc_ld32(3, 0, ENC_MODE_OFFSET, 0, -7));  // 7
    put(enc_loop(9, 0, 1, 1, 0));  // 8
    put(0, enc_st64(2, 0, ENC_MODE_POST, 0, 4));  // 9
    put(0, enc_vmov(4, 2), enc_cop(ENC_C_MOV, 0, 0, 2, 0, 1, 0, 0, 0, 0, 0, 0, 0));  // 10
    put(enc_lofs(0, 0, 5), enc_st32(1, 0, ENC_MODE_OFFSET, 1, 0));  // 11
    put(0, enc_st32(1, 0, ENC_MODE_OFFSET, 1, 0));  // 12
    put(0, 0, enc_cop(ENC_C_MOV, 0, 1, 1, 0, 1, 0, 0, 0, 0, 0, 0, 0), enc_cop(
        ENC_C_MOV, 0, 1, 1, 0, 4, 0, 0, 0, 0, 0, 0, 0));  // 13
    put(0, 0, enc_cop(ENC_C_MOV, 0, 0, 5, 1, 1, 0, 0, 0, 0, 0, 0, 0), enc_cop(
        ENC_C_MOV, 0, 0, 6, 1, 1, 0, 0, 0, 0, 0, 0, 0));  // 14
    put(enc_end());  // 15
    m = load();
    m.start(0);
    check_value(m.run(100), STEP_DONE, "bundle order: run result");
    check_value(m.stores.size(), 4 * LANES, "bundle order: stores");
    if (m.stores.size() != 4 * LANES) return;
    check_value(m.stores[0].addr32, 1, "bundle order: ring below the base");
    check_value(m.stores[0].data, 64'h1111_0000_0000, "bundle order: high-half store data");
    check_value(m.stores[LANES].addr32, 8, "bundle order: post-increment address");
    check_value(m.stores[LANES].data, 64'h1111_0000_2222, "bundle order: 64-bit store data");
    check_value(m.areg[0].pointer, 5, "bundle order: post-increment and loop step summed");
    for (int lane = 0; lane < LANES; lane++) begin
      check_value(m.stores[2*LANES+lane].addr32, 5,
                  "bundle order: old lane offset in the LOFS bundle");
      check_value(m.stores[3*LANES+lane].addr32, 5 + 5 * lane, "bundle order: new lane offset");
      check_value(last_vreg(m, lane, 3), 64'h1111, "bundle order: 32-bit load of the high half");
      check_value(last_vreg(m, lane, 4), 64'h1111_0000_2222,
                  "bundle order: move reads before the write");
      check_value(last_vreg(m, lane, 2), 64'h2222_0000_1111, "bundle order: compute write");
      check_value(last_vreg(m, lane, 5), 64'h2222_0000_1111, "bundle order: slot 0 accumulator");
      check_value(last_vreg(m, lane, 6), 64'h1111_0000_2222, "bundle order: slot 1 accumulator");
    end
  endtask

  // ===========================================================================
  // Packed binary16 special functions, reduction and conversions
  // ===========================================================================

  task automatic test_half();
    ils_model m;

    prog.delete();
    put(enc_movi(1, 16'h4000));
    put(enc_movhi(1, 16'h3C00));
    put(enc_movi(2, 16'h4400));
    put(enc_movhi(2, 16'hBC00));
    put(0, enc_splat(1, 2, 1));
    put(0, 0, 0, enc_cop(ENC_C_RCP, 1, 0, 2, 0, 1, 0, 0, 0, 0, 0, 0, 0));
    put(0, 0, 0, enc_cop(ENC_C_RED, 1, 0, 3, 0, 1, 0, 0, 0, 0, 0, 0, 0));
    put(0, 0, 0, enc_cop(ENC_C_F2Q, 1, 0, 4, 0, 1, 0, 0, 0, 0, 0, 0, 0));
    put(0, 0, 0, enc_cop(ENC_C_Q2F16, 1, 0, 5, 0, 4, 0, 0, 0, 0, 0, 0, 0));
    put(enc_end());
    m = load();
    m.start(0);
    check_value(m.run(100), STEP_DONE, "binary16: run result");
    for (int lane = 0; lane < LANES; lane++) begin
      check_value(last_vreg(m, lane, 2), 64'h0000_3400_0000_3800, "binary16: rcp of both elements");
      check_value(last_vreg(m, lane, 3), 64'hC400_4C00_4400_4800, "binary16: reduction");
      check_value(last_vreg(m, lane, 4), 64'h8000_7FFF_7FFF_7FFF, "binary16: f2q saturation");
      check_value(last_vreg(m, lane, 5), 64'hBC00_3C00_3C00_3C00, "binary16: q2f16 rounding");
    end
    if (m.flag_contrib.size() == 4 * LANES) begin
      check_value(m.flag_contrib[0].flags, 0, "binary16: rcp flags");
      check_value(m.flag_contrib[LANES].flags, 0, "binary16: reduction flags");
      check_value(m.flag_contrib[2*LANES].flags, FLAG_NV, "binary16: f2q flags");
      check_value(m.flag_contrib[3*LANES].flags, FLAG_NX, "binary16: q2f16 flags");
    end else begin
      check(1'b0, "binary16: flag records");
    end
  endtask

  // ===========================================================================
  // Complex arithmetic, special functions and lane exchange
  // ===========================================================================

  task automatic test_arithmetic();
    ils_model m;

    prog.delete();
    put(enc_movhi(1, 16'h3F80));  // 0  1.0
    put(enc_movhi(2, 16'h4000));  // 1  2.0
    put(enc_movhi(3, 16'h4040));  // 2  3.0
    put(enc_movhi(4, 16'h4080));  // 3  4.0
    put(enc_movhi(5, 16'h3F00));  // 4  0.5
    put(enc_movi(6, 16'h3C00), enc_splat(1, 2, 1));  // 5  v1 = 1 + 2i
    put(enc_movhi(6, 16'h4000), enc_splat(2, 4, 3));  // 6  v2 = 3 + 4i
    put(enc_movi(7, 16'h4200), enc_splat(3, 5, 5));  // 7  v3 = 0.5 + 0.5i
    put(enc_movhi(7, 16'h4400), enc_splat(16, 4, 4), enc_cop(
        ENC_C_MUL, 0, 0, 4, 0, 1, 2, 0, 0, 0, 0, 0, 0), enc_cop(
        ENC_C_MOV, 0, 1, 2, 0, 3, 0, 0, 0, 0, 0, 0, 0));  // 8
    put(enc_movhi(8, 16'h7F00), enc_splat(10, 6, 6), cop(ENC_C_MUL, 0, 6, 1, 2, 0, 1, 0), enc_cop(
        ENC_C_MAC, 0, 0, 5, 0, 1, 2, 1, 2, 0, 0, 0, 0));  // 9
    put(enc_movi(9, 7), enc_splat(11, 7, 7), cop(ENC_C_MUL, 0, 7, 1, 2, 0, 0, 1), cop(
        ENC_C_SUB, 0, 8, 2, 1));  // 10
    put(0, enc_splat(13, 0, 8), cop(ENC_C_ADD, 0, 9, 1, 2, 1, 0, 0), enc_cop(
        ENC_C_RCP, 0, 0, 15, 0, 1, 0, 0, 0, 0, 0, 0, 0));  // 11
    put(0, enc_splat(17, 0, 0), cop(ENC_C_MUL, 1, 12, 10, 11), enc_cop(
        ENC_C_RSQ, 0, 0, 18, 0, 16, 0, 0, 0, 0, 0, 0, 0));  // 12
    put(0, enc_ld32(20, 0, ENC_MODE_OFFSET, 0, 0), cop(ENC_C_MUL, 0, 14, 13, 13), enc_cop(
        ENC_C_RCP, 0, 0, 19, 0, 17, 0, 0, 0, 0, 0, 0, 0));  // 13
    put(0, 0, 0, enc_cop(ENC_C_F2Q, 0, 0, 21, 0, 3, 0, 0, 0, 0, 0, 0, 0));  // 14
    put(0, 0, 0, enc_cop(ENC_C_Q2F32, 0, 0, 22, 0, 21, 0, 0, 0, 0, 0, 0, 0));
    put(0, 0, 0, enc_cop(ENC_C_RED, 0, 0, 23, 0, 20, 0, 0, 0, 0, 0, 0, 0));
    put(0, 0, 0, enc_cop(ENC_C_BFLY, 0, 0, 24, 0, 20, 0, 0, 0, 0, 0, 0, 0));
    put(0, 0, 0, enc_cop(ENC_C_BCAST, 0, 0, 25, 0, 20, 2, 0, 0, 0, 0, 0, 0));
    put(0, 0, 0, enc_cop(ENC_C_BCAST, 0, 0, 26, 0, 20, 9, 0, 0, 0, 0, 0, 1));
    put(enc_end());
    m = load();
    for (int lane = 0; lane < LANES; lane++) m.dmem_write32(lane, 0, 32'h3F80_0000 + (lane << 23));
    m.start(0);
    check_value(m.run(100), STEP_DONE, "arithmetic: run result");

    for (int lane = 0; lane < LANES; lane++) begin
      check_value(last_vreg(m, lane, 4), {32'h4120_0000, 32'hC0A0_0000}, "mul (1+2i)(3+4i)");
      check_value(last_vreg(m, lane, 5), {32'h4128_0000, 32'hC090_0000},
                  "mac with accumulator 0.5+0.5i");
      check_value(last_vreg(m, lane, 6), {32'h4000_0000, 32'h4130_0000}, "mul with conj_c");
      check_value(last_vreg(m, lane, 7), {32'hC120_0000, 32'h40A0_0000}, "mul with neg");
      check_value(last_vreg(m, lane, 8), {32'h4000_0000, 32'h4000_0000}, "sub");
      check_value(last_vreg(m, lane, 9), {32'h4000_0000, 32'h4080_0000}, "add with conj_a");
      check_value(last_vreg(m, lane, 12), 64'h4900_C500_4900_C500, "binary16 mul");
      check_value(last_vreg(m, lane, 14), {32'h0000_0000, 32'h7F80_0000}, "mul overflow");
      check_value(last_vreg(m, lane, 15), {32'h0000_0000, 32'h3F80_0000}, "rcp 1.0");
      check_value(last_vreg(m, lane, 18), {32'h0000_0000, 32'h3F00_0000}, "rsq 4.0");
      check_value(last_vreg(m, lane, 19), {32'h0000_0000, 32'h7F80_0000}, "rcp +0");
      check_value(last_vreg(m, lane, 21), 64'h0000_0000_4000_4000, "f2q 0.5+0.5i");
      check_value(last_vreg(m, lane, 22), {32'h3F00_0000, 32'h3F00_0000}, "q2f32");
      check_value(last_vreg(m, lane, 23), {32'h0000_0000, 32'h4170_0000}, "red 1+2+4+8");
      check_value(last_vreg(m, lane, 24), {32'h0000_0000, 32'h3F80_0000 + ((lane ^ 1) << 23)},
                  "bfly");
      check_value(last_vreg(m, lane, 25), {32'h0000_0000, 32'h4080_0000}, "bcast lane 2");
      check_value(last_vreg(m, lane, 26), {32'h0000_0000, 32'h4100_0000},
                  "bcast lane from a scalar");
      check_value(m.sticky[lane], FLAG_DZ | FLAG_OF | FLAG_NX, $sformatf(
                  "sticky flags lane %0d", lane));
    end

    // One flag record per compute operation and lane, in order
    check_value(m.flag_contrib.size(), 18 * LANES, "flag records");
    foreach (m.flag_contrib[i]) begin
      if (m.flag_contrib[i].seq == 13 && m.flag_contrib[i].slot == 0)
        check_value(m.flag_contrib[i].flags, FLAG_OF | FLAG_NX, "overflow flag record");
      if (m.flag_contrib[i].seq == 13 && m.flag_contrib[i].slot == 1)
        check_value(m.flag_contrib[i].flags, FLAG_DZ, "divide by zero flag record");
    end
    foreach (m.writes[i]) begin
      if (m.writes[i].kind == DST_ACC1)
        check_value(m.writes[i].index, 2, "accumulator write index");
    end
  endtask

  // ===========================================================================
  // Generated programs run to END inside the allowed memory
  // ===========================================================================

  task automatic test_generator(int unsigned programs);
    int unsigned       seen_ops              [32];
    int unsigned       zero_loops = 0;
    int unsigned       register_loops = 0;
    int unsigned       end_in_loop = 0;
    int unsigned       dynamic_total = 0;
    bit          [4:0] sticky_all = 0;
    int unsigned       option_violations = 0;
    int unsigned       saturated = 0;
    int unsigned       waits_after_post = 0;

    for (int unsigned n = 0; n < programs; n++) begin
      int unsigned lanes = (n % 3 == 0) ? 16 : ((n % 3 == 1) ? 4 : 2);
      int unsigned dmem_words = (lanes == 16) ? 1024 : 256;
      ils_progen   gen = new(lanes, dmem_words, 64'(n) * 7919 + 1);
      ils_model    m = new(lanes, dmem_words);
      int          code;
      int unsigned limit;

      gen.allow_sfu  = (n % 5) != 1;
      gen.allow_perm = (n % 5) != 2;
      gen.start_pc   = (n % 4 == 3) ? 100 : 0;
      gen.build();
      limit = gen.dmem_limit32;
      foreach (gen.bundles[i]) m.pmem_write(gen.start_pc + i, gen.bundles[i]);
      foreach (gen.dmem_image[lane, addr]) m.dmem_write32(lane, addr, gen.dmem_image[lane][addr]);

      // every other program starts its semaphores just below the limit
      if (n % 2 == 1)
        for (int sem = 0; sem < 4; sem++) m.sem_host_add(sem, 16'hFFFF - (n * 13 + sem * 7) % 40);
      m.start(11'(gen.start_pc));
      code = m.run(100000);
      if (m.semaphore_error) saturated++;
      check(code == STEP_DONE, $sformatf(
            "generated program %0d ends with code %0d, fault %0d at 0x%0h",
            n,
            code,
            m.fault_cause,
            m.fault_pc
            ));
      check(m.highest_access32 < limit, $sformatf(
            "generated program %0d accesses 0x%0h, limit 0x%0h", n, m.highest_access32, limit));
      dynamic_total += m.issues.size();
      foreach (m.sticky[lane]) sticky_all |= m.sticky[lane];

      // Coverage of what the program issued
      foreach (m.issues[i]) begin
        bit [127:0] b = gen.bundles[m.issues[i].pc-gen.start_pc];
        for (int slot = 2; slot < 4; slot++) seen_ops[b[slot*32+27+:5]]++;
        if (b[31:27] == ENC_S_LOOP && b[15]) register_loops++;
        if (b[31:27] == ENC_S_LOOP && !b[15] && b[14:5] == 0) zero_loops++;
        if (b[31:27] == ENC_S_END && i != m.issues.size() - 1) end_in_loop++;
        if (i > 0 && b[31:27] == ENC_S_SWAIT) begin
          bit [127:0] previous = gen.bundles[m.issues[i-1].pc-gen.start_pc];
          if (previous[31:27] == ENC_S_SPOST && previous[26:25] == b[26:25]) waits_after_post++;
        end
        if (!gen.allow_sfu && b[127:123] inside {[5'h08 : 5'h0C]}) option_violations++;
        if (!gen.allow_perm && b[127:123] inside {[5'h10 : 5'h12]}) option_violations++;
      end
    end
    foreach (seen_ops[op]) begin
      if (op inside {1, 2, 3, 4, 5, 8, 9, 10, 11, 12, 16, 17, 18})
        check(seen_ops[op] > 0, $sformatf("compute op 0x%0h never issued", op));
    end
    check(option_violations == 0,
          "special-function or permute operation issued despite the options");
    check(zero_loops > 0, "no zero-count loop issued");
    check(register_loops > 0, "no register-count loop issued");
    check(end_in_loop > 0, "no END passed over on a loop branch");
    check(saturated > 0, "no generated program saturated a semaphore");
    check(waits_after_post > 0, "no SWAIT issued right after an SPOST to its semaphore");
    check(sticky_all == 5'b11111, $sformatf("flags raised by generated programs %b", sticky_all));
    $display("generator: %0d programs, %0d bundles issued, %0d saturated a semaphore", programs,
             dynamic_total, saturated);
    $display("generator: %0d waits issued right after their post", waits_after_post);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    automatic int unsigned programs = 60;
    void'($value$plusargs("programs=%d", programs));
    passed = 0;
    failed = 0;
    test_encoder();
    test_loops();
    test_faults();
    test_addresses();
    test_bundle_order();
    test_half();
    test_arithmetic();
    test_generator(programs);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

/* verilator lint_on WIDTHEXPAND */
