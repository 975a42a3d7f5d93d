// =============================================================================
// ils_axi_tb_tests.svh : Test sequences
// =============================================================================

// ===========================================================================
// Random burst knobs
// ===========================================================================

int unsigned dmem_pct = 80;
int unsigned pmem_pct = 10;
int unsigned narrow_pct = 20;
int unsigned strobe_pct = 10;
int unsigned hot_pct = 50;
int unsigned hot_words = 8;
int unsigned max_incr_len = 15;
bit pmem_en;

int unsigned tests_passed;
int unsigned tests_failed;

localparam int unsigned IDLE_TIMEOUT = 400000;

function automatic bus_t random_bus();
  bus_t value;
  for (int chunk = 0; chunk < AXI_DATA_W / 32; chunk++) begin
    value[32*chunk+:32] = $urandom;
  end
  return value;
endfunction

// Strobes stay inside the transfer, and random ones mix whole, empty and
// partial 32-bit words.
function automatic burst_item make_burst(bit is_write, longint unsigned addr, int len, int size,
                                         kind_e kind, bit random_strobes);
  burst_item burst = new();
  burst.is_write = is_write;
  burst.id       = $urandom_range(15);
  burst.addr     = addr;
  burst.len      = len;
  burst.size     = size;
  burst.kind     = kind;
  plan_beats(burst);
  if (is_write) begin
    foreach (burst.beats[n]) begin
      beat_item beat = burst.beats[n];
      beat.data = random_bus();
      for (int byte_index = 0; byte_index < BUS_BYTES; byte_index++) begin
        beat.strb[byte_index] = beat.in_window(byte_index);
      end
      if (random_strobes) begin
        for (int unit = 0; unit < BUS_BYTES / 4; unit++) begin
          int pick = $urandom_range(99);
          if (pick >= 85) begin
            beat.strb[4*unit+:4] = beat.strb[4*unit+:4] & 4'($urandom);
          end else if (pick >= 70) begin
            beat.strb[4*unit+:4] = '0;
          end
        end
      end
    end
    plan_write(burst, pmem_en);
  end else begin
    plan_read(burst, pmem_en);
  end
  return burst;
endfunction

