// =============================================================================
// ils_mmse_inv_tb.sv : Inversion unit testbench
// =============================================================================

module ils_mmse_inv_tb;

  import ils_mmse_pkg::*;
  import ils_mmse_model_pkg::*;

  localparam int REPORT_LIMIT = 20;
  localparam int WATCHDOG_CYCLES = 50000;
  localparam int HOLD_SETS = 12;
  localparam int ISOLATED_SETS = 12;
  localparam int STREAM_SETS = 24;

  // ===========================================================================
  // Cases and expected results
  // ===========================================================================

  class inv_case;
    string        label;
    bit           mode;
    bit    [ 4:0] k_field;
    bit    [31:0] s2;
    bit           illegal;
    cf_t          a             [16] [16];
    cf_t          b             [16] [16];
    bit    [31:0] value         [16];
    bit    [15:0] dropped;
    bit           inv_failed;
    bit           layer_dropped;

    function void predict();
      invert(a, s2, mode, k_field, illegal, b, value, dropped, inv_failed, layer_dropped);
    endfunction
  endclass

  typedef struct {
    int   case_index;
    set_t set;
  } sent_t;

  inv_case     cases   [$];
  sent_t       expected[$];

  int unsigned passed;
  int unsigned failed;
  int          dump_fd;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= REPORT_LIMIT) $display("FAIL %s", what);
    end
  endfunction

  task automatic load_cases(string path);
    int    fd;
    int    code;
    string source;
    string word;
    int    mode;
    int    k;
    int    illegal;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      check(1'b0, $sformatf("cannot open case file %s", path));
      return;
    end
    while (!$feof(
      fd
    )) begin
      inv_case item = new();
      code = $fscanf(fd, " case %s %d %d %h %d %s", source, mode, k, item.s2, illegal, item.label);
      if (code != 6) break;
      item.mode    = mode[0];
      item.k_field = 5'(k);
      item.illegal = illegal[0];
      code         = $fscanf(fd, " %s", word);
      if (source == "h") begin
        beat_bits_t h[64];
        for (int m = 0; m < 64; m++) begin
          for (int j = 0; j < 16; j++) code = $fscanf(fd, " %h", h[m][32*j+:32]);
        end
        gram(h, item.k_field, item.s2, item.a);
      end else begin
        for (int i = 0; i < 16; i++) begin
          for (int j = 0; j < 16; j++) item.a[i][j] = '0;
          for (int j = i; j < 16; j++) code = $fscanf(fd, " %h", item.a[i][j]);
        end
      end
      item.predict();
      cases.push_back(item);
    end
    $fclose(fd);
    check(cases.size() > 0, "no case read");
    $display("cases: %0d", cases.size());
  endtask

  // ===========================================================================
  // Unit under test
  // ===========================================================================

  logic     clk;
  logic     rst_n;
  logic     gram_inv_valid;
  logic     inv_gram_ready;
  cf32_t    gram_inv_entry;
  logic     gram_inv_last;
  set_t     gram_inv_set;
  logic     inv_weight_valid;
  logic     weight_inv_ready;
  frow_t    inv_weight_row;
  logic     inv_weight_last;
  inv_set_t inv_weight_set;

  ils_mmse_inv u_inv (
    .clk             (clk),
    .rst_n           (rst_n),
    .gram_inv_valid  (gram_inv_valid),
    .inv_gram_ready  (inv_gram_ready),
    .gram_inv_entry  (gram_inv_entry),
    .gram_inv_last   (gram_inv_last),
    .gram_inv_set    (gram_inv_set),
    .inv_weight_valid(inv_weight_valid),
    .weight_inv_ready(weight_inv_ready),
    .inv_weight_row  (inv_weight_row),
    .inv_weight_last (inv_weight_last),
    .inv_weight_set  (inv_weight_set)
  );

  initial clk = 1'b0;
  always #1ns clk = ~clk;

  // ===========================================================================
  // Time base and watchdog
  // ===========================================================================

  longint cycle;
  longint last_progress;
  bit     driver_busy;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && (expected.size() != 0 || driver_busy) &&
        cycle - last_progress > longint'(WATCHDOG_CYCLES)) begin
      check(1'b0, $sformatf(
            "watchdog: no progress for %0d cycles, %0d sets outstanding",
            WATCHDOG_CYCLES,
            expected.size()
            ));
      finish_run();
    end
  end

  // ===========================================================================
  // Source
  // ===========================================================================

  int unsigned        gap_percent;
  int unsigned        gap_max;
  int unsigned        stall_percent;
  int unsigned        stall_max;
  bit          [15:0] next_seq;
  bit                 abort;
  longint             taken_cycle;
  longint             first_taken   [$];

  function automatic set_t make_set(inv_case item);
    set_t set;
    set.desc.seq            = next_seq;
    set.desc.tag            = 16'($urandom);
    set.desc.mode           = mode_e'(item.mode);
    set.desc.k              = item.k_field;
    set.desc.re_count       = 13'($urandom_range(1, 4096));
    set.desc.s2             = item.s2;
    set.desc.shift          = 5'($urandom);
    set.status              = '0;
    set.status.desc_illegal = item.illegal;
    set.status.chan_early   = ($urandom_range(0, 9) == 0);
    set.status.chan_long    = ($urandom_range(0, 9) == 0);
    set.slot                = SLOT_W'($urandom);
    set.chan_time           = $urandom;
    next_seq++;
    return set;
  endfunction

  // Ready is sampled at the falling edge, where every input has settled, so
  // the transfer decision never races the rising edge.
  task automatic wait_taken();
    bit taken;
    do begin
      @(negedge clk);
      taken       = inv_gram_ready === 1'b1;
      taken_cycle = cycle;
      @(posedge clk);
    end while (!taken && !abort);
  endtask

  task automatic drive_idle();
    gram_inv_valid <= 1'b0;
    gram_inv_entry <= '0;
    gram_inv_last  <= 1'b0;
    gram_inv_set   <= '0;
  endtask

  // Valid is dropped only by drive_idle from the phases. In the simulator
  // an idle assignment and the next set's first beat in one time step lost
  // the beat, so send_set never idles the bus itself.
  task automatic send_set(int case_index);
    inv_case item = cases[case_index];
    sent_t   sent;
    int      beat;
    sent.case_index = case_index;
    sent.set        = make_set(item);
    beat            = 0;
    driver_busy     = 1'b1;
    for (int i = 0; i < 16; i++) begin
      for (int j = i; j < 16; j++) begin
        if (gap_percent != 0 && $urandom_range(0, 99) < gap_percent) begin
          gram_inv_valid <= 1'b0;
          repeat ($urandom_range(1, gap_max)) @(posedge clk);
        end
        gram_inv_valid <= 1'b1;
        gram_inv_entry <= cf32_t'(item.a[i][j]);
        gram_inv_last  <= (beat == 135);
        gram_inv_set   <= sent.set;
        wait_taken();
        if (abort) break;
        if (beat == 0) begin
          expected.push_back(sent);
          first_taken.push_back(taken_cycle);
        end
        last_progress = cycle;
        beat++;
      end
      if (abort) break;
    end
    driver_busy = 1'b0;
  endtask

  // ===========================================================================
  // Sink
  // ===========================================================================

  initial begin
    int unsigned stall;
    stall            = 0;
    weight_inv_ready = 1'b0;
    forever begin
      if (stall == 0 && stall_percent != 0 && $urandom_range(0, 99) < stall_percent)
        stall = $urandom_range(1, stall_max);
      weight_inv_ready <= (stall == 0);
      @(posedge clk);
      if (stall != 0) stall--;
    end
  end

  // ===========================================================================
  // Monitor and scoreboard
  // ===========================================================================

  int          row;
  frow_t       rows         [16];
  longint      set_done     [ $];
  int unsigned sets_checked;
  logic        held_valid;
  frow_t       held_row;
  logic        held_last;
  inv_set_t    held_set;
  inv_set_t    first_set;

  task automatic finish_set();
    sent_t    sent = expected.pop_front();
    inv_case  item = cases[sent.case_index];
    inv_set_t want;
    bit       rows_ok;
    string    where;

    want.set                      = sent.set;
    want.set.status.inv_failed    = item.inv_failed;
    want.set.status.layer_dropped = item.layer_dropped;
    want.dropped                  = item.dropped;
    for (int k = 0; k < 16; k++) want.value[k] = item.value[k];
    where = $sformatf(
      "set %04h (case %0d %s, mode %0d, K %0d)",
      sent.set.desc.seq,
      sent.case_index,
      item.label,
      item.mode,
      item.k_field
    );

    rows_ok = 1'b1;
    for (int k = 0; k < 16; k++) begin
      for (int j = 0; j < 16; j++) begin
        if (rows[k][j] !== item.b[k][j]) begin
          if (rows_ok) begin
            check(1'b0, $sformatf(
                  "%s: B(%0d,%0d) %h, expected %h", where, k, j, rows[k][j], item.b[k][j]));
          end
          rows_ok = 1'b0;
        end
      end
    end
    if (rows_ok) passed++;
    check(first_set.set === want.set, $sformatf(
          "%s: set record %h, expected %h (status %b, expected %b)",
          where,
          first_set.set,
          want.set,
          first_set.set.status,
          want.set.status
          ));
    check(first_set.dropped === want.dropped, $sformatf(
          "%s: dropped %h, expected %h", where, first_set.dropped, want.dropped));
    for (int k = 0; k < 16; k++) begin
      check(first_set.value[k] === want.value[k], $sformatf(
            "%s: value %0d %h, expected %h", where, k, first_set.value[k], want.value[k]));
    end

    if (dump_fd != 0) begin
      $fwrite(dump_fd, "set %0d %0d %08h %0d %04h %0d %s\n", item.mode, item.k_field, item.s2,
              item.illegal, first_set.dropped, first_set.set.status.inv_failed, item.label);
      $fwrite(dump_fd, "a");
      for (int i = 0; i < 16; i++) begin
        for (int j = i; j < 16; j++) $fwrite(dump_fd, " %016h", item.a[i][j]);
      end
      $fwrite(dump_fd, "\nb");
      for (int k = 0; k < 16; k++) begin
        for (int j = 0; j < 16; j++) $fwrite(dump_fd, " %016h", rows[k][j]);
      end
      $fwrite(dump_fd, "\nv");
      for (int k = 0; k < 16; k++) $fwrite(dump_fd, " %08h", first_set.value[k]);
      $fwrite(dump_fd, "\n");
    end
    sets_checked++;
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      row        <= 0;
      held_valid <= 1'b0;
    end else begin
      // held output stays unchanged
      if (held_valid) begin
        check(
          inv_weight_valid === 1'b1 && inv_weight_row === held_row &&
              inv_weight_last === held_last && inv_weight_set === held_set,
          $sformatf("output changed while stalled at cycle %0d", cycle));
      end
      held_valid <= inv_weight_valid && !weight_inv_ready;
      held_row   <= inv_weight_row;
      held_last  <= inv_weight_last;
      held_set   <= inv_weight_set;

      if (inv_weight_valid && weight_inv_ready) begin
        last_progress = cycle;
        if (expected.size() == 0) begin
          check(1'b0, $sformatf("output row with no set outstanding at cycle %0d", cycle));
        end else begin
          rows[row] = inv_weight_row;
          if (row == 0) first_set = inv_weight_set;
          else
            check(inv_weight_set === first_set, $sformatf(
                  "set record changed inside set %04h", first_set.set.desc.seq));
          check(inv_weight_last === (row == 15), $sformatf(
                "last %b on row %0d of set %04h", inv_weight_last, row, expected[0].set.desc.seq));
          if (row == 15) begin
            finish_set();
            set_done.push_back(cycle);
            row <= 0;
          end else begin
            row <= row + 1;
          end
        end
      end
    end
  end

  // input beats as the unit takes them
  int in_beat;

  always @(negedge clk) begin
    if (!rst_n) begin
      in_beat <= 0;
    end else if (gram_inv_valid && inv_gram_ready) begin
      check(gram_inv_last == (in_beat == 135), $sformatf(
            "bench: A last %b on beat %0d at cycle %0d", gram_inv_last, in_beat, cycle));
      in_beat <= (in_beat == 135) ? 0 : in_beat + 1;
    end
  end

  // every valid and ready low in reset
  always @(negedge clk) begin
    if (!rst_n) begin
      check(inv_gram_ready === 1'b0 && inv_weight_valid === 1'b0, $sformatf(
            "ready or valid high in reset at cycle %0d", cycle));
    end
  end

  // ===========================================================================
  // Phases
  // ===========================================================================

  task automatic wait_drained();
    while (expected.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  task automatic reset_unit(int cycles);
    rst_n <= 1'b0;
    drive_idle();
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // sets taken alone, output always ready
  task automatic phase_isolated();
    longint low = 0;
    longint high = 0;
    gap_percent   = 0;
    stall_percent = 0;
    for (int n = 0; n < ISOLATED_SETS && n < cases.size(); n++) begin
      longint span;
      int     done_before = set_done.size();
      send_set(n);
      drive_idle();
      wait_drained();
      if (set_done.size() == done_before + 1) begin
        span = set_done[$] - first_taken[$];
        if (n == 0 || span < low) low = span;
        if (n == 0 || span > high) high = span;
      end
    end
    $display("cycles per set, first A beat taken to last B row sent: %0d to %0d", low, high);
  endtask

  // back to back, output always ready
  task automatic phase_stream();
    int     first = set_done.size();
    longint rate_x100;
    gap_percent   = 0;
    stall_percent = 0;
    for (int n = 0; n < STREAM_SETS; n++) send_set(n % cases.size());
    drive_idle();
    wait_drained();
    if (set_done.size() == first + STREAM_SETS) begin
      rate_x100 = ((set_done[$] - set_done[first]) * 100) / 64'(STREAM_SETS - 1);
      $display("sustained rate back to back: %0d.%02d cycles per set", rate_x100 / 100,
               rate_x100 % 100);
    end
  endtask

  // every case with random gaps and backpressure
  task automatic phase_random();
    gap_percent   = 20;
    gap_max       = 6;
    stall_percent = 25;
    stall_max     = 8;
    for (int n = 0; n < cases.size(); n++) send_set(n);
    drive_idle();
    wait_drained();
    gap_percent   = 0;
    stall_percent = 60;
    stall_max     = 3;
    for (int n = cases.size() - 1; n >= 0; n -= 3) send_set(n);
    drive_idle();
    wait_drained();
    stall_percent = 0;
  endtask

  // back to back with the output held for up to 3,000 cycles at a time, so
  // that further sets wait for both B halves and their records
  task automatic phase_hold();
    gap_percent   = 0;
    stall_percent = 2;
    stall_max     = 3000;
    for (int n = 0; n < HOLD_SETS && n < cases.size(); n++) send_set((7 * n) % cases.size());
    drive_idle();
    wait_drained();
    stall_percent = 0;
  endtask

  // reset in the middle of a set, then normal sets
  task automatic phase_reset();
    fork
      send_set(1);
    join_none
    repeat (60) @(posedge clk);
    abort = 1'b1;
    while (driver_busy) @(posedge clk);
    reset_unit(5);
    abort = 1'b0;
    expected.delete();
    first_taken.delete();
    for (int n = 2; n < 6; n++) send_set(n);
    drive_idle();
    wait_drained();
  endtask

  task automatic finish_run();
    $display("sets checked: %0d", sets_checked);
    $display("%0d passed, %0d failed", passed, failed);
    if (dump_fd != 0) $fclose(dump_fd);
    $finish;
  endtask

  initial begin
    string cases_path;
    string dump_path;
    passed        = 0;
    failed        = 0;
    sets_checked  = 0;
    cycle         = 0;
    last_progress = 0;
    driver_busy   = 1'b0;
    next_seq      = 16'h0100;
    abort         = 1'b0;
    gap_percent   = 0;
    gap_max       = 1;
    stall_percent = 0;
    stall_max     = 1;
    if (!$value$plusargs("cases=%s", cases_path)) cases_path = "cases.txt";
    if (!$value$plusargs("dump=%s", dump_path)) dump_path = "inv_dump.txt";
    dump_fd = $fopen(dump_path, "w");
    load_cases(cases_path);
    rst_n = 1'b0;
    drive_idle();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (cases.size() != 0) begin
      phase_isolated();
      phase_stream();
      phase_random();
      phase_hold();
      phase_reset();
    end
    finish_run();
  end

endmodule
