// =============================================================================
// tb_gram.sv : Gram unit testbench
// =============================================================================

module tb_gram;
  import ils_mmse_pkg::*;

  localparam longint unsigned SET_BUDGET = 1024;
  localparam longint unsigned LATENCY_GOAL = 640;
  localparam longint unsigned WATCHDOG = 200_000;
  localparam longint unsigned THROUGHPUT_SETS = 12;
  localparam int unsigned SOAK_SETS = 60;

  localparam logic [31:0] S2_NAN = 32'h7FC0_0001;
  localparam logic [31:0] S2_SNAN = 32'h7F80_0001;
  localparam logic [31:0] S2_INF = 32'h7F80_0000;
  localparam logic [31:0] S2_NEG_INF = 32'hFF80_0000;
  localparam logic [31:0] S2_MIN_SUB = 32'h0000_0001;
  localparam logic [31:0] S2_MAX_SUB = 32'h007F_FFFF;
  localparam logic [31:0] S2_MIN_NORM = 32'h0080_0000;
  localparam logic [31:0] S2_MAX = 32'h7F7F_FFFF;
  localparam logic [31:0] S2_2P31 = 32'h4F00_0000;
  localparam logic [31:0] S2_2P61 = 32'h5E00_0000;

  // ===========================================================================
  // Clock, reset and unit
  // ===========================================================================

  logic                         clk;
  logic                         rst_n;
  logic                         chan_gram_valid;
  logic                         gram_chan_ready;
  set_t                         chan_gram_set;
  logic                         gram_hbuf_re;
  logic            [SLOT_W-1:0] gram_hbuf_slot;
  logic            [ ROW_W-1:0] gram_hbuf_row;
  logic            [BEAT_W-1:0] hbuf_gram_data;
  logic                         gram_inv_valid;
  logic                         inv_gram_ready;
  cf32_t                        gram_inv_entry;
  logic                         gram_inv_last;
  set_t                         gram_inv_set;
  longint unsigned              cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // A run that stops making progress ends as a failure.
  localparam longint unsigned RUN_LIMIT = 2_000_000;

  always @(posedge clk) begin
    if (cycle == RUN_LIMIT) begin
      $display("ERROR: watchdog, the run did not finish in %0d cycles", RUN_LIMIT);
      $display("0 passed, 1 failed");
      $finish;
    end
  end

  ils_mmse_gram u_gram (
    .clk            (clk),
    .rst_n          (rst_n),
    .chan_gram_valid(chan_gram_valid),
    .gram_chan_ready(gram_chan_ready),
    .chan_gram_set  (chan_gram_set),
    .gram_hbuf_re   (gram_hbuf_re),
    .gram_hbuf_slot (gram_hbuf_slot),
    .gram_hbuf_row  (gram_hbuf_row),
    .hbuf_gram_data (hbuf_gram_data),
    .gram_inv_valid (gram_inv_valid),
    .inv_gram_ready (inv_gram_ready),
    .gram_inv_entry (gram_inv_entry),
    .gram_inv_last  (gram_inv_last),
    .gram_inv_set   (gram_inv_set)
  );

  // ===========================================================================
  // Slot model
  // ===========================================================================

  // A row is returned in the cycle after its request, and any other cycle
  // carries noise, so a late or missing request shows as wrong data.
  logic        [BEAT_W-1:0] slot_mem    [SLOTS] [ANTENNAS];
  logic                     slot_busy   [SLOTS];
  logic                     slot_owned  [SLOTS];
  int unsigned              read_errors;

  always @(posedge clk) begin
    if (gram_hbuf_re) begin
      hbuf_gram_data <= slot_mem[gram_hbuf_slot][gram_hbuf_row];
      if (rst_n && !slot_owned[gram_hbuf_slot]) begin
        $display("ERROR cycle %0d: read of slot %0d, which the unit does not own", cycle,
                 gram_hbuf_slot);
        read_errors <= read_errors + 1;
      end
    end else begin
      for (int word = 0; word < BEAT_W / 32; word++) begin
        hbuf_gram_data[word*32+:32] <= $urandom();
      end
    end
  end

  // ===========================================================================
  // Reference
  // ===========================================================================

  function automatic logic [31:0] int_to_f32(longint value);
    ils_model_pkg::wide_t       mag;
    // flags are not kept
    /* verilator lint_off UNUSEDSIGNAL */
    bit                   [4:0] flags;
    bit                         tiny;
    /* verilator lint_on UNUSEDSIGNAL */

    if (value == 0) begin
      return 32'h0;
    end
    mag       = '0;
    mag[63:0] = (value < 0) ? -value : value;
    return ils_model_pkg::fp_round_pack(1'b0, value < 0, mag, 0, flags, tiny);
  endfunction

  function automatic longint part(logic [31:0] sample, bit imaginary);
    return imaginary ? longint'($signed(sample[31:16])) : longint'($signed(sample[15:0]));
  endfunction

  logic  [31:0] h_work    [ANTENNAS] [LAYERS];

  cf32_t        expected_q[       $];
  set_t         record_q  [       $];

  task automatic expect_set(logic [4:0] k, logic [31:0] s2);
    int unsigned       layers;
    longint            g_re;
    longint            g_im;
    cf32_t             entry;
    /* verilator lint_off UNUSEDSIGNAL */
    bit          [4:0] flags;
    /* verilator lint_on UNUSEDSIGNAL */

    layers = (k > 16) ? 16 : int'(k);
    for (int i = 0; i < LAYERS; i++) begin
      for (int j = i; j < LAYERS; j++) begin
        if (j < layers) begin
          g_re = 0;
          g_im = 0;
          for (int m = 0; m < ANTENNAS; m++) begin
            g_re += part(
              h_work[m][i], 0
            ) * part(
              h_work[m][j], 0
            ) + part(
              h_work[m][i], 1
            ) * part(
              h_work[m][j], 1
            );
            g_im += part(
              h_work[m][i], 0
            ) * part(
              h_work[m][j], 1
            ) - part(
              h_work[m][i], 1
            ) * part(
              h_work[m][j], 0
            );
          end
          if (i == j) begin
            entry.re = ils_model_pkg::f32_fma(int_to_f32(g_re), F32_ONE, s2, flags);
            entry.im = F32_ZERO;
          end else begin
            entry.re = int_to_f32(g_re);
            entry.im = int_to_f32(g_im);
          end
        end else begin
          entry.re = (i == j) ? F32_ONE : F32_ZERO;
          entry.im = F32_ZERO;
        end
        expected_q.push_back(entry);
      end
    end
  endtask

  // ===========================================================================
  // Channel patterns
  // ===========================================================================

  function automatic logic [15:0] extreme_value();
    case ($urandom_range(
      0, 5
    ))
      0:       return 16'h8000;
      1:       return 16'h7FFF;
      2:       return 16'h8001;
      3:       return 16'h0000;
      4:       return 16'h0001;
      default: return 16'hFFFF;
    endcase
  endfunction

  task automatic fill_random();
    for (int m = 0; m < ANTENNAS; m++) begin
      for (int k = 0; k < LAYERS; k++) begin
        h_work[m][k] = $urandom();
      end
    end
  endtask

  task automatic fill_constant(logic [31:0] value);
    for (int m = 0; m < ANTENNAS; m++) begin
      for (int k = 0; k < LAYERS; k++) begin
        h_work[m][k] = value;
      end
    end
  endtask

  // Alternating signs, so that both the largest positive and negative
  // products meet in one sum
  task automatic fill_mixed();
    for (int m = 0; m < ANTENNAS; m++) begin
      for (int k = 0; k < LAYERS; k++) begin
        h_work[m][k] = ((m + k) % 2 == 0) ? 32'h8000_7FFF : 32'h7FFF_8000;
      end
    end
  endtask

  task automatic fill_extreme();
    for (int m = 0; m < ANTENNAS; m++) begin
      for (int k = 0; k < LAYERS; k++) begin
        h_work[m][k] = {extreme_value(), extreme_value()};
      end
    end
  endtask

  // Every antenna has real parts of +-2^14 or -2^15 and only antenna 0 has
  // imaginary parts, which are small multiples of 32. The sums then sit
  // exactly halfway between two binary32 values in many entries.
  task automatic fill_ties();
    logic [15:0] real_part[LAYERS];
    logic [15:0] imag_part[LAYERS];

    for (int k = 0; k < LAYERS; k++) begin
      case ($urandom_range(
        0, 2
      ))
        0:       real_part[k] = 16'h8000;
        1:       real_part[k] = 16'hC000;
        default: real_part[k] = 16'h4000;
      endcase
      imag_part[k] = 16'(32 * ($urandom_range(0, 12) - 6));
    end
    for (int m = 0; m < ANTENNAS; m++) begin
      for (int k = 0; k < LAYERS; k++) begin
        h_work[m][k] = {(m == 0) ? imag_part[k] : 16'h0000, real_part[k]};
      end
    end
  endtask

  // Antenna 0 alone, with diagonals of 2^24 plus a small odd number
  task automatic fill_small_ties();
    fill_constant(32'h0);
    for (int k = 0; k < LAYERS; k++) begin
      h_work[0][k] = {
        16'(2 * $urandom_range(0, 4) - 3), ($urandom_range(0, 1) == 1) ? 16'h1000 : 16'hF000
      };
    end
  endtask

  task automatic fill_any();
    case ($urandom_range(
      0, 9
    ))
      0:       fill_constant(32'h8000_8000);
      1:       fill_mixed();
      2, 3:    fill_extreme();
      4:       fill_ties();
      5:       fill_small_ties();
      default: fill_random();
    endcase
  endtask

  function automatic logic [31:0] any_s2();
    case ($urandom_range(
      0, 11
    ))
      0:       return F32_ZERO;
      1:       return F32_NEG_ZERO;
      2:       return 32'($urandom_range(1, 32'h007F_FFFF));
      3:       return {1'b0, 8'($urandom_range(1, 254)), 23'($urandom())};
      4:       return S2_NAN;
      5:       return $urandom();
      default: return random_s2();
    endcase
  endfunction

  // A normal value around the size of the diagonal, 2^20 to 2^38
  function automatic logic [31:0] random_s2();
    return {1'b0, 8'($urandom_range(147, 165)), 23'($urandom())};
  endfunction

  // ===========================================================================
  // Ingress driver
  // ===========================================================================

  int unsigned gap_max;
  int unsigned ready_percent;
  int unsigned sets_offered;
  int unsigned next_slot;

  always @(negedge clk) begin
    inv_gram_ready <= rst_n && ($urandom_range(1, 100) <= ready_percent);
  end

  task automatic run_set(logic [4:0] k, logic [31:0] s2);
    set_t              record;
    logic [SLOT_W-1:0] slot;

    while (slot_busy[next_slot]) begin
      @(negedge clk);
    end
    slot      = SLOT_W'(next_slot);
    next_slot = (next_slot + 1) % SLOTS;
    for (int m = 0; m < ANTENNAS; m++) begin
      for (int lane = 0; lane < LAYERS; lane++) begin
        slot_mem[slot][m][lane*32+:32] = h_work[m][lane];
      end
    end
    slot_busy[slot]      = 1'b1;

    record.desc.seq      = 16'($urandom());
    record.desc.tag      = 16'($urandom());
    record.desc.mode     = mode_e'($urandom_range(0, 1));
    record.desc.k        = k;
    record.desc.re_count = 13'($urandom());
    record.desc.s2       = s2;
    record.desc.shift    = 5'($urandom());
    record.status        = status_t'(STATUS_W'($urandom()));
    record.slot          = slot;
    record.chan_time     = $urandom();
    expect_set(k, s2);
    record_q.push_back(record);
    sets_offered++;

    repeat ($urandom_range(0, gap_max)) @(negedge clk);
    chan_gram_valid = 1'b1;
    chan_gram_set   = record;
    while (!gram_chan_ready) begin
      @(negedge clk);
    end
    @(negedge clk);
    chan_gram_valid = 1'b0;
    chan_gram_set =
      set_t'($bits(set_t)'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()}));
  endtask

  // ===========================================================================
  // Monitor
  // ===========================================================================

  int unsigned     beat;
  int unsigned     set_errors;
  int unsigned     sets_passed;
  int unsigned     sets_failed;
  int unsigned     sets_done;
  int unsigned     errors;
  longint unsigned accept_cycles[$];
  longint unsigned done_cycles  [$];

  always @(posedge clk) begin
    if (rst_n && chan_gram_valid && gram_chan_ready) begin
      slot_owned[chan_gram_set.slot] = 1'b1;
      accept_cycles.push_back(cycle);
    end
    if (rst_n && gram_inv_valid && inv_gram_ready) begin
      cf32_t expected;
      set_t  record;

      if (expected_q.size() == 0 || record_q.size() == 0) begin
        $display("ERROR cycle %0d: entry with none expected", cycle);
        errors++;
      end else begin
        expected = expected_q.pop_front();
        record   = record_q[0];
        if (gram_inv_entry !== expected || gram_inv_set !== record
            || gram_inv_last !== (beat == UPPER - 1)) begin
          if (set_errors < 4) begin
            $display(
              "ERROR set %0d entry %0d k=%0d s2=%08h: got %08h %08h last %0b, expected %08h %08h",
              sets_done, beat, record.desc.k, record.desc.s2, gram_inv_entry.re, gram_inv_entry.im,
              gram_inv_last, expected.re, expected.im);
            if (gram_inv_set !== record) begin
              $display("  set record differs");
            end
          end
          set_errors++;
        end
        if (beat == UPPER - 1) begin
          void'(record_q.pop_front());
          slot_owned[record.slot] = 1'b0;
          slot_busy[record.slot]  = 1'b0;
          done_cycles.push_back(cycle);
          if (set_errors == 0) begin
            sets_passed++;
          end else begin
            sets_failed++;
          end
          sets_done++;
          set_errors = 0;
          beat       = 0;
        end else begin
          beat++;
        end
      end
    end
  end

  task automatic drain();
    longint unsigned start = cycle;
    while (sets_done < sets_offered) begin
      @(negedge clk);
      if (cycle - start > WATCHDOG) begin
        $display("ERROR: %0d sets outstanding after %0d cycles", sets_offered - sets_done,
                 WATCHDOG);
        errors++;
        return;
      end
    end
  endtask

  // ===========================================================================
  // Phases
  // ===========================================================================

  int unsigned checks_passed;
  int unsigned checks_failed;

  task automatic check(bit ok, string what);
    if (ok) begin
      checks_passed++;
    end else begin
      checks_failed++;
      $display("ERROR: %s", what);
    end
  endtask

  task automatic reset_unit(int unsigned cycles);
    @(negedge clk);
    rst_n           = 1'b0;
    chan_gram_valid = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      check(!gram_chan_ready && !gram_inv_valid && !gram_hbuf_re, "handshake high in reset");
    end
    expected_q.delete();
    record_q.delete();
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_busy[slot]  = 1'b0;
      slot_owned[slot] = 1'b0;
    end
    sets_offered = sets_done;
    beat         = 0;
    set_errors   = 0;
    rst_n        = 1'b1;
  endtask

  task automatic phase_layers();
    gap_max       = 20;
    ready_percent = 60;
    for (int k = 1; k <= LAYERS; k++) begin
      fill_random();
      run_set(5'(k), random_s2());
    end
    drain();
  endtask

  task automatic phase_illegal();
    logic [4:0] values[5] = '{5'd0, 5'd17, 5'd20, 5'd30, 5'd31};
    gap_max       = 5;
    ready_percent = 80;
    foreach (values[index]) begin
      fill_random();
      run_set(values[index], random_s2());
    end
    drain();
  endtask

  task automatic phase_noise();
    logic [31:0] values[14] = '{
      F32_ZERO,
      F32_NEG_ZERO,
      S2_MIN_SUB,
      S2_MAX_SUB,
      S2_MIN_NORM,
      S2_MAX,
      S2_2P31,
      S2_2P61,
      S2_NAN,
      S2_SNAN,
      S2_INF,
      S2_NEG_INF,
      F32_NEG_ONE,
      32'hD000_0000
    };
    gap_max       = 3;
    ready_percent = 90;
    foreach (values[index]) begin
      fill_random();
      run_set(5'($urandom_range(1, 16)), values[index]);
    end

    // zero channel, so the diagonal is S2 alone
    foreach (values[index]) begin
      if (index < 6) begin
        fill_constant(32'h0);
        run_set(5'($urandom_range(1, 16)), values[index]);
      end
    end
    drain();
  endtask

  task automatic phase_extremes();
    gap_max       = 0;
    ready_percent = 100;
    fill_constant(32'h8000_8000);
    run_set(5'd1, F32_ZERO);
    run_set(5'd1, random_s2());
    run_set(5'd16, F32_ZERO);
    run_set(5'd16, S2_MAX_SUB);
    fill_constant(32'h7FFF_7FFF);
    run_set(5'd1, F32_NEG_ZERO);
    run_set(5'd16, random_s2());
    fill_constant(32'h7FFF_8000);
    run_set(5'd16, random_s2());
    fill_mixed();
    run_set(5'd1, random_s2());
    run_set(5'd16, F32_ZERO);
    for (int count = 0; count < 6; count++) begin
      fill_extreme();
      run_set(5'($urandom_range(1, 16)), random_s2());
    end
    drain();
  endtask

  task automatic phase_ties();
    gap_max       = 2;
    ready_percent = 70;
    for (int count = 0; count < 6; count++) begin
      fill_ties();
      run_set(5'd16, F32_ZERO);
      fill_small_ties();
      run_set(5'd16, F32_ZERO);
    end
    drain();
  endtask

  task automatic phase_soak();
    for (int count = 0; count < SOAK_SETS; count++) begin
      gap_max       = ($urandom_range(0, 3) == 0) ? 12 : 0;
      ready_percent = $urandom_range(20, 100);
      fill_any();
      run_set(5'($urandom_range(0, 31)), any_s2());
    end
    drain();
  endtask

  task automatic phase_backpressure();
    gap_max = 0;
    for (int count = 0; count < 8; count++) begin
      ready_percent = 10 + 10 * count;
      fill_random();
      run_set(5'($urandom_range(0, 31)), random_s2());
    end
    drain();
  endtask

  task automatic phase_throughput();
    int unsigned     first;
    longint unsigned interval;
    longint unsigned latency;

    gap_max       = 0;
    ready_percent = 100;

    // single set into an idle unit
    first         = accept_cycles.size();
    fill_random();
    run_set(5'd16, random_s2());
    drain();
    latency = done_cycles[done_cycles.size()-1] - accept_cycles[first];
    $display("latency: %0d cycles from acceptance to the last entry", latency);
    check(latency <= LATENCY_GOAL, $sformatf("latency %0d above %0d", latency, LATENCY_GOAL));

    first = accept_cycles.size();
    for (longint unsigned count = 0; count < THROUGHPUT_SETS; count++) begin
      fill_random();
      run_set(5'($urandom_range(1, 16)), random_s2());
    end
    drain();
    interval = (accept_cycles[first+THROUGHPUT_SETS-1] - accept_cycles[first])
             / (THROUGHPUT_SETS - 1);
    $display("throughput: %0d cycles per set over %0d sets back to back", interval,
             THROUGHPUT_SETS);
    check(interval <= SET_BUDGET, $sformatf("%0d cycles per set above %0d", interval, SET_BUDGET));
  endtask

  // Reset with a set half read and another waiting, then two fresh sets
  task automatic phase_reset();
    gap_max       = 0;
    ready_percent = 100;
    fill_random();
    fork
      begin
        run_set(5'd16, random_s2());
        run_set(5'd8, random_s2());
      end
      begin
        repeat (300) @(negedge clk);
      end
    join_any
    disable fork;
    reset_unit(5);
    fill_random();
    run_set(5'd16, random_s2());
    run_set(5'd3, random_s2());
    drain();
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int unsigned seed;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    rst_n           = 1'b0;
    chan_gram_valid = 1'b0;
    cycle           = 0;
    read_errors     = 0;
    gap_max         = 0;
    ready_percent   = 100;
    sets_offered    = 0;
    next_slot       = 0;
    beat            = 0;
    set_errors      = 0;
    sets_passed     = 0;
    sets_failed     = 0;
    sets_done       = 0;
    errors          = 0;
    checks_passed   = 0;
    checks_failed   = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_busy[slot]  = 1'b0;
      slot_owned[slot] = 1'b0;
    end
    chan_gram_set = '0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    phase_layers();
    phase_illegal();
    phase_noise();
    phase_extremes();
    phase_ties();
    phase_backpressure();
    phase_soak();
    phase_throughput();
    phase_reset();

    $display("sets: %0d passed, %0d failed, other errors %0d", sets_passed, sets_failed,
             errors + read_errors);
    $display("%0d passed, %0d failed", sets_passed + checks_passed,
             sets_failed + checks_failed + errors + read_errors);
    $finish;
  end

endmodule
