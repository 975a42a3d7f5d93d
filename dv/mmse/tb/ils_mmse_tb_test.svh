// =============================================================================
// ils_mmse_tb_test.svh : Test base with good sets and checkpoints
// =============================================================================

// status bits that a good set must not carry
localparam bit [9:0] ST_FRAMING = ST_DESC_ILLEGAL | ST_CHAN_EARLY | ST_CHAN_LONG |
    ST_SAMPLE_EARLY | ST_SAMPLE_LONG | ST_SAMPLE_MISSING;

class ils_mmse_tb_test;
  string                 name;
  bit             [63:0] seed;
  ils_mmse_tb_env        env;
  ils_mmse_tb_rng        rng;
  ils_mmse_tb_gen        gen;

  function new(string name, bit [63:0] seed, ils_mmse_tb_env env);
    this.name = name;
    this.seed = seed;
    this.env  = env;
    rng       = new(seed + 11);
    gen       = env.gen;
  endfunction

  virtual task body();
  endtask

  virtual task run();
    env.start();
    body();
  endtask

  // ---------------------------------------------------------------------------
  // Sets
  // ---------------------------------------------------------------------------

  function ils_mmse_tb_set good_set(int unsigned res_max = 6);
    ils_mmse_tb_set set;
    set                 = gen.random_set(res_max);
    set.status_must_not = ST_FRAMING;
    set.label           = "good";
    return set;
  endfunction

  function ils_mmse_tb_set base_set(int unsigned res_min = 1, int unsigned res_max = 5,
                                    int mode = -1, int k = -1, noise_e noise = NOISE_ANY);
    return gen.make_set(
      k < 0 ? rng.range(
        1, 16
      ) : k,
      mode < 0 ? rng.chance(
        50
      ) : mode,
      rng.range(
        res_min, res_max
      ),
      noise
    );
  endfunction

  task send_good(int unsigned count = 5, int unsigned res_max = 6);
    repeat (count) env.send_set(good_set(res_max));
  endtask

  // an error case, then good sets, then the checks at quiescence
  task close_case(string where, int unsigned good = 5);
    send_good(good);
    env.finish($sformatf("%s: %s", name, where));
  endtask

  function void shuffle(ref int values[$]);
    for (int index = values.size() - 1; index > 0; index--) begin
      int other;
      int swap;
      other         = rng.range(0, index);
      swap          = values[index];
      values[index] = values[other];
      values[other] = swap;
    end
  endfunction

  task wait_until_descriptors(int unsigned count, int unsigned limit = 50000);
    repeat (limit) begin
      if (env.descriptors >= count) return;
      env.wait_cycles(1);
    end
    ils_mmse_tb_log::error(
      $sformatf("%s: %0d descriptors accepted, waited for %0d", name, env.descriptors, count));
  endtask

  task wait_until_records(int unsigned count, int unsigned limit = 60000);
    repeat (limit) begin
      if (env.scoreboard.records >= count) return;
      env.wait_cycles(1);
    end
    ils_mmse_tb_log::error(
      $sformatf("%s: %0d records received, waited for %0d", name, env.scoreboard.records, count));
  endtask

  function void log_status(ils_mmse_tb_set set);
    ils_mmse_tb_log::info($sformatf(
                          "%s: status 0x%03x RES %0d dropped 0x%04x saturated %0d latency %0d",
                          set.describe(),
                          set.status_seen,
                          set.res_seen,
                          set.dropped_seen,
                          set.saturated_seen,
                          set.latency_seen
                          ));
  endfunction
endclass
