// =============================================================================
// ils_mmse_apply_tb.sv : Apply unit testbench
// =============================================================================

module ils_mmse_apply_tb;
  import ils_mmse_pkg::*;
  import ils_mmse_apply_tb_pkg::*;

  localparam int unsigned CLOCK_HALF = 5;
  localparam int unsigned DRAIN_CYCLES = 200;
  localparam int unsigned PHASE_TIMEOUT = 400_000;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF) clk = !clk;
  end

  // ===========================================================================
  // Unit under test
  // ===========================================================================

  logic                     weight_apply_we;
  logic        [       1:0] weight_apply_tile;
  logic        [       3:0] weight_apply_index;
  logic                     weight_apply_column;
  beat_t                    weight_apply_data;
  logic                     weight_apply_commit_valid;
  logic                     apply_weight_commit_ready;
  weight_set_t              weight_apply_set;
  logic        [BEAT_W-1:0] s_axis_in_tdata;
  logic                     s_axis_in_tvalid;
  logic                     s_axis_in_tready;
  logic                     s_axis_in_tlast;
  logic        [ SEQ_W-1:0] s_axis_in_tuser;
  logic        [BEAT_W-1:0] m_axis_out_tdata;
  logic                     m_axis_out_tvalid;
  logic                     m_axis_out_tready;
  logic                     m_axis_out_tlast;
  logic        [BEAT_W-1:0] m_axis_info_tdata;
  logic                     m_axis_info_tvalid;
  logic                     m_axis_info_tready;
  logic                     m_axis_info_tlast;
  logic                     apply_csr_busy;
  logic                     apply_csr_stall_weight;
  logic                     apply_csr_stall_input;
  logic                     apply_csr_stall_output;
  logic                     apply_csr_re_in;
  logic                     apply_csr_re_out;
  logic                     apply_csr_set_done;
  status_t                  apply_csr_set_status;
  logic                     apply_csr_sample_old;

  ils_mmse_apply u_apply (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .weight_apply_we          (weight_apply_we),
    .weight_apply_tile        (weight_apply_tile),
    .weight_apply_index       (weight_apply_index),
    .weight_apply_column      (weight_apply_column),
    .weight_apply_data        (weight_apply_data),
    .weight_apply_commit_valid(weight_apply_commit_valid),
    .apply_weight_commit_ready(apply_weight_commit_ready),
    .weight_apply_set         (weight_apply_set),
    .s_axis_in_tdata          (s_axis_in_tdata),
    .s_axis_in_tvalid         (s_axis_in_tvalid),
    .s_axis_in_tready         (s_axis_in_tready),
    .s_axis_in_tlast          (s_axis_in_tlast),
    .s_axis_in_tuser          (s_axis_in_tuser),
    .m_axis_out_tdata         (m_axis_out_tdata),
    .m_axis_out_tvalid        (m_axis_out_tvalid),
    .m_axis_out_tready        (m_axis_out_tready),
    .m_axis_out_tlast         (m_axis_out_tlast),
    .m_axis_info_tdata        (m_axis_info_tdata),
    .m_axis_info_tvalid       (m_axis_info_tvalid),
    .m_axis_info_tready       (m_axis_info_tready),
    .m_axis_info_tlast        (m_axis_info_tlast),
    .apply_csr_busy           (apply_csr_busy),
    .apply_csr_stall_weight   (apply_csr_stall_weight),
    .apply_csr_stall_input    (apply_csr_stall_input),
    .apply_csr_stall_output   (apply_csr_stall_output),
    .apply_csr_re_in          (apply_csr_re_in),
    .apply_csr_re_out         (apply_csr_re_out),
    .apply_csr_set_done       (apply_csr_set_done),
    .apply_csr_set_status     (apply_csr_set_status),
    .apply_csr_sample_old     (apply_csr_sample_old)
  );

  // ===========================================================================
  // Phase knobs and results
  // ===========================================================================

  int        passed;
  int        failed;
  int        errors_shown;
  int        input_gap;
  int        write_gap;
  int        commit_delay;
  int        out_ready_pct;
  int        info_ready_pct;
  int        out_hold_quiet;
  bit        phase_running;
  longint    cycle;

  tb_set     sets              [$];
  tb_packet  packets           [$];
  out_beat_t expected_outs     [$];
  info_t     expected_infos    [$];
  events_t   expected_events;

  int        outs_received;
  int        infos_received;
  int        in_accepted;
  events_t   seen_events;
  longint    stall_weight_seen;
  longint    stall_input_seen;
  longint    stall_output_seen;
  longint    first_busy;
  longint    last_busy;
  longint    stall_in_window;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (errors_shown < 30) begin
        errors_shown++;
        $display("FAIL %s", what);
      end
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // ===========================================================================
  // Weight stage driver
  // ===========================================================================

  task automatic drive_weights();
    int order[$];
    int pick;
    foreach (sets[s]) begin
      tb_set set = sets[s];
      do @(negedge clk); while (!apply_weight_commit_ready);
      order.delete();
      for (int i = 0; i < TILES * TILE_SIZE; i++) begin
        order.push_back(i);
      end
      order.shuffle();
      foreach (order[i]) begin
        pick = order[i];
        repeat ($urandom_range(
          write_gap
        )) begin
          weight_apply_we   = 1'b0;
          weight_apply_data = beat_t'(BEAT_W'({$urandom, $urandom}));
          @(negedge clk);
        end
        check(apply_weight_commit_ready == 1'b1, "weight write while the shadow bank is taken");
        weight_apply_we = 1'b1;
        weight_apply_tile = 2'(pick / TILE_SIZE);
        weight_apply_index = 4'(pick % TILE_SIZE);
        weight_apply_column = set.by_column;
        weight_apply_data =
          beat_t'(set.write_beat(pick / TILE_SIZE, pick % TILE_SIZE, set.by_column));
        @(negedge clk);
      end
      weight_apply_we = 1'b0;
      repeat ($urandom_range(commit_delay)) @(negedge clk);
      check(apply_weight_commit_ready == 1'b1, "commit while the shadow bank is taken");
      weight_apply_commit_valid = 1'b1;
      weight_apply_set          = set.record;
      @(negedge clk);
      weight_apply_commit_valid = 1'b0;
      weight_apply_set          = '0;
    end
  endtask

  // ===========================================================================
  // Sample driver
  // ===========================================================================

  task automatic drive_samples();
    foreach (packets[p]) begin
      tb_packet packet = packets[p];
      foreach (packet.beats[b]) begin
        repeat (($urandom_range(
          3
        ) == 0) ? $urandom_range(
          input_gap
        ) : 0) begin
          s_axis_in_tvalid = 1'b0;
          s_axis_in_tdata  = BEAT_W'({$urandom, $urandom});
          @(negedge clk);
        end
        s_axis_in_tvalid = 1'b1;
        s_axis_in_tdata  = packet.beats[b];
        s_axis_in_tlast  = (b == packet.beats.size() - 1);
        // the unit reads TUSER on the first beat of a packet only
        s_axis_in_tuser  = (b == 0 || $urandom_range(3) != 0) ? packet.seq : 16'($urandom);
        #1;
        while (!s_axis_in_tready) begin
          @(negedge clk);
          #1;
        end
        in_accepted++;
        @(negedge clk);
      end
    end
    s_axis_in_tvalid = 1'b0;
  endtask

  // ===========================================================================
  // Output and info sinks
  // ===========================================================================

  always @(negedge clk) begin
    m_axis_out_tready  <= rst_n && out_hold_quiet == 0 && ($urandom_range(99) < 32'(out_ready_pct));
    m_axis_info_tready <= rst_n && ($urandom_range(99) < 32'(info_ready_pct));
  end

  // Held output
  // While out_hold_quiet is set, output TREADY stays low until no beat, write
  // or commit has moved for that many cycles.
  int quiet_cycles;

  always @(posedge clk) begin
    if (!rst_n || out_hold_quiet == 0 || (s_axis_in_tvalid && s_axis_in_tready)
        || (m_axis_info_tvalid && m_axis_info_tready) || weight_apply_we
        || (weight_apply_commit_valid && apply_weight_commit_ready)) begin
      quiet_cycles <= 0;
    end else if (quiet_cycles + 1 >= out_hold_quiet) begin
      $display("output held until %0d sample beats were taken", in_accepted);
      out_hold_quiet <= 0;
      quiet_cycles   <= 0;
    end else begin
      quiet_cycles <= quiet_cycles + 1;
    end
  end

  logic      info_second;
  out_beat_t sink_beat;

  always @(negedge clk) begin
    #1;
    if (rst_n && m_axis_out_tvalid && m_axis_out_tready) begin
      if (expected_outs.size() == 0) begin
        check(1'b0, "output beat with none expected");
      end else begin
        sink_beat = expected_outs.pop_front();
        check(m_axis_out_tdata == sink_beat.data && m_axis_out_tlast == sink_beat.last, $sformatf(
              "output beat %0d: data %s tlast %b, expected tlast %b",
              outs_received,
              (m_axis_out_tdata == sink_beat.data) ? "match" : "differ",
              m_axis_out_tlast,
              sink_beat.last
              ));
        if (m_axis_out_tdata != sink_beat.data && errors_shown < 30) begin
          $display("  got      %h", m_axis_out_tdata);
          $display("  expected %h", sink_beat.data);
        end
      end
      outs_received++;
    end
    if (rst_n && m_axis_info_tvalid && m_axis_info_tready) begin
      if (expected_infos.size() == 0) begin
        check(1'b0, "info beat with none expected");
      end else if (!info_second) begin
        check(m_axis_info_tdata == expected_infos[0].header && !m_axis_info_tlast, $sformatf(
              "info header %0d", infos_received));
        if (m_axis_info_tdata != expected_infos[0].header && errors_shown < 30) begin
          $display("  got      %h", m_axis_info_tdata[255:0]);
          $display("  expected %h", expected_infos[0].header[255:0]);
        end
        check(outs_received >= expected_infos[0].out_before, $sformatf(
              "info record %0d before its set's last output beat", infos_received));
        check(in_accepted >= expected_infos[0].in_before, $sformatf(
              "info record %0d before its sample packet ended", infos_received));
        info_second = 1'b1;
      end else begin
        check(m_axis_info_tdata == expected_infos[0].values && m_axis_info_tlast, $sformatf(
              "info values %0d", infos_received));
        info_second = 1'b0;
        infos_received++;
        void'(expected_infos.pop_front());
      end
    end
  end

  // ===========================================================================
  // Events
  // ===========================================================================

  status_t expected_status[$];

  always @(negedge clk) begin
    #1;
    if (rst_n && phase_running) begin
      if (apply_csr_busy) begin
        seen_events.passes++;
        if (first_busy < 0) first_busy = cycle;
        last_busy = cycle;
      end
      if ((apply_csr_stall_input || apply_csr_stall_output) && first_busy >= 0) begin
        stall_in_window++;
      end
      stall_weight_seen += longint'(apply_csr_stall_weight);
      stall_input_seen += longint'(apply_csr_stall_input);
      stall_output_seen += longint'(apply_csr_stall_output);
      seen_events.re_in += longint'(apply_csr_re_in);
      seen_events.re_out += longint'(apply_csr_re_out);
      seen_events.old += longint'(apply_csr_sample_old);
      if (apply_csr_set_done) begin
        seen_events.sets++;
        if (expected_status.size() != 0) begin
          check(apply_csr_set_status == expected_status.pop_front(), "set status event");
        end else begin
          check(1'b0, "set done event with no set expected");
        end
      end
    end
  end

  // ===========================================================================
  // Scenarios
  // ===========================================================================

  logic [SEQ_W-1:0] seq_next;

  function automatic void add_set(mode_e mode, int res, flavor_e flavor, frame_e frame,
                                  int old_packets);
    tb_set    set = new(seq_next, mode, res, flavor);
    tb_packet packet;
    int       total;
    int       length;
    sets.push_back(set);
    for (int i = 0; i < old_packets; i++) begin
      int back;
      case ($urandom_range(
        3
      ))
        0:       back = 1;
        1:       back = 32768;
        default: back = random_range(1, 300);
      endcase
      packet = new(seq_next - 16'(back), random_range(1, 6), FLAVOR_RANDOM);
      packets.push_back(packet);
    end
    total = set.re_total * set.beats_per_re();
    case (frame)
      FRAME_EARLY:   length = (total > 1) ? random_range(1, (total > 41) ? 40 : total - 1) : total;
      FRAME_LONG:    length = total + random_range(1, 6);
      FRAME_MISSING: length = 0;
      default:       length = total;
    endcase
    if (length > 0) begin
      packet = new(seq_next, length, flavor);
      packets.push_back(packet);
    end
    seq_next++;
  endfunction

  function automatic frame_e random_frame(bit last);
    case ($urandom_range(
      9
    ))
      0:       return FRAME_EARLY;
      1:       return FRAME_LONG;
      2:       return last ? FRAME_NORMAL : FRAME_MISSING;
      default: return FRAME_NORMAL;
    endcase
  endfunction

  function automatic flavor_e random_flavor();
    case ($urandom_range(
      9
    ))
      0:       return FLAVOR_TIES;
      1:       return FLAVOR_SATURATE;
      2:       return FLAVOR_SHIFT_LOW;
      3:       return FLAVOR_SHIFT_HIGH;
      default: return FLAVOR_RANDOM;
    endcase
  endfunction

  // ===========================================================================
  // Phase runner
  // ===========================================================================

  task automatic reset_unit();
    rst_n                     = 1'b0;
    weight_apply_we           = 1'b0;
    weight_apply_commit_valid = 1'b0;
    weight_apply_tile         = '0;
    weight_apply_index        = '0;
    weight_apply_column       = 1'b0;
    weight_apply_data         = '0;
    weight_apply_set          = '0;
    s_axis_in_tvalid          = 1'b0;
    s_axis_in_tdata           = '0;
    s_axis_in_tlast           = 1'b0;
    s_axis_in_tuser           = '0;
    info_second               = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  // A phase with abort_after set is cut by a reset after that many cycles,
  // and the phase after it checks that nothing of it survives.
  task automatic run_phase(string name, bit stream, int abort_after = 0);
    longint    start;
    out_beat_t outs  [$];
    info_t     infos [$];
    expected_outs.delete();
    expected_infos.delete();
    expected_status.delete();
    reference(sets, packets, outs, infos, expected_events);
    expected_outs  = outs;
    expected_infos = infos;
    foreach (infos[i]) expected_status.push_back(infos[i].status);

    outs_received     = 0;
    infos_received    = 0;
    in_accepted       = 0;
    seen_events       = '{default: 0};
    stall_weight_seen = 0;
    stall_input_seen  = 0;
    stall_output_seen = 0;
    first_busy        = -1;
    last_busy         = -1;
    stall_in_window   = 0;
    phase_running     = 1'b1;
    start             = cycle;

    fork
      drive_weights();
      drive_samples();
    join_none
    if (abort_after > 0) begin
      repeat (abort_after) @(negedge clk);
      disable fork;
      phase_running = 1'b0;
      $display("phase %s: reset after %0d cycles with %0d output beats and %0d records pending",
               name, abort_after, expected_outs.size(), expected_infos.size());
      reset_unit();
      expected_outs.delete();
      expected_infos.delete();
      expected_status.delete();
      sets.delete();
      packets.delete();
      return;
    end
    while ((expected_outs.size() != 0 || expected_infos.size() != 0)
           && cycle - start < longint'(PHASE_TIMEOUT)) begin
      @(negedge clk);
    end
    check(expected_outs.size() == 0 && expected_infos.size() == 0, $sformatf(
          "%s: %0d output beats and %0d records missing after %0d cycles",
          name,
          expected_outs.size(),
          expected_infos.size(),
          cycle - start
          ));
    repeat (DRAIN_CYCLES) @(negedge clk);
    disable fork;
    phase_running = 1'b0;

    check(seen_events.passes == expected_events.passes, $sformatf(
          "%s: %0d busy cycles, expected %0d", name, seen_events.passes, expected_events.passes));
    check(seen_events.re_in == expected_events.re_in, $sformatf(
          "%s: %0d REs in, expected %0d", name, seen_events.re_in, expected_events.re_in));
    check(seen_events.re_out == expected_events.re_out, $sformatf(
          "%s: %0d REs out, expected %0d", name, seen_events.re_out, expected_events.re_out));
    check(seen_events.sets == expected_events.sets, $sformatf(
          "%s: %0d sets done, expected %0d", name, seen_events.sets, expected_events.sets));
    check(seen_events.old == expected_events.old, $sformatf(
          "%s: %0d old packets, expected %0d", name, seen_events.old, expected_events.old));
    if (stream) begin
      check(last_busy - first_busy + 1 == expected_events.passes, $sformatf(
            "%s: passes spread over %0d cycles, expected %0d back to back",
            name,
            last_busy - first_busy + 1,
            expected_events.passes
            ));
      check(stall_in_window == 0, $sformatf(
            "%s: %0d input or output stalls while streaming", name, stall_in_window));
    end
    $display(
      "phase %s: %0d sets, %0d packets, %0d output beats, %0d passes, %0d cycles, stalls weight %0d input %0d output %0d",
      name, sets.size(), packets.size(), outs_received, seen_events.passes, cycle - start,
      stall_weight_seen, stall_input_seen, stall_output_seen);
    sets.delete();
    packets.delete();
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  initial begin
    int seed;
    passed       = 0;
    failed       = 0;
    errors_shown = 0;
    cycle        = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    m_axis_out_tready  = 1'b0;
    m_axis_info_tready = 1'b0;
    out_hold_quiet     = 0;
    phase_running      = 1'b0;
    seq_next           = 16'hFFF0;
    reset_unit();

    // rounding ties, saturation and shift extremes in both modes
    input_gap      = 2;
    write_gap      = 1;
    commit_delay   = 4;
    out_ready_pct  = 70;
    info_ready_pct = 70;
    for (int i = 0; i < 4; i++) begin
      add_set(MODE_DETECT, random_range(1, 4), FLAVOR_TIES, FRAME_NORMAL, 0);
      add_set(MODE_PRECODE, random_range(1, 4), FLAVOR_TIES, FRAME_NORMAL, 0);
      add_set(MODE_DETECT, random_range(1, 3), FLAVOR_SATURATE, FRAME_NORMAL, 0);
      add_set(MODE_PRECODE, random_range(1, 3), FLAVOR_SATURATE, FRAME_NORMAL, 0);
      add_set(MODE_DETECT, 2, FLAVOR_SHIFT_LOW, FRAME_NORMAL, 0);
      add_set(MODE_PRECODE, 2, FLAVOR_SHIFT_HIGH, FRAME_NORMAL, 0);
      add_set(MODE_DETECT, 2, FLAVOR_SHIFT_HIGH, FRAME_NORMAL, 0);
      add_set(MODE_PRECODE, 2, FLAVOR_SHIFT_LOW, FRAME_NORMAL, 0);
    end
    run_phase("arithmetic", 1'b0);

    // every framing case, with old packets in between
    add_set(MODE_DETECT, 3, FLAVOR_RANDOM, FRAME_EARLY, 1);
    add_set(MODE_PRECODE, 3, FLAVOR_RANDOM, FRAME_EARLY, 0);
    add_set(MODE_DETECT, 2, FLAVOR_RANDOM, FRAME_LONG, 2);
    add_set(MODE_PRECODE, 2, FLAVOR_RANDOM, FRAME_LONG, 0);
    add_set(MODE_DETECT, 2, FLAVOR_RANDOM, FRAME_MISSING, 0);
    add_set(MODE_PRECODE, 2, FLAVOR_RANDOM, FRAME_MISSING, 1);
    add_set(MODE_DETECT, 1, FLAVOR_RANDOM, FRAME_NORMAL, 1);
    add_set(MODE_DETECT, 0, FLAVOR_RANDOM, FRAME_EARLY, 0);
    add_set(MODE_PRECODE, 5000, FLAVOR_RANDOM, FRAME_EARLY, 0);
    add_set(MODE_DETECT, 4095, FLAVOR_RANDOM, FRAME_EARLY, 0);
    add_set(MODE_PRECODE, 1, FLAVOR_RANDOM, FRAME_LONG, 0);
    add_set(MODE_DETECT, 1, FLAVOR_RANDOM, FRAME_NORMAL, 3);
    run_phase("framing", 1'b0);

    // random sets, gaps and backpressure
    input_gap      = 4;
    write_gap      = 3;
    commit_delay   = 40;
    out_ready_pct  = 50;
    info_ready_pct = 40;
    for (int i = 0; i < 40; i++) begin
      add_set(($urandom_range(1) != 0) ? MODE_PRECODE : MODE_DETECT, random_range(1, 12),
              random_flavor(), random_frame(i == 39), ($urandom_range(5) == 0) ? 1 : 0);
    end
    run_phase("random", 1'b0);

    // back to back sets with the next weights ready early, mixed modes
    reset_unit();
    input_gap      = 0;
    write_gap      = 0;
    commit_delay   = 0;
    out_ready_pct  = 100;
    info_ready_pct = 100;
    for (int i = 0; i < 12; i++) begin
      add_set((i % 3 == 0) ? MODE_DETECT : MODE_PRECODE, 20, FLAVOR_RANDOM, FRAME_NORMAL, 0);
    end
    add_set(MODE_DETECT, 20, FLAVOR_RANDOM, FRAME_NORMAL, 0);
    add_set(MODE_DETECT, 20, FLAVOR_RANDOM, FRAME_NORMAL, 0);
    run_phase("stream", 1'b1);

    // reset in the middle of traffic with backpressure on both outputs
    out_ready_pct  = 30;
    info_ready_pct = 30;
    for (int i = 0; i < 6; i++) begin
      add_set(($urandom_range(1) != 0) ? MODE_PRECODE : MODE_DETECT, 10, FLAVOR_RANDOM,
              FRAME_NORMAL, 0);
    end
    run_phase("reset", 1'b0, 400);
    for (int i = 0; i < 8; i++) begin
      add_set(($urandom_range(1) != 0) ? MODE_PRECODE : MODE_DETECT, random_range(1, 6),
              random_flavor(), random_frame(i == 7), 0);
    end
    run_phase("after reset", 1'b0);

    // a full-length set of 4,096 REs under output backpressure
    out_ready_pct  = 80;
    info_ready_pct = 80;
    add_set(MODE_PRECODE, 4096, FLAVOR_RANDOM, FRAME_NORMAL, 0);
    add_set(MODE_DETECT, 8191, FLAVOR_RANDOM, FRAME_EARLY, 0);
    run_phase("long", 1'b0);

    // output held from reset until the input side stops, with one-RE sets
    // leaving their beats in the output FIFO
    reset_unit();
    input_gap      = 0;
    write_gap      = 0;
    commit_delay   = 0;
    out_ready_pct  = 100;
    info_ready_pct = 100;
    out_hold_quiet = 3000;
    for (int i = 0; i < 3; i++) begin
      add_set(MODE_DETECT, 1, FLAVOR_RANDOM, FRAME_NORMAL, 0);
    end
    add_set(MODE_PRECODE, 1, FLAVOR_RANDOM, FRAME_NORMAL, 0);
    run_phase("held detection", 1'b0);

    reset_unit();
    out_hold_quiet = 3000;
    for (int i = 0; i < 8; i++) begin
      add_set(MODE_PRECODE, 1, FLAVOR_RANDOM, FRAME_NORMAL, 0);
    end
    run_phase("held precoding", 1'b0);

    check(tie_positive > 0 && tie_negative > 0, $sformatf(
          "ties met: %0d positive, %0d negative", tie_positive, tie_negative));
    check(saturate_high > 0 && saturate_low > 0, $sformatf(
          "saturations met: %0d high, %0d low", saturate_high, saturate_low));
    $display("ties %0d positive %0d negative, saturations %0d high %0d low", tie_positive,
             tie_negative, saturate_high, saturate_low);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
