// =============================================================================
// ils_mmse_tb_perf.svh : Throughput, latency and accuracy runs
// =============================================================================

class test_perf extends ils_mmse_tb_test;
  int unsigned figures_failed = 0;

  function new(string name, bit [63:0] seed, ils_mmse_tb_env env);
    super.new(name, seed, env);
  endfunction

  function void figure(string what, real value, real target, bit at_most, string unit = "");
    bit met;
    met = at_most ? value <= target : value >= target;
    $display("PERF %s: %0.2f%s, target %s %0.2f%s, %s", what, value, unit, pick(at_most, "<=", ">="
             ), target, unit, pick(met, "met", "MISSED"));
    if (!met) begin
      figures_failed++;
      ils_mmse_tb_log::error($sformatf("%s missed its target", what));
    end
  endfunction

  function void open_window();
    env.first_chan_cycle   = -1;
    env.first_sample_cycle = -1;
    env.last_out_cycle     = -1;
    env.last_info_cycle    = -1;
  endfunction

  // Sets are made just ahead of the sources, so the streams never wait
  // and the stimulus of a long run is never held at once.
  task stream_sets(int unsigned count, bit mode, int unsigned res, int unsigned last_res);
    for (int unsigned index = 0; index < count; index++) begin
      ils_mmse_tb_set set;
      while (env.chan_source.queue.size() >= 2 && env.sample_source.queue.size() >= 2)
      env.wait_cycles(1);
      set = gen.make_set(16, mode, index == count - 1 ? last_res : res, NOISE_MATCHED);
      set.status_must_not = ST_FRAMING;
      env.send_set(set);
      set.sample_data.delete();
    end
  endtask

  // apply utilization over the window from the first sample beat taken to
  // the last output beat sent
  task run_window(string what, int unsigned count, bit mode, int unsigned res,
                  int unsigned last_res, real utilization_target, longint cycles_target);
    bit     [31:0] busy;
    longint        window;
    longint        total;
    env.set_traffic(0, 0);
    env.finish({what, ": before"});
    env.clear_counters();
    open_window();
    stream_sets(count, mode, res, last_res);
    env.finish(what);
    env.reg_read(REG_APPLY_BUSY, busy);
    window = env.last_out_cycle - env.first_sample_cycle + 1;
    total  = env.last_info_cycle - env.first_chan_cycle + 1;
    if (cycles_target > 0) figure({what, " cycles"}, real'(total), real'(cycles_target), 1'b1);
    figure({what, " apply utilization"}, 100.0 * real'(busy) / real'(window), utilization_target,
           1'b0, " %");
  endtask

  task latency(bit mode, int unsigned k);
    ils_mmse_tb_set set;
    string          what;
    env.set_traffic(0, 0);
    env.finish("latency: before");
    env.wait_cycles(200);
    set                 = gen.make_set(k, mode, 4, NOISE_MATCHED);
    set.status_must_not = ST_FRAMING;
    env.send_set(set);
    env.finish("latency");
    what =
      $sformatf("%s K %0d LATENCY into an idle block", pick(mode, "precoding", "detection"), k);
    figure(what, real'(set.latency_seen), 3072.0, 1'b1, " cycles");
  endtask
endclass

class test_perf_slot extends test_perf;
  function new(string name, bit [63:0] seed, ils_mmse_tb_env env);
    super.new(name, seed, env);
  endfunction

  task body();
    run_window("detection slot", 137, 1'b0, 288, 144, 95.0, 200_000);
    run_window("precoding slot", 137, 1'b1, 288, 144, 95.0, 200_000);
  endtask
endclass

class test_perf_b2b extends test_perf;
  function new(string name, bit [63:0] seed, ils_mmse_tb_env env);
    super.new(name, seed, env);
  endfunction

  task body();
    run_window("detection 256-RE sets", 24, 1'b0, 256, 256, 90.0, 0);
    run_window("precoding 256-RE sets", 24, 1'b1, 256, 256, 90.0, 0);
  endtask
endclass

class test_perf_latency extends test_perf;
  function new(string name, bit [63:0] seed, ils_mmse_tb_env env);
    super.new(name, seed, env);
  endfunction

  task body();
    for (int mode = 0; mode < 2; mode++) begin
      latency(mode, 16);
      latency(mode, 1);
      latency(mode, rng.range(2, 15));
    end
  endtask
endclass

// Sets for the float64 check, written through the model's dump to the file
// named by +dump=PATH.
class test_accuracy extends ils_mmse_tb_test;
  function new(string name, bit [63:0] seed, ils_mmse_tb_env env);
    super.new(name, seed, env);
  endfunction

  task body();
    string path;
    int    fd;
    if (!$value$plusargs("dump=%s", path)) path = "mmse_accuracy_dump.txt";
    fd = $fopen(path, "w");
    if (fd == 0) begin
      ils_mmse_tb_log::error($sformatf("cannot open %s", path));
      return;
    end
    env.model.set_dump(fd);
    env.set_traffic(0, 0);
    gen.symbol_min           = 4000;
    gen.symbol_max           = 12000;
    gen.precode_rms          = 6000.0;
    gen.shift_jitter_percent = 0;
    for (int index = 0; index < 48; index++) begin
      ils_mmse_tb_set set;
      set = gen.make_set(
        index % 3 == 0 ? 16 : rng.range(
          1, 16
        ),
        index % 2,
        rng.range(
          4, 12
        ),
        rng.chance(
          50
        ) ? NOISE_MATCHED : NOISE_SMALL,
        rng.log_uniform(
          1.0, 1000.0)
      );
      set.status_must_not = ST_FRAMING | ST_INV_FAILED;
      env.send_set(set);
    end
    env.finish(name);
    env.model.set_dump(0);
    $fclose(fd);
    ils_mmse_tb_log::info($sformatf("accuracy sets written to %s", path));
  endtask
endclass

// ---------------------------------------------------------------------------
// Long sets
// ---------------------------------------------------------------------------

// A set of 4,096 REs in each mode, followed by sets of 400 REs in each
// pair of modes. The sets behind the long one have their weights written
// while it runs, and 400 REs outlast the weight stage's 1,024 cycles, so
// each mode pair meets with the next weights ready early. Sets of 144, 200
// and 288 REs close each mode.
class test_long_sets extends ils_mmse_tb_test;
  function new(string name, bit [63:0] seed, ils_mmse_tb_env env);
    super.new(name, seed, env);
  endfunction

  task send(bit mode, int unsigned res);
    ils_mmse_tb_set set;
    set                 = gen.make_set(rng.range(1, 16), mode, res, NOISE_MATCHED);
    set.status_must_not = ST_FRAMING;
    env.send_set(set);
    set.sample_data.delete();
  endtask

  task body();
    env.set_traffic(0, 0);
    for (int mode = 0; mode < 2; mode++) begin
      send(mode[0], 4096);
      send(1'b0, 400);
      send(1'b1, 400);
      send(1'b1, 400);
      send(1'b0, 400);
      send(mode[0], 144);
      send(mode[0], 200);
      send(mode[0], 288);
      env.finish($sformatf("%s: %s", name, pick(mode[0], "precoding", "detection")));
    end
  endtask
endclass
