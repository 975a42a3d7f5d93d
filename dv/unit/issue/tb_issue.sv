// =============================================================================
// tb_issue.sv : Directed and random testbench of decode and issue
// =============================================================================

module tb_issue;

  import ils_pkg::*;
  import ils_issue_tb_pkg::*;

  parameter int unsigned LANES = 16;

  localparam int NEVER = -1000000;
  localparam int MAX_ERRORS = 12;

  // signed copies of the package latencies, mixed with negative times
  localparam int LS_LATENCY = int'(LAT_LS);
  localparam int CMAC_LATENCY = int'(LAT_CMAC);
  localparam int DIST_DELAY = int'(DIST_STAGES);
  localparam int POST_DELAY = int'(SEM_POST_DELAY);

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                                      clk;
  logic                                      rst_n;
  logic                                      fetch_decode_valid;
  fetch_entry_t                              fetch_decode_entry;
  logic                                      decode_fetch_ready;
  loop_count_t                               issue_fetch_count;
  logic                                      debug_issue_enable;
  logic                                      debug_issue_flush;
  logic                                      debug_issue_start;
  logic                                      issue_debug_head_valid;
  logic         [ PC_W-1:0]                  issue_debug_head_pc;
  logic                                      issue_debug_head_fetched;
  logic                                      issue_debug_issued;
  logic                                      issue_debug_end;
  logic                                      issue_debug_fault;
  fault_e                                    issue_debug_fault_cause;
  logic         [ PC_W-1:0]                  issue_debug_fault_pc;
  logic                                      issue_debug_busy;
  logic                                      arb_issue_withhold;
  logic         [SEM_N-1:0][SEM_COUNT_W-1:0] csr_issue_sem_count;
  sem_update_t                               issue_csr_sem_take;
  sem_update_t                               issue_csr_sem_post;
  logic                                      issue_csr_issued;
  stall_e                                    issue_csr_stall;
  logic         [      1:0]                  issue_csr_cops;
  dist_t                                     issue_lane_dist_x;

  ils_issue #(
    .LANES(LANES)
  ) u_dut (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .fetch_decode_valid      (fetch_decode_valid),
    .fetch_decode_entry      (fetch_decode_entry),
    .decode_fetch_ready      (decode_fetch_ready),
    .issue_fetch_count       (issue_fetch_count),
    .debug_issue_enable      (debug_issue_enable),
    .debug_issue_flush       (debug_issue_flush),
    .debug_issue_start       (debug_issue_start),
    .issue_debug_head_valid  (issue_debug_head_valid),
    .issue_debug_head_pc     (issue_debug_head_pc),
    .issue_debug_head_fetched(issue_debug_head_fetched),
    .issue_debug_issued      (issue_debug_issued),
    .issue_debug_end         (issue_debug_end),
    .issue_debug_fault       (issue_debug_fault),
    .issue_debug_fault_cause (issue_debug_fault_cause),
    .issue_debug_fault_pc    (issue_debug_fault_pc),
    .issue_debug_busy        (issue_debug_busy),
    .arb_issue_withhold      (arb_issue_withhold),
    .csr_issue_sem_count     (csr_issue_sem_count),
    .issue_csr_sem_take      (issue_csr_sem_take),
    .issue_csr_sem_post      (issue_csr_sem_post),
    .issue_csr_issued        (issue_csr_issued),
    .issue_csr_stall         (issue_csr_stall),
    .issue_csr_cops          (issue_csr_cops),
    .issue_lane_dist_x       (issue_lane_dist_x)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Random numbers
  // ===========================================================================

  logic [63:0] rng_state;

  function automatic int unsigned rand32();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[31:0];
  endfunction

  function automatic int rand_below(int limit);
    return int'(rand32() % 32'(limit));
  endfunction

  function automatic bit chance(int percent);
    return rand_below(100) < percent;
  endfunction

  // ===========================================================================
  // Test program and environment
  // ===========================================================================

  typedef struct {
    fetch_entry_t fetched;
    fault_e       expect_fault;
    int           index;
  } tb_entry_t;

  typedef struct {
    tb_entry_t item;
    int        pop_cycle;
  } inflight_t;

  typedef enum int {
    EV_DISABLE,
    EV_WITHHOLD,
    EV_FLUSH,
    EV_START,
    EV_SEM_ADD,
    EV_PUSH_SECOND
  } event_kind_e;

  typedef struct {
    int          cycle;
    event_kind_e kind;
    int          arg0;
    int          arg1;
  } event_t;

  tb_entry_t                     program_q        [      $];
  tb_entry_t                     second_q         [      $];
  event_t                        events           [      $];
  int                            next_index;

  // random environment, percent per cycle
  int                            p_gap;
  int                            p_disable;
  int                            p_withhold;
  int                            p_sem_add;

  // ===========================================================================
  // Reference model state
  // ===========================================================================

  logic        [    SDATA_W-1:0] m_sreg           [ SREG_N];
  int                            m_ptr            [ AREG_N];
  int                            m_step           [ AREG_N];
  int                            m_base           [ AREG_N];
  int                            m_len            [ AREG_N];

  int                            m_vland          [ VREG_N];
  fwd_e                          m_vpath          [ VREG_N];
  int                            m_aland          [      2] [ACC_N];
  int                            m_lland;
  bit                            m_c1_taken       [int];
  int                            m_busy_until;
  sem_update_t                   m_post_at        [int];
  bit                            m_stopped;
  inflight_t                     m_inflight       [      $];

  logic        [SEM_COUNT_W-1:0] sem_q            [  SEM_N];
  logic        [SEM_COUNT_W-1:0] sem_next         [  SEM_N];

  // expected distribution bus for the next cycle
  bit                            m_dist_due;
  dist_t                         m_dist;

  // run bookkeeping
  int                            cycle;
  int                            test_start;
  bit                            running;
  bit                            aborted;
  int                            errors;
  int                            issue_cycle      [int];
  dist_t                         seen_dist        [int];
  int                            fault_cycle;
  int                            unfetched_heads;
  fault_e                        fault_cause_seen;
  int                            fault_pc_seen;
  int                            stall_count      [stall_e];
  int                            take_count;
  int                            post_count;
  int                            count_seen;
  int                            idle_cycles;
  int                            last_issue;
  bit                            trace;

  function automatic void error(string text);
    errors++;
    if (errors <= MAX_ERRORS) begin
      $display("  error @%0d: %s", cycle - test_start, text);
    end
  endfunction

  // ===========================================================================
  // Encoding helpers of the model
  // ===========================================================================

  function automatic int field(logic [31:0] word, int high, int low);
    return int'((word >> low) & ((32'd1 << (high - low + 1)) - 32'd1));
  endfunction

  function automatic int sign_extend(int value, int width);
    return (value >= (1 << (width - 1))) ? value - (1 << width) : value;
  endfunction

  // ring cases met: no ring, wrap down, wrap up, inside, exactly base + length
  int ring_cases[5];

  function automatic int ring(int x, int base, int length);
    if (length == 0) begin
      ring_cases[0]++;
      return x & 'hFFFF;
    end
    if (x >= base + length) begin
      ring_cases[x==base+length?4 : 1]++;
      return (x - length) & 'hFFFF;
    end
    if (x < base) begin
      ring_cases[2]++;
      return (x + length) & 'hFFFF;
    end
    ring_cases[3]++;
    return x & 'hFFFF;
  endfunction

  function automatic int slot1_latency(int op);
    if (op >= MUL && op <= MOV) return int'(LAT_CMAC);
    if (op >= RCP && op <= F2Q) return int'(LAT_SFU);
    if (op == BCAST || op == BFLY) return int'(LAT_PERM_XCHG);
    return int'(LAT_PERM_RED);
  endfunction

  function automatic cfunc_e cop_func(int op);
    case (op)
      MUL:     return CF_MUL;
      MAC:     return CF_MAC;
      ADD:     return CF_ADD;
      SUB:     return CF_SUB;
      MOV:     return CF_MOV;
      RCP:     return CF_RCP;
      RSQ:     return CF_RSQ;
      Q2F32:   return CF_Q2F32;
      Q2F16:   return CF_Q2F16;
      F2Q:     return CF_F2Q;
      BCAST:   return CF_BCAST;
      BFLY:    return CF_BFLY;
      default: return CF_RED;
    endcase
  endfunction

  function automatic logic [31:0] alu(int func, logic [31:0] a, logic [31:0] b);
    case (func)
      0:       return a + b;
      1:       return a - b;
      2:       return a & b;
      3:       return a | b;
      4:       return a ^ b;
      5:       return a << b[4:0];
      6:       return a >> b[4:0];
      7:       return 32'($signed(a) >>> b[4:0]);
      8:       return 32'($signed(a) < $signed(b));
      9:       return 32'(a < b);
      10:      return ($signed(a) < $signed(b)) ? a : b;
      default: return ($signed(a) > $signed(b)) ? a : b;
    endcase
  endfunction

  // ===========================================================================
  // Register accesses of a bundle
  // ===========================================================================

  localparam int K_VREG = 0;
  localparam int K_ACC = 1;
  localparam int K_LOFS = 2;

  typedef struct {
    int   kind;
    int   slot;
    int   index;
    int   latency;
    fwd_e path;
  } access_t;

  function automatic access_t access (int kind, int slot, int index, int latency, fwd_e path);
    access_t made;
    made.kind    = kind;
    made.slot    = slot;
    made.index   = index;
    made.latency = latency;
    made.path    = path;
    return made;
  endfunction

  function automatic int land_of(access_t target);
    if (target.kind == K_VREG) return m_vland[target.index];
    if (target.kind == K_ACC) return m_aland[target.slot][target.index];
    return m_lland;
  endfunction

  function automatic void bundle_reads(bundle_t bits, output access_t reads[$]);
    int ls_op;
    reads = {};
    ls_op = field(bits.ls, 31, 27);
    if (ls_op == ST64 || ls_op == ST32) begin
      reads.push_back(access (K_VREG, 0, field(bits.ls, 26, 22), 0, FWD_RF));
    end
    if (ls_op == VMOV || ls_op == LOFSV) begin
      reads.push_back(access (K_VREG, 0, field(bits.ls, 4, 0), 0, FWD_RF));
    end
    if (ls_op >= LD64 && ls_op <= ST32 && field(bits.ls, 16, 16) == 1) begin
      reads.push_back(access (K_LOFS, 0, 0, 0, FWD_RF));
    end
    for (int slot = 0; slot < 2; slot++) begin
      logic [31:0] word;
      int          op;
      word = (slot == 0) ? bits.c0 : bits.c1;
      op   = field(word, 31, 27);
      if (op != 0) begin
        if (field(word, 19, 19) == 1) begin
          reads.push_back(access (K_ACC, slot, field(word, 15, 14), 0, FWD_RF));
        end else begin
          reads.push_back(access (K_VREG, slot, field(word, 18, 14), 0, FWD_RF));
        end
        if (op >= MUL && op <= SUB) begin
          reads.push_back(access (K_VREG, slot, field(word, 13, 9), 0, FWD_RF));
        end
        if (field(word, 8, 8) == 1) begin
          reads.push_back(access (K_ACC, slot, field(word, 7, 6), 0, FWD_RF));
        end
      end
    end
  endfunction

  function automatic void bundle_writes(bundle_t bits, output access_t writes[$]);
    int ls_op;
    writes = {};
    ls_op  = field(bits.ls, 31, 27);
    if (ls_op == LD64 || ls_op == LD32 || ls_op == VMOV || ls_op == SPLAT) begin
      writes.push_back(access (K_VREG, 0, field(bits.ls, 26, 22), LS_LATENCY, FWD_LS));
    end
    if (ls_op == LOFSV || field(bits.sc, 31, 27) == 'h0A) begin
      writes.push_back(access (K_LOFS, 0, 0, LS_LATENCY, FWD_LS));
    end
    for (int slot = 0; slot < 2; slot++) begin
      logic [31:0] word;
      int          op;
      int          latency;
      fwd_e        path;
      word    = (slot == 0) ? bits.c0 : bits.c1;
      op      = field(word, 31, 27);
      latency = (slot == 0) ? CMAC_LATENCY : slot1_latency(op);
      path    = (slot == 0) ? FWD_C0 : FWD_C1;
      if (op != 0) begin
        if (field(word, 25, 25) == 1) begin
          writes.push_back(access (K_ACC, slot, field(word, 21, 20), latency, path));
        end else begin
          writes.push_back(access (K_VREG, slot, field(word, 24, 20), latency, path));
        end
      end
    end
  endfunction

  // ===========================================================================
  // Issue rules
  // ===========================================================================

  function automatic stall_e stall_cause(tb_entry_t item, int now);
    access_t reads   [$];
    access_t writes  [$];
    bundle_t bits;
    bit      operand;
    bit      order;
    int      ls_op;
    int      sc_op;
    bits    = item.fetched.bundle;
    operand = 0;
    order   = 0;
    bundle_reads(bits, reads);
    bundle_writes(bits, writes);
    foreach (reads[position]) begin
      if (land_of(reads[position]) > now) operand = 1;
    end
    foreach (writes[position]) begin
      if (now + writes[position].latency <= land_of(writes[position])) order = 1;
    end
    if (field(
        bits.c1, 31, 27
      ) != 0 && m_c1_taken.exists(
        now + slot1_latency(field(bits.c1, 31, 27))
      )) begin
      order = 1;
    end
    ls_op = field(bits.ls, 31, 27);
    sc_op = field(bits.sc, 31, 27);
    if (operand) return STALL_OPERAND;
    if (order) return STALL_ORDER;
    if (arb_issue_withhold && ls_op >= LD64 && ls_op <= ST32) return STALL_MEMORY;
    if (sc_op == 'h07 && int'(sem_q[field(bits.sc, 26, 25)]) < field(bits.sc, 7, 0)) begin
      return STALL_SEMAPHORE;
    end
    if (sc_op == 'h07 && field(
        bits.sc, 7, 0
      ) != 0 && post_behind(
        field(bits.sc, 26, 25), now
      )) begin
      return STALL_SEMAPHORE;
    end
    return STALL_NONE;
  endfunction

  // an earlier post to this semaphore has not reached the count yet
  function automatic bit post_behind(int sem, int now);
    foreach (m_post_at[key]) begin
      if (key >= now && int'(m_post_at[key].sem) == sem) return 1;
    end
    return 0;
  endfunction

  function automatic fwd_e select_of(access_t target, int now);
    if (land_of(target) != now) return FWD_RF;
    if (target.kind == K_VREG) return m_vpath[target.index];
    return (target.slot == 0) ? FWD_C0 : FWD_C1;
  endfunction

  // ===========================================================================
  // Issue of one bundle
  // ===========================================================================

  function automatic void model_issue(tb_entry_t item, int now);
    bundle_t               bits;
    logic    [       31:0] sc;
    logic    [       31:0] ls;
    int                    sc_op;
    int                    ls_op;
    dist_t                 expected;
    access_t               writes   [     $];
    logic    [SDATA_W-1:0] sreg_next[SREG_N];
    int                    ptr_next [AREG_N];
    int                    increment[AREG_N];
    bit                    advanced [AREG_N];

    bits     = item.fetched.bundle;
    sc       = bits.sc;
    ls       = bits.ls;
    sc_op    = field(sc, 31, 27);
    ls_op    = field(ls, 31, 27);
    expected = '0;

    // load-store slot
    if (ls_op != 0) begin
      expected.ls.valid = 1'b1;
      expected.ls.func  = ls_func_e'(ls_op - 1);
      if (ls_op == LD64 || ls_op == LD32 || ls_op == VMOV || ls_op == SPLAT) begin
        expected.ls.dst = VREG_W'(field(ls, 26, 22));
      end
      if (ls_op == ST64 || ls_op == ST32) begin
        expected.ls.src     = VREG_W'(field(ls, 26, 22));
        expected.ls.src_fwd = select_of(access (K_VREG, 0, field(ls, 26, 22), 0, FWD_RF), now);
      end
      if (ls_op == VMOV || ls_op == LOFSV) begin
        expected.ls.src     = VREG_W'(field(ls, 4, 0));
        expected.ls.src_fwd = select_of(access (K_VREG, 0, field(ls, 4, 0), 0, FWD_RF), now);
      end
      if (ls_op >= LD64 && ls_op <= ST32) begin
        int ar;
        int mode;
        int imm;
        ar = field(ls, 21, 19);
        mode = field(ls, 18, 17);
        imm = sign_extend(field(ls, 14, 0), 15);
        expected.ls.addr =
          ADDR_W'((mode == 0) ? ring(m_ptr[ar] + imm, m_base[ar], m_len[ar]) : m_ptr[ar]);
        expected.ls.lofs_en = field(ls, 16, 16) == 1;
        expected.ls.lofs_fwd = expected.ls.lofs_en && (m_lland == now);
      end
      if (ls_op == SPLAT) begin
        expected.ls.splat = {m_sreg[field(ls, 7, 4)], m_sreg[field(ls, 3, 0)]};
      end
    end

    // lane offset from the scalar slot
    if (sc_op == 'h0A) begin
      expected.lofs.valid = 1'b1;
      expected.lofs.value = (field(sc, 21, 21) == 1) ? m_sreg[field(sc, 19, 16)][15:0] :
        16'(field(sc, 15, 0));
    end

    // compute slots
    for (int slot = 0; slot < 2; slot++) begin
      logic [31:0] word;
      int          op;
      fwd_e        own;
      word = (slot == 0) ? bits.c0 : bits.c1;
      op   = field(word, 31, 27);
      own  = (slot == 0) ? FWD_C0 : FWD_C1;
      if (op != 0) begin
        dist_cop_t cop;
        cop         = '0;
        cop.valid   = 1'b1;
        cop.func    = cop_func(op);
        cop.fmt     = word[26];
        cop.dst_acc = word[25];
        cop.dst     = word[24:20];
        cop.a_acc   = word[19];
        cop.a       = word[18:14];
        cop.c       = word[13:9];
        cop.acc_en  = word[8];
        cop.acc     = word[7:6];
        cop.conj_a  = word[5];
        cop.conj_c  = word[4];
        cop.neg     = word[3];
        if (word[19]) begin
          cop.a_fwd = (m_aland[slot][word[15:14]] == now) ? own : FWD_RF;
        end else begin
          cop.a_fwd = select_of(access (K_VREG, slot, int'(word[18:14]), 0, FWD_RF), now);
        end
        if (op >= MUL && op <= SUB) begin
          cop.c_fwd = select_of(access (K_VREG, slot, int'(word[13:9]), 0, FWD_RF), now);
        end
        cop.acc_fwd = word[8] && (m_aland[slot][word[7:6]] == now);
        if (op == BCAST) begin
          int lane;
          lane    = word[0] ? int'(m_sreg[word[12:9]][3:0]) : int'(word[12:9]);
          cop.sel = LANE_IDX_W'(lane % int'(LANES));
        end else if (op == BFLY) begin
          cop.sel = LANE_IDX_W'(word[2:0]);
        end else if (op == Q2F32) begin
          cop.sel = LANE_IDX_W'(word[0]);
        end
        expected.cop[slot] = cop;
      end
    end

    m_dist     = expected;
    m_dist_due = 1'b1;

    // landing state
    bundle_writes(bits, writes);
    foreach (writes[position]) begin
      access_t target;
      target = writes[position];
      if (target.kind == K_VREG) begin
        m_vland[target.index] = now + target.latency;
        m_vpath[target.index] = target.path;
      end else if (target.kind == K_ACC) begin
        m_aland[target.slot][target.index] = now + target.latency;
      end else begin
        m_lland = now + target.latency;
      end
      if (now + target.latency + DIST_DELAY > m_busy_until) begin
        m_busy_until = now + target.latency + DIST_DELAY;
      end
    end
    if (field(bits.c1, 31, 27) != 0) begin
      m_c1_taken[now+slot1_latency(field(bits.c1, 31, 27))] = 1;
    end
    if (ls_op == ST64 || ls_op == ST32 || sc_op == 'h08) begin
      if (now + POST_DELAY > m_busy_until) m_busy_until = now + POST_DELAY;
    end

    // scalar slot, all reads from the state before the bundle
    foreach (m_sreg[index]) sreg_next[index] = m_sreg[index];
    case (sc_op)
      'h01:
      sreg_next[field(sc, 26, 23)] =
        alu(field(sc, 3, 0), m_sreg[field(sc, 22, 19)], m_sreg[field(sc, 18, 15)]);
      'h02:
      sreg_next[field(sc, 26, 23)] = m_sreg[field(sc, 22, 19)] +
        32'(sign_extend(field(sc, 14, 0), 15));
      'h03: sreg_next[field(sc, 26, 23)] = 32'(sign_extend(field(sc, 15, 0), 16));
      'h04: sreg_next[field(sc, 26, 23)] = {16'(field(sc, 15, 0)), m_sreg[field(sc, 26, 23)][15:0]};
      default: ;
    endcase

    // address registers
    foreach (m_ptr[index]) begin
      ptr_next[index]  = m_ptr[index];
      increment[index] = 0;
      advanced[index]  = 0;
    end
    if (ls_op >= LD64 && ls_op <= ST32) begin
      int ar;
      int mode;
      ar   = field(ls, 21, 19);
      mode = field(ls, 18, 17);
      if (mode == 1) begin
        increment[ar] += sign_extend(field(ls, 14, 0), 15);
        advanced[ar] = 1;
      end else if (mode == 2) begin
        increment[ar] += sign_extend(m_step[ar], 16);
        advanced[ar] = 1;
      end
    end
    // a register-count setup carries the advances of a zero count
    for (int level = 0; level < LOOP_LEVELS; level++) begin
      if (item.fetched.advance[level].valid && !(item.fetched.loop_count_wait && m_sreg[field(
          sc, 8, 5
        )][15:0] != 0)) begin
        int ar;
        ar = int'(item.fetched.advance[level].ar);
        increment[ar] += sign_extend(m_step[ar], 16);
        advanced[ar] = 1;
      end
    end
    foreach (m_ptr[index]) begin
      if (advanced[index]) begin
        ptr_next[index] = ring(m_ptr[index] + increment[index], m_base[index], m_len[index]);
      end
    end
    if (sc_op == 'h05) begin
      int ar;
      int value;
      ar    = field(sc, 26, 24);
      value = (field(sc, 21, 21) == 1) ? int'(m_sreg[field(sc, 19, 16)][15:0]) : field(sc, 15, 0);
      case (field(
        sc, 23, 22
      ))
        0:       ptr_next[ar] = value;
        1:       m_step[ar] = value;
        2:       m_base[ar] = value;
        default: m_len[ar] = value;
      endcase
    end

    // semaphores
    if (sc_op == 'h08 && field(sc, 7, 0) != 0) begin
      sem_update_t post;
      post.valid                = 1'b1;
      post.sem                  = SEM_IDX_W'(field(sc, 26, 25));
      post.count                = 8'(field(sc, 7, 0));
      m_post_at[now+POST_DELAY] = post;
    end

    foreach (m_sreg[index]) m_sreg[index] = sreg_next[index];
    foreach (m_ptr[index]) m_ptr[index] = ptr_next[index];
  endfunction

  // ===========================================================================
  // Per-cycle comparison and model step
  // ===========================================================================

  function automatic void compare_dist(dist_t seen);
    if (!m_dist_due) begin
      if (seen.ls.valid || seen.lofs.valid || seen.cop[0].valid || seen.cop[1].valid) begin
        error("distribution valid without an issue");
      end
      return;
    end
    if (seen.ls.valid != m_dist.ls.valid || seen.lofs.valid != m_dist.lofs.valid
        || seen.cop[0].valid != m_dist.cop[0].valid || seen.cop[1].valid != m_dist.cop[1].valid) begin
      error($sformatf(
            "distribution valid bits %b%b%b%b expected %b%b%b%b",
            seen.ls.valid,
            seen.lofs.valid,
            seen.cop[0].valid,
            seen.cop[1].valid,
            m_dist.ls.valid,
            m_dist.lofs.valid,
            m_dist.cop[0].valid,
            m_dist.cop[1].valid
            ));
    end
    if (m_dist.ls.valid && seen.ls != m_dist.ls) begin
      error($sformatf("ls %p expected %p", seen.ls, m_dist.ls));
    end
    if (m_dist.lofs.valid && seen.lofs != m_dist.lofs) begin
      error($sformatf("lofs %p expected %p", seen.lofs, m_dist.lofs));
    end
    for (int slot = 0; slot < 2; slot++) begin
      if (m_dist.cop[slot].valid && seen.cop[slot] != m_dist.cop[slot]) begin
        error($sformatf("cop%0d %p expected %p", slot, seen.cop[slot], m_dist.cop[slot]));
      end
    end
  endfunction

  fetch_entry_t present_entry;
  tb_entry_t    present_item;
  logic         present_valid;
  logic         next_enable;
  logic         next_withhold;
  logic         next_flush;
  logic         next_start;
  logic         next_valid;

  always @(negedge clk) begin
    if (!rst_n || !running) begin
      cycle <= cycle + 1;
    end else begin
      int          now;
      int          rel;
      bit          head;
      bit          enabled;
      bit          faulted;
      stall_e      cause;
      stall_e      expected_stall;
      bit          expected_fire;
      bit          expected_fault;
      bit          expected_ready;
      sem_update_t expected_take;
      sem_update_t expected_post;
      int          add            [SEM_N];
      bit          popped;

      now            = cycle;
      rel            = cycle - test_start;

      // expected decisions of this cycle
      head           = !m_stopped && m_inflight.size() > 0 && m_inflight[0].pop_cycle + 2 <= now;
      enabled        = debug_issue_enable && !debug_issue_flush && !m_stopped;
      faulted        = head && m_inflight[0].item.expect_fault != FAULT_NONE;
      cause          = (head && !faulted) ? stall_cause(m_inflight[0].item, now) : STALL_NONE;

      expected_fire  = head && enabled && !faulted && cause == STALL_NONE;
      expected_fault = head && enabled && faulted;
      if (!enabled) begin
        expected_stall = STALL_NONE;
      end else if (!head) begin
        expected_stall = STALL_EMPTY;
      end else if (faulted) begin
        expected_stall = STALL_NONE;
      end else begin
        expected_stall = cause;
      end
      expected_ready = !debug_issue_flush && (m_inflight.size() < 2 || expected_fire);

      expected_take  = '0;
      if (expected_fire && field(
          m_inflight[0].item.fetched.bundle.sc, 31, 27
        ) == 'h07 && field(
          m_inflight[0].item.fetched.bundle.sc, 7, 0
        ) != 0) begin
        expected_take.valid = 1'b1;
        expected_take.sem   = SEM_IDX_W'(field(m_inflight[0].item.fetched.bundle.sc, 26, 25));
        expected_take.count = 8'(field(m_inflight[0].item.fetched.bundle.sc, 7, 0));
      end
      expected_post = m_post_at.exists(now) ? m_post_at[now] : '0;

      // compare
      compare_dist(issue_lane_dist_x);
      if (issue_debug_issued != expected_fire) begin
        error($sformatf(
              "issued %0b expected %0b (stall %s, head %0b)",
              issue_debug_issued,
              expected_fire,
              cause.name(),
              head
              ));
        aborted = 1;
      end
      if (issue_debug_fault != expected_fault) begin
        error($sformatf("fault %0b expected %0b", issue_debug_fault, expected_fault));
        aborted = 1;
      end
      if (expected_fault && (issue_debug_fault_cause != m_inflight[0].item.expect_fault
                             || issue_debug_fault_pc != m_inflight[0].item.fetched.pc)) begin
        error($sformatf(
              "fault cause %s pc %0d expected %s pc %0d",
              issue_debug_fault_cause.name(),
              issue_debug_fault_pc,
              m_inflight[0].item.expect_fault.name(),
              m_inflight[0].item.fetched.pc
              ));
      end
      if (issue_csr_stall != expected_stall) begin
        error($sformatf("stall %s expected %s", issue_csr_stall.name(), expected_stall.name()));
      end
      if (decode_fetch_ready != expected_ready) begin
        error($sformatf("ready %0b expected %0b", decode_fetch_ready, expected_ready));
        aborted = 1;
      end
      if (issue_debug_head_valid != head) begin
        error($sformatf("head valid %0b expected %0b", issue_debug_head_valid, head));
      end else if (head && issue_debug_head_pc != m_inflight[0].item.fetched.pc) begin
        error($sformatf(
              "head pc %0d expected %0d", issue_debug_head_pc, m_inflight[0].item.fetched.pc));
      end else if (head && issue_debug_head_fetched
                   != (m_inflight[0].item.fetched.fault != FAULT_FETCH_END)) begin
        error($sformatf("head read from program memory %0b", issue_debug_head_fetched));
      end
      if (head && !issue_debug_head_fetched) unfetched_heads++;
      if (issue_debug_busy != (now <= m_busy_until)) begin
        error($sformatf("busy %0b expected %0b", issue_debug_busy, now <= m_busy_until));
      end
      if (issue_csr_sem_take.valid != expected_take.valid
          || (expected_take.valid && issue_csr_sem_take != expected_take)) begin
        error($sformatf("take %p expected %p", issue_csr_sem_take, expected_take));
      end
      if (issue_csr_sem_post.valid != expected_post.valid
          || (expected_post.valid && issue_csr_sem_post != expected_post)) begin
        error($sformatf("post %p expected %p", issue_csr_sem_post, expected_post));
      end
      if (trace) begin
        $display("  @%0d head %0b/%0b fire %0b/%0b stall %s/%s ready %0b/%0b busy %0b/%0b", rel,
                 issue_debug_head_valid, head, issue_debug_issued, expected_fire,
                 issue_csr_stall.name(), expected_stall.name(), decode_fetch_ready, expected_ready,
                 issue_debug_busy, now <= m_busy_until);
      end
      if (issue_csr_issued != expected_fire) begin
        error("counter issue pulse disagrees");
      end
      if (expected_fire) begin
        int cops;
        cops = (field(m_inflight[0].item.fetched.bundle.c0, 31, 27) != 0 ? 1 : 0) +
          (field(m_inflight[0].item.fetched.bundle.c1, 31, 27) != 0 ? 1 : 0);
        if (int'(issue_csr_cops) != cops) error("compute operation count");
        if (issue_debug_end != m_inflight[0].item.fetched.end_live) error("end pulse");
        if (m_inflight[0].item.fetched.loop_count_wait) begin
          int rs;
          rs = field(m_inflight[0].item.fetched.bundle.sc, 8, 5);
          if (!issue_fetch_count.valid || issue_fetch_count.count != m_sreg[rs][15:0]
              || issue_fetch_count.zero != (m_sreg[rs][15:0] == '0)) begin
            error($sformatf("loop count %p expected %0h", issue_fetch_count, m_sreg[rs][15:0]));
          end
          count_seen++;
        end else if (issue_fetch_count.valid) begin
          error("loop count without a register-count setup");
        end
      end else begin
        if (issue_csr_cops != 2'd0 || issue_debug_end || issue_fetch_count.valid) begin
          error("issue side effects without an issue");
        end
      end

      // bookkeeping for directed checks
      stall_count[issue_csr_stall]++;
      if (issue_csr_sem_take.valid) take_count++;
      if (issue_csr_sem_post.valid) post_count++;
      if (m_dist_due) begin
        seen_dist[last_issue] = issue_lane_dist_x;
      end

      // advance the model
      m_dist_due = 1'b0;
      if (!aborted) begin
        if (expected_fire) begin
          issue_cycle[m_inflight[0].item.index] = rel;
          last_issue                            = m_inflight[0].item.index;
          model_issue(m_inflight[0].item, now);
          if (m_inflight[0].item.fetched.end_live) m_stopped = 1;
          void'(m_inflight.pop_front());
        end
        if (expected_fault) begin
          m_stopped        = 1;
          fault_cycle      = rel;
          fault_cause_seen = issue_debug_fault_cause;
          fault_pc_seen    = int'(issue_debug_fault_pc);
        end
      end

      popped = fetch_decode_valid && decode_fetch_ready;
      if (popped) begin
        inflight_t entered;
        entered.item      = present_item;
        entered.pop_cycle = now;
        m_inflight.push_back(entered);
      end
      if (debug_issue_flush) begin
        m_inflight    = {};
        m_stopped     = 0;
        present_valid = 0;
        program_q     = {};
      end
      if (debug_issue_start) begin
        foreach (m_sreg[index]) m_sreg[index] = '0;
        foreach (m_ptr[index]) begin
          m_ptr[index]  = 0;
          m_step[index] = 0;
          m_base[index] = 0;
          m_len[index]  = 0;
        end
        m_lland = NEVER;
      end

      // semaphore registers
      foreach (add[sem]) add[sem] = 0;
      if (issue_csr_sem_take.valid) add[issue_csr_sem_take.sem] -= int'(issue_csr_sem_take.count);
      if (issue_csr_sem_post.valid) add[issue_csr_sem_post.sem] += int'(issue_csr_sem_post.count);

      // scripted environment for the next cycle
      next_enable   = !chance(p_disable);
      next_withhold = chance(p_withhold);
      next_flush    = 0;
      next_start    = 0;
      foreach (events[position]) begin
        if (events[position].cycle == rel + 1) begin
          case (events[position].kind)
            EV_DISABLE:  next_enable = 0;
            EV_WITHHOLD: next_withhold = 1;
            EV_FLUSH:    next_flush = 1;
            EV_START:    next_start = 1;
            default:     ;
          endcase
        end
        if (events[position].cycle == rel) begin
          case (events[position].kind)
            EV_SEM_ADD: add[events[position].arg0] += events[position].arg1;
            EV_PUSH_SECOND: begin
              foreach (second_q[item]) program_q.push_back(second_q[item]);
              second_q = {};
            end
            default:    ;
          endcase
        end
      end
      if (chance(p_sem_add)) begin
        add[rand_below(SEM_N)] += 1 + rand_below(4);
      end
      foreach (sem_q[sem]) begin
        int value;
        value = int'(sem_q[sem]) + add[sem];
        if (value < 0) value = 0;
        if (value > 'hFFFF) value = 'hFFFF;
        sem_next[sem] = SEM_COUNT_W'(value);
      end

      // fetch presentation for the next cycle
      if (popped) present_valid = 0;
      if (!present_valid && program_q.size() > 0 && !next_flush && !chance(p_gap)) begin
        present_item  = program_q.pop_front();
        present_entry = present_item.fetched;
        present_valid = 1;
      end
      next_valid = present_valid;

      // completion
      if (program_q.size() == 0 && second_q.size() == 0 && !present_valid
          && (m_inflight.size() == 0 || m_stopped) && now > m_busy_until
          && !posts_pending(
          now
        ) && !events_pending(
          rel
        )) begin
        idle_cycles++;
      end else begin
        idle_cycles = 0;
      end
      cycle <= cycle + 1;
    end
  end

  function automatic bit posts_pending(int now);
    int key;
    if (m_post_at.last(key) != 0) begin
      return key >= now;
    end
    return 0;
  endfunction

  function automatic bit events_pending(int rel);
    foreach (events[position]) begin
      if (events[position].cycle > rel) return 1;
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    if (running) begin
      fetch_decode_valid <= next_valid;
      fetch_decode_entry <= present_entry;
      debug_issue_enable <= next_enable;
      arb_issue_withhold <= next_withhold;
      debug_issue_flush  <= next_flush;
      debug_issue_start  <= next_start;
      foreach (sem_q[sem]) sem_q[sem] <= sem_next[sem];
    end
  end

  always_comb begin
    for (int sem = 0; sem < SEM_N; sem++) begin
      csr_issue_sem_count[sem] = sem_q[sem];
    end
  end

  // ===========================================================================
  // Test sequencing
  // ===========================================================================

  int    passed;
  int    failed;
  string test_name;

  task automatic begin_test(string name, int seed = 1);
    running            = 0;
    rst_n              = 1'b0;
    fetch_decode_valid = 1'b0;
    fetch_decode_entry = '0;
    debug_issue_enable = 1'b1;
    debug_issue_flush  = 1'b0;
    debug_issue_start  = 1'b0;
    arb_issue_withhold = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n      = 1'b1;

    test_name  = name;
    rng_state  = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed);
    program_q  = {};
    second_q   = {};
    events     = {};
    next_index = 0;
    p_gap      = 0;
    p_disable  = 0;
    p_withhold = 0;
    p_sem_add  = 0;

    foreach (m_sreg[index]) m_sreg[index] = '0;
    foreach (m_ptr[index]) begin
      m_ptr[index]  = 0;
      m_step[index] = 0;
      m_base[index] = 0;
      m_len[index]  = 0;
    end
    foreach (m_vland[index]) begin
      m_vland[index] = NEVER;
      m_vpath[index] = FWD_RF;
    end
    foreach (m_aland[slot, index]) m_aland[slot][index] = NEVER;
    foreach (sem_q[sem]) begin
      sem_q[sem]    = '0;
      sem_next[sem] = '0;
    end
    m_lland = NEVER;
    m_c1_taken.delete();
    m_busy_until = NEVER;
    m_post_at.delete();
    m_stopped  = 0;
    m_inflight = {};
    m_dist_due = 0;

    errors     = 0;
    aborted    = 0;
    issue_cycle.delete();
    seen_dist.delete();
    fault_cycle      = -1;
    unfetched_heads  = 0;
    fault_cause_seen = FAULT_NONE;
    fault_pc_seen    = -1;
    stall_count.delete();
    foreach (ring_cases[index]) ring_cases[index] = 0;
    take_count    = 0;
    post_count    = 0;
    count_seen    = 0;
    idle_cycles   = 0;
    last_issue    = -1;
    present_valid = 0;
    next_valid    = 0;
    next_enable   = 1;
    next_withhold = 0;
    next_flush    = 0;
    next_start    = 0;
    @(posedge clk);
  endtask

  function automatic int add_item(fetch_entry_t fetched, fault_e expect_fault, bit second);
    tb_entry_t item;
    item.fetched      = fetched;
    item.expect_fault = expect_fault;
    item.index        = next_index;
    if (second) second_q.push_back(item);
    else program_q.push_back(item);
    next_index++;
    return item.index;
  endfunction

  // bundle at pc equal to its index
  function automatic int add(logic [31:0] sc, logic [31:0] ls, logic [31:0] c0, logic [31:0] c1,
                             fault_e expect_fault = FAULT_NONE);
    return add_item(entry(next_index, bundle(sc, ls, c0, c1)), expect_fault, 0);
  endfunction

  function automatic int add_end();
    fetch_entry_t fetched;
    fetched          = entry(next_index, bundle(sc_end(), 0, 0, 0));
    fetched.end_live = 1'b1;
    return add_item(fetched, FAULT_NONE, 0);
  endfunction

  function automatic void at(int when, event_kind_e kind, int arg0 = 0, int arg1 = 0);
    event_t scheduled;
    scheduled.cycle = when;
    scheduled.kind  = kind;
    scheduled.arg0  = arg0;
    scheduled.arg1  = arg1;
    events.push_back(scheduled);
  endfunction

  task automatic run(int max_cycles = 400);
    @(posedge clk);
    #1;
    test_start = cycle;
    running    = 1;
    while (idle_cycles < 4 && !aborted && (cycle - test_start) < max_cycles) begin
      @(posedge clk);
    end
    if (!aborted && idle_cycles < 4) begin
      error("time-out");
    end
    running = 0;
  endtask

  task automatic end_test();
    if (errors == 0) begin
      passed++;
      $display("PASS %s", test_name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", test_name, errors);
    end
  endtask

  function automatic void expect_issue(int index, int when);
    if (!issue_cycle.exists(index)) begin
      error($sformatf("bundle %0d never issued", index));
    end else if (issue_cycle[index] != when) begin
      error($sformatf("bundle %0d issued at %0d, expected %0d", index, issue_cycle[index], when));
    end
  endfunction

  function automatic void expect_gap(int first, int second, int gap);
    if (!issue_cycle.exists(first) || !issue_cycle.exists(second)) begin
      error($sformatf("bundle %0d or %0d never issued", first, second));
    end else if (issue_cycle[second] - issue_cycle[first] != gap) begin
      error($sformatf(
            "bundles %0d to %0d issued %0d apart, expected %0d",
            first,
            second,
            issue_cycle[second] - issue_cycle[first],
            gap
            ));
    end
  endfunction

  function automatic void expect_none(int index);
    if (issue_cycle.exists(index)) begin
      error($sformatf("bundle %0d issued", index));
    end
  endfunction

  function automatic void expect_that(bit condition, string text);
    if (!condition) error(text);
  endfunction

  function automatic void require_seen(int index);
    if (!seen_dist.exists(index)) begin
      error($sformatf("no distribution seen for bundle %0d", index));
    end
  endfunction

  // ===========================================================================
  // Directed tests
  // ===========================================================================

  task automatic test_back_to_back();
    begin_test("back_to_back");
    for (int index = 0; index < 6; index++) begin
      void'(add(
        sc_movi(
          index, index
        ),
        ls_mem(
          LD64, index, 0, 0, 0, index
        ),
        cop_vv(
          MUL, 8 + index, 20, 21
        ),
        cop_vv(
          ADD, 24 + index, 22, 23)
      ));
    end
    run();
    // entry presented in cycle 1, popped, decoded in 2, issued in 3
    expect_issue(0, 3);
    for (int index = 1; index < 6; index++) expect_gap(index - 1, index, 1);
    expect_that(stall_count[STALL_OPERAND] == 0 && stall_count[STALL_ORDER] == 0,
                "unexpected stalls");
    end_test();
  endtask

  task automatic test_raw_forwarding();
    int load;
    int mul;
    int add_c1;
    int store;
    int late;
    begin_test("raw_forwarding");
    load   = add(0, ls_mem(LD64, 1, 0, 0, 0, 0), 0, 0);
    mul    = add(0, 0, cop_vv(MUL, 2, 1, 3), 0);
    add_c1 = add(0, 0, 0, cop_vv(ADD, 5, 2, 1));
    store  = add(0, ls_mem(ST64, 5, 0, 1, 0, 1), 0, 0);
    late   = add(0, 0, cop_v(MOV, 6, 1), 0);
    run();
    require_seen(mul);
    require_seen(add_c1);
    require_seen(store);
    require_seen(late);
    expect_gap(load, mul, LAT_LS);
    expect_gap(mul, add_c1, LAT_CMAC);
    expect_gap(add_c1, store, LAT_CMAC);
    expect_gap(store, late, 1);
    expect_that(seen_dist[mul].cop[0].a_fwd == FWD_LS, "MUL a not forwarded from load-store");
    expect_that(seen_dist[mul].cop[0].c_fwd == FWD_RF, "MUL c not from the register file");
    expect_that(seen_dist[add_c1].cop[1].a_fwd == FWD_C0, "ADD a not forwarded from slot 0");
    expect_that(seen_dist[add_c1].cop[1].c_fwd == FWD_RF, "ADD c not from the register file");
    expect_that(seen_dist[store].ls.src_fwd == FWD_C1, "store data not forwarded from slot 1");
    expect_that(seen_dist[late].cop[0].a_fwd == FWD_RF, "late read forwarded");
    expect_that(stall_count[STALL_OPERAND] == 3 + 7 + 7, "operand stall count");
    end_test();
  endtask

  task automatic test_slot1_latencies();
    int          rcp;
    int          mov;
    int          red;
    int          vmov;
    int          bcast;
    int          bfly;
    int          q2f32;
    int          f2q;
    int          rsq;
    int          q2f16;
    cop_fields_t fields;
    begin_test("slot1_latencies");
    rcp        = add(0, 0, 0, cop_v(RCP, 3, 4));
    mov        = add(0, 0, cop_v(MOV, 5, 3), 0);
    red        = add(0, 0, 0, cop_v(RED, 6, 5));
    vmov       = add(0, ls_vmov(7, 6), 0, 0);
    fields     = cop_none();
    fields.op  = BCAST;
    fields.dst = 8;
    fields.a   = 7;
    fields.c   = 3;
    bcast      = add(0, 0, 0, cop_encode(fields));
    fields     = cop_none();
    fields.op  = BFLY;
    fields.dst = 9;
    fields.a   = 8;
    fields.sub = lanes_log2 - 1;
    bfly       = add(0, 0, 0, cop_encode(fields));
    fields     = cop_none();
    fields.op  = Q2F32;
    fields.dst = 10;
    fields.a   = 9;
    fields.sub = 1;
    q2f32      = add(0, 0, 0, cop_encode(fields));
    f2q        = add(0, 0, 0, cop_v(F2Q, 11, 10));
    rsq        = add(0, 0, 0, cop_v(RSQ, 12, 11, 1));
    q2f16      = add(0, 0, 0, cop_v(Q2F16, 13, 12, 1));
    run();
    require_seen(mov);
    require_seen(red);
    require_seen(vmov);
    require_seen(bcast);
    require_seen(bfly);
    require_seen(q2f32);
    expect_gap(rcp, mov, LAT_SFU);
    expect_gap(mov, red, LAT_CMAC);
    expect_gap(red, vmov, LAT_PERM_RED);
    expect_gap(vmov, bcast, LAT_LS);
    expect_gap(bcast, bfly, LAT_PERM_XCHG);
    expect_gap(bfly, q2f32, LAT_PERM_XCHG);
    expect_gap(q2f32, f2q, LAT_SFU);
    expect_gap(f2q, rsq, LAT_SFU);
    expect_gap(rsq, q2f16, LAT_SFU);
    expect_that(seen_dist[mov].cop[0].a_fwd == FWD_C1, "MOV a select");
    expect_that(seen_dist[red].cop[1].a_fwd == FWD_C0, "RED a select");
    expect_that(seen_dist[vmov].ls.src_fwd == FWD_C1, "VMOV source select");
    expect_that(seen_dist[bcast].cop[1].a_fwd == FWD_LS, "BCAST a select");
    expect_that(seen_dist[bcast].cop[1].sel == 4'(3 % LANES), "BCAST lane");
    expect_that(seen_dist[bcast].cop[1].c_fwd == FWD_RF, "BCAST lane field read as a register");
    expect_that(seen_dist[bfly].cop[1].a_fwd == FWD_C1, "BFLY a select");
    expect_that(seen_dist[bfly].cop[1].sel == 4'(lanes_log2 - 1), "BFLY distance");
    expect_that(seen_dist[q2f32].cop[1].sel == 4'd1, "Q2F32 element");
    end_test();
  endtask

  task automatic test_accumulators();
    int first;
    int chained;
    int moved;
    int reciprocal;
    int slot1_mac;
    int other_slot;
    begin_test("accumulators");
    first      = add(0, 0, cop_mac(1, 1, 0, 1, 2, 0, 0), 0);
    other_slot = add(0, 0, 0, cop_mac(0, 9, 1, 1, 2, 1, 1));
    chained    = add(0, 0, cop_mac(1, 1, 0, 3, 4, 1, 1), 0);
    moved      = add(0, 0, cop_mac(0, 5, 1, 1, 4, 1, 1), 0);
    reciprocal = add(0, 0, 0, cop_encode('{op: RCP, dacc: 1, dst: 2, a: 5, default: 0}));
    slot1_mac  = add(0, 0, 0, cop_mac(0, 6, 1, 2, 7, 1, 2));
    run();
    require_seen(other_slot);
    require_seen(chained);
    require_seen(moved);
    require_seen(reciprocal);
    require_seen(slot1_mac);
    expect_gap(first, other_slot, 1);
    expect_gap(first, chained, LAT_CMAC);
    expect_gap(chained, moved, LAT_CMAC);
    expect_gap(moved, reciprocal, LAT_CMAC);
    expect_gap(reciprocal, slot1_mac, LAT_SFU);
    expect_that(seen_dist[other_slot].cop[1].a_fwd == FWD_RF, "slot 1 accumulator tied to slot 0");
    expect_that(seen_dist[chained].cop[0].acc_fwd, "accumulator input not forwarded");
    expect_that(seen_dist[moved].cop[0].a_fwd == FWD_C0, "accumulator operand a select");
    expect_that(seen_dist[moved].cop[0].acc_fwd, "accumulator input not forwarded");
    expect_that(seen_dist[reciprocal].cop[1].a_fwd == FWD_C0, "RCP a select");
    expect_that(seen_dist[slot1_mac].cop[1].a_fwd == FWD_C1, "slot 1 accumulator operand select");
    expect_that(seen_dist[slot1_mac].cop[1].acc_fwd, "slot 1 accumulator input");
    end_test();
  endtask

  task automatic test_write_order();
    int rcp;
    int load;
    int mul;
    int load2;
    int mul1;
    int bcast;
    begin_test("write_order");
    // a reciprocal to v4 lands at +10, a load to v4 issued at +6 would land
    // in the same cycle
    rcp   = add(0, 0, 0, cop_v(RCP, 4, 1));
    load  = add(0, ls_mem(LD64, 4, 0, 0, 0, 0), 0, 0);
    mul   = add(0, 0, cop_vv(MUL, 6, 1, 1), 0);
    load2 = add(0, ls_mem(LD32, 6, 0, 0, 0, 0), 0, 0);
    mul1  = add(0, 0, 0, cop_vv(MUL, 7, 1, 1));
    bcast = add(0, 0, 0, cop_encode('{op: BCAST, dst: 7, a: 1, c: 2, default: 0}));
    run();
    expect_gap(rcp, load, LAT_SFU - LAT_LS + 1);
    expect_gap(load, mul, 1);
    expect_gap(mul, load2, LAT_CMAC - LAT_LS + 1);
    expect_gap(load2, mul1, 1);
    expect_gap(mul1, bcast, LAT_CMAC - LAT_PERM_XCHG + 1);
    expect_that(stall_count[STALL_ORDER] == 6 + 4 + 4, "order stall count");
    end_test();
  endtask

  task automatic test_slot1_path();
    int rcp;
    int mul;
    int red;
    int rcp2;
    int rcp3;
    int bcast;
    begin_test("slot1_path");
    rcp = add(0, 0, 0, cop_v(RCP, 1, 2));
    void'(add(0, 0, 0, 0));
    mul = add(0, 0, 0, cop_vv(MUL, 3, 4, 5));
    red = add(0, 0, 0, cop_v(RED, 6, 7));
    repeat (3) void'(add(0, 0, 0, 0));
    rcp2 = add(0, 0, 0, cop_v(RCP, 8, 9));
    rcp3 = add(0, 0, 0, cop_v(RCP, 10, 9));
    repeat (5) void'(add(0, 0, 0, 0));
    bcast = add(0, 0, 0, cop_encode('{op: BCAST, dst: 11, a: 12, default: 0}));
    run();
    expect_gap(rcp, mul, 3);
    expect_gap(red, rcp2, 5);
    expect_gap(rcp3, bcast, 7);
    end_test();
  endtask

  task automatic test_lane_offset();
    int lofs;
    int load;
    int lofsv;
    int store;
    int lofs_reg;
    int unused;
    int store32;
    begin_test("lane_offset");
    void'(add(sc_movi(3, 'h0456), 0, 0, 0));
    lofs     = add(sc_lofs(5), 0, 0, 0);
    load     = add(0, ls_mem(LD64, 1, 0, 0, 1, 0), 0, 0);
    lofsv    = add(0, ls_lofsv(1), 0, 0);
    store    = add(0, ls_mem(ST64, 2, 0, 1, 1, 2), 0, 0);
    lofs_reg = add(sc_lofs_reg(3), 0, 0, 0);
    unused   = add(0, ls_mem(LD32, 4, 0, 0, 0, 0), 0, 0);
    store32  = add(0, ls_mem(ST32, 2, 0, 0, 1, 0), 0, 0);
    run();
    require_seen(lofs);
    require_seen(load);
    require_seen(lofsv);
    require_seen(store);
    require_seen(lofs_reg);
    require_seen(unused);
    expect_gap(lofs, load, LAT_LS);
    expect_gap(load, lofsv, LAT_LS);
    expect_gap(lofsv, store, LAT_LS);
    expect_gap(lofs_reg, unused, 1);
    expect_gap(lofs_reg, store32, LAT_LS);
    expect_that(seen_dist[lofs].lofs.value == 16'd5, "lane offset value");
    expect_that(seen_dist[load].ls.lofs_fwd, "lane offset not forwarded to the load");
    expect_that(seen_dist[lofsv].ls.src_fwd == FWD_LS, "LOFSV source select");
    expect_that(seen_dist[store].ls.lofs_fwd, "lane offset not forwarded to the store");
    expect_that(seen_dist[lofs_reg].lofs.value == 16'h0456, "lane offset from a scalar");
    expect_that(!seen_dist[unused].ls.lofs_en, "lane offset enable");
    end_test();
  endtask

  task automatic test_scalar_unit();
    int splat;
    int bcast;
    int results;
    begin_test("scalar_unit");
    void'(add(sc_movi(1, -5), 0, 0, 0));
    void'(add(sc_movhi(1, 'h1234), 0, 0, 0));
    void'(add(sc_addi(2, 1, 100), 0, 0, 0));
    splat = add(sc_movi(1, 0), ls_splat(1, 1, 2), 0, 0);
    void'(add(sc_movi(4, 'h1B), 0, 0, 0));
    bcast = add(0, 0, 0, cop_encode('{op: BCAST, dst: 2, a: 3, c: 4, sub: 1, default: 0}));
    // every ALU function on s5 = -7 and s6 = 3
    void'(add(sc_movi(5, -7), 0, 0, 0));
    void'(add(sc_movi(6, 3), 0, 0, 0));
    for (int func = 0; func < 12; func++) begin
      void'(add(sc_alu(7 + func % 8, 5, 6, func), 0, 0, 0));
      void'(add(0, ls_splat(3, 7 + func % 8, 5), 0, 0));
    end
    results = next_index;
    void'(add(sc_alu(8, 0, 5, 7), 0, 0, 0));
    run();
    require_seen(splat);
    require_seen(bcast);
    require_seen(splat + 6);
    require_seen(splat + 8);
    require_seen(splat + 16);
    require_seen(splat + 18);
    require_seen(splat + 20);
    require_seen(splat + 22);
    require_seen(splat + 24);
    require_seen(splat + 26);
    require_seen(splat + 28);
    expect_gap(0, splat, 3);
    expect_that(seen_dist[splat].ls.splat == 64'h1234_FFFB_1235_005F, "splat reads the scalars");
    expect_that(seen_dist[bcast].cop[1].sel == 4'('h1B % LANES), "scalar broadcast lane");
    expect_that(seen_dist[splat+6].ls.splat[63:32] == 32'hFFFF_FFFC, "ADD");
    expect_that(seen_dist[splat+8].ls.splat[63:32] == 32'hFFFF_FFF6, "SUB");
    expect_that(seen_dist[splat+16].ls.splat[63:32] == 32'hFFFF_FFC8, "SLL");
    expect_that(seen_dist[splat+18].ls.splat[63:32] == 32'h1FFF_FFFF, "SRL");
    expect_that(seen_dist[splat+20].ls.splat[63:32] == 32'hFFFF_FFFF, "SRA");
    expect_that(seen_dist[splat+22].ls.splat[63:32] == 32'h0000_0001, "SLT");
    expect_that(seen_dist[splat+24].ls.splat[63:32] == 32'h0000_0000, "SLTU");
    expect_that(seen_dist[splat+26].ls.splat[63:32] == 32'hFFFF_FFF9, "MIN");
    expect_that(seen_dist[splat+28].ls.splat[63:32] == 32'h0000_0003, "MAX");
    expect_gap(results - 1, results, 1);
    end_test();
  endtask

  task automatic test_address_gen();
    int           offset;
    int           post_imm;
    int           post_step;
    int           after;
    int           ring_step;
    int           ring_offset;
    int           ring_back;
    int           ring_after;
    int           combined;
    int           combined_after;
    int           three;
    int           three_after;
    int           other;
    int           from_sreg;
    int           wrap16;
    int           edge_end;
    int           edge_base;
    int           edge_top;
    int           edge_wrap;
    int           edge_low;
    fetch_entry_t fetched;
    begin_test("address_gen");
    void'(add(sc_seta(1, 0, 100), 0, 0, 0));
    void'(add(sc_seta(1, 1, 3), 0, 0, 0));
    offset    = add(0, ls_mem(LD64, 1, 1, 0, 0, -4), 0, 0);
    post_imm  = add(0, ls_mem(LD64, 1, 1, 1, 0, 5), 0, 0);
    post_step = add(0, ls_mem(ST32, 1, 1, 2, 0, 0), 0, 0);
    after     = add(0, ls_mem(LD32, 1, 1, 0, 0, 0), 0, 0);

    void'(add(sc_seta(2, 2, 16), 0, 0, 0));
    void'(add(sc_seta(2, 3, 8), 0, 0, 0));
    void'(add(sc_seta(2, 0, 22), 0, 0, 0));
    void'(add(sc_seta(2, 1, 7), 0, 0, 0));
    ring_step   = add(0, ls_mem(LD64, 2, 2, 2, 0, 0), 0, 0);
    ring_offset = add(0, ls_mem(LD64, 2, 2, 0, 0, 5), 0, 0);
    ring_back   = add(0, ls_mem(LD64, 2, 2, 1, 0, -6), 0, 0);
    ring_after  = add(0, ls_mem(LD64, 2, 2, 0, 0, 0), 0, 0);

    // pointer 7, ring length 8, step 7 with a loop-end advance: one wrap
    void'(add(sc_seta(3, 3, 8), 0, 0, 0));
    void'(add(sc_seta(3, 0, 7), 0, 0, 0));
    void'(add(sc_seta(3, 1, 7), 0, 0, 0));
    fetched            = entry(next_index, bundle(0, ls_mem(LD64, 3, 3, 2, 0, 0), 0, 0));
    fetched.advance[0] = '{valid: 1'b1, ar: 3'd3};
    combined           = add_item(fetched, FAULT_NONE, 0);
    combined_after     = add(0, ls_mem(LD64, 3, 3, 1, 0, 0), 0, 0);

    // three advances and a step post-increment on one register
    void'(add(sc_seta(4, 0, 1000), 0, 0, 0));
    void'(add(sc_seta(4, 1, -2), 0, 0, 0));
    fetched            = entry(next_index, bundle(0, ls_mem(LD64, 3, 4, 2, 0, 0), 0, 0));
    fetched.advance[0] = '{valid: 1'b1, ar: 3'd4};
    fetched.advance[1] = '{valid: 1'b1, ar: 3'd4};
    fetched.advance[2] = '{valid: 1'b1, ar: 3'd4};
    three              = add_item(fetched, FAULT_NONE, 0);
    three_after        = add(0, ls_mem(LD64, 3, 4, 0, 0, 0), 0, 0);

    // advance of another register than the access
    void'(add(sc_seta(5, 1, 9), 0, 0, 0));
    fetched            = entry(next_index, bundle(0, ls_mem(LD64, 3, 6, 1, 0, 1), 0, 0));
    fetched.advance[1] = '{valid: 1'b1, ar: 3'd5};
    void'(add_item(fetched, FAULT_NONE, 0));
    other = add(0, ls_mem(LD64, 3, 5, 0, 0, 0), 0, 0);

    // ring edges: exactly base + length wraps, base - 1 wraps, base does not
    void'(add(sc_seta(6, 2, 16), 0, 0, 0));
    void'(add(sc_seta(6, 3, 8), 0, 0, 0));
    void'(add(sc_seta(6, 0, 20), 0, 0, 0));
    edge_end  = add(0, ls_mem(LD64, 3, 6, 1, 0, 4), 0, 0);
    edge_base = add(0, ls_mem(LD64, 3, 6, 1, 0, -1), 0, 0);
    edge_top  = add(0, ls_mem(LD64, 3, 6, 0, 0, 0), 0, 0);
    edge_wrap = add(0, ls_mem(LD64, 3, 6, 0, 0, 1), 0, 0);
    edge_low  = add(0, ls_mem(LD64, 3, 6, 0, 0, -7), 0, 0);

    void'(add(sc_movi(5, 'h4321), 0, 0, 0));
    void'(add(sc_seta_reg(7, 0, 5), 0, 0, 0));
    from_sreg = add(0, ls_mem(ST64, 3, 7, 0, 0, 0), 0, 0);
    void'(add(sc_seta(0, 0, 'hFFFE), 0, 0, 0));
    wrap16 = add(0, ls_mem(ST64, 3, 0, 0, 0, 5), 0, 0);
    run();
    require_seen(offset);
    require_seen(post_imm);
    require_seen(post_step);
    require_seen(after);
    require_seen(ring_step);
    require_seen(ring_offset);
    require_seen(ring_back);
    require_seen(ring_after);
    require_seen(combined);
    require_seen(combined_after);
    require_seen(three);
    require_seen(three_after);
    require_seen(other);
    require_seen(edge_end);
    require_seen(edge_base);
    require_seen(edge_top);
    require_seen(edge_wrap);
    require_seen(edge_low);
    require_seen(from_sreg);
    require_seen(wrap16);
    expect_that(seen_dist[offset].ls.addr == 16'd96, "offset mode");
    expect_that(seen_dist[post_imm].ls.addr == 16'd100, "post-increment address");
    expect_that(seen_dist[post_step].ls.addr == 16'd105, "step address");
    expect_that(seen_dist[after].ls.addr == 16'd108, "pointer after increments");
    expect_that(seen_dist[ring_step].ls.addr == 16'd22, "ring step address");
    expect_that(seen_dist[ring_offset].ls.addr == 16'd18, "ring offset wraps down");
    expect_that(seen_dist[ring_back].ls.addr == 16'd21, "ring step wraps down");
    expect_that(seen_dist[ring_after].ls.addr == 16'd23, "ring post-increment wraps up");
    expect_that(seen_dist[combined].ls.addr == 16'd7, "loop-end bundle uses the old pointer");
    expect_that(seen_dist[combined_after].ls.addr == 16'd13, "summed steps wrap once");
    expect_that(seen_dist[three].ls.addr == 16'd1000, "old pointer with three advances");
    expect_that(seen_dist[three_after].ls.addr == 16'd992, "four steps summed");
    expect_that(seen_dist[other].ls.addr == 16'd9, "advance of another register");
    expect_that(seen_dist[edge_end].ls.addr == 16'd20, "ring edge address");
    expect_that(seen_dist[edge_base].ls.addr == 16'd16, "base plus length wraps to base");
    expect_that(seen_dist[edge_top].ls.addr == 16'd23, "below base wraps to the top");
    expect_that(seen_dist[edge_wrap].ls.addr == 16'd16, "offset onto base plus length");
    expect_that(seen_dist[edge_low].ls.addr == 16'd16, "offset onto base");
    expect_that(seen_dist[from_sreg].ls.addr == 16'h4321, "pointer from a scalar");
    expect_that(seen_dist[wrap16].ls.addr == 16'd3, "address modulo 2^16");
    end_test();
  endtask

  task automatic test_semaphores();
    int wait1;
    int post2;
    int wait2;
    int wait0;
    int post0;
    begin_test("semaphores");
    wait1 = add(sc_swait(1, 2), 0, 0, 0);
    post2 = add(sc_spost(2, 3), ls_mem(ST64, 1, 0, 0, 0, 0), 0, 0);
    wait2 = add(sc_swait(2, 3), 0, 0, 0);
    wait0 = add(sc_swait(0, 0), 0, 0, 0);
    post0 = add(sc_spost(3, 0), 0, 0, 0);
    at(10, EV_SEM_ADD, 1, 2);
    run();
    expect_issue(wait1, 11);
    expect_gap(wait1, post2, 1);
    expect_gap(post2, wait2, SEM_POST_DELAY + 1);
    expect_gap(wait2, wait0, 1);
    expect_gap(wait0, post0, 1);
    expect_that(take_count == 2, "semaphore takes");
    expect_that(post_count == 1, "semaphore posts");
    expect_that(stall_count[STALL_SEMAPHORE] == 8 + SEM_POST_DELAY, "semaphore stall count");
    end_test();
  endtask

  task automatic test_semaphore_order();
    int post;
    int wait_other;
    int wait_behind;
    int post_zero;
    int wait_after_zero;
    int post_again;
    int wait_zero;
    begin_test("semaphore_order");
    at(0, EV_SEM_ADD, 1, 4);
    at(0, EV_SEM_ADD, 2, 1);
    at(0, EV_SEM_ADD, 3, 1);
    post            = add(sc_spost(1, 2), 0, 0, 0);
    wait_other      = add(sc_swait(2, 1), 0, 0, 0);
    wait_behind     = add(sc_swait(1, 3), 0, 0, 0);
    post_zero       = add(sc_spost(3, 0), 0, 0, 0);
    wait_after_zero = add(sc_swait(3, 1), 0, 0, 0);
    post_again      = add(sc_spost(1, 1), 0, 0, 0);
    wait_zero       = add(sc_swait(1, 0), 0, 0, 0);
    run();
    expect_gap(post, wait_other, 1);
    expect_gap(post, wait_behind, SEM_POST_DELAY + 1);
    expect_gap(wait_behind, post_zero, 1);
    expect_gap(post_zero, wait_after_zero, 1);
    expect_gap(wait_after_zero, post_again, 1);
    expect_gap(post_again, wait_zero, 1);
    expect_that(stall_count[STALL_SEMAPHORE] == SEM_POST_DELAY - 1, "semaphore stall count");
    expect_that(take_count == 3, "semaphore takes");
    expect_that(post_count == 2, "semaphore posts");
    end_test();
  endtask

  task automatic test_withhold();
    int move;
    int store;
    begin_test("withhold");
    for (int when = 3; when <= 8; when++) at(when, EV_WITHHOLD);
    move  = add(0, ls_vmov(1, 2), 0, 0);
    store = add(0, ls_mem(ST64, 2, 0, 0, 0, 0), 0, 0);
    run();
    expect_issue(move, 3);
    expect_issue(store, 9);
    expect_that(stall_count[STALL_MEMORY] == 5, "memory stall count");
    end_test();
  endtask

  task automatic test_stall_priority();
    int first;
    int second;
    begin_test("stall_priority");
    for (int when = 4; when <= 12; when++) at(when, EV_WITHHOLD);
    at(20, EV_SEM_ADD, 0, 1);
    first  = add(0, ls_mem(LD64, 1, 0, 0, 0, 0), cop_vv(MUL, 3, 4, 4), 0);
    second = add(sc_swait(0, 1), ls_mem(LD64, 3, 0, 0, 0, 0), cop_vv(MUL, 5, 1, 1), 0);
    run();
    expect_issue(first, 3);
    expect_issue(second, 21);
    expect_that(stall_count[STALL_OPERAND] == 3, "operand stalls first");
    expect_that(stall_count[STALL_ORDER] == 1, "order stalls second");
    expect_that(stall_count[STALL_MEMORY] == 5, "memory stalls third");
    expect_that(stall_count[STALL_SEMAPHORE] == 8, "semaphore stalls last");
    end_test();
  endtask

  task automatic test_end();
    int busy;
    int stop;
    int dropped;
    begin_test("end_stops_issue");
    busy    = add(0, 0, cop_vv(MUL, 1, 2, 3), 0);
    stop    = add_end();
    dropped = add(32'hFFFF_FFFF, 0, 0, 0, FAULT_ILLEGAL);
    run();
    expect_gap(busy, stop, 1);
    expect_none(dropped);
    expect_that(fault_cycle < 0, "fault behind an issued END was taken");
    end_test();

    begin_test("end_not_live");
    void'(add(sc_end(), 0, 0, 0));
    void'(add(sc_movi(1, 1), 0, 0, 0));
    stop = add_end();
    run();
    expect_gap(0, stop, 2);
    end_test();
  endtask

  task automatic test_fault_order();
    int load;
    int reader;
    int bad;
    begin_test("fault_after_older");
    load   = add(0, ls_mem(LD64, 1, 0, 0, 0, 0), 0, 0);
    reader = add(0, 0, cop_vv(ADD, 2, 1, 1), 0);
    bad    = add(0, 0, 0, 32'h0000_0001, FAULT_ILLEGAL);
    void'(add(sc_movi(1, 1), 0, 0, 0));
    run();
    expect_gap(load, reader, LAT_LS);
    expect_that(fault_cycle == issue_cycle[reader] + 1, "fault before the older bundle issued");
    expect_that(fault_pc_seen == bad, "fault pc");
    expect_none(bad + 1);
    end_test();
  endtask

  // Each fetch tag runs on a legal bundle and again with bit 0 of the scalar
  // slot set, which is illegal. Only fetch end outranks the illegal encoding.
  task automatic test_fetch_faults();
    fault_e       causes   [3] = '{FAULT_LOOP_DEPTH, FAULT_LOOP_NEST, FAULT_FETCH_END};
    fault_e       expected;
    fetch_entry_t fetched;
    for (int illegal = 0; illegal < 2; illegal++) begin
      foreach (causes[position]) begin
        begin_test({"fetch_fault_", causes[position].name(), (illegal != 0) ? "_illegal" : ""});
        void'(add(sc_movi(1, 1), 0, 0, 0));
        fetched       = entry(next_index + 5, bundle(sc_loop(20, 3, 0, 0), 0, 0, 0));
        fetched.fault = causes[position];
        expected      = causes[position];
        if (causes[position] == FAULT_FETCH_END) begin
          fetched.bundle = '0;
          fetched.pc     = '0;
        end
        if (illegal != 0) begin
          fetched.bundle.sc[0] = 1'b1;
          if (causes[position] != FAULT_FETCH_END) expected = FAULT_ILLEGAL;
        end
        void'(add_item(fetched, expected, 0));
        run();
        expect_that(fault_cause_seen == expected, "fault cause");
        expect_that(fault_pc_seen == int'(fetched.pc), "fault pc");
        end_test();
      end
    end
  endtask

  // A fetch past the last bundle wraps to pc 0 and is not a bundle of the
  // program memory, so a breakpoint at 0 must not see it.
  task automatic test_fetch_end_head();
    int           first;
    fetch_entry_t fetched;
    begin_test("fetch_end_head");
    first         = add(sc_movi(1, 1), 0, 0, 0);
    fetched       = entry(0, '0);
    fetched.fault = FAULT_FETCH_END;
    void'(add_item(fetched, FAULT_FETCH_END, 0));
    run();
    expect_that(issue_cycle.exists(first), "bundle at pc 0 issued");
    expect_that(unfetched_heads == 1, "fetch-end head read as a program memory bundle");
    expect_that(fault_cause_seen == FAULT_FETCH_END, "fault cause");
    expect_that(fault_pc_seen == 0, "fault pc");
    end_test();
  endtask

  task automatic test_flush();
    int           red;
    int           stalled;
    int           behind;
    int           reader;
    fetch_entry_t fetched;
    begin_test("flush_discards_stages");
    red     = add(0, 0, 0, cop_v(RED, 1, 2));
    stalled = add(0, 0, cop_v(MOV, 3, 1), 0);
    behind  = add(0, 0, cop_v(MOV, 4, 5), 0);
    at(8, EV_DISABLE);
    at(9, EV_FLUSH);
    fetched = entry(40, bundle(0, 0, cop_v(MOV, 6, 1), 0));
    reader  = add_item(fetched, FAULT_NONE, 1);
    at(11, EV_PUSH_SECOND);
    run();
    expect_none(stalled);
    expect_none(behind);
    expect_gap(red, reader, LAT_PERM_RED);
    end_test();

    begin_test("flush_after_fault");
    red = add(0, 0, 0, cop_v(RED, 1, 2));
    void'(add(0, 0, cop_v(RCP, 3, 4), 0, FAULT_ILLEGAL));
    at(7, EV_FLUSH);
    reader = add_item(entry(50, bundle(0, 0, cop_v(MOV, 6, 1), 0)), FAULT_NONE, 1);
    void'(add_item(entry(51, bundle(sc_end(), 0, 0, 0)), FAULT_NONE, 1));
    second_q[1].fetched.end_live = 1'b1;
    at(8, EV_PUSH_SECOND);
    run();
    expect_that(fault_pc_seen == 1, "fault pc");
    expect_gap(red, reader, LAT_PERM_RED);
    end_test();
  endtask

  task automatic test_start_clears();
    int splat;
    int load;
    begin_test("start_clears_state");
    void'(add(sc_movi(1, 77), 0, 0, 0));
    void'(add(sc_seta(1, 0, 300), 0, 0, 0));
    void'(add(sc_seta(1, 3, 20), 0, 0, 0));
    void'(add_end());
    at(12, EV_FLUSH);
    at(13, EV_START);
    splat = add_item(entry(0, bundle(0, ls_splat(2, 1, 1), 0, 0)), FAULT_NONE, 1);
    load  = add_item(entry(1, bundle(0, ls_mem(LD64, 2, 1, 1, 0, 4), 0, 0)), FAULT_NONE, 1);
    void'(add_item(entry(2, bundle(0, ls_mem(LD64, 3, 1, 0, 0, 0), 0, 0)), FAULT_NONE, 1));
    at(15, EV_PUSH_SECOND);
    run();
    require_seen(splat);
    require_seen(load);
    require_seen(load + 1);
    expect_that(seen_dist[splat].ls.splat == 64'd0, "scalars cleared");
    expect_that(seen_dist[load].ls.addr == 16'd0, "address register cleared");
    expect_that(seen_dist[load+1].ls.addr == 16'd4, "ring cleared");
    end_test();
  endtask

  task automatic test_start_clears_offset();
    int load;
    begin_test("start_clears_lane_offset");
    void'(add(sc_lofs(5), 0, 0, 0));
    void'(add_end());
    at(12, EV_FLUSH);
    at(13, EV_START);
    load = add_item(entry(0, bundle(0, ls_mem(LD64, 2, 1, 0, 1, 0), 0, 0)), FAULT_NONE, 1);
    void'(add_item(entry(1, bundle(0, ls_mem(LD64, 3, 1, 0, 0, 0), 0, 0)), FAULT_NONE, 1));
    at(15, EV_PUSH_SECOND);
    run();
    require_seen(load);
    expect_that(!seen_dist[load].ls.lofs_fwd, "lane offset forwarded after start");
    expect_gap(load, load + 1, 1);
    end_test();
  endtask

  task automatic test_loop_count();
    fetch_entry_t fetched;
    begin_test("register_loop_count");
    void'(add(sc_movi(3, 'h2345), 0, 0, 0));
    void'(add(sc_movhi(3, 1), 0, 0, 0));
    fetched                 = entry(next_index, bundle(sc_loop_reg(9, 3, 1, 2), 0, 0, 0));
    fetched.loop_count_wait = 1'b1;
    void'(add_item(fetched, FAULT_NONE, 0));
    fetched = entry(next_index, bundle(sc_loop(9, 5, 0, 0), 0, 0, 0));
    void'(add_item(fetched, FAULT_NONE, 0));
    run();
    expect_that(count_seen == 1, "register count sent");
    end_test();
  endtask

  task automatic test_enable();
    begin_test("enable_and_gaps", 7);
    p_disable = 40;
    p_gap     = 30;
    void'(add(0, ls_mem(LD64, 1, 0, 0, 0, 0), 0, 0));
    void'(add(0, 0, cop_vv(MUL, 2, 1, 1), cop_v(RCP, 3, 1)));
    void'(add(0, ls_mem(ST64, 2, 0, 1, 0, 1), 0, cop_v(MOV, 4, 3)));
    void'(add(0, ls_vmov(5, 4), cop_vv(ADD, 6, 2, 3), 0));
    void'(add_end());
    run(600);
    end_test();
  endtask

  // ===========================================================================
  // Legality
  // ===========================================================================

  int lanes_log2;

  task automatic check_bundle(string name, logic [31:0] sc, logic [31:0] ls, logic [31:0] c0,
                              logic [31:0] c1, bit illegal, advance_t advance = '0);
    fetch_entry_t fetched;
    int           index;
    begin_test({illegal ? "illegal_" : "legal_", name});
    void'(add(sc_movi(1, 1), 0, 0, 0));
    fetched            = entry(next_index, bundle(sc, ls, c0, c1));
    fetched.advance[1] = advance;
    index              = add_item(fetched, illegal ? FAULT_ILLEGAL : FAULT_NONE, 0);
    void'(add(sc_movi(2, 2), 0, 0, 0));
    run();
    if (illegal) begin
      expect_that(fault_cause_seen == FAULT_ILLEGAL && fault_pc_seen == index, "no illegal fault");
      expect_none(index + 1);
    end else begin
      expect_gap(index, index + 1, 1);
      expect_that(fault_cycle < 0, "legal bundle faulted");
    end
    end_test();
  endtask

  task automatic test_legality();
    cop_fields_t fields;
    lanes_log2 = $clog2(LANES);

    // scalar and control slot
    check_bundle("sc_nop_bits", 32'h0000_0001, 0, 0, 0, 1);
    check_bundle("sc_opcode_0b", {5'h0B, 27'b0}, 0, 0, 0, 1);
    check_bundle("sc_opcode_1f", {5'h1F, 27'b0}, 0, 0, 0, 1);
    check_bundle("alu_func_c", sc_alu(1, 2, 3, 'hC), 0, 0, 0, 1);
    check_bundle("alu_unused", sc_alu(1, 2, 3, 0) | (1 << 4), 0, 0, 0, 1);
    check_bundle("movi_unused", sc_movi(1, 0) | (1 << 16), 0, 0, 0, 1);
    check_bundle("addi_unused", sc_addi(1, 2, 0) | (1 << 15), 0, 0, 0, 1);
    check_bundle("movhi_unused", sc_movhi(1, 0) | (1 << 22), 0, 0, 0, 1);
    check_bundle("seta_bit20", sc_seta(1, 0, 0) | (1 << 20), 0, 0, 0, 1);
    check_bundle("seta_reg_imm", sc_seta_reg(1, 0, 2) | 1, 0, 0, 0, 1);
    check_bundle("seta_imm_rs", sc_seta(1, 0, 0) | (1 << 16), 0, 0, 0, 1);
    check_bundle("lofs_ar", sc_lofs(1) | (1 << 24), 0, 0, 0, 1);
    check_bundle("lofs_field", sc_lofs(1) | (1 << 22), 0, 0, 0, 1);
    check_bundle("lofs_reg_imm", sc_lofs_reg(2) | 1, 0, 0, 0, 1);
    check_bundle("loop_bit0", sc_loop(10, 3, 0, 0) | 1, 0, 0, 0, 1);
    check_bundle("loop_reg_high", sc_loop_reg(10, 3, 0, 0) | (1 << 9), 0, 0, 0, 1);
    check_bundle("loop_ar_without_aren", sc_loop(10, 3, 0, 5), 0, 0, 0, 1);
    check_bundle("swait_unused", sc_swait(1, 1) | (1 << 8), 0, 0, 0, 1);
    check_bundle("spost_unused", sc_spost(1, 1) | (1 << 24), 0, 0, 0, 1);
    check_bundle("end_unused", sc_end() | 1, 0, 0, 0, 1);

    // load-store slot
    check_bundle("ls_nop_bits", 0, 32'h0000_0100, 0, 0, 1);
    check_bundle("ls_opcode_08", 0, {5'h08, 27'b0}, 0, 0, 1);
    check_bundle("ls_bit15", 0, ls_mem(LD64, 1, 0, 0, 0, 0) | (1 << 15), 0, 0, 1);
    check_bundle("ls_mode3", 0, ls_mem(LD64, 1, 0, 3, 0, 0), 0, 0, 1);
    check_bundle("ls_step_imm", 0, ls_mem(ST64, 1, 0, 2, 0, 4), 0, 0, 1);
    check_bundle("vmov_unused", 0, ls_vmov(1, 2) | (1 << 10), 0, 0, 1);
    check_bundle("splat_unused", 0, ls_splat(1, 2, 3) | (1 << 8), 0, 0, 1);
    check_bundle("lofsv_vd", 0, ls_lofsv(3) | (1 << 22), 0, 0, 1);

    // compute slots
    check_bundle("cop_nop_bits", 0, 0, 32'h0000_0001, 0, 1);
    check_bundle("cop_opcode_06", 0, 0, {5'h06, 27'b0}, 0, 1);
    check_bundle("cop_opcode_0d", 0, 0, 0, {5'h0D, 27'b0}, 1);
    check_bundle("cop_opcode_13", 0, 0, 0, {5'h13, 27'b0}, 1);
    check_bundle("rcp_in_slot0", 0, 0, cop_v(RCP, 1, 2), 0, 1);
    check_bundle("bcast_in_slot0", 0, 0, cop_encode('{op: BCAST, dst: 1, default: 0}), 0, 1);
    check_bundle("mov_fmt1", 0, 0, cop_v(MOV, 1, 2, 1), 0, 1);
    check_bundle("q2f32_fmt1", 0, 0, 0, cop_v(Q2F32, 1, 2, 1), 1);
    check_bundle("q2f16_fmt0", 0, 0, 0, cop_v(Q2F16, 1, 2, 0), 1);
    check_bundle("bcast_fmt1", 0, 0, 0, cop_v(BCAST, 1, 2, 1), 1);
    check_bundle("bfly_fmt1", 0, 0, 0, cop_v(BFLY, 1, 2, 1), 1);
    check_bundle("mul_acc_en", 0, 0, cop_vv(MUL, 1, 2, 3) | (1 << 8), 0, 1);
    check_bundle("mac_acc_without_en", 0, 0, cop_mac(0, 1, 0, 2, 3, 0, 2), 0, 1);
    check_bundle("mov_c", 0, 0, cop_vv(MOV, 1, 2, 3), 0, 1);
    check_bundle("mov_neg", 0, 0, cop_v(MOV, 1, 2) | (1 << 3), 0, 1);
    check_bundle("rcp_sub", 0, 0, 0, cop_v(RCP, 1, 2) | 1, 1);
    check_bundle("q2f32_sub_high", 0, 0, 0, cop_v(Q2F32, 1, 2) | 2, 1);
    check_bundle("bcast_c4", 0, 0, 0, cop_encode('{op: BCAST, dst: 1, c: 16, default: 0}), 1);
    check_bundle("bfly_sub_range", 0, 0, 0, cop_encode(
                 '{op: BFLY, dst: 1, a: 2, sub: lanes_log2, default: 0}), 1);
    check_bundle("red_c", 0, 0, 0, cop_vv(RED, 1, 2, 3), 1);
    check_bundle("dacc_high", 0, 0, cop_encode('{op: MUL, dacc: 1, dst: 4, default: 0}), 0, 1);
    check_bundle("aacc_high", 0, 0, cop_encode('{op: MUL, aacc: 1, a: 8, default: 0}), 0, 1);

    // bundle rules
    check_bundle("dst_ls_c0", 0, ls_mem(LD64, 3, 0, 0, 0, 0), cop_vv(MUL, 3, 1, 2), 0, 1);
    check_bundle("dst_c0_c1", 0, 0, cop_vv(MUL, 4, 1, 2), cop_vv(ADD, 4, 1, 2), 1);
    check_bundle("dst_ls_c1", 0, ls_vmov(5, 1), 0, cop_v(RCP, 5, 2), 1);
    check_bundle("dst_splat_c1", 0, ls_splat(6, 1, 2), 0, cop_v(RED, 6, 2), 1);
    check_bundle("lofs_lofsv", sc_lofs(1), ls_lofsv(2), 0, 0, 1);
    check_bundle("seta_load", sc_seta(2, 1, 4), ls_mem(LD32, 1, 2, 0, 0, 0), 0, 0, 1);
    check_bundle("seta_advance", sc_seta(3, 0, 4), 0, 0, 0, 1, '{valid: 1'b1, ar: 3'd3});

    // legal neighbours of the rules above
    check_bundle("bfly_sub_max", 0, 0, 0, cop_encode(
                 '{op: BFLY, dst: 1, a: 2, sub: lanes_log2 - 1, default: 0}), 0);
    check_bundle("acc_same_index", 0, 0, cop_mac(1, 1, 0, 2, 3, 1, 1), cop_mac(1, 1, 1, 1, 3, 0, 0),
                 0);
    check_bundle("acc_and_vreg", 0, ls_mem(LD64, 3, 0, 0, 0, 0), cop_encode(
                 '{op: MUL, dacc: 1, dst: 3, a: 1, c: 2, default: 0}), 0, 0);
    check_bundle("store_and_dst", 0, ls_mem(ST64, 3, 0, 1, 1, 2), cop_vv(MUL, 3, 3, 3), 0, 0);
    check_bundle("seta_other", sc_seta(1, 2, 4), ls_mem(LD64, 1, 2, 1, 0, 1), 0, 0, 0,
                 '{valid: 1'b1, ar: 3'd3});
    check_bundle("seta_advance_invalid", sc_seta(3, 0, 4), 0, 0, 0, 0, '{valid: 1'b0, ar: 3'd3});
    check_bundle("loop_reg", sc_loop_reg(10, 3, 1, 7), 0, 0, 0, 0);
    check_bundle("bcast_lane15", 0, 0, 0, cop_encode(
                 '{op: BCAST, dst: 1, a: 2, c: 15, default: 0}), 0);
    check_bundle("all_modifiers", 0, 0, cop_encode(
                 '{
                   op: MAC,
                   fmt: 1,
                   dst: 1,
                   a: 2,
                   c: 3,
                   acc_en: 1,
                   acc: 3,
                   conj_a: 1,
                   conj_c: 1,
                   neg: 1,
                   default: 0
                 }
                 ), 0, 0);
    check_bundle("full_bundle", sc_alu(1, 2, 3, 'hB), ls_mem(ST32, 7, 7, 1, 1, -1), cop_vv(
                 SUB, 8, 9, 10), cop_v(F2Q, 11, 12, 1), 0);
  endtask

  // ===========================================================================
  // Random programs
  // ===========================================================================

  function automatic logic [31:0] random_scalar(output bit lofs, output bit seta,
                                                output int seta_ar, output bit count_wait);
    int choice;
    lofs       = 0;
    seta       = 0;
    seta_ar    = 0;
    count_wait = 0;
    choice     = rand_below(20);
    case (choice)
      0, 1, 2, 3, 4, 5: return 0;
      6: return sc_alu(rand_below(16), rand_below(16), rand_below(16), rand_below(12));
      7: return sc_addi(rand_below(16), rand_below(16), rand_below(1 << 15));
      8: return sc_movi(rand_below(16), rand_below(1 << 16));
      9: return sc_movhi(rand_below(16), rand_below(1 << 16));
      10, 11: begin
        seta    = 1;
        seta_ar = rand_below(AREG_N);
        if (chance(30)) return sc_seta_reg(seta_ar, rand_below(4), rand_below(16));
        return sc_seta(seta_ar, rand_below(4), rand_below(40) - 8);
      end
      12: begin
        lofs = 1;
        return chance(50) ? sc_lofs(rand_below(1 << 16)) : sc_lofs_reg(rand_below(16));
      end
      13: return sc_swait(rand_below(SEM_N), rand_below(3));
      14: return sc_spost(rand_below(SEM_N), rand_below(4));
      15: return sc_loop(rand_below(2048), rand_below(1024), 1, rand_below(AREG_N));
      16: begin
        count_wait = 1;
        return sc_loop_reg(rand_below(2048), rand_below(16), 0, 0);
      end
      default: return sc_movi(rand_below(16), rand_below(1 << 16));
    endcase
  endfunction

  function automatic logic [31:0] random_ls(bit lofs_taken, output int ar, output bit mem,
                                            output int dst);
    int op;
    int mode;
    ar  = rand_below(AREG_N);
    mem = 0;
    dst = -1;
    op  = rand_below(10);
    case (op)
      0, 1, 2: return 0;
      3, 4, 5, 6: begin
        op   = 1 + rand_below(4);
        mode = rand_below(3);
        mem  = 1;
        if (op <= 2) dst = rand_below(8);
        return ls_mem(
          op,
          dst >= 0 ? dst : rand_below(
            8
          ),
          ar,
          mode,
          rand_below(
            2
          ),
          mode == 2 ? 0 : chance(
            80
          ) ? rand_below(
            17
          ) - 8 : rand_below(
            1 << 15)
        );
      end
      7: begin
        dst = rand_below(8);
        return ls_vmov(dst, rand_below(8));
      end
      8: begin
        dst = rand_below(8);
        return ls_splat(dst, rand_below(16), rand_below(16));
      end
      default: return lofs_taken ? 0 : ls_lofsv(rand_below(8));
    endcase
  endfunction

  function automatic logic [31:0] random_cop(int slot, output int dst);
    cop_fields_t fields;
    int          choice;
    dst    = -1;
    fields = cop_none();
    choice = rand_below(slot == 0 ? 8 : 16);
    if (choice < 3) return 0;
    fields.a = rand_below(8);
    if (chance(25)) begin
      fields.aacc = 1;
      fields.a    = rand_below(ACC_N);
    end
    fields.dst = rand_below(8);
    if (chance(25)) begin
      fields.dacc = 1;
      fields.dst  = rand_below(ACC_N);
    end else begin
      dst = fields.dst;
    end
    case (choice)
      3, 4, 5, 6: begin
        fields.op     = MUL + rand_below(4);
        fields.fmt    = rand_below(2);
        fields.c      = rand_below(8);
        fields.conj_a = rand_below(2);
        fields.conj_c = rand_below(2);
        fields.neg    = rand_below(2);
        if (fields.op == MAC && chance(70)) begin
          fields.acc_en = 1;
          fields.acc    = rand_below(ACC_N);
        end
      end
      7: fields.op = MOV;
      8: begin
        fields.op  = RCP + rand_below(2);
        fields.fmt = rand_below(2);
      end
      9: begin
        fields.op  = Q2F32;
        fields.sub = rand_below(2);
      end
      10: begin
        fields.op  = Q2F16;
        fields.fmt = 1;
      end
      11: begin
        fields.op  = F2Q;
        fields.fmt = rand_below(2);
      end
      12: begin
        fields.op  = BCAST;
        fields.sub = rand_below(2);
        fields.c   = rand_below(16);
      end
      13: begin
        fields.op  = BFLY;
        fields.sub = rand_below(lanes_log2);
      end
      default: begin
        fields.op  = RED;
        fields.fmt = rand_below(2);
      end
    endcase
    return cop_encode(fields);
  endfunction

  function automatic fetch_entry_t random_entry(int pc);
    fetch_entry_t fetched;
    forever begin
      logic [31:0] sc;
      logic [31:0] ls;
      logic [31:0] c0;
      logic [31:0] c1;
      bit          lofs;
      bit          seta;
      int          seta_ar;
      bit          count_wait;
      int          ar;
      bit          mem;
      int          ls_dst;
      int          c0_dst;
      int          c1_dst;
      bit          clash;
      sc                      = random_scalar(lofs, seta, seta_ar, count_wait);
      ls                      = random_ls(lofs, ar, mem, ls_dst);
      c0                      = random_cop(0, c0_dst);
      c1                      = random_cop(1, c1_dst);
      fetched                 = entry(pc, bundle(sc, ls, c0, c1));
      fetched.loop_count_wait = count_wait;
      for (int level = 0; level < LOOP_LEVELS; level++) begin
        if (chance(12)) fetched.advance[level] = '{valid: 1'b1, ar: 3'(rand_below(AREG_N))};
      end
      clash = (ls_dst >= 0 && (ls_dst == c0_dst || ls_dst == c1_dst))
           || (c0_dst >= 0 && c0_dst == c1_dst)
           || (seta && mem && seta_ar == ar);
      for (int level = 0; level < LOOP_LEVELS; level++) begin
        if (seta && fetched.advance[level].valid && int'(fetched.advance[level].ar) == seta_ar) begin
          clash = 1;
        end
      end
      if (!clash) break;
    end
    return fetched;
  endfunction

  task automatic test_random(int seed, int bundles);
    fetch_entry_t fetched;
    begin_test($sformatf("random_%0d", seed), seed);
    p_gap      = rand_below(40);
    p_disable  = rand_below(20);
    p_withhold = rand_below(15);
    p_sem_add  = 10 + rand_below(20);
    for (int index = 0; index < bundles; index++) begin
      void'(add_item(random_entry(index), FAULT_NONE, 0));
    end
    if (seed % 3 == 0) begin
      // end on an illegal bundle rather than END
      void'(add(0, 0, cop_v(RCP, 1, 2), 0, FAULT_ILLEGAL));
    end else begin
      void'(add_end());
    end
    run(bundles * 40);
    $display("  issued %0d, stalls operand %0d order %0d memory %0d semaphore %0d empty %0d",
             issue_cycle.num(), stall_count[STALL_OPERAND], stall_count[STALL_ORDER],
             stall_count[STALL_MEMORY], stall_count[STALL_SEMAPHORE], stall_count[STALL_EMPTY]);
    $display("  ring cases: plain %0d, down %0d, up %0d, inside %0d, edge %0d", ring_cases[0],
             ring_cases[1], ring_cases[2], ring_cases[3], ring_cases[4]);
    end_test();
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    cycle      = 0;
    running    = 0;
    trace      = $test$plusargs("trace");
    passed     = 0;
    failed     = 0;
    lanes_log2 = $clog2(LANES);
    $display("issue unit testbench, LANES = %0d", LANES);

    test_back_to_back();
    test_raw_forwarding();
    test_slot1_latencies();
    test_accumulators();
    test_write_order();
    test_slot1_path();
    test_lane_offset();
    test_scalar_unit();
    test_address_gen();
    test_semaphores();
    test_semaphore_order();
    test_withhold();
    test_stall_priority();
    test_end();
    test_fault_order();
    test_fetch_faults();
    test_fetch_end_head();
    test_flush();
    test_start_clears();
    test_start_clears_offset();
    test_loop_count();
    test_enable();
    test_legality();
    for (int seed = 1; seed <= 20; seed++) test_random(seed, 400);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
