// =============================================================================
// tb_mmse_weight.sv : Unit testbench of the MMSE weight stage
// =============================================================================

// The models update their own state with blocking assignments at the clock
/* verilator lint_off BLKSEQ */
/* verilator lint_off SYNCASYNCNET */
module tb_mmse_weight;
  import ils_mmse_pkg::*;
  import weight_ref_pkg::*;

  localparam int READS_PER_SET = LAYERS * ANTENNAS;
  localparam int WRITES_PER_SET = LAYERS * TILES;
  localparam int SUSTAINED_LIMIT = 1040;

  // ===========================================================================
  // Clock, reset and time base
  // ===========================================================================

  logic              clk;
  logic              rst_n;
  logic [TIME_W-1:0] time_now;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // A run that stops making progress ends as a failure.
  localparam longint unsigned RUN_LIMIT = 5_000_000;
  longint unsigned run_cycles;

  initial run_cycles = 0;

  always @(posedge clk) begin
    run_cycles = run_cycles + 1;
    if (run_cycles == RUN_LIMIT) begin
      $display("ERROR: watchdog, the run did not finish in %0d cycles", RUN_LIMIT);
      $display("0 passed, 1 failed");
      $finish;
    end
  end

  // the reset needs an edge, so it starts released for a moment
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end

  // starts close to the wrap, so latencies cross it
  initial time_now = 32'hFFFF_F000;
  always @(posedge clk) time_now <= time_now + 1'b1;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                     inv_weight_valid = 1'b0;
  logic                     weight_inv_ready;
  frow_t                    inv_weight_row = '0;
  logic                     inv_weight_last = 1'b0;
  inv_set_t                 inv_weight_set = '0;
  logic                     weight_hbuf_re;
  logic        [SLOT_W-1:0] weight_hbuf_slot;
  logic        [ ROW_W-1:0] weight_hbuf_row;
  logic        [BEAT_W-1:0] hbuf_weight_data;
  logic                     weight_hbuf_release;
  logic        [SLOT_W-1:0] weight_hbuf_release_slot;
  logic                     weight_apply_we;
  logic        [       1:0] weight_apply_tile;
  logic        [       3:0] weight_apply_index;
  logic                     weight_apply_column;
  beat_t                    weight_apply_data;
  logic                     weight_apply_commit_valid;
  logic                     apply_weight_commit_ready;
  weight_set_t              weight_apply_set;

  ils_mmse_weight u_dut (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .time_weight_now          (time_now),
    .inv_weight_valid         (inv_weight_valid),
    .weight_inv_ready         (weight_inv_ready),
    .inv_weight_row           (inv_weight_row),
    .inv_weight_last          (inv_weight_last),
    .inv_weight_set           (inv_weight_set),
    .weight_hbuf_re           (weight_hbuf_re),
    .weight_hbuf_slot         (weight_hbuf_slot),
    .weight_hbuf_row          (weight_hbuf_row),
    .hbuf_weight_data         (hbuf_weight_data),
    .weight_hbuf_release      (weight_hbuf_release),
    .weight_hbuf_release_slot (weight_hbuf_release_slot),
    .weight_apply_we          (weight_apply_we),
    .weight_apply_tile        (weight_apply_tile),
    .weight_apply_index       (weight_apply_index),
    .weight_apply_column      (weight_apply_column),
    .weight_apply_data        (weight_apply_data),
    .weight_apply_commit_valid(weight_apply_commit_valid),
    .apply_weight_commit_ready(apply_weight_commit_ready),
    .weight_apply_set         (weight_apply_set)
  );

  // ===========================================================================
  // Results
  // ===========================================================================

  int unsigned passed;
  int unsigned failed;
  int unsigned reported;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (reported < 40) begin
        reported++;
        $display("MISMATCH at %0t: %s", $time, what);
      end
    end
  endfunction

  function automatic void violation(string what);
    failed++;
    if (reported < 40) begin
      reported++;
      $display("ERROR at %0t: %s", $time, what);
    end
  endfunction

  // ===========================================================================
  // Set generation
  // ===========================================================================

  int unsigned set_count;

  function automatic int pick(int low, int high);
    return low + int'($urandom % unsigned'(high - low + 1));
  endfunction

  // binary32 with unbiased exponent e (below -126 gives a subnormal) and a
  // fraction of the given bits
  function automatic logic [31:0] make_float(bit sign, int e, logic [22:0] fraction);
    if (e > 127) e = 127;
    if (e < -126) begin
      logic [22:0] significand;
      significand = 23'({1'b1, fraction} >> ((-126 - e) > 24 ? 24 : (-126 - e)));
      return {sign, 8'd0, significand};
    end
    return {sign, 8'(e + 127), fraction};
  endfunction

  function automatic void make_row(weight_set s, logic [3:0] k, int top);
    int style;
    style = pick(0, 99);
    for (int c = 0; c < loop_parts; c++) s.b[k][c] = 32'h0;
    if (style < 6) begin
      // zero row, with some negative zeros
      for (int c = 0; c < loop_parts; c++) s.b[k][c] = pick(0, 3) == 0 ? 32'h8000_0000 : 32'h0;
    end else if (style < 40) begin
      // wide exponent spread
      for (int c = 0; c < loop_parts; c++) begin
        if (pick(0, 6) != 0) s.b[k][c] = make_float(1'($urandom), top - pick(0, 40), 23'($urandom));
      end
    end else if (style < 65) begin
      // close exponents, where rounding ties are common
      for (int c = 0; c < loop_parts; c++) begin
        s.b[k][c] = make_float(1'($urandom), top - pick(0, 3),
                               23'($urandom) & ~23'(pick(0, 1) != 0 ? 'h7 : 0));
      end
    end else if (style < 73) begin
      // subnormals only, some tiny
      for (int c = 0; c < loop_parts; c++) begin
        if (pick(0, 3) != 0) begin
          s.b[k][c] = {1'($urandom), 8'd0, pick(0, 1) != 0 ? 23'($urandom % 16) : 23'($urandom)};
        end
      end
    end else if (style < 85) begin
      // one full significand, which can round up to 2^15 in detection
      s.b[k][pick(0, 2*LAYERS-1)] = make_float(1'($urandom), top, 23'h7F_FFFF);
    end else begin
      // one dominant part and small others
      s.b[k][0] = make_float(1'($urandom), top, 23'($urandom));
      for (int c = 1; c < 2 * LAYERS; c++) begin
        if (pick(0, 2) != 0)
          s.b[k][c] = make_float(1'($urandom), top - pick(14, 22), 23'($urandom));
      end
    end
  endfunction

  function automatic logic [15:0] make_sample(int style);
    case (style)
      0:       return 16'($urandom);
      1: begin
        case (pick(
          0, 5
        ))
          0:       return 16'h8000;
          1:       return 16'h7FFF;
          2:       return 16'h8001;
          3:       return 16'h0000;
          default: return 16'($urandom);
        endcase
      end
      2:       return 16'(pick(-3, 3));
      4:       return 16'(pick(-20, 20));
      default: return 16'(pick(-200, 200));
    endcase
  endfunction

  // One part of a full significand per row and channel parts of -1, 0 or 1
  // give weights just below a power of two
  function automatic weight_set make_boundary_set(bit precode);
    weight_set s;
    s         = new();
    s.precode = precode;
    for (int a = 0; a < loop_antennas; a++) begin
      for (int c = 0; c < loop_parts; c++) s.h[a][c] = 16'(pick(-1, 1));
    end
    for (int k = 0; k < loop_layers; k++) begin
      for (int c = 0; c < loop_parts; c++) s.b[k][c] = 32'h0;
      s.b[k][pick(0, loop_parts-1)] = make_float(1'($urandom), pick(-1, 1), 23'h7F_FFFF);
    end
    compute(s);
    return s;
  endfunction

  function automatic weight_set make_set(bit precode);
    weight_set s;
    int        style;
    int        top;
    s         = new();
    s.precode = precode;
    style     = pick(0, 4);
    for (int a = 0; a < loop_antennas; a++) begin
      for (int c = 0; c < loop_parts; c++) begin
        s.h[a][c] = make_sample(style);
        if (style == 3 && c == 0) s.h[a][c] = 16'h0;
      end
    end

    // one dominant antenna, often the first or the last, holds the row peak
    if (style == 4) begin
      logic [5:0] dominant;
      case (pick(
        0, 2
      ))
        0:       dominant = 6'd0;
        1:       dominant = 6'(loop_antennas - 1);
        default: dominant = 6'(pick(1, loop_antennas - 2));
      endcase
      for (int c = 0; c < loop_parts; c++) s.h[dominant][c] = make_sample(1);
    end

    for (int k = 0; k < loop_layers; k++) begin
      case (pick(
        0, 4
      ))
        0:       top = pick(-130, 127);
        1:       top = pick(100, 127);
        2:       top = pick(-140, -110);
        default: top = precode ? pick(-35, 10) : pick(-60, 60);
      endcase
      make_row(s, 4'(k), top);
    end
    compute(s);
    return s;
  endfunction

  // ===========================================================================
  // Channel buffer model
  // ===========================================================================

  logic [BEAT_W-1:0] slot_data    [4] [ANTENNAS];
  int                slot_owner   [4];
  int                slot_reads   [4];
  logic              release_seen;

  initial begin
    for (int slot = 0; slot < 4; slot++) begin
      slot_owner[slot] = -1;
      slot_reads[slot] = 0;
    end
  end

  function automatic void load_slot(logic [SLOT_W-1:0] slot, weight_set s, int id);
    for (int a = 0; a < loop_antennas; a++) begin
      for (int j = 0; j < loop_layers; j++) begin
        slot_data[slot][a][32*j+:32] = {s.h[a][2*j+1], s.h[a][2*j]};
      end
    end
    slot_owner[slot] = id;
    slot_reads[slot] = 0;
  endfunction

  int releases;
  int releases_before_reset;
  int commits_before_reset;

  // Rows come back the cycle after the request, and noise otherwise
  always @(posedge clk) begin
    if (!rst_n) begin
      hbuf_weight_data <= {16{$urandom}};
      release_seen     <= 1'b0;
    end else begin
      if (weight_hbuf_re) begin
        if (slot_owner[weight_hbuf_slot] < 0) begin
          violation($sformatf("read of slot %0d, which holds no set", weight_hbuf_slot));
        end
        slot_reads[weight_hbuf_slot]++;
        hbuf_weight_data <= slot_data[weight_hbuf_slot][weight_hbuf_row];
      end else begin
        hbuf_weight_data <= {16{$urandom}};
      end
      release_seen <= weight_hbuf_release;
      if (weight_hbuf_release) begin
        if (release_seen) violation("release longer than one cycle");
        check(
          slot_owner[weight_hbuf_release_slot] >= 0
              && slot_reads[weight_hbuf_release_slot] == READS_PER_SET,
          $sformatf(
          "release of slot %0d after %0d reads",
          weight_hbuf_release_slot,
          slot_reads[weight_hbuf_release_slot]
          ));
        if (weight_hbuf_re && weight_hbuf_slot == weight_hbuf_release_slot) begin
          violation("read of a slot in the cycle of its release");
        end
        slot_owner[weight_hbuf_release_slot] = -1;
        releases++;
      end
    end
  end

  // ===========================================================================
  // Inversion driver
  // ===========================================================================

  weight_set              expected_sets   [$];
  inv_set_t               expected_records[$];
  int                     row_gap_max;
  bit                     driver_busy;
  logic      [SLOT_W-1:0] next_slot = '0;
  longint                 first_row_time  [$];

  function automatic inv_set_t make_record(bit precode, logic [SLOT_W-1:0] slot);
    inv_set_t record;
    record                   = '0;
    record.set.desc.seq      = 16'($urandom);
    record.set.desc.tag      = 16'($urandom);
    record.set.desc.mode     = precode ? MODE_PRECODE : MODE_DETECT;
    record.set.desc.k        = 5'(pick(1, 16));
    record.set.desc.re_count = 13'($urandom);
    record.set.desc.s2       = $urandom;
    record.set.desc.shift    = 5'($urandom);
    record.set.status        = status_t'($urandom);
    record.set.slot          = slot;
    record.set.chan_time     = time_now - 32'(pick(0, 4000));
    record.dropped           = 16'($urandom);
    for (int k = 0; k < loop_layers; k++) record.value[k] = $urandom;
    return record;
  endfunction

  task automatic send_set(bit precode, bit boundary = 1'b0);
    weight_set              s;
    inv_set_t               record;
    logic      [SLOT_W-1:0] slot;
    driver_busy = 1'b1;
    // slots are handed out in turn, as the channel buffer may do
    slot        = next_slot;
    while (slot_owner[slot] >= 0) @(negedge clk);
    next_slot = next_slot + 1'b1;
    s         = boundary ? make_boundary_set(precode) : make_set(precode);
    load_slot(slot, s, set_count);
    record = make_record(precode, slot);
    expected_sets.push_back(s);
    expected_records.push_back(record);
    set_count++;
    for (int k = 0; k < loop_layers; k++) begin
      int gap;
      gap = (row_gap_max > 0 && pick(0, 3) == 0) ? pick(1, row_gap_max) : 0;
      repeat (gap) @(negedge clk);
      inv_weight_valid = 1'b1;
      inv_weight_last  = k == LAYERS - 1;
      inv_weight_set   = record;
      for (int j = 0; j < loop_layers; j++) begin
        inv_weight_row[j].re = s.b[k][2*j];
        inv_weight_row[j].im = s.b[k][2*j+1];
      end
      while (!weight_inv_ready) @(negedge clk);
      if (k == 0) first_row_time.push_back(longint'(time_now));
      @(negedge clk);
      inv_weight_valid = 1'b0;
      inv_weight_row   = {LAYERS{64'($urandom)}};
      inv_weight_last  = 1'b0;
    end
    driver_busy = 1'b0;
  endtask

  // ===========================================================================
  // Apply model
  // ===========================================================================

  cq15_t         bank            [TILES] [TILE_SIZE][TILE_SIZE];
  bit            bank_written    [TILES] [TILE_SIZE][TILE_SIZE];
  int            writes;
  logic   [31:0] last_write_time;
  int            ready_delay_max;
  int            ready_wait;
  int            commits;
  longint        commit_time     [    $];
  longint        last_write_cycle[    $];

  initial apply_weight_commit_ready = 1'b0;

  function automatic void clear_written();
    for (int t = 0; t < loop_tiles; t++) begin
      for (int r = 0; r < loop_tile_size; r++) begin
        for (int c = 0; c < loop_tile_size; c++) bank_written[t][r][c] = 1'b0;
      end
    end
  endfunction

  function automatic void compare_bank(weight_set s, inv_set_t record, weight_set_t got);
    int wrong;
    bit all_written;
    wrong       = 0;
    all_written = 1'b1;
    for (int t = 0; t < loop_tiles; t++) begin
      for (int r = 0; r < loop_tile_size; r++) begin
        for (int c = 0; c < loop_tile_size; c++) begin
          logic [15:0] want_re;
          logic [15:0] want_im;
          if (!bank_written[t][r][c]) all_written = 1'b0;
          if (!s.precode) begin
            want_re = s.weight_re[r][16*t+c];
            want_im = s.weight_im[r][16*t+c];
          end else begin
            want_re = s.weight_re[c][16*t+r];
            want_im = s.weight_im[c][16*t+r];
          end
          if (bank[t][r][c].re !== want_re || bank[t][r][c].im !== want_im) begin
            wrong++;
            if (wrong <= 4) begin
              $display("  tile %0d row %0d column %0d: got %h %h, expected %h %h", t, r, c,
                       bank[t][r][c].re, bank[t][r][c].im, want_re, want_im);
            end
          end
        end
      end
    end
    check(wrong == 0, $sformatf(
          "set %0d (%s): %0d weights differ", commits, s.precode ? "precoding" : "detection", wrong
          ));
    check(all_written, $sformatf("set %0d: bank not fully written", commits));
    check(writes == WRITES_PER_SET, $sformatf("set %0d: %0d bank writes", commits, writes));
    for (int k = 0; k < loop_layers; k++) begin
      logic signed [7:0] got_exponent;
      logic signed [7:0] want_exponent;
      got_exponent  = got.exponent[k];
      want_exponent = s.exponent[k];
      check(got_exponent === want_exponent, $sformatf(
            "set %0d row %0d: exponent %0d, expected %0d", commits, k, got_exponent, want_exponent
            ));
    end
    check(got.inv === record, $sformatf("set %0d: record differs", commits));
    check(got.latency === last_write_time - record.set.chan_time, $sformatf(
          "set %0d: latency %0d, expected %0d",
          commits,
          got.latency,
          last_write_time - record.set.chan_time
          ));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      apply_weight_commit_ready <= 1'b0;
      ready_wait                <= pick(1, 20);
    end else begin
      if (weight_apply_we) begin
        if (!apply_weight_commit_ready) violation("bank write while the shadow bank is not free");
        if (weight_apply_commit_valid) violation("bank write in the cycle of the commit");
        for (int i = 0; i < loop_tile_size; i++) begin
          if (weight_apply_column) begin
            bank[weight_apply_tile][i][weight_apply_index]         = weight_apply_data[i];
            bank_written[weight_apply_tile][i][weight_apply_index] = 1'b1;
          end else begin
            bank[weight_apply_tile][weight_apply_index][i]         = weight_apply_data[i];
            bank_written[weight_apply_tile][weight_apply_index][i] = 1'b1;
          end
        end
        writes++;
        last_write_time = time_now;
      end
      if (weight_apply_commit_valid && apply_weight_commit_ready) begin
        if (expected_sets.size() == 0) begin
          violation("commit with no set expected");
        end else begin
          compare_bank(expected_sets.pop_front(), expected_records.pop_front(), weight_apply_set);
          last_write_cycle.push_back(longint'(last_write_time));
        end
        commit_time.push_back(longint'(time_now));
        commits++;
        writes = 0;
        clear_written();
        // A bank that swaps at once keeps ready high through the commit
        begin
          int delay;
          delay = (pick(0, 3) == 0) ? 0 : pick(1, ready_delay_max);
          apply_weight_commit_ready <= delay == 0;
          ready_wait                <= delay;
        end
      end else if (!apply_weight_commit_ready) begin
        if (ready_wait <= 1) apply_weight_commit_ready <= 1'b1;
        ready_wait <= ready_wait - 1;
      end
    end
  end

  // ===========================================================================
  // Reset behaviour
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      if (weight_inv_ready || weight_hbuf_re || weight_hbuf_release || weight_apply_we
          || weight_apply_commit_valid) begin
        violation("ready or valid output high during reset");
      end
    end
  end

  task automatic flush_models();
    expected_sets.delete();
    expected_records.delete();
    for (int slot = 0; slot < 4; slot++) slot_owner[slot] = -1;
    writes = 0;
    clear_written();
  endtask

  task automatic wait_idle();
    int guard;
    guard = 0;
    while ((expected_sets.size() != 0 || driver_busy) && guard < 400000) begin
      @(negedge clk);
      guard++;
    end
    if (guard >= 400000) violation("time-out waiting for the sets to commit");
    repeat (20) @(negedge clk);
    check(releases - releases_before_reset == commits - commits_before_reset, $sformatf(
          "%0d releases for %0d commits",
          releases - releases_before_reset,
          commits - commits_before_reset
          ));
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  int unsigned random_sets;
  int unsigned stream_sets;

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("random_sets=%d", random_sets)) random_sets = 60;
    if (!$value$plusargs("stream_sets=%d", stream_sets)) stream_sets = 16;
    row_gap_max     = 3;
    ready_delay_max = 300;

    repeat (5) @(negedge clk);
    rst_n = 1'b1;


    // weights that round to the saturation limits
    for (int i = 0; i < 4; i++) send_set(i % 2 == 1, 1'b1);

    // random modes, gaps and bank delays
    for (int i = 0; i < int'(random_sets); i++) begin
      send_set(pick(0, 1) == 1);
      if (pick(0, 9) == 0) repeat (pick(1, 2000)) @(negedge clk);
    end
    wait_idle();
    $display("random: %0d sets committed", commits);

    // back to back, no gaps, bank free one cycle after each commit
    row_gap_max     = 0;
    ready_delay_max = 1;
    begin
      int first;
      first = commits;
      for (int i = 0; i < int'(stream_sets); i++) send_set(i % 2 == 1);
      wait_idle();
      begin
        longint total;
        longint shortest;
        longint longest;
        int     count;
        total    = 0;
        shortest = 1 << 30;
        longest  = 0;
        count    = 0;
        // the first few intervals include the pipeline fill
        for (int i = first + 3; i < commits; i++) begin
          longint interval;
          interval = commit_time[i] - commit_time[i-1];
          total += interval;
          count++;
          if (interval < shortest) shortest = interval;
          if (interval > longest) longest = interval;
        end
        $display("back to back: %0d sets, cycles per set %0.1f (min %0d, max %0d)", count,
                 real'(total) / count, shortest, longest);
        check(count > 0 && longest <= longint'(SUSTAINED_LIMIT), $sformatf(
              "sustained cycles per set above %0d", SUSTAINED_LIMIT));
      end
    end

    // one set into an idle stage
    for (int mode = 0; mode < 2; mode++) begin
      int first_commit;
      first_commit = commits;
      send_set(mode == 1);
      wait_idle();
      $display("idle %s set: %0d cycles from row 0 accepted to last weight written",
               mode != 0 ? "precoding" : "detection",
               last_write_cycle[first_commit] - first_row_time[first_row_time.size()-1]);
    end

    // reset with sets in flight, then a clean run
    row_gap_max     = 2;
    ready_delay_max = 50;
    fork
      begin
        for (int i = 0; i < 4; i++) send_set(pick(0, 1) == 1);
      end
    join_none
    repeat (pick(1200, 2500)) @(negedge clk);
    disable fork;
    rst_n            = 1'b0;
    inv_weight_valid = 1'b0;
    driver_busy      = 1'b0;
    flush_models();
    releases_before_reset = releases;
    commits_before_reset  = commits;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < 4; i++) send_set(i % 2 == 1);
    wait_idle();

    check(releases == releases_before_reset + 4 && commits == commits_before_reset + 4, $sformatf(
          "after reset: %0d commits and %0d releases, expected 4 of each",
          commits - commits_before_reset,
          releases - releases_before_reset
          ));
    $display("sets %0d, commits %0d, releases %0d", set_count, commits, releases);
    $display("events: conversion ties %0d, weight ties %0d, saturations %0d high %0d low,",
             count_convert_tie, count_weight_tie, count_saturate_high, count_saturate_low);
    $display(
      "        detection rounds to 2^15 %0d, precoding to 2^16 %0d, zero rows %0d, subnormals %0d,",
      count_detect_round_to_limit, count_precode_round_to_limit, count_zero_row, count_subnormal);
    $display("        exponent limits %0d high %0d low", count_clamp_high, count_clamp_low);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on BLKSEQ */
