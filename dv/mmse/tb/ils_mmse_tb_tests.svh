// =============================================================================
// ils_mmse_tb_tests.svh : Random, framing and arithmetic error tests
// =============================================================================

// ---------------------------------------------------------------------------
// Random traffic
// ---------------------------------------------------------------------------

// Every K in both modes in shuffled order, so the mode changes often, then
// random sets. Gaps on both inputs and stalls on both outputs, with the
// profile changed halfway.
class test_random extends ils_mmse_tb_test;
  function new(string name, bit [63:0] seed, ils_mmse_tb_env env);
    super.new(name, seed, env);
  endfunction

  task body();
    int          pairs [$];
    int unsigned extra;
    for (int pair = 0; pair < 32; pair++) pairs.push_back(pair);
    shuffle(pairs);
    extra = rng.range(4, 12);
    env.set_traffic(rng.range(5, 40), rng.range(5, 40));
    for (int index = 0; index < 32 + int'(extra); index++) begin
      ils_mmse_tb_set set;
      noise_e         noise;
      int unsigned    k;
      bit             mode;
      int unsigned    res;
      k                   = index < 32 ? pairs[index] % 16 + 1 : rng.range(1, 16);
      mode                = index < 32 ? pairs[index] / 16 : rng.chance(50);
      noise               = index % 4 == 0 ? NOISE_ZERO : NOISE_ANY;
      res                 = rng.chance(85) ? rng.range(1, 8) : rng.range(9, 40);
      set                 = gen.make_set(k, mode, res, noise);
      set.status_must_not = ST_FRAMING;
      env.send_set(set);
      if (index == 16) begin
        env.wait_cycles(rng.range(0, 3000));
        env.set_traffic(rng.range(0, 60), rng.range(0, 60));
      end
    end
    env.finish(name);
  endtask
endclass

// ---------------------------------------------------------------------------
// Illegal descriptors
// ---------------------------------------------------------------------------

class test_desc_illegal extends ils_mmse_tb_test;
  function new(string name, bit [63:0] seed, ils_mmse_tb_env env);
    super.new(name, seed, env);
  endfunction

  function int unsigned reserved_bit();
    int unsigned positions[$];
    positions = '{37, 38, 39, 41, 42, 43, 44, 45, 46, 47, 61, 62, 63};
    if (rng.chance(50)) return positions[rng.below(positions.size())];
    return rng.range(101, 511);
  endfunction

  task body();
    string cases[$];
    cases = '{
      "K 0",
      "K 17",
      "K 31",
      "RES 0",
      "RES 4097",
      "RES 8191",
      "S2 -1.0",
      "S2 negative subnormal",
      "S2 negative",
      "S2 quiet NaN",
      "S2 signaling NaN",
      "S2 +infinity",
      "S2 -infinity",
      "S2 2^60",
      "S2 largest finite",
      "reserved bit",
      "reserved bit",
      "legal S2 -0",
      "legal S2 below 2^60",
      "legal SHIFT -16",
      "legal SHIFT 15"
    };
    env.set_traffic(10, 10);
    foreach (cases[index]) begin
      ils_mmse_tb_set set;
      string          label;
      label           = cases[index];
      set             = base_set(1, 5);
      set.status_must = ST_DESC_ILLEGAL;
      case (label)
        "K 0": set.k_field = 0;
        "K 17": set.k_field = 17;
        "K 31": set.k_field = 31;
        "RES 0": begin
          set.res_field = 0;
          set.status_must |= ST_SAMPLE_EARLY;
        end
        "RES 4097": begin
          set.res_field = 4097;
          set.status_must |= ST_SAMPLE_EARLY;
        end
        "RES 8191": begin
          set.res_field = 8191;
          set.status_must |= ST_SAMPLE_EARLY;
        end
        "S2 -1.0": set.s2 = 32'hBF80_0000;
        "S2 negative subnormal": set.s2 = 32'h8000_0001;
        "S2 negative": set.s2 = {1'b1, 8'(rng.range(1, 254)), 23'(rng.next32())};
        "S2 quiet NaN": set.s2 = {1'(rng.below(2)), 8'hFF, 1'b1, 22'(rng.next32())};
        "S2 signaling NaN": set.s2 = {1'(rng.below(2)), 8'hFF, 1'b0, 22'(rng.range(1, 4194303))};
        "S2 +infinity": set.s2 = 32'h7F80_0000;
        "S2 -infinity": set.s2 = 32'hFF80_0000;
        "S2 2^60": set.s2 = 32'h5D80_0000;
        "S2 largest finite": set.s2 = 32'h7F7F_FFFF;
        "reserved bit": set.reserved_set[reserved_bit()] = 1'b1;
        "legal S2 -0": begin
          set.s2              = 32'h8000_0000;
          set.status_must     = '0;
          set.status_must_not = ST_FRAMING;
        end
        "legal S2 below 2^60": begin
          set.s2              = S2_LEGAL_MAX;
          set.status_must     = '0;
          set.status_must_not = ST_FRAMING;
        end
        "legal SHIFT -16": begin
          set.shift_field     = 5'h10;
          set.status_must     = '0;
          set.status_must_not = ST_FRAMING;
        end
        default: begin
          set.shift_field     = 5'h0F;
          set.status_must     = '0;
          set.status_must_not = ST_FRAMING;
        end
      endcase
      set.label = label;
      env.send_set(set);
      close_case(label);
      log_status(set);
    end
  endtask
endclass

// ---------------------------------------------------------------------------
// Channel framing
// ---------------------------------------------------------------------------

class test_chan_tlast extends ils_mmse_tb_test;
  function new(string name, bit [63:0] seed, ils_mmse_tb_env env);
    super.new(name, seed, env);
  endfunction

  task body();
    string cases[$];
    cases = '{
      "early",
      "early",
      "TLAST on the descriptor",
      "TLAST on beat 63",
      "long",
      "long",
      "next set dropped",
      "next set dropped after extra beats"
    };
    env.set_traffic(15, 15);
    foreach (cases[index]) begin
      ils_mmse_tb_set set;
      ils_mmse_tb_set swallowed;
      string          label;
      label     = cases[index];
      set       = base_set(1, 5);
      set.label = label;
      swallowed = null;
      case (label)
        "early": begin
          set.chan_last_beat = rng.range(1, 62);
          set.status_must    = ST_CHAN_EARLY;
        end
        "TLAST on the descriptor": begin
          set.chan_last_beat = 0;
          set.status_must    = ST_CHAN_EARLY;
        end
        "TLAST on beat 63": begin
          set.chan_last_beat = 63;
          set.status_must    = ST_CHAN_EARLY;
        end
        "long": begin
          set.chan_extra  = rng.range(1, 5);
          set.status_must = ST_CHAN_LONG;
        end
        default: begin
          set.chan_no_last = 1'b1;
          set.chan_extra   = label == "next set dropped" ? 0 : rng.range(1, 3);
          set.status_must  = ST_CHAN_LONG;
        end
      endcase
      set.status_must_not = ST_DESC_ILLEGAL | ST_SAMPLE_EARLY | ST_SAMPLE_LONG;
      env.send_set(set);

      // the dropped set's samples are older than the set after it
      if (set.chan_no_last) begin
        swallowed        = base_set(1, 4);
        swallowed.exists = 1'b0;
        swallowed.label  = "dropped with the channel beats before it";
        env.send_set(swallowed);
      end
      close_case(label);
      log_status(set);
      if (swallowed != null && (env.model.error_bits() & ST_SAMPLE_OLD) == 0)
        ils_mmse_tb_log::error(
          $sformatf("%s: the model gives no SAMPLE_OLD for %s", label, swallowed.describe()));
    end
  endtask
