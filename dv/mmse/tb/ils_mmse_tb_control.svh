// =============================================================================
// ils_mmse_tb_control.svh : Enable, reset, bank swap, extreme and register tests
// =============================================================================

// ---------------------------------------------------------------------------
// Enable
// ---------------------------------------------------------------------------

// ENABLE is cleared with sets in flight. From the cycle after the write
// response no descriptor may be taken, and every set accepted before must
// send its record.
class test_disable extends ils_mmse_tb_test;
  function new(string name, bit [63:0] seed, ils_mmse_tb_env env);
    super.new(name, seed, env);
  endfunction

  task body();
    for (int round = 0; round < 3; round++) begin
      int unsigned        descriptors_before;
      int unsigned        records_before;
      int unsigned        accepted;
      bit          [31:0] status_value;
      env.set_traffic(0, 15);
      env.sample_source.set_gaps(20, 4, 10);
      descriptors_before = env.descriptors;
      records_before     = env.scoreboard.records;
      repeat (12) env.send_set(good_set(6));
      wait_until_descriptors(descriptors_before + rng.range(1, 4));
      env.wait_cycles(rng.range(0, 70));
      env.enable(1'b0);
      env.wait_cycles(1);
      env.descriptors_forbidden = 1'b1;
      accepted                  = env.descriptors - descriptors_before;
      ils_mmse_tb_log::info($sformatf(
                            "round %0d: ENABLE cleared after %0d descriptors", round, accepted));

      // sets in flight finish, later ones stay out
      wait_until_records(records_before + accepted);
      env.wait_cycles(rng.range(500, 3000));
      if (env.scoreboard.records != records_before + accepted)
        ils_mmse_tb_log::error($sformatf(
                               "round %0d: %0d records while disabled, %0d sets were accepted",
                               round,
                               env.scoreboard.records - records_before,
                               accepted
                               ));
      env.reg_read(REG_STATUS, status_value);
      if (status_value[0])
        ils_mmse_tb_log::error($sformatf("round %0d: STATUS.BUSY set with no set in flight", round
                               ));
      env.descriptors_forbidden = 1'b0;
      env.enable();
      close_case($sformatf("round %0d", round));
    end
  endtask
endclass

// ---------------------------------------------------------------------------
// Reset
// ---------------------------------------------------------------------------

class test_reset_traffic extends ils_mmse_tb_test;
  function new(string name, bit [63:0] seed, ils_mmse_tb_env env);
    super.new(name, seed, env);
  endfunction

  task check_reset_values(string where);
    env.reg_expect(REG_CONTROL, 0, {where, ": CONTROL"});
    env.reg_expect(REG_STATUS, 0, {where, ": STATUS"});
    env.reg_expect(REG_ERROR, 0, {where, ": ERROR"});
    env.reg_expect(REG_IRQ_ENABLE, 0, {where, ": IRQ_ENABLE"});
    env.reg_expect(REG_SETS, 0, {where, ": SETS"});
    env.reg_expect(REG_RES_IN, 0, {where, ": RES_IN"});
    env.reg_expect(REG_RES_OUT, 0, {where, ": RES_OUT"});
    env.reg_expect(REG_APPLY_BUSY, 0, {where, ": APPLY_BUSY"});
  endtask

  task body();
    for (int round = 0; round < 3; round++) begin
      int unsigned descriptors_before;
      string       where;
      where = $sformatf("round %0d", round);
      env.set_traffic(rng.range(0, 30), rng.range(0, 30));
      descriptors_before     = env.descriptors;
      env.sample_source.hold = 1'b1;
      repeat (8) env.send_set(good_set(10));

      // the channel stream runs ahead, then the samples follow
      wait_until_descriptors(descriptors_before + 3);
      env.wait_cycles(rng.range(0, 1500));
      env.sample_source.hold = 1'b0;
      env.wait_cycles(rng.range(20, 2500));
      ils_mmse_tb_log::info($sformatf("%s: reset with %s", where, env.state()));
      env.reset(rng.range(1, 8));
      env.wait_cycles(3);
      check_reset_values(where);

      // a new sequence start, taken from the first descriptor
      gen.next_seq = 16'(rng.next32());
      env.enable();
      close_case(where, 6);
    end
  endtask
endclass

// A write, a read, a channel beat and a sample beat are offered from the
// cycle of the reset release on, so they are there in the first cycle after
// the synchronizer, and both output ready inputs are high throughout.
class test_first_cycle extends ils_mmse_tb_test;
  function new(string name, bit [63:0] seed, ils_mmse_tb_env env);
    super.new(name, seed, env);
  endfunction

  task body();
    for (int round = 0; round < 3; round++) begin
      ils_mmse_tb_set        set;
      bit             [31:0] id_value;
      bit             [ 1:0] write_resp;
      bit             [ 1:0] read_resp;
      string                 where;
      where = $sformatf("round %0d", round);
      env.set_traffic(0, 0);
      env.reset_assert(rng.range(1, 6));
      gen.next_seq        = 16'(rng.next32());
      set                 = base_set(1, 4);
      set.label           = "offered at reset release";
      set.status_must_not = ST_FRAMING;
      env.send_set(set);
      env.reset_release();
      fork
        env.axil.write(REG_CONTROL, 32'h1, write_resp, 4'hF, 1'b1);
        env.axil.read(REG_ID, id_value, read_resp, 1'b1);
      join
      if (write_resp != RESP_OKAY || read_resp != RESP_OKAY || id_value != MMSE_ID)
        ils_mmse_tb_log::error($sformatf(
                               "%s: write answered %b, read answered %b with 0x%08x",
                               where,
                               write_resp,
                               read_resp,
                               id_value
                               ));
      close_case(where);
      ils_mmse_tb_log::info($sformatf(
                            "%s: descriptor taken %0d cycles after the release, first sample %0d",
                            where,
                            set.chan_first_cycle - env.release_cycle,
                            set.sample_first_cycle - env.release_cycle
                            ));
    end
  endtask
endclass

// ---------------------------------------------------------------------------
// Bank swap at the end of a precoding set
// ---------------------------------------------------------------------------

// The next set's weights must be in the shadow bank before the last RE of a
// precoding set starts. Each precoding sample packet pauses before its last
// RE, long enough for the next weights, or the sets are long enough to hide
// the weight stages. The case counts as reached when the next set's weights
// were written (channel end plus LATENCY) before the last RE was taken.
class test_m1_precode extends ils_mmse_tb_test;
  function new(string name, bit [63:0] seed, ils_mmse_tb_env env);
    super.new(name, seed, env);
  endfunction

  function int unsigned reached(int first, int last, output int unsigned pairs);
    int unsigned count;
    count = 0;
    pairs = 0;
    for (int index = first; index < last; index++) begin
      ils_mmse_tb_set set;
      ils_mmse_tb_set next;
      set  = env.sets[index];
      next = env.sets[index+1];
      if (!set.mode || !set.recorded || !next.recorded) continue;
      pairs++;
      if (next.chan_end_cycle + longint'(next.latency_seen) < set.sample_last_re_cycle) count++;
    end
    return count;
  endfunction

  task phase(string where, int unsigned count, bit alternate, bit pause, int unsigned stalls,
             int unsigned res_min = 1, int unsigned res_max = 4);
    int          first;
    int unsigned pairs;
    int unsigned hits;
    env.set_traffic(0, 0);
    env.out_sink.set_stalls(stalls, pause ? 8 : 400);
    first = env.sets.size();
    for (int index = 0; index < int'(count); index++) begin
      ils_mmse_tb_set set;
      bit             mode;
      mode = alternate ? index % 2 == 0 || rng.chance(30) : 1'b1;
      set = base_set(res_min, res_max, mode, rng.chance(30) ? 16 : rng.range(1, 16), NOISE_MATCHED);
      set.status_must_not = ST_FRAMING;
      if (mode && pause) begin
        set.pause_beat   = set.sample_packet_beats() - 1;
        set.pause_cycles = rng.range(2500, 3500);
      end
      env.send_set(set);
    end
    env.finish($sformatf("%s: %s", name, where));
    hits = reached(first, env.sets.size() - 1, pairs);
    ils_mmse_tb_log::info(
      $sformatf(
      "%s: next weights ready before the last precoding RE in %0d of %0d pairs", where, hits, pairs
      ));
    if ((pause || res_min > 256) && hits * 2 < pairs)
      ils_mmse_tb_log::error(
        $sformatf("%s: the case was reached in only %0d of %0d pairs", where, hits, pairs));
  endtask

  task body();
    phase("precoding after precoding", 12, 1'b0, 1'b1, 0);
    phase("detection after precoding", 14, 1'b1, 1'b1, 20);
    phase("long precoding sets", 8, 1'b0, 1'b0, 0, 300, 400);
    phase("long output stalls", 16, 1'b1, 1'b0, 3);
    close_case("end");
  endtask
endclass

// ---------------------------------------------------------------------------
// Output held
// ---------------------------------------------------------------------------

// m_axis_out_tready is low from reset until every input beat has been
// offered and no beat has moved on any port for QUIET_CYCLES. The output
// beats then leave at once behind a full output path.
class test_out_held extends ils_mmse_tb_test;
  localparam int unsigned QUIET_CYCLES = 3000;
  localparam int unsigned WAIT_LIMIT = 60000;

  function new(string name, bit [63:0] seed, ils_mmse_tb_env env);
    super.new(name, seed, env);
  endfunction

  // sets of one RE, with the output held from the reset on
  task held_case(string where, bit modes[$]);
    int unsigned waited;
    int unsigned samples_before;
    int unsigned outputs_before;
    env.set_traffic(0, 0);
    env.out_sink.hold = 1'b1;
    env.start();
    samples_before = env.scoreboard.sample_beats;
    outputs_before = env.scoreboard.out_beats;
    foreach (modes[index]) begin
      ils_mmse_tb_set set;
      set                 = base_set(1, 1, modes[index]);
      set.label           = where;
      set.status_must_not = ST_FRAMING;
      env.send_set(set);
    end

    env.last_activity = env.cycle;
    for (waited = 0; waited < WAIT_LIMIT; waited++) begin
      if (env.cycle - env.last_activity >= QUIET_CYCLES) break;
      env.wait_cycles(1);
    end
    if (waited == WAIT_LIMIT)
      ils_mmse_tb_log::error($sformatf("%s: beats still moving after %0d cycles", where, waited));
    ils_mmse_tb_log::info($sformatf(
                          "%s: output released after %0d sample beats, %0d output beats, %s",
                          where,
                          env.scoreboard.sample_beats - samples_before,
                          env.scoreboard.out_beats - outputs_before,
                          env.state()
                          ));

    env.out_sink.hold = 1'b0;
    env.finish($sformatf("%s: %s", name, where));
  endtask

  task body();
    held_case("three detection sets and a precoding set", '{1'b0, 1'b0, 1'b0, 1'b1});
    held_case("eight precoding sets", '{1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1});
  endtask

  // each case starts from its own reset
  task run();
    body();
  endtask
endclass

// ---------------------------------------------------------------------------
// Extreme values
// ---------------------------------------------------------------------------

class test_m5_extremes extends ils_mmse_tb_test;
  function new(string name, bit [63:0] seed, ils_mmse_tb_env env);
    super.new(name, seed, env);
  endfunction

  function cword_t extreme();
    cword_t values[4];
    values = '{32'h8000_8000, 32'h7FFF_7FFF, 32'h8000_7FFF, 32'h7FFF_8000};
    return values[rng.below(4)];
  endfunction

  function void extreme_samples(ils_mmse_tb_set set, int unsigned res);
    set.sample_data.delete();
    for (int unsigned beat = 0; beat < res * set.beats_per_re(); beat++) begin
      bit     [511:0] data;
      cword_t         fill;
      bit             mixed;
      fill  = extreme();
      mixed = rng.chance(30);
      for (int unsigned lane = 0; lane < 16; lane++) data[lane*32+:32] = mixed ? extreme() : fill;
      set.sample_data.push_back(data);
    end
  endfunction

  task body();
    int shifts[6];
    shifts = '{-16, -8, 0, 8, 15, 3};
    env.set_traffic(10, 10);
    for (int index = 0; index < 14; index++) begin
      ils_mmse_tb_set set;
      int unsigned    k;
      bit             mode;
      noise_e         noise;
      int unsigned    res;
      k = index < 12 ? (index / 6 == 0 ? 1 : 16) : 16;
      mode = index < 12 ? (index / 3) % 2 : index % 2;
      noise = index < 12 ? noise_e'(index % 3 == 0 ? NOISE_ZERO : (index % 3 == 1 ? NOISE_SMALL : NOISE_LARGE)) :
          NOISE_SMALL;
      res = rng.range(2, 4);
      set = gen.make_set(k, mode, res, NOISE_SMALL);
      if (index < 12) begin
        for (int unsigned antenna = 0; antenna < 64; antenna++)
        for (int unsigned layer = 0; layer < k; layer++) set.h[antenna][layer] = 32'h8000_8000;
        set.label = "every coefficient 0x80008000";
      end else begin
        for (int unsigned antenna = 0; antenna < 64; antenna++)
        for (int unsigned layer = 0; layer < k; layer++) set.h[antenna][layer] = extreme();
        set.label = "full-scale coefficients";
      end
      gen.pick_noise(set, noise);
      extreme_samples(set, res);
      set.shift_field     = 5'(shifts[rng.below(6)]);
      set.status_must_not = ST_FRAMING;
      env.send_set(set);
      close_case(set.label);
      log_status(set);
    end
  endtask
endclass

// ---------------------------------------------------------------------------
// Registers
// ---------------------------------------------------------------------------

class test_registers extends ils_mmse_tb_test;
  function new(string name, bit [63:0] seed, ils_mmse_tb_env env);
    super.new(name, seed, env);
  endfunction

  task check_counters_zero(string where);
    env.reg_expect(REG_SETS, 0, {where, ": SETS"});
    env.reg_expect(REG_RES_IN, 0, {where, ": RES_IN"});
    env.reg_expect(REG_RES_OUT, 0, {where, ": RES_OUT"});
    env.reg_expect(REG_APPLY_BUSY, 0, {where, ": APPLY_BUSY"});
  endtask

  task check_cycles(string where, longint since);
    bit     [31:0] value;
    longint        elapsed;
    env.reg_read(REG_CYCLES, value);
    elapsed = env.cycle - since;
    if (longint'(value) > elapsed + 16 || longint'(value) + 16 < elapsed)
      ils_mmse_tb_log::error($sformatf("%s: CYCLES %0d after %0d cycles", where, value, elapsed));
  endtask

  task reset_values();
    env.reset();
    env.wait_cycles(3);
    env.reg_expect(REG_ID, MMSE_ID, "ID");
    for (int unsigned low = 1; low < 4; low++)
      env.reg_expect(REG_ID | 12'(low), MMSE_ID, $sformatf("ID at offset %0d", low));
    env.reg_expect(REG_CONTROL, 0, "CONTROL after reset");
    env.reg_expect(REG_STATUS, 0, "STATUS after reset");
    env.reg_expect(REG_ERROR, 0, "ERROR after reset");
    env.reg_expect(REG_IRQ_ENABLE, 0, "IRQ_ENABLE after reset");
    env.reg_expect(REG_STALL_WEIGHT, 0, "STALL_WEIGHT after reset");
    env.reg_expect(REG_STALL_INPUT, 0, "STALL_INPUT after reset");
    env.reg_expect(REG_STALL_OUTPUT, 0, "STALL_OUTPUT after reset");
    check_counters_zero("after reset");
    check_cycles("after reset", env.release_cycle + 2);
  endtask

  task unmapped();
    bit [11:0] offsets[$];
    offsets = '{12'h014, 12'h018, 12'h01C, 12'h040, 12'h044, 12'h07C, 12'h100, 12'h800, 12'hFFC};
    repeat (4) begin
      bit [11:0] offset;
      offset = 12'(rng.range(16, 1023) * 4);
      if (offset >= 12'h040) offsets.push_back(offset | 12'(rng.below(4)));
    end
    foreach (offsets[index]) begin
      env.reg_expect(offsets[index], 0, $sformatf("unmapped 0x%03x", offsets[index]), RESP_DECERR);
      env.reg_write(offsets[index], rng.next32(), RESP_DECERR);
      env.reg_write(offsets[index], rng.next32(), RESP_DECERR, 4'(rng.range(0, 14)));
    end
    env.reg_expect(REG_CONTROL, 0, "CONTROL after unmapped writes");
    env.reg_expect(REG_IRQ_ENABLE, 0, "IRQ_ENABLE after unmapped writes");
  endtask

  task strobes();
    bit [ 3:0] partial  [$];
    bit [11:0] registers[$];
    partial = '{4'h0, 4'h1, 4'h7, 4'hE, 4'h8};
    foreach (partial[index]) begin
      env.reg_write(REG_CONTROL, 32'h1, RESP_SLVERR, partial[index]);
      env.reg_write(REG_IRQ_ENABLE, 32'h3FF, RESP_SLVERR, partial[index]);
    end

    // every register, read-only ones included
    registers = '{
      REG_ID,
      REG_CONTROL,
      REG_STATUS,
      REG_ERROR,
      REG_IRQ_ENABLE,
      REG_CYCLES,
      REG_SETS,
      REG_RES_IN,
      REG_RES_OUT,
      REG_APPLY_BUSY,
      REG_STALL_WEIGHT,
      REG_STALL_INPUT,
      REG_STALL_OUTPUT
    };
    foreach (registers[index])
      env.reg_write(registers[index], 32'h3, RESP_SLVERR, 4'(rng.range(0, 14)));
    env.reg_expect(REG_CONTROL, 0, "CONTROL after partial strobes");
    env.reg_expect(REG_IRQ_ENABLE, 0, "IRQ_ENABLE after partial strobes");
  endtask

  task read_only();
    env.reg_write(REG_ID, ~MMSE_ID);
    env.reg_write(REG_STATUS, 32'h3);
    env.reg_write(REG_SETS, 32'h55);
    env.reg_write(REG_RES_IN, 32'h66);
    env.reg_write(REG_RES_OUT, 32'h77);
    env.reg_write(REG_APPLY_BUSY, 32'h88);
    env.reg_write(REG_CYCLES, 32'h99);
    env.reg_write(REG_STALL_WEIGHT, 32'hAA);
    env.reg_write(REG_STALL_INPUT, 32'hBB);
    env.reg_write(REG_STALL_OUTPUT, 32'hCC);
    env.reg_expect(REG_ID, MMSE_ID, "ID after a write");
    env.reg_expect(REG_STATUS, 0, "STATUS after a write");
    check_counters_zero("after writes to counters");
    env.reg_write(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
    env.reg_expect(REG_IRQ_ENABLE, 32'h3FF, "IRQ_ENABLE with every bit written");
    env.reg_write(REG_IRQ_ENABLE, 32'h0);
    env.reg_write(REG_CONTROL, 32'hFFFF_FFFD);
    env.reg_expect(REG_CONTROL, 32'h1, "CONTROL with every bit but CLEAR written");
    env.reg_write(REG_CONTROL, 32'hFFFF_FFFF);
    env.reg_expect(REG_CONTROL, 32'h1, "CONTROL with CLEAR written");
  endtask

  // sets that raise DESC_ILLEGAL, CHAN_EARLY, SAMPLE_EARLY and SAMPLE_OLD
  task error_sets();
    ils_mmse_tb_set    set;
    ils_mmse_tb_packet stale;
    set             = base_set(1, 3);
    set.k_field     = 0;
    set.status_must = ST_DESC_ILLEGAL;
    env.send_set(set);
    set                = base_set(1, 3);
    set.chan_last_beat = rng.range(1, 60);
    set.status_must    = ST_CHAN_EARLY;
    env.send_set(set);
    set              = base_set(2, 4, 1);
    set.sample_beats = 1;
    set.status_must  = ST_SAMPLE_EARLY;
    env.send_set(set);
    set = base_set(1, 3);
    env.add_set(set);
    env.send_channel(set);
    stale       = new();
    stale.user  = set.seq - 16'd3;
    stale.label = "older packet";
    stale.add(rng.beat(), 1'b1);
    env.send_sample_packet(stale);
    env.send_samples(set);
    close_case("error sets");
  endtask

  task check_irq(string where);
    bit [31:0] error_value;
    bit [31:0] status_value;
    env.reg_read(REG_ERROR, error_value);
    env.reg_read(REG_STATUS, status_value);
    if (status_value[1] !== |(error_value[9:0] & env.irq_enable) ||
        env.axil_vif.irq !== status_value[1])
      ils_mmse_tb_log::error($sformatf(
                             "%s: irq %0b STATUS 0x%08x with ERROR 0x%03x IRQ_ENABLE 0x%03x",
                             where,
                             env.axil_vif.irq,
                             status_value,
                             error_value,
                             env.irq_enable
                             ));
  endtask

  task interrupts();
    bit [ 9:0] errors;
    bit [ 9:0] mask;
    bit [31:0] value;
    errors = env.model.error_bits();
    if (errors == 0) ils_mmse_tb_log::error("no ERROR bit set by the error sets");
    check_irq("IRQ_ENABLE clear");
    foreach (errors[bit_index]) begin
      if (!errors[bit_index]) continue;
      env.reg_write(REG_IRQ_ENABLE, 32'(1) << bit_index);
      check_irq($sformatf("IRQ_ENABLE bit %0d", bit_index));
    end
    env.reg_write(REG_IRQ_ENABLE, 32'(~errors) & 32'h3FF);
    check_irq("IRQ_ENABLE on the clear bits");
    env.reg_write(REG_IRQ_ENABLE, 32'h3FF);
    check_irq("IRQ_ENABLE on every bit");

    // a partial strobe and a zero write change nothing
    env.reg_write(REG_ERROR, 32'h3FF, RESP_SLVERR, 4'h3);
    env.reg_write(REG_ERROR, 32'h0);
    env.check_registers("ERROR after writes that clear nothing");

    // W1C of a random part, then of the rest
    mask = 10'(rng.next32()) & errors;
    env.reg_write(REG_ERROR, 32'(mask) | (rng.next32() & 32'hFFFF_FC00));
    env.model.clear_errors(mask);
    env.check_registers("ERROR after a partial clear");
    check_irq("after a partial clear");
    env.reg_write(REG_ERROR, 32'h3FF);
    env.model.clear_errors(10'h3FF);
    env.check_registers("ERROR after clearing every bit");
    check_irq("after clearing every bit");
    if (env.axil_vif.irq) ils_mmse_tb_log::error("irq high with ERROR clear");

    // a new error raises irq
    begin
      ils_mmse_tb_set set;
      set             = base_set(1, 3);
      set.s2          = 32'hFF80_0000;
      set.status_must = ST_DESC_ILLEGAL;
      env.send_set(set);
      close_case("irq after an error set");
    end
    if (!env.axil_vif.irq) ils_mmse_tb_log::error("irq low after an error set with IRQ_ENABLE set");
    env.reg_write(REG_IRQ_ENABLE, 32'h0);
    check_irq("IRQ_ENABLE cleared");
    env.reg_read(REG_ERROR, value);
    if (value[0] !== 1'b1) ils_mmse_tb_log::error("DESC_ILLEGAL not kept in ERROR");
  endtask

  // A read that is taken no later than the write it meets returns the value
  // before the write.
  task write_meets_read();
    repeat (6) begin
      bit      [31:0] old_value;
      bit      [31:0] new_value;
      bit      [31:0] seen;
      bit      [ 1:0] write_resp;
      bit      [ 1:0] read_resp;
      realtime        write_time;
      env.reg_read(REG_IRQ_ENABLE, old_value);
      new_value = rng.next32() & 32'h3FF;
      fork
        env.axil.write(REG_IRQ_ENABLE, new_value, write_resp, 4'hF, 1'b1);
        begin
          env.wait_cycles(rng.range(0, 2));
          env.axil.read(REG_IRQ_ENABLE, seen, read_resp, 1'b1);
        end
      join
      env.irq_enable = new_value[9:0];
      write_time     = env.axil.aw_time > env.axil.w_time ? env.axil.aw_time : env.axil.w_time;
      if (write_resp != RESP_OKAY || read_resp != RESP_OKAY)
        ils_mmse_tb_log::error($sformatf(
                               "meeting write and read answered %b and %b", write_resp, read_resp));
      else if (env.axil.ar_time <= write_time && seen != old_value)
        ils_mmse_tb_log::error(
          $sformatf(
          "read taken with or before the write returned 0x%03x, expected 0x%03x", seen, old_value));
      else if (seen != old_value && seen != new_value)
        ils_mmse_tb_log::error(
          $sformatf(
          "meeting read returned 0x%03x, neither 0x%03x nor 0x%03x", seen, old_value, new_value));
    end
    env.reg_write(REG_IRQ_ENABLE, 32'h3FF);
  endtask

  // BUSY from a descriptor until its record
  task busy_flag();
    bit          [31:0] status_value;
    int unsigned        accepted;
    accepted = env.descriptors;
    env.send_set(good_set(4));
    wait_until_descriptors(accepted + 1);
    env.reg_read(REG_STATUS, status_value);
    if (!status_value[0] && env.scoreboard.pending_records.size() != 0)
      ils_mmse_tb_log::error("STATUS.BUSY clear with a set in flight");
    env.finish("BUSY");
  endtask

  task counters();
    bit     [31:0] busy;
    bit     [31:0] res_out;
    bit     [31:0] cycles;
    bit     [31:0] stalls  [3];
    longint        since;
    env.reg_read(REG_SETS, busy);
    if (busy == 0) ils_mmse_tb_log::error("SETS zero after traffic");
    env.clear_counters();
    since = env.cycle;
    check_counters_zero("after CLEAR");
    env.reg_expect(REG_CONTROL, 32'h1, "CONTROL after CLEAR");
    check_cycles("after CLEAR", since);

    // clean sets: four tile passes per RE
    send_good(6, 8);
    env.finish("counters after clean sets");
    env.reg_read(REG_APPLY_BUSY, busy);
    env.reg_read(REG_RES_OUT, res_out);
    env.reg_read(REG_STALL_WEIGHT, stalls[0]);
    env.reg_read(REG_STALL_INPUT, stalls[1]);
    env.reg_read(REG_STALL_OUTPUT, stalls[2]);
    env.reg_read(REG_CYCLES, cycles);
    if (busy != 4 * res_out)
      ils_mmse_tb_log::error($sformatf("APPLY_BUSY %0d with RES_OUT %0d", busy, res_out));
    if (64'(busy) + stalls[0] + stalls[1] + stalls[2] > 64'(cycles))
      ils_mmse_tb_log::error($sformatf(
                             "APPLY_BUSY %0d and stalls %0d %0d %0d exceed CYCLES %0d",
                             busy,
                             stalls[0],
                             stalls[1],
                             stalls[2],
                             cycles
                             ));
    ils_mmse_tb_log::info($sformatf(
                          "CYCLES %0d APPLY_BUSY %0d STALL_WEIGHT %0d STALL_INPUT %0d STALL_OUTPUT %0d",
                          cycles,
                          busy,
                          stalls[0],
                          stalls[1],
                          stalls[2]
                          ));
  endtask

  task body();
    reset_values();
    unmapped();
    strobes();
    read_only();
    env.set_traffic(10, 10);
    error_sets();
    interrupts();
    write_meets_read();
    busy_flag();
    counters();
    env.finish(name);
  endtask
endclass