function automatic burst_item random_burst(bit is_write);
  int unsigned     pick = $urandom_range(99);
  int              size = BUS_OFS_W;
  int              len;
  kind_e           kind;
  longint unsigned base;
  longint unsigned limit;
  longint unsigned addr;
  longint unsigned number_bytes;

  if ($urandom_range(99) < narrow_pct) begin
    size = ($urandom_range(9) < 2) ? $urandom_range(1) : $urandom_range(2, BUS_OFS_W);
  end
  number_bytes = longint'(1) << size;

  case ($urandom_range(
    3
  ))
    0:       kind = KIND_FIXED;
    1:       kind = KIND_WRAP;
    default: kind = KIND_INCR;
  endcase
  case (kind)
    KIND_WRAP:  len = (2 << $urandom_range(3)) - 1;
    KIND_FIXED: len = $urandom_range(15);
    default:    len = $urandom_range(max_incr_len);
  endcase

  if (pick < dmem_pct) begin
    base  = 0;
    limit = ($urandom_range(99) < hot_pct) ? longint'(hot_words) * LANES * 8 : DMEM_BYTES;
  end else if (pick < dmem_pct + pmem_pct) begin
    base  = PMEM_BASE_ADDR;
    limit = PMEM_END_ADDR;
  end else begin
    case ($urandom_range(
      2
    ))
      0:       base = (DMEM_BYTES < PMEM_BASE_ADDR) ? DMEM_BYTES : PMEM_END_ADDR;
      1:       base = PMEM_END_ADDR;
      default: base = 64'h4000_0000;
    endcase
    limit = base + 64'h8000;
  end
  addr = base + longint'($urandom_range(int'(limit - base - 1)));
  if ((kind == KIND_WRAP) || ($urandom_range(99) < 80)) begin
    addr = (addr / number_bytes) * number_bytes;
  end

  // an incrementing burst stays inside its 4 KB page
  if (kind == KIND_INCR) begin
    longint unsigned page_end = (addr / PAGE_BYTES + 1) * PAGE_BYTES;
    longint unsigned room = (page_end - (addr / number_bytes) * number_bytes) / number_bytes;
    if (longint'(len + 1) > room) begin
      len = int'(room) - 1;
    end
  end

  return make_burst(is_write, addr, len, size, kind, $urandom_range(99) < strobe_pct);
endfunction

function automatic void issue(burst_item burst);
  monitor.expect_burst(burst);
  master.submit(burst);
endfunction

function automatic bit all_idle();
  return (master.aw_queue.size() == 0) && (master.w_queue.size() == 0)
           && (master.ar_queue.size() == 0) && (master.outstanding() == 0) && monitor.idle();
endfunction

task automatic wait_idle(string what);
  int unsigned waited = 0;
  while (!all_idle()) begin
    @(posedge clk);
    waited++;
    if (waited > IDLE_TIMEOUT) begin
      tb_error($sformatf(
               "%s did not finish: %0d writes and %0d reads outstanding",
               what,
               master.b_queue.size(),
               master.r_queue.size()
               ));
      return;
    end
  end
  repeat (4) @(posedge clk);
endtask

task automatic set_pmem_en(bit value);
  wait_idle("traffic before a program memory access change");
  @(negedge clk);
  pmem_en     = value;
  vif.pmem_en = value;
  @(negedge clk);
endtask

function automatic void quiet_master();
  master.aw_gap      = 0;
  master.w_gap       = 0;
  master.ar_gap      = 0;
  master.bready_pct  = 100;
  master.rready_pct  = 100;
  master.rready_hold = 1'b0;
endfunction

function automatic void busy_master();
  master.aw_gap      = 30;
  master.w_gap       = 20;
  master.ar_gap      = 30;
  master.bready_pct  = 70;
  master.rready_pct  = 70;
  master.rready_hold = 1'b0;
endfunction

// Cycles without a handshake between the first and the last one
function automatic longint unsigned bubbles(longint unsigned first, longint unsigned last,
                                            longint unsigned count);
  return (count == 0) ? 0 : (last - first + 1) - count;
endfunction

task automatic run_random(int unsigned bursts, int unsigned max_outstanding);
  for (int unsigned n = 0; n < bursts; n++) begin
    while (master.outstanding() >= max_outstanding) begin
      @(posedge clk);
    end
    issue(random_burst($urandom_range(1)));
    repeat ($urandom_range(3)) @(posedge clk);
  end
  wait_idle("random traffic");
endtask

task automatic begin_test(string name, output int unsigned errors_before);
  $display("---- %s", name);
  errors_before = error_count;
  max_wait      = 0;
  master.clear_stats();
  core.ops            = 0;
  core.withheld       = 0;
  core.halves_checked = 0;
endtask

// A test that compared nothing has not shown anything
task automatic end_test(string name, int unsigned errors_before, bit needs_reads = 1'b1,
                        bit needs_core = 1'b0);
  $display("checked %0d read bytes, %0d core load words; B OKAY/SLVERR/DECERR %0d/%0d/%0d,",
           master.bytes_checked, core.halves_checked, master.b_resp_count[RESP_OKAY_CODE],
           master.b_resp_count[RESP_SLVERR_CODE], master.b_resp_count[RESP_DECERR_CODE]);
  $display("R OKAY/SLVERR/DECERR %0d/%0d/%0d; core ops %0d, withheld %0d; longest host wait %0d",
           master.r_resp_count[RESP_OKAY_CODE], master.r_resp_count[RESP_SLVERR_CODE],
           master.r_resp_count[RESP_DECERR_CODE], core.ops, core.withheld, max_wait);
  if (needs_reads && (master.bytes_checked == 0)) begin
    tb_error("no read data was compared");
  end
  if (needs_core && (core.halves_checked == 0)) begin
    tb_error("no core load was compared");
  end
  if (error_count == errors_before) begin
    $display("PASS %s", name);
    tests_passed++;
  end else begin
    $display("FAIL %s (%0d errors)", name, error_count - errors_before);
    tests_failed++;
  end
endtask

// ===========================================================================
// Reset
// ===========================================================================

task automatic apply_reset(int unsigned cycles);
  master.enabled = 1'b0;
  vif.rst_n      = 1'b0;
  master.abort();
  monitor.abort();
  core.abort();
  mem.forget();
  repeat (cycles) @(negedge clk);
  vif.rst_n = 1'b1;
  repeat (2) @(negedge clk);
  master.enabled = 1'b1;
endtask

task automatic test_reset();
  int unsigned errors_before;
  begin_test("reset_quiet", errors_before);
  master.enabled = 1'b0;
  vif.rst_n      = 1'b0;
  mem.forget();
  repeat (12) begin
    @(negedge clk);
    vif.awvalid = 1'b1;
    vif.awaddr  = $urandom_range(1023);
    vif.awlen   = 8'($urandom_range(3));
    vif.awsize  = 3'(BUS_OFS_W);
    vif.awburst = 2'(KIND_INCR);
    vif.wvalid  = 1'b1;
    vif.wdata   = random_bus();
    vif.wstrb   = '1;
    vif.arvalid = 1'b1;
    vif.araddr  = $urandom_range(1023);
    vif.arlen   = 8'($urandom_range(3));
    vif.arsize  = 3'(BUS_OFS_W);
    vif.arburst = 2'(KIND_INCR);
    vif.bready  = 1'b1;
    vif.rready  = 1'b1;
    @(posedge clk);
    if (vif.awready || vif.wready || vif.arready || vif.bvalid || vif.rvalid) begin
      tb_error("transfer accepted or offered in reset");
    end
    if ((vif.wr_mask_m != '0) || (vif.rd_req_m != '0) || vif.pmem_req) begin
      tb_error("memory access in reset");
    end
  end
  @(negedge clk);
  master.idle_outputs();
  vif.rst_n = 1'b1;
  repeat (4) @(negedge clk);
  master.enabled = 1'b1;
  end_test("reset_quiet", errors_before, 1'b0);
endtask

// ===========================================================================
// Whole-memory fill and readback, streaming
// ===========================================================================

task automatic fill_memory(bit check_stream);
  longint unsigned page_beats = PAGE_BYTES / BUS_BYTES;
  longint unsigned gaps;

  quiet_master();
  set_pmem_en(1'b1);

  master.clear_stream();
  for (longint unsigned page = 0; page < DMEM_BYTES / PAGE_BYTES; page++) begin
    issue(make_burst(1'b1, page * PAGE_BYTES, int'(page_beats) - 1, BUS_OFS_W, KIND_INCR, 1'b0));
  end
  wait_idle("data memory fill");
  gaps = bubbles(master.w_first, master.w_last, master.w_count);
  $display("write stream: %0d beats, %0d idle cycles", master.w_count, gaps);
  if (check_stream && (gaps > 2)) begin
    tb_error($sformatf("write channel did not stream: %0d idle cycles", gaps));
  end

  for (longint unsigned page = PMEM_BASE_ADDR; page < PMEM_END_ADDR; page += PAGE_BYTES) begin
    issue(make_burst(1'b1, page, int'(page_beats) - 1, BUS_OFS_W, KIND_INCR, 1'b0));
  end
  wait_idle("program memory fill");

  master.clear_stream();
  for (longint unsigned page = 0; page < DMEM_BYTES / PAGE_BYTES; page++) begin
    issue(make_burst(1'b0, page * PAGE_BYTES, int'(page_beats) - 1, BUS_OFS_W, KIND_INCR, 1'b0));
  end
  wait_idle("data memory readback");
  gaps = bubbles(master.r_first, master.r_last, master.r_count);
  $display("read stream: %0d beats, %0d idle cycles", master.r_count, gaps);
  if (check_stream && (gaps > 0)) begin
    tb_error($sformatf("read channel did not stream: %0d idle cycles", gaps));
  end

  for (longint unsigned page = PMEM_BASE_ADDR; page < PMEM_END_ADDR; page += PAGE_BYTES) begin
    issue(make_burst(1'b0, page, int'(page_beats) - 1, BUS_OFS_W, KIND_INCR, 1'b0));
  end
  wait_idle("program memory readback");
endtask

task automatic test_fill();
  int unsigned errors_before;
  begin_test("fill_stream", errors_before);
  core.mode = CORE_OFF;
  fill_memory(1'b1);
  end_test("fill_stream", errors_before);
endtask

// Reads and writes on different sub-banks must both stream at once
task automatic test_stream_both();
  int unsigned     errors_before;
  longint unsigned write_gaps;
  longint unsigned read_gaps;
  longint unsigned page_beats = PAGE_BYTES / BUS_BYTES;
  longint unsigned half_pages = DMEM_BYTES / PAGE_BYTES / 2;

  begin_test("stream_both", errors_before);
  core.mode = CORE_OFF;
  quiet_master();

  master.clear_stream();
  for (int burst = 0; burst < 16; burst++) begin
    issue(make_burst(1'b1, 0, 15, BUS_OFS_W, KIND_FIXED, 1'b0));
    issue(make_burst(1'b0, LANES * 8, 15, BUS_OFS_W, KIND_FIXED, 1'b0));
  end
  wait_idle("fixed streams");
  write_gaps = bubbles(master.w_first, master.w_last, master.w_count);
  read_gaps  = bubbles(master.r_first, master.r_last, master.r_count);
  $display("fixed streams: %0d writes with %0d idle cycles, %0d reads with %0d idle cycles",
           master.w_count, write_gaps, master.r_count, read_gaps);
  if ((write_gaps > 2) || (read_gaps > 0)) begin
    tb_error("read and write channels did not stream together");
  end
  if ((master.r_first > master.w_last) || (master.w_first > master.r_last)) begin
    tb_error("read and write streams did not overlap");
  end

  // incrementing streams meet on a sub-bank now and then
  if (half_pages != 0) begin
    master.clear_stream();
    for (longint unsigned page = 0; page < half_pages; page++) begin
      issue(make_burst(
            1'b1, (page + half_pages) * PAGE_BYTES, int'(page_beats) - 1, BUS_OFS_W, KIND_INCR, 1'b0
            ));
      issue(make_burst(1'b0, page * PAGE_BYTES, int'(page_beats) - 1, BUS_OFS_W, KIND_INCR, 1'b0));
    end
    wait_idle("incrementing streams");
    write_gaps = bubbles(master.w_first, master.w_last, master.w_count);
    read_gaps  = bubbles(master.r_first, master.r_last, master.r_count);
    $display("incrementing streams: %0d writes with %0d idle cycles, %0d reads with %0d %s",
             master.w_count, write_gaps, master.r_count, read_gaps, "idle cycles");
    if ((write_gaps > master.w_count / 8) || (read_gaps > master.r_count / 8)) begin
      tb_error("incrementing read and write streams lost more than one beat in eight");
    end
  end
  end_test("stream_both", errors_before);
endtask

// ===========================================================================
// Random traffic
// ===========================================================================

task automatic test_narrow();
  int unsigned errors_before;
  begin_test("narrow_wrap_fixed_errors", errors_before);
  core.mode = CORE_OFF;
  busy_master();
  narrow_pct = 80;
  strobe_pct = 40;
  dmem_pct   = 70;
  pmem_pct   = 15;
  set_pmem_en(1'b1);
  run_random(1500, 8);
  end_test("narrow_wrap_fixed_errors", errors_before);
endtask

task automatic test_random();
  int unsigned errors_before;
  begin_test("random_core_traffic", errors_before);
  busy_master();
  narrow_pct  = 20;
  strobe_pct  = 10;
  dmem_pct    = 85;
  pmem_pct    = 10;
  core.mode   = CORE_RANDOM;
  core.op_pct = 50;
  for (int phase = 0; phase < 4; phase++) begin
    set_pmem_en(phase[0]);
    run_random(600, 12);
  end
  core.mode = CORE_OFF;
  end_test("random_core_traffic", errors_before, 1'b1, 1'b1);
endtask

task automatic test_core_hammer();
  int unsigned errors_before;
  begin_test("core_hammer_withhold", errors_before);
  quiet_master();
  narrow_pct     = 10;
  strobe_pct     = 5;
  dmem_pct       = 100;
  pmem_pct       = 0;
  hot_pct        = 80;
  core.mode      = CORE_HAMMER;
  core.store_pct = 50;
  run_random(500, 12);
  core.mode = CORE_CHASE;
  run_random(500, 12);
  core.mode = CORE_OFF;
  if (max_wait < ARB_WITHHOLD_WAIT) begin
    tb_error("core traffic never made a host beat wait long enough to hold issue");
  end
  end_test("core_hammer_withhold", errors_before, 1'b1, 1'b1);
endtask

// Writes and core traffic go on while the read buffer sits full
task automatic test_rready_low();
  int unsigned errors_before;
  int unsigned waited;
  begin_test("rready_low", errors_before);
  quiet_master();
  master.rready_hold = 1'b1;
  narrow_pct         = 0;
  strobe_pct         = 0;
  dmem_pct           = 100;
  pmem_pct           = 0;
  hot_pct            = 80;
  for (int burst = 0; burst < 6; burst++) begin
    issue(make_burst(
          1'b0,
          longint'($urandom_range(
            int'(DMEM_BYTES / BUS_BYTES) - 1
          )) * BUS_BYTES,
          0,
          BUS_OFS_W,
          KIND_INCR,
          1'b0
          ));
    issue(make_burst(1'b0, 0, 7, BUS_OFS_W, KIND_INCR, 1'b0));
  end
  core.mode = CORE_HAMMER;
  for (int burst = 0; burst < 60; burst++) begin
    issue(random_burst(1'b1));
  end
  waited = 0;
  while ((master.b_queue.size() != 0) && (waited < IDLE_TIMEOUT)) begin
    @(posedge clk);
    waited++;
  end
  if (master.b_queue.size() != 0) begin
    tb_error("writes stalled while RREADY was low");
  end
  if (master.r_queue.size() == 0) begin
    tb_error("reads finished although RREADY was low");
  end
  repeat (200) @(posedge clk);
  master.rready_hold = 1'b0;
  core.mode          = CORE_OFF;
  wait_idle("reads after RREADY returned");
  end_test("rready_low", errors_before, 1'b1, 1'b1);
endtask

// Without host access program memory answers SLVERR and keeps its content
task automatic test_pmem_off();
  int unsigned     errors_before;
  longint unsigned page_beats = PAGE_BYTES / BUS_BYTES;
  begin_test("pmem_access_off", errors_before);
  busy_master();
  core.mode  = CORE_RANDOM;
  narrow_pct = 20;
  strobe_pct = 10;
  dmem_pct   = 30;
  pmem_pct   = 70;
  set_pmem_en(1'b0);
  run_random(400, 8);
  core.mode = CORE_OFF;
  set_pmem_en(1'b1);
  quiet_master();
  for (longint unsigned page = PMEM_BASE_ADDR; page < PMEM_END_ADDR; page += PAGE_BYTES) begin
    issue(make_burst(1'b0, page, int'(page_beats) - 1, BUS_OFS_W, KIND_INCR, 1'b0));
  end
  wait_idle("program memory readback");
  end_test("pmem_access_off", errors_before);
endtask

// ===========================================================================
// Reset behaviour of the memories and the slave
// ===========================================================================

task automatic test_scramble();
  int unsigned            errors_before;
  logic            [63:0] saved                               [LANES] [DMEM_WORDS];
  burst_item              reads                               [    $];
  longint unsigned        same = 0;
  longint unsigned        total = 0;
  longint unsigned        page_beats = PAGE_BYTES / BUS_BYTES;

  begin_test("reset_scrambles_memory", errors_before);
  core.mode = CORE_OFF;
  quiet_master();
  fill_memory(1'b0);
  foreach (mem.word[lane, index]) begin
    saved[lane][index] = mem.word[lane][index];
  end

  @(negedge clk);
  apply_reset(4);
  pmem_en = vif.pmem_en;

  for (longint unsigned page = 0; page < DMEM_BYTES / PAGE_BYTES; page++) begin
    burst_item burst = make_burst(
      1'b0, page * PAGE_BYTES, int'(page_beats) - 1, BUS_OFS_W, KIND_INCR, 1'b0
    );
    reads.push_back(burst);
    issue(burst);
  end
  wait_idle("readback after reset");

  foreach (reads[n]) begin
    foreach (reads[n].beats[m]) begin
      beat_item beat = reads[n].beats[m];
      for (int unit = 0; unit < BUS_BYTES / 4; unit++) begin
        longint unsigned        addr = beat.bus_addr + 4 * unit;
        logic            [31:0] kept = saved[lane_of(addr)][word_of(addr)][32*((addr/4)%2)+:32];
        total++;
        if (beat.seen_data[32*unit+:32] == kept) begin
          same++;
        end
      end
    end
  end
  $display("after reset %0d of %0d words kept their value", same, total);
  if ((total == 0) || (same * 100 > total)) begin
    tb_error("reset did not scramble the data memory");
  end
  end_test("reset_scrambles_memory", errors_before);
endtask

task automatic test_reset_traffic();
  int unsigned errors_before;
  begin_test("reset_under_traffic", errors_before);
  busy_master();
  narrow_pct = 20;
  strobe_pct = 10;
  dmem_pct   = 85;
  pmem_pct   = 10;
  core.mode  = CORE_RANDOM;
  for (int n = 0; n < 40; n++) begin
    issue(random_burst($urandom_range(1)));
  end
  repeat ($urandom_range(60, 160)) @(posedge clk);
  #0.3;
  apply_reset(5);
  pmem_en   = vif.pmem_en;
  core.mode = CORE_OFF;
  fill_memory(1'b0);
  core.mode = CORE_RANDOM;
  busy_master();
  run_random(500, 12);
  core.mode = CORE_OFF;
  end_test("reset_under_traffic", errors_before, 1'b1, 1'b1);
endtask

// ===========================================================================
// Sequence
// ===========================================================================

initial begin
  // a falling edge, so the asynchronous reset acts before the first clock
  vif.rst_n = 1'b1;
  #0.1;
  vif.rst_n      = 1'b0;
  vif.pmem_en    = 1'b0;
  vif.awvalid    = 1'b0;
  vif.wvalid     = 1'b0;
  vif.arvalid    = 1'b0;
  vif.bready     = 1'b0;
  vif.rready     = 1'b0;
  mem            = new();
  monitor        = new(vif, mem);
  master         = new(vif);
  core           = new(vif, mem);
  core.hot_words = hot_words;
  $display("configuration: %0d lanes, %0d words per lane, %0d-bit AXI4 data", LANES, DMEM_WORDS,
           AXI_DATA_W);

  // An issue stage that ignores the hold must trip the starvation checks
  if ($test$plusargs("ignore_withhold")) begin
    core.ignore_withhold = 1'b1;
    test_reset();
    test_fill();
    test_core_hammer();
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    $finish;
  end

  test_reset();
  test_fill();
  test_stream_both();
  test_narrow();
  test_random();
  test_core_hammer();
  test_rready_low();
  test_pmem_off();
  test_scramble();
  test_reset_traffic();

  $display("%0d passed, %0d failed", tests_passed, tests_failed);
  $finish;
end