endclass

// ---------------------------------------------------------------------------
// Sample framing
// ---------------------------------------------------------------------------

class test_sample_tlast extends ils_mmse_tb_test;
  function new(string name, bit [63:0] seed, ils_mmse_tb_env env);
    super.new(name, seed, env);
  endfunction

  task body();
    string cases[$];
    cases = '{
      "detection early at an RE boundary",
      "detection early inside an RE",
      "detection early inside the first RE",
      "precoding early",
      "long",
      "long",
      "next packet dropped"
    };
    env.set_traffic(15, 15);
    foreach (cases[index]) begin
      ils_mmse_tb_set set;
      ils_mmse_tb_set missing;
      string          label;
      int unsigned    res;
      label   = cases[index];
      missing = null;
      res     = rng.range(2, 6);
      case (label)
        "detection early at an RE boundary": begin
          set              = base_set(res, res, 0);
          set.sample_beats = 4 * rng.range(1, res - 1);
          set.status_must  = ST_SAMPLE_EARLY;
        end
        "detection early inside an RE": begin
          set              = base_set(res, res, 0);
          set.sample_beats = 4 * rng.range(0, res - 1) + rng.range(1, 3);
          set.status_must  = ST_SAMPLE_EARLY;
        end
        "detection early inside the first RE": begin
          set              = base_set(res, res, 0);
          set.sample_beats = rng.range(1, 3);
          set.status_must  = ST_SAMPLE_EARLY;
        end
        "precoding early": begin
          set              = base_set(res, res, 1);
          set.sample_beats = rng.range(1, res - 1);
          set.status_must  = ST_SAMPLE_EARLY;
        end
        "long": begin
          set              = base_set(1, 5);
          set.sample_extra = rng.range(1, 6);
          set.status_must  = ST_SAMPLE_LONG;
        end
        default: begin
          set                = base_set(1, 5);
          set.sample_no_last = 1'b1;
          set.status_must    = ST_SAMPLE_LONG;
        end
      endcase
      set.label           = label;
      set.status_must_not = ST_DESC_ILLEGAL | ST_CHAN_EARLY | ST_CHAN_LONG;
      env.send_set(set);

      // the next packet is dropped with the tail, so its set finds a newer one
      if (set.sample_no_last) begin
        missing             = base_set(1, 4);
        missing.label       = "samples dropped with the packet before";
        missing.status_must = ST_SAMPLE_MISSING;
        env.send_set(missing);
      end
      close_case(label);
      log_status(set);
      if (missing != null) log_status(missing);
    end
  endtask
