// =============================================================================
// ils_fetch_tb.sv : Fetch and code memory unit testbench
// =============================================================================

module ils_fetch_tb;

  import ils_pkg::*;
  import ils_fetch_tb_pkg::*;

  parameter int unsigned AXI_DATA_W = 512;
  localparam int unsigned BEAT_BUNDLES = AXI_DATA_W / BUNDLE_W;
  localparam int unsigned BEATS = PMEM_DEPTH / BEAT_BUNDLES;

  // consumer behaviour
  localparam int unsigned ISSUE_DELAY = 2;
  localparam int unsigned QUIET_CYCLES = 30;
  localparam int unsigned WATCHDOG = 400;

  // fetch budgets seen at the queue head
  localparam int unsigned START_LATENCY = 3;
  localparam int unsigned SKIP_GAP = 2;
  localparam int unsigned COUNT_LATENCY = 3;

  typedef enum int unsigned {
    STALL_NEVER  = 0,
    STALL_RANDOM = 1,
    STALL_BURSTS = 2
  } stall_mode_e;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic                            debug_fetch_start;
  logic         [        PC_W-1:0] debug_fetch_start_pc;
  logic                            debug_fetch_flush;
  logic                            debug_host_pmem_en;
  logic                            fetch_pmem_req_f1;
  logic         [        PC_W-1:0] fetch_pmem_addr_f1;
  bundle_t                         pmem_fetch_bundle_f2;
  logic                            fetch_decode_valid;
  fetch_entry_t                    fetch_decode_entry;
  logic                            decode_fetch_ready;
  loop_count_t                     issue_fetch_count;
  logic                            slave_pmem_req;
  logic                            slave_pmem_we;
  logic         [        PC_W-1:0] slave_pmem_addr;
  logic         [BEAT_BUNDLES-1:0] slave_pmem_bundle_en;
  logic         [  AXI_DATA_W-1:0] slave_pmem_wdata;
  logic         [  AXI_DATA_W-1:0] pmem_slave_rdata;

  ils_pmem #(
    .AXI_DATA_W(AXI_DATA_W)
  ) u_pmem (
    .clk                 (clk),
    .rst_n               (rst_n),
    .fetch_pmem_req_f1   (fetch_pmem_req_f1),
    .fetch_pmem_addr_f1  (fetch_pmem_addr_f1),
    .pmem_fetch_bundle_f2(pmem_fetch_bundle_f2),
    .debug_host_pmem_en  (debug_host_pmem_en),
    .slave_pmem_req      (slave_pmem_req),
    .slave_pmem_we       (slave_pmem_we),
    .slave_pmem_addr     (slave_pmem_addr),
    .slave_pmem_bundle_en(slave_pmem_bundle_en),
    .slave_pmem_wdata    (slave_pmem_wdata),
    .pmem_slave_rdata    (pmem_slave_rdata)
  );

  ils_fetch u_fetch (
    .clk                 (clk),
    .rst_n               (rst_n),
    .debug_fetch_start   (debug_fetch_start),
    .debug_fetch_start_pc(debug_fetch_start_pc),
    .debug_fetch_flush   (debug_fetch_flush),
    .fetch_pmem_req_f1   (fetch_pmem_req_f1),
    .fetch_pmem_addr_f1  (fetch_pmem_addr_f1),
    .pmem_fetch_bundle_f2(pmem_fetch_bundle_f2),
    .fetch_decode_valid  (fetch_decode_valid),
    .fetch_decode_entry  (fetch_decode_entry),
    .decode_fetch_ready  (decode_fetch_ready),
    .issue_fetch_count   (issue_fetch_count)
  );

  // ===========================================================================
  // Results
  // ===========================================================================

  int unsigned passed;
  int unsigned failed;
  int unsigned cycle;
  int unsigned checked;
  string       failure;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // entry kinds seen, printed with the summary
  int unsigned seen_advance    [LOOP_LEVELS];
  int unsigned seen_fault      [          5];
  int unsigned seen_wait;
  int unsigned seen_skip;
  int unsigned seen_end_live;
  int unsigned seen_end_branch;

  function automatic void note_entry(fetch_entry_t entry);
    for (int unsigned level = 0; level < LOOP_LEVELS; level++) begin
      seen_advance[level] += int'(entry.advance[level].valid);
    end
    seen_fault[entry.fault]++;
    seen_wait += int'(entry.loop_count_wait);
    seen_skip += int'(immediate_skip(entry));
    seen_end_live += int'(entry.end_live);
    seen_end_branch += int'(sop_e'(entry.bundle.sc[31:27]) == S_END && !entry.end_live);
  endfunction

  function automatic void note_failure(string text);
    if (failure == "") begin
      failure = text;
    end
  endfunction

  function automatic void report(string name);
    if (failure == "") begin
      passed++;
      $display("PASS %s (%0d entries)", name, checked);
    end else begin
      failed++;
      $display("FAIL %s: %s", name, failure);
    end
    failure = "";
    checked = 0;
  endfunction

  // ===========================================================================
  // Host port
  // ===========================================================================

  task automatic host_idle();
    slave_pmem_req       = 1'b0;
    slave_pmem_we        = 1'b0;
    slave_pmem_addr      = '0;
    slave_pmem_bundle_en = '0;
    slave_pmem_wdata     = '0;
  endtask

  function automatic logic [AXI_DATA_W-1:0] beat_data(ils_fetch_program code, int unsigned beat);
    logic [AXI_DATA_W-1:0] data;
    for (int unsigned slot = 0; slot < BEAT_BUNDLES; slot++) begin
      data[slot*BUNDLE_W+:BUNDLE_W] = code.image[beat*BEAT_BUNDLES+slot];
    end
    return data;
  endfunction

  // Writes the whole image, one beat per cycle.
  task automatic load_program(ils_fetch_program code);
    for (int unsigned beat = 0; beat < BEATS; beat++) begin
      @(negedge clk);
      slave_pmem_req       = 1'b1;
      slave_pmem_we        = 1'b1;
      slave_pmem_addr      = PC_W'(beat * BEAT_BUNDLES);
      slave_pmem_bundle_en = '1;
      slave_pmem_wdata     = beat_data(code, beat);
    end
    @(negedge clk);
    host_idle();
  endtask

  // Reads every beat back. Read data follows the request by two cycles, so
  // two reads are under way while the data of a third is checked.
  task automatic check_program(ils_fetch_program code);
    for (int unsigned beat = 0; beat < BEATS + 2; beat++) begin
      @(negedge clk);
      if (beat > 1 && pmem_slave_rdata !== beat_data(code, beat - 2)) begin
        note_failure($sformatf("host read of beat %0d differs", beat - 2));
      end
      if (beat < BEATS) begin
        slave_pmem_req       = 1'b1;
        slave_pmem_we        = 1'b0;
        slave_pmem_addr      = PC_W'(beat * BEAT_BUNDLES);
        slave_pmem_bundle_en = '1;
      end else begin
        host_idle();
      end
    end
  endtask

  // Partial beats write only their enabled bundles, reads of unenabled
  // bundles return zero, a beat presented in the last cycle of host access is
  // still served and a beat presented after it is ignored.
  task automatic test_host_port();
    ils_fetch_program                    code = new("host_port", 0);
    logic             [BEAT_BUNDLES-1:0] enable;
    logic             [BEAT_BUNDLES-1:0] read_enable;
    logic             [  AXI_DATA_W-1:0] data;
    logic             [  AXI_DATA_W-1:0] expect_data;
    int unsigned                         beat;
    int unsigned                         late_beat;

    load_program(code);
    check_program(code);

    for (int unsigned trial = 0; trial < 64; trial++) begin
      beat   = $urandom_range(BEATS - 1, 0);
      enable = BEAT_BUNDLES'($urandom);
      for (int unsigned slot = 0; slot < BEAT_BUNDLES; slot++) begin
        data[slot*BUNDLE_W+:BUNDLE_W] = random_bundle();
        if (enable[slot]) begin
          code.image[beat*BEAT_BUNDLES+slot] = data[slot*BUNDLE_W+:BUNDLE_W];
        end
      end
      if (enable == '0) begin
        continue;
      end
      @(negedge clk);
      slave_pmem_req       = 1'b1;
      slave_pmem_we        = 1'b1;
      slave_pmem_addr      = PC_W'(beat * BEAT_BUNDLES);
      slave_pmem_bundle_en = enable;
      slave_pmem_wdata     = data;
      read_enable          = (&enable) ? enable : ~enable;
      @(negedge clk);
      slave_pmem_we        = 1'b0;
      slave_pmem_bundle_en = read_enable;
      @(negedge clk);
      host_idle();
      @(negedge clk);
      expect_data = beat_data(code, beat);
      for (int unsigned slot = 0; slot < BEAT_BUNDLES; slot++) begin
        if (!read_enable[slot]) begin
          expect_data[slot*BUNDLE_W+:BUNDLE_W] = '0;
        end
      end
      if (pmem_slave_rdata !== expect_data) begin
        note_failure($sformatf("partial beat %0d enable %b read back wrong", beat, enable));
      end
    end
    check_program(code);

    // last beats of a host burst meet the end of host access
    beat      = $urandom_range(BEATS - 1, 0);
    late_beat = (beat + $urandom_range(BEATS - 1, 1)) % BEATS;
    for (int unsigned slot = 0; slot < BEAT_BUNDLES; slot++) begin
      code.image[beat*BEAT_BUNDLES+slot] = random_bundle();
      data[slot*BUNDLE_W+:BUNDLE_W]      = ~code.image[late_beat*BEAT_BUNDLES+slot];
    end
    @(negedge clk);
    slave_pmem_req       = 1'b1;
    slave_pmem_we        = 1'b1;
    slave_pmem_addr      = PC_W'(beat * BEAT_BUNDLES);
    slave_pmem_bundle_en = '1;
    slave_pmem_wdata     = beat_data(code, beat);
    @(negedge clk);
    debug_host_pmem_en = 1'b0;
    slave_pmem_addr    = PC_W'(late_beat * BEAT_BUNDLES);
    slave_pmem_wdata   = data;
    @(negedge clk);
    slave_pmem_we   = 1'b0;
    slave_pmem_addr = PC_W'(beat * BEAT_BUNDLES);
    @(negedge clk);
    host_idle();
    @(negedge clk);
    if (pmem_slave_rdata !== '0) begin
      note_failure("read presented after host access turned off returned data");
    end
    debug_host_pmem_en = 1'b1;
    @(negedge clk);
    check_program(code);
    report("host_port");
  endtask

  // ===========================================================================
  // Program run
  // ===========================================================================

  ils_fetch_model model;

  function automatic bit immediate_skip(fetch_entry_t entry);
    s_loop_t setup;
    setup = s_loop_t'(entry.bundle.sc);
    return entry.fault == FAULT_NONE
        && setup.op == S_LOOP
        && !setup.count_sreg
        && setup.count == '0;
  endfunction

  function automatic bit consumer_ready(stall_mode_e mode, ref int unsigned hold);
    if (mode == STALL_NEVER) begin
      return 1'b1;
    end
    if (hold > 0) begin
      hold--;
      return 1'b0;
    end
    if (mode == STALL_BURSTS && $urandom_range(99, 0) < 3) begin
      hold = $urandom_range(60, 10);
      return 1'b0;
    end
    return $urandom_range(99, 0) < 60;
  endfunction

  // Runs one code against the model. With flush_after above zero, fetch
  // is flushed after that many entries.
  task automatic run_program(ils_fetch_program code, stall_mode_e mode,
                             int unsigned flush_after = 0, bit load = 1'b1);
    int unsigned                     index;
    int unsigned                     start_cycle;
    int unsigned                     last_pop;
    int unsigned                     count_cycle;
    int unsigned                     count_due;
    int unsigned                     idle;
    int unsigned                     hold;
    bit                              count_pending;
    logic         [LOOP_COUNT_W-1:0] count_value;
    fetch_entry_t                    previous;
    fetch_entry_t                    expect_entry;
    bit                              done;

    model.run(code);
    if (load) begin
      debug_host_pmem_en = 1'b1;
      load_program(code);
    end

    // Host access turns off with the start pulse, as the run control does it.
    @(negedge clk);
    debug_host_pmem_en   = 1'b0;
    debug_fetch_start    = 1'b1;
    debug_fetch_start_pc = PC_W'(code.start_pc);
    start_cycle          = cycle;
    @(negedge clk);
    debug_fetch_start = 1'b0;

    index             = 0;
    idle              = 0;
    hold              = 0;
    count_pending     = 1'b0;
    count_due         = 0;
    count_cycle       = 0;
    count_value       = '0;
    last_pop          = 0;
    previous          = '0;
    done              = 1'b0;

    while (!done) begin
      issue_fetch_count = '0;
      if (count_pending && cycle >= count_due) begin
        issue_fetch_count.valid = 1'b1;
        issue_fetch_count.count = count_value;
        issue_fetch_count.zero  = count_value == '0;
        count_pending           = 1'b0;
        count_cycle             = cycle;
      end

      decode_fetch_ready = consumer_ready(mode, hold);

      if (fetch_decode_valid && decode_fetch_ready) begin
        idle = 0;
        if (index >= model.expected.size()) begin
          note_failure($sformatf("extra entry %s", entry_text(fetch_decode_entry)));
          done = 1'b1;
        end else begin
          expect_entry = model.expected[index];
          if (fetch_decode_entry !== expect_entry) begin
            note_failure($sformatf(
                         "entry %0d is %s, model has %s",
                         index,
                         entry_text(
                           fetch_decode_entry
                         ),
                         entry_text(
                           expect_entry
                         )
                         ));
            done = 1'b1;
          end

          // cycle budgets with a consumer that never stalls
          if (mode == STALL_NEVER) begin
            if (index == 0 && cycle - start_cycle > START_LATENCY) begin
              note_failure($sformatf("first entry %0d cycles after start", cycle - start_cycle));
            end
            if (index > 0) begin
              if (previous.loop_count_wait) begin
                if (cycle - count_cycle > COUNT_LATENCY) begin
                  note_failure(
                    $sformatf(
                    "entry %0d came %0d cycles after the loop count", index, cycle - count_cycle));
                end
              end else if (immediate_skip(previous)) begin
                if (cycle - last_pop > SKIP_GAP) begin
                  note_failure($sformatf(
                               "skip at %03h cost %0d cycles", previous.pc, cycle - last_pop));
                end
              end else if (cycle - last_pop != 1) begin
                note_failure($sformatf(
                             "bubble of %0d cycles before entry %0d (%03h)",
                             cycle - last_pop - 1,
                             index,
                             fetch_decode_entry.pc
                             ));
              end
            end
          end

          if (fetch_decode_entry.loop_count_wait) begin
            s_loop_t setup;
            setup = s_loop_t'(fetch_decode_entry.bundle.sc);
            count_pending = 1'b1;
            count_value = code.sreg[setup.count[SREG_W-1:0]];
            count_due = cycle + ISSUE_DELAY + ((mode == STALL_NEVER) ? 0 : $urandom_range(4, 0));
          end
          note_entry(fetch_decode_entry);
          previous = fetch_decode_entry;
          last_pop = cycle;
          checked++;
          index++;
        end
      end else begin
        idle++;
      end

      if (flush_after > 0 && index == flush_after) begin
        done = 1'b1;
      end else if (index == model.expected.size() && !model.terminal) begin
        done = 1'b1;
      end else if (index == model.expected.size() && idle >= QUIET_CYCLES) begin
        done = 1'b1;
      end else if (idle >= WATCHDOG) begin
        note_failure(
          $sformatf(
          "no entry for %0d cycles at entry %0d of %0d", idle, index, model.expected.size()));
        done = 1'b1;
      end
      @(negedge clk);
    end

    // Flush, then fetch must stay empty until the next start.
    issue_fetch_count  = '0;
    decode_fetch_ready = 1'b0;
    debug_fetch_flush  = 1'b1;
    @(negedge clk);
    debug_fetch_flush  = 1'b0;
    decode_fetch_ready = 1'b1;
    repeat (8) begin
      if (fetch_decode_valid || fetch_pmem_req_f1) begin
        note_failure("fetch active after a flush");
      end
      @(negedge clk);
    end
    debug_host_pmem_en = 1'b1;
    @(negedge clk);
  endtask

  task automatic run_both(ils_fetch_program code);
    run_program(code, STALL_NEVER);
    report({code.name, " no stalls"});
    run_program(code, STALL_RANDOM, 0, 1'b0);
    report({code.name, " random stalls"});
  endtask

  // ===========================================================================
  // Directed programs
  // ===========================================================================

  task automatic test_straight();
    ils_fetch_program code = new("straight", 0);
    code.put(10, encode_end());
    run_both(code);
  endtask

  task automatic test_counts();
    ils_fetch_program code = new("count_one_and_n", 16);
    code.put(16, encode_loop(19, 1, 1'b1, 2));
    code.put(20, encode_loop(22, 5, 1'b1, 5));
    code.put(23, encode_loop(26, 3));
    code.put(27, encode_end());
    run_both(code);
  endtask

  task automatic test_single_bundle_bodies();
    ils_fetch_program code = new("single_bundle_bodies", 100);
    code.put(100, encode_loop(101, 4, 1'b1, 1));
    code.put(102, encode_loop(103, 1));
    code.put(104, encode_loop(105, 2, 1'b1, 7));
    code.put(106, encode_loop(107, 3));
    code.put(107, encode_end());
    run_both(code);
  endtask

  task automatic test_setup_every_pass();
    ils_fetch_program code = new("setup_every_pass", 200);
    code.put(200, encode_loop(210, 2, 1'b1, 1));
    code.put(201, encode_loop(210, 3, 1'b1, 2));
    code.put(202, encode_loop(203, 2, 1'b1, 3));
    code.put(211, encode_end());
    run_both(code);
  endtask

  task automatic test_three_shared_end();
    ils_fetch_program code = new("three_shared_end", 300);
    code.put(300, encode_loop(308, 3, 1'b1, 1));
    code.put(301, encode_loop(308, 2, 1'b1, 2));
    code.put(302, encode_loop(308, 4, 1'b1, 3));
    code.put(309, encode_end());
    run_both(code);
  endtask

  task automatic test_three_one_bundle();
    ils_fetch_program code = new("three_one_bundle", 320);
    code.put(320, encode_loop(323, 2, 1'b1, 4));
    code.put(321, encode_loop(323, 3, 1'b1, 5));
    code.put(322, encode_loop(323, 2, 1'b1, 6));
    code.put(324, encode_loop(325, 1));
    code.put(325, encode_end());
    run_both(code);
  endtask

  task automatic test_zero_immediate();
    ils_fetch_program code = new("zero_immediate", 400);
    code.put(400, encode_loop(405, 0, 1'b1, 3));
    code.put(405, encode_end());
    code.put(406, encode_loop(407, 0));
    code.put(408, encode_loop(409, 0));
    code.put(410, encode_end());
    run_both(code);
  endtask

  task automatic test_zero_shared_end();
    ils_fetch_program code = new("zero_shared_end", 500);
    code.put(500, encode_loop(510, 3, 1'b1, 4));
    code.put(502, encode_loop(510, 2, 1'b1, 5));
    code.put(504, encode_loop(510, 0, 1'b1, 6));
    code.put(511, encode_loop(520, 2));
    code.put(512, encode_loop(520, 2, 1'b1, 1));
    code.put(513, encode_loop(520, 0));
    code.put(521, encode_end());
    run_both(code);
  endtask

  task automatic test_register_counts();
    ils_fetch_program code = new("register_counts", 600);
    code.sreg[1] = 16'd0;
    code.sreg[2] = 16'd1;
    code.sreg[3] = 16'd5;
    code.sreg[4] = 16'd1200;
    code.put(600, encode_loop_reg(602, 3, 1'b1, 2));
    code.put(603, encode_loop_reg(605, 1, 1'b1, 3));
    code.put(606, encode_loop_reg(606 + 1, 2));
    code.put(608, encode_loop(614, 2, 1'b1, 6));
    code.put(609, encode_loop_reg(614, 1, 1'b1, 7));
    code.put(615, encode_loop(620, 2, 1'b1, 1));
    code.put(616, encode_loop_reg(620, 3, 1'b1, 2));
    code.put(621, encode_loop_reg(622, 4));
    code.put(623, encode_end());
    run_both(code);
  endtask

  task automatic test_last_bundle();
    ils_fetch_program code;

    code = new("loop_end_2047", 2040);
    code.put(2040, encode_loop(2047, 3, 1'b1, 3));
    code.put(2041, encode_loop(2047, 2));
    run_both(code);

    code = new("end_on_2047", 2044);
    code.put(2044, encode_loop(2047, 2));
    code.put(2047, encode_end());
    run_both(code);

    code = new("fetch_past_end", 2045);
    run_both(code);

    code = new("skip_past_end", 2030);
    code.put(2030, encode_loop(2047, 0));
    run_both(code);

    code         = new("register_skip_past_end", 2030);
    code.sreg[9] = 16'd0;
    code.put(2030, encode_loop_reg(2047, 9));
    run_both(code);

    code = new("start_at_2047", 2047);
    run_both(code);
  endtask

  task automatic test_live_end();
    ils_fetch_program code;

    code = new("end_inside_body", 700);
    code.put(700, encode_loop(704, 3));
    code.put(702, encode_end());
    run_both(code);

    code = new("end_on_shared_end", 720);
    code.put(720, encode_loop(725, 2));
    code.put(721, encode_loop(725, 3));
    code.put(725, encode_end());
    run_both(code);

    code = new("end_at_start", 740);
    code.put(740, encode_end());
    run_both(code);
  endtask

  task automatic test_faults();
    ils_fetch_program code;

    code = new("fault_depth", 800);
    code.put(800, encode_loop(820, 2));
    code.put(801, encode_loop(819, 2));
    code.put(802, encode_loop(818, 2));
    code.put(803, encode_loop(817, 2));
    run_both(code);

    code = new("fault_depth_zero", 800);
    code.put(800, encode_loop(820, 2));
    code.put(801, encode_loop(819, 2));
    code.put(802, encode_loop(818, 2));
    code.put(810, encode_loop(817, 0));
    run_both(code);

    code = new("fault_depth_register", 800);
    code.put(800, encode_loop(820, 2));
    code.put(801, encode_loop(819, 2));
    code.put(802, encode_loop(818, 2));
    code.put(803, encode_loop_reg(817, 5));
    run_both(code);

    code = new("fault_nest_self", 850);
    code.put(850, encode_loop(850, 2));
    run_both(code);

    code = new("fault_nest_behind", 850);
    code.put(850, encode_loop(849, 2));
    run_both(code);

    code = new("fault_nest_beyond", 860);
    code.put(860, encode_loop(870, 2));
    code.put(865, encode_loop(871, 2));
    run_both(code);

    code = new("fault_nest_on_end", 880);
    code.put(880, encode_loop(883, 2));
    code.put(883, encode_loop(885, 2));
    run_both(code);

    code = new("fault_nest_on_last_pass", 890);
    code.put(890, encode_loop(892, 1));
    code.put(892, encode_loop(894, 2));
    run_both(code);

    code = new("fault_nest_zero", 900);
    code.put(900, encode_loop(910, 2));
    code.put(905, encode_loop(911, 0));
    run_both(code);

    code = new("fault_nest_register", 920);
    code.put(920, encode_loop(930, 2));
    code.put(921, encode_loop_reg(931, 3));
    run_both(code);

    code = new("fault_one_bundle_setup", 940);
    code.put(940, encode_loop(941, 2));
    code.put(941, encode_loop(943, 2));
    run_both(code);
  endtask

  // ===========================================================================
  // Flush, stall and reset
  // ===========================================================================

  task automatic test_flush_restart();
    ils_fetch_program first;
    ils_fetch_program second;

    first = new("flush_mid_loop", 300);
    first.put(300, encode_loop(308, 3, 1'b1, 1));
    first.put(301, encode_loop(308, 2, 1'b1, 2));
    first.put(302, encode_loop(308, 4, 1'b1, 3));
    first.put(309, encode_end());
    second = new("restart_after_flush", 16);
    second.put(16, encode_loop(19, 2, 1'b1, 2));
    second.put(20, encode_end());
    for (int unsigned step = 1; step < 40; step += 3) begin
      run_program(first, STALL_RANDOM, step);
      second.image = first.image;
      second.put(16, encode_loop(19, 2, 1'b1, 2));
      second.put(20, encode_end());
      run_program(second, STALL_RANDOM);
    end
    report(first.name);

    first         = new("flush_while_waiting", 600);
    first.sreg[3] = 16'd4;
    first.put(600, encode_loop_reg(602, 3));
    first.put(605, encode_end());
    run_program(first, STALL_NEVER, 1);
    report(first.name);
  endtask

  task automatic test_halt_bursts();
    ils_fetch_program code = new("long_stalls", 200);
    code.put(200, encode_loop(210, 4, 1'b1, 1));
    code.put(201, encode_loop(210, 3, 1'b1, 2));
    code.put(202, encode_loop(203, 5, 1'b1, 3));
    code.sreg[6] = 16'd3;
    code.put(204, encode_loop_reg(206, 6));
    code.put(211, encode_end());
    run_program(code, STALL_BURSTS);
    report(code.name);
  endtask

  task automatic test_reset_mid_run();
    ils_fetch_program code = new("reset_mid_run", 300);
    code.put(300, encode_loop(308, 30, 1'b1, 1));
    code.put(301, encode_loop(308, 30, 1'b1, 2));
    code.put(309, encode_end());

    debug_host_pmem_en = 1'b1;
    load_program(code);
    @(negedge clk);
    debug_host_pmem_en   = 1'b0;
    debug_fetch_start    = 1'b1;
    debug_fetch_start_pc = PC_W'(code.start_pc);
    @(negedge clk);
    debug_fetch_start  = 1'b0;
    decode_fetch_ready = 1'b1;
    repeat (20) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n              = 1'b1;
    debug_host_pmem_en = 1'b1;
    repeat (10) begin
      if (fetch_decode_valid || fetch_pmem_req_f1) begin
        note_failure("fetch active after reset");
      end
      @(negedge clk);
    end

    // The memory content is lost over reset, so the code is loaded again.
    run_program(code, STALL_RANDOM);
    report(code.name);
  endtask

  // ===========================================================================
  // Random programs
  // ===========================================================================

  task automatic test_random(int unsigned count);
    for (int unsigned trial = 0; trial < count; trial++) begin
      ils_fetch_program code;
      int unsigned      length;
      int unsigned      base;
      stall_mode_e      mode;

      length = $urandom_range(60, 8);
      base   = ($urandom_range(4, 0) == 0) ? PMEM_DEPTH - length : $urandom_range(1900, 0);
      code   = new($sformatf("random_%0d", trial), base);
      code.randomize_body(base, length, base + length < PMEM_DEPTH || $urandom_range(1, 0) == 1);
      mode = stall_mode_e'($urandom_range(2, 0));
      if ($urandom_range(9, 0) == 0) begin
        run_program(code, mode, $urandom_range(30, 1));
      end else begin
        run_program(code, mode);
      end
      report({code.name, $sformatf(" at %03h mode %0d", base, mode)});
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  int unsigned random_count;
  int unsigned seed;

  initial begin
    if (!$value$plusargs("random=%d", random_count)) begin
      random_count = 300;
    end
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end

    model   = new();
    passed  = 0;
    failed  = 0;
    failure = "";
    checked = 0;
    cycle   = 0;
    rst_n   = 1'b1;
    #1;
    rst_n                = 1'b0;
    debug_fetch_start    = 1'b0;
    debug_fetch_start_pc = '0;
    debug_fetch_flush    = 1'b0;
    debug_host_pmem_en   = 1'b1;
    decode_fetch_ready   = 1'b0;
    issue_fetch_count    = '0;
    host_idle();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    test_host_port();
    test_straight();
    test_counts();
    test_single_bundle_bodies();
    test_setup_every_pass();
    test_three_shared_end();
    test_three_one_bundle();
    test_zero_immediate();
    test_zero_shared_end();
    test_register_counts();
    test_last_bundle();
    test_live_end();
    test_faults();
    test_flush_restart();
    test_halt_bursts();
    test_reset_mid_run();
    test_random(random_count);

    $display("seen: advances %0d %0d %0d, register counts %0d, skips %0d", seen_advance[0],
             seen_advance[1], seen_advance[2], seen_wait, seen_skip);
    $display("seen: live END %0d, END passed over %0d, faults %0d %0d %0d %0d", seen_end_live,
             seen_end_branch, seen_fault[FAULT_ILLEGAL], seen_fault[FAULT_LOOP_DEPTH],
             seen_fault[FAULT_LOOP_NEST], seen_fault[FAULT_FETCH_END]);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // A host beat is taken while host access is on and uses the banks in the
  // next cycle. Fetch must not read in either cycle.
  logic host_taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_taken_q <= 1'b0;
    end else begin
      host_taken_q <= slave_pmem_req && debug_host_pmem_en;
    end
  end

  a_host_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_pmem_req_f1 |-> !host_taken_q && !(slave_pmem_req && debug_host_pmem_en))
  else $error("ils_fetch_tb: fetch and host access code memory in one cycle");

endmodule
