// =============================================================================
// ils_mmse_tb_env.svh : Testbench environment with monitors and registers
// =============================================================================

typedef struct {
  int set_index;
  int beat;
  int beats;
} beat_tag_t;

class ils_mmse_tb_env;
  virtual ils_mmse_stream_if               chan_vif;
  virtual ils_mmse_stream_if               in_vif;
  virtual ils_mmse_stream_if               out_vif;
  virtual ils_mmse_stream_if               info_vif;
  virtual ils_axil_if                      axil_vif;
  virtual ils_mmse_reset_if                reset_vif;

  ils_mmse_tb_rng                          rng;
  ils_mmse_tb_gen                          gen;
  ils_mmse_tb_axil                         axil;
  ils_mmse_tb_source                       chan_source;
  ils_mmse_tb_source                       sample_source;
  ils_mmse_tb_sink                         out_sink;
  ils_mmse_tb_sink                         info_sink;
  ils_mmse_model_pkg::ils_mmse_model       model;
  ils_mmse_tb_scoreboard                   scoreboard;
  ils_mmse_tb_set                          sets                 [$];

  // acceptance order of the beats sent
  beat_tag_t                               chan_tags            [$];
  beat_tag_t                               sample_tags          [$];

  // time base and activity
  longint                                  cycle                     = 0;
  longint                                  release_cycle             = 0;
  longint                                  last_activity             = 0;
  longint                                  stall_limit               = 30000;
  int unsigned                             settle_cycles             = 64;

  // windows for the throughput figures
  longint                                  first_chan_cycle          = -1;
  longint                                  first_sample_cycle        = -1;
  longint                                  last_out_cycle            = -1;
  longint                                  last_info_cycle           = -1;

  // descriptor acceptance, for the enable checks
  int unsigned                             descriptors               = 0;
  longint                                  last_descriptor           = -1;
  bit                                      descriptors_forbidden     = 1'b0;

  // register shadows
  bit                                [9:0] irq_enable                = '0;
  int unsigned                             sets_offset               = 0;
  int unsigned                             res_in_offset             = 0;
  int unsigned                             res_out_offset            = 0;
  int unsigned                             records_offset            = 0;

  function new(virtual ils_mmse_stream_if chan_vif, virtual ils_mmse_stream_if in_vif,
               virtual ils_mmse_stream_if out_vif, virtual ils_mmse_stream_if info_vif,
               virtual ils_axil_if axil_vif, virtual ils_mmse_reset_if reset_vif, bit [63:0] seed);
    ils_mmse_tb_rng streams[6];
    this.chan_vif  = chan_vif;
    this.in_vif    = in_vif;
    this.out_vif   = out_vif;
    this.info_vif  = info_vif;
    this.axil_vif  = axil_vif;
    this.reset_vif = reset_vif;
    foreach (streams[index]) streams[index] = new(seed + 64'(index) + 1);
    rng           = new(seed);
    gen           = new(streams[0]);
    axil          = new(axil_vif, streams[1]);
    chan_source   = new("s_axis_chan", chan_vif, streams[2]);
    sample_source = new("s_axis_in", in_vif, streams[3]);
    out_sink      = new("m_axis_out", out_vif, streams[4]);
    info_sink     = new("m_axis_info", info_vif, streams[5]);
    model         = new();
    scoreboard    = new(model);
  endfunction

  // ---------------------------------------------------------------------------
  // Processes
  // ---------------------------------------------------------------------------

  task start_processes();
    axil.idle_write();
    axil.idle_read();
    fork
      chan_source.run();
      sample_source.run();
      out_sink.run();
      info_sink.run();
      monitor();
    join_none
  endtask

  // Inputs go to the model before outputs are compared, so the beats of an
  // RE whose last sample beat came in this cycle are already due.
  task monitor();
    forever begin
      @(posedge reset_vif.clk);
      cycle++;
      if (!reset_vif.rst_n) continue;
      if (chan_vif.tvalid && chan_vif.tready) on_chan();
      if (in_vif.tvalid && in_vif.tready) on_sample();
      if (out_vif.tvalid && out_vif.tready) on_out();
      if (info_vif.tvalid && info_vif.tready) on_info();
      scoreboard.match_info();
    end
  endtask

  function void on_chan();
    beat_tag_t tag;
    last_activity = cycle;
    if (first_chan_cycle < 0) first_chan_cycle = cycle;
    if (chan_tags.size() == 0) begin
      ils_mmse_tb_log::error($sformatf("cycle %0d: channel beat accepted that was never sent", cycle
                             ));
      return;
    end
    tag = chan_tags.pop_front();
    if (tag.beat == 0) begin
      descriptors++;
      last_descriptor = cycle;
      if (descriptors_forbidden)
        ils_mmse_tb_log::error($sformatf(
                               "cycle %0d: descriptor of %s accepted while ENABLE is clear",
                               cycle,
                               sets[tag.set_index].describe()
                               ));
      sets[tag.set_index].chan_first_cycle = cycle;
    end
    if (chan_vif.tlast || tag.beat == tag.beats - 1) sets[tag.set_index].chan_end_cycle = cycle;
    scoreboard.chan(chan_vif.tdata, chan_vif.tlast);
  endfunction

  function void on_sample();
    beat_tag_t      tag;
    ils_mmse_tb_set set;
    last_activity = cycle;
    if (first_sample_cycle < 0) first_sample_cycle = cycle;
    if (sample_tags.size() == 0) begin
      ils_mmse_tb_log::error($sformatf("cycle %0d: sample beat accepted that was never sent", cycle
                             ));
      return;
    end
    tag = sample_tags.pop_front();
    if (tag.set_index >= 0) begin
      set = sets[tag.set_index];
      if (tag.beat == 0) set.sample_first_cycle = cycle;
      if (tag.beat == set.sample_packet_beats() - set.beats_per_re())
        set.sample_last_re_cycle = cycle;
      if (tag.beat == tag.beats - 1) set.sample_end_cycle = cycle;
    end
    scoreboard.sample(in_vif.tdata, in_vif.tlast, in_vif.tuser);
  endfunction

  function void on_out();
    last_activity  = cycle;
    last_out_cycle = cycle;
    scoreboard.out(out_vif.tdata, out_vif.tlast, cycle);
  endfunction

  function void on_info();
    last_activity   = cycle;
    last_info_cycle = cycle;
    scoreboard.info(info_vif.tdata, info_vif.tlast, cycle);
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  function void add_set(ils_mmse_tb_set set);
    set.index = sets.size();
    sets.push_back(set);
    scoreboard.sets.push_back(set);
  endfunction

  function void send_channel(ils_mmse_tb_set set);
    ils_mmse_tb_packet packet;
    packet = set.channel_packet(rng);
    for (int beat = 0; beat < int'(packet.beats()); beat++)
    chan_tags.push_back('{set.index, beat, packet.beats()});
    chan_source.push(packet);
    if (set.exists) scoreboard.expect_record(set.index);
  endfunction

  function void send_samples(ils_mmse_tb_set set);
    if (!set.send_samples) return;
    send_sample_packet(set.sample_packet(rng));
  endfunction

  function void send_sample_packet(ils_mmse_tb_packet packet);
    for (int beat = 0; beat < int'(packet.beats()); beat++)
    sample_tags.push_back('{packet.set_index, beat, packet.beats()});
    sample_source.push(packet);
  endfunction

  // a new set with both packets queued
  function void send_set(ils_mmse_tb_set set);
    add_set(set);
    send_channel(set);
    send_samples(set);
  endfunction

  function void set_traffic(int unsigned gap_percent, int unsigned stall_percent);
    chan_source.set_gaps(gap_percent, 4, gap_percent == 0 ? 0 : 20);
    sample_source.set_gaps(gap_percent, 4, gap_percent == 0 ? 0 : 20);
    out_sink.set_stalls(stall_percent, 8);
    info_sink.set_stalls(stall_percent, 8);
  endfunction

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  // The reset asserts between edges. The sources drop the packet under way
  // and the queues are emptied, so the test restarts both streams at a set
  // boundary.
  task reset(int unsigned cycles = 4);
    reset_assert(cycles);
    reset_release();
  endtask

  task reset_assert(int unsigned cycles = 4);
    @(posedge reset_vif.clk);
    #(0.3ns);
    reset_vif.rst_n = 1'b0;
    repeat (cycles) @(posedge reset_vif.clk);
    chan_source.flush();
    sample_source.flush();
    chan_tags.delete();
    sample_tags.delete();
    scoreboard.reset();
    model.reset();
    irq_enable            = '0;
    sets_offset           = 0;
    res_in_offset         = 0;
    res_out_offset        = 0;
    records_offset        = scoreboard.records;
    descriptors_forbidden = 1'b0;
  endtask

  task reset_release();
    @(negedge reset_vif.clk);
    reset_vif.rst_n = 1'b1;
    release_cycle   = cycle;
  endtask

  task enable(bit on = 1'b1);
    reg_write(REG_CONTROL, 32'(on));
  endtask

  // reset, wait out the synchronizer, enable
  task start();
    reset();
    repeat (3) @(posedge reset_vif.clk);
    enable();
  endtask

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  task reg_write(bit [11:0] address, bit [31:0] data, bit [1:0] resp_expected = 2'b00,
                 bit [3:0] strb = 4'hF);
    bit [1:0] resp;
    axil.write(address, data, resp, strb);
    if (resp !== resp_expected)
      ils_mmse_tb_log::error($sformatf(
                             "write 0x%08x to 0x%03x strobe %b answered %b, expected %b",
                             data,
                             address,
                             strb,
                             resp,
                             resp_expected
                             ));
    if (address[11:2] == REG_IRQ_ENABLE[11:2] && strb == 4'hF && resp == 2'b00)
      irq_enable = data[9:0];
  endtask

  task reg_read(bit [11:0] address, output bit [31:0] data, input bit [1:0] resp_expected = 2'b00);
    bit [1:0] resp;
    axil.read(address, data, resp);
    if (resp !== resp_expected)
      ils_mmse_tb_log::error(
        $sformatf("read of 0x%03x answered %b, expected %b", address, resp, resp_expected));
  endtask

  task reg_expect(bit [11:0] address, bit [31:0] expected, string what,
                  bit [1:0] resp_expected = 2'b00);
    bit [31:0] data;
    reg_read(address, data, resp_expected);
    if (data !== expected)
      ils_mmse_tb_log::error(
        $sformatf("%s (0x%03x) reads 0x%08x, expected 0x%08x", what, address, data, expected));
  endtask

  // counters restart from the model's present totals
  task clear_counters();
    reg_write(REG_CONTROL, 32'h3);
    sets_offset    = model.sets_done();
    res_in_offset  = model.res_in();
    res_out_offset = model.res_out();
    records_offset = scoreboard.records;
  endtask

  // ERROR, SETS, RES_IN and RES_OUT against the model, with the block idle
  task check_registers(string where);
    bit [31:0] error_value;
    bit [31:0] status_value;
    reg_read(REG_ERROR, error_value);
    if (error_value !== 32'(model.error_bits()))
      ils_mmse_tb_log::error(
        $sformatf("%s: ERROR 0x%03x, model 0x%03x", where, error_value, model.error_bits()));
    reg_expect(REG_SETS, model.sets_done() - sets_offset, {where, ": SETS"});
    reg_expect(REG_SETS, scoreboard.records - records_offset, {where, ": SETS against records seen"
               });
    reg_expect(REG_RES_IN, model.res_in() - res_in_offset, {where, ": RES_IN"});
    reg_expect(REG_RES_OUT, model.res_out() - res_out_offset, {where, ": RES_OUT"});
    reg_expect(REG_IRQ_ENABLE, 32'(irq_enable), {where, ": IRQ_ENABLE"});

    // stall counters, read for the covergroups only
    reg_read(REG_STALL_WEIGHT, status_value);
    reg_read(REG_STALL_INPUT, status_value);
    reg_read(REG_STALL_OUTPUT, status_value);
    reg_read(REG_STATUS, status_value);
    if (status_value[0])
      ils_mmse_tb_log::error($sformatf("%s: STATUS.BUSY set with every set done", where));
    if (status_value[1] !== |(error_value[9:0] & irq_enable) || axil_vif.irq !== status_value[1])
      ils_mmse_tb_log::error($sformatf(
                             "%s: STATUS 0x%08x and irq %0b with ERROR 0x%03x and IRQ_ENABLE 0x%03x",
                             where,
                             status_value,
                             axil_vif.irq,
                             error_value,
                             irq_enable
                             ));
  endtask

  // ---------------------------------------------------------------------------
  // Quiescence
  // ---------------------------------------------------------------------------

  function bit quiet();
    return chan_source.idle() && sample_source.idle() && scoreboard.pending_records.size() == 0 &&
        scoreboard.info_beats % 2 == 0;
  endfunction

  function string state();
    string chan_held;
    string sample_held;
    chan_held   = "";
    sample_held = "";
    if (chan_source.hold) chan_held = " (held)";
    if (sample_source.hold) sample_held = " (held)";
    return $sformatf(
      "channel %0d beats queued%s, samples %0d beats queued%s, %0d records outstanding",
      chan_tags.size(),
      chan_held,
      sample_tags.size(),
      sample_held,
      scoreboard.pending_records.size()
    );
  endfunction

  // Waits until every queued packet is sent and every record is in. A
  // stretch of stall_limit cycles without a transfer on any stream ends the
  // wait with an error.
  task wait_quiet(string where);
    last_activity = cycle;
    while (!quiet()) begin
      @(posedge reset_vif.clk);
      if (cycle - last_activity > stall_limit) begin
        ils_mmse_tb_log::error($sformatf(
                               "%s: no transfer for %0d cycles: %s", where, stall_limit, state()));
        return;
      end
    end
    repeat (settle_cycles) @(posedge reset_vif.clk);
  endtask

  task wait_cycles(int unsigned cycles);
    repeat (cycles) @(posedge reset_vif.clk);
  endtask

  // quiescence, then the model drained and the registers
  task finish(string where);
    wait_quiet(where);
    scoreboard.check_drained();
    check_registers(where);
  endtask
endclass