endclass

// ---------------------------------------------------------------------------
// Sample sequence numbers
// ---------------------------------------------------------------------------

class test_sample_seq extends ils_mmse_tb_test;
  function new(string name, bit [63:0] seed, ils_mmse_tb_env env);
    super.new(name, seed, env);
  endfunction

  function ils_mmse_tb_packet stale_packet(bit [15:0] user);
    ils_mmse_tb_packet packet;
    int unsigned       beats;
    packet       = new();
    packet.user  = user;
    packet.label = "older packet";
    beats        = rng.range(1, 9);
    for (int unsigned beat = 0; beat < beats; beat++) packet.add(rng.beat(), beat == beats - 1);
    return packet;
  endfunction

  task body();
    string cases[$];
    cases = '{"older", "older by 1", "older by 32768", "newer", "two newer"};
    env.set_traffic(15, 15);
    foreach (cases[index]) begin
      ils_mmse_tb_set        set;
      ils_mmse_tb_set        next;
      string                 label;
      bit             [15:0] older;
      label     = cases[index];
      set       = base_set(1, 5);
      set.label = label;
      next      = null;
      env.add_set(set);
      env.send_channel(set);
      case (label)
        "older", "older by 1", "older by 32768": begin
          older = label == "older" ? set.seq - 16'(rng.range(2, 30000)) :
            (label == "older by 1" ? set.seq - 16'd1 : set.seq + 16'h8000);
          env.send_sample_packet(stale_packet(older));
          env.send_samples(set);
          set.status_must_not = ST_FRAMING;
        end
        "newer": begin
          set.status_must = ST_SAMPLE_MISSING;
        end
        default: begin
          set.status_must  = ST_SAMPLE_MISSING;
          next             = base_set(1, 5);
          next.label       = "second set without samples";
          next.status_must = ST_SAMPLE_MISSING;
          env.add_set(next);
          env.send_channel(next);
        end
      endcase
      close_case(label);
      log_status(set);
      if (label.substr(0, 4) == "older" && (env.model.error_bits() & ST_SAMPLE_OLD) == 0)
        ils_mmse_tb_log::error($sformatf("%s: the model gives no SAMPLE_OLD", label));
    end
  endtask
endclass

// ---------------------------------------------------------------------------
// Inversion failure and weak layers
// ---------------------------------------------------------------------------

class test_inv_fail extends ils_mmse_tb_test;
  function new(string name, bit [63:0] seed, ils_mmse_tb_env env);
    super.new(name, seed, env);
  endfunction

  function void zero_column(ils_mmse_tb_set set, int unsigned column);
    for (int unsigned antenna = 0; antenna < 64; antenna++) set.h[antenna][column] = '0;
  endfunction

  task body();
    string cases[$];
    cases = '{
      "zero column",
      "zero column",
      "zero column, K 1",
      "zero channel",
      "two equal columns",
      "two equal columns",
      "largest legal S2"
    };
    env.set_traffic(10, 10);
    foreach (cases[index]) begin
      ils_mmse_tb_set set;
      string          label;
      label = cases[index];
      case (label)
        "zero column": begin
          set = base_set(1, 4, -1, rng.range(2, 16), NOISE_ZERO);
          zero_column(set, rng.below(set.layers()));
          set.status_must = ST_INV_FAILED;
        end
        "zero column, K 1": begin
          set = base_set(1, 4, -1, 1, NOISE_ZERO);
          zero_column(set, 0);
          set.status_must = ST_INV_FAILED;
        end
        "zero channel": begin
          set = base_set(1, 4, -1, 16, NOISE_ZERO);
          gen.fill_channel(set, '0);
          set.status_must = ST_INV_FAILED;
        end
        "two equal columns": begin
          int unsigned first;
          int unsigned second;
          set    = base_set(1, 4, -1, rng.range(2, 16), NOISE_ZERO);
          first  = rng.below(set.layers());
          second = (first + rng.range(1, set.layers() - 1)) % set.layers();
          for (int unsigned antenna = 0; antenna < 64; antenna++)
          set.h[antenna][second] = set.h[antenna][first];
        end
        default: begin
          set    = base_set(1, 4);
          set.s2 = S2_LEGAL_MAX;
        end
      endcase
      set.label           = label;
      set.status_must_not = ST_FRAMING;
      env.send_set(set);
      close_case(label);
      log_status(set);
    end
  endtask
endclass

class test_weak_layer extends ils_mmse_tb_test;
  function new(string name, bit [63:0] seed, ils_mmse_tb_env env);
    super.new(name, seed, env);
  endfunction

  task body();
    env.set_traffic(10, 10);
    for (int index = 0; index < 6; index++) begin
      ils_mmse_tb_set set;
      int unsigned    column;
      bit             heavy;
      heavy = index == 5;
      set = base_set(1, 4, index % 2, index == 2 ? 1 : rng.range(2, 16),
                     heavy ? NOISE_LARGE : NOISE_MATCHED);
      if (heavy) begin
        set.label = "S2 far above the channel gain";
        set.s2    = gen.legal_s2(gen.mean_gram_diagonal(set) * 1.0e7);
      end else begin
        column = rng.below(set.layers());
        for (int unsigned antenna = 0; antenna < 64; antenna++) set.h[antenna][column] = '0;
        set.label        = $sformatf("zero column %0d", column);
        set.status_must  = ST_LAYER_DROPPED;
        set.dropped_must = column;
      end
      set.status_must_not = ST_FRAMING | ST_INV_FAILED;
      env.send_set(set);
      close_case(set.label);
      log_status(set);
    end
  endtask
endclass

// ---------------------------------------------------------------------------
// Output saturation
// ---------------------------------------------------------------------------

class test_saturation extends ils_mmse_tb_test;
  function new(string name, bit [63:0] seed, ils_mmse_tb_env env);
    super.new(name, seed, env);
  endfunction

  task body();
    env.set_traffic(10, 10);
    for (int index = 0; index < 6; index++) begin
      ils_mmse_tb_set set;
      set                 = base_set(2, 5, index % 2, -1, NOISE_SMALL);
      set.status_must_not = ST_FRAMING | ST_INV_FAILED;
      if (index < 4) begin
        // detection outputs grow by 2^(15 - SHIFT), precoding ones by 2^15
        if (set.mode || $signed(set.shift_field) <= 11) set.status_must = ST_SATURATED;
        set.shift_field = 5'h0F;
        set.label       = "SHIFT 15";
      end else begin
        set.shift_field = 5'h10;
        set.label       = "SHIFT -16";
      end
      env.send_set(set);
      close_case(set.label);
      log_status(set);
    end
  endtask
endclass
