// =============================================================================
// ils_tb_directed.svh : Directed program helpers
// =============================================================================

typedef ils_tb_asm asm;

// Inputs sit in the lower half of every lane's memory and results in the
// upper half. Address register 7 walks the inputs and 6 the results.
class ils_tb_directed extends ils_tb_test;
  int unsigned input_base;
  int unsigned output_base;

  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
    input_base  = 0;
    output_base = TB_DMEM_WORDS;
  endfunction

  // ---------------------------------------------------------------------------
  // Data
  // ---------------------------------------------------------------------------

  // finite values of magnitude 0.25 to 4, so that short chains stay finite
  function bit [31:0] random_f32();
    return {rng.next32() & 32'h1, 8'(125 + rng.below(4)), 23'(rng.next32())};
  endfunction

  function bit [15:0] random_f16();
    return {1'(rng.below(2)), 5'(13 + rng.below(4)), 10'(rng.next32())};
  endfunction

  function void fill_f32(int unsigned first, int unsigned count);
    for (int unsigned lane = 0; lane < TB_LANES; lane++)
    for (int unsigned addr32 = first; addr32 < first + count; addr32++)
    env.dmem_image[lane][addr32] = random_f32();
  endfunction

  function void fill_f16(int unsigned first, int unsigned count);
    for (int unsigned lane = 0; lane < TB_LANES; lane++)
    for (int unsigned addr32 = first; addr32 < first + count; addr32++)
    env.dmem_image[lane][addr32] = {random_f16(), random_f16()};
  endfunction

  // ---------------------------------------------------------------------------
  // Code
  // ---------------------------------------------------------------------------

  // v0 .. v(count-1) from the inputs, then enough bundles for the loads to land
  function void emit_load_inputs(int unsigned count, int unsigned first = 0, bit settle = 1'b1);
    void'(code.emit(asm::seta(7, AFIELD_PTR, input_base + 2 * first)));
    for (int unsigned i = 0; i < count; i++)
    void'(code.emit(.ls(asm::mem(L_LD64, first + i, 7, AMODE_POSTIMM, 2))));
    if (settle) code.nops(LAT_LS);
  endfunction

  function void emit_output_pointer(int unsigned offset = 0);
    void'(code.emit(asm::seta(6, AFIELD_PTR, output_base + offset)));
  endfunction

  function bit [31:0] store_next(int unsigned vs);
    return asm::mem(L_ST64, vs, 6, AMODE_POSTIMM, 2);
  endfunction

  function bit [31:0] add(int unsigned dst, int unsigned a, int unsigned c, bit half = 1'b0);
    return asm::cop(C_ADD, dst, a, c, half);
  endfunction

  function bit [31:0] mul(int unsigned dst, int unsigned a, int unsigned c, bit half = 1'b0);
    return asm::cop(C_MUL, dst, a, c, half);
  endfunction

  // ---------------------------------------------------------------------------
  // Run control
  // ---------------------------------------------------------------------------

  task wait_state(run_state_e wanted, int unsigned limit = 400);
    run_state_e state;
    if (wanted == RUN_HALTED) stops++;
    for (int unsigned i = 0; i < limit; i++) begin
      env.read_state(state);
      if (state == wanted) return;
    end
    ils_tb_log::error($sformatf("STATUS did not reach %s, still %s", wanted.name(), state.name()));
  endtask

  task expect_state(run_state_e wanted, string when);
    run_state_e state;
    env.read_state(state);
    if (state != wanted)
      ils_tb_log::error($sformatf("%s: STATUS %s, expected %s", when, state.name(), wanted.name()));
  endtask

  // waits until the core has issued count bundles
  task wait_issued(int unsigned count, int unsigned limit = 100_000);
    for (int unsigned i = 0; i < limit && ils_monitor_hub::issues.size() < count; i++)
      env.clocks(1);
    if (ils_monitor_hub::issues.size() < count)
      ils_tb_log::error(
        $sformatf("only %0d bundles issued, waited for %0d", ils_monitor_hub::issues.size(), count
        ));
  endtask

  // polls STATUS until the core has left RUNNING
  task wait_stopped(output run_state_e state, input int unsigned limit = 4000);
    for (int unsigned i = 0; i < limit; i++) begin
      env.read_state(state);
      if (state != RUN_RUNNING) return;
    end
    ils_tb_log::error($sformatf("core still RUNNING after %0d polls", limit));
  endtask

  // issue cycle of the count-th issue of a bundle address, -1 when absent
  function longint issue_cycle(int unsigned pc, int unsigned count = 0);
    foreach (ils_monitor_hub::issues[i])
    if (ils_monitor_hub::issues[i].pc == pc) begin
      if (count == 0) return ils_monitor_hub::issues[i].cycle;
      count--;
    end
    return -1;
  endfunction

  function bit issued(int unsigned pc);
    return issue_cycle(pc) >= 0;
  endfunction

  // ---------------------------------------------------------------------------
  // First handshakes after reset
  // ---------------------------------------------------------------------------

  // The two-stage reset synchronizer ends reset at the second rising edge
  // after release, so a request held from release is taken at the third.
  localparam int RESET_SYNC_STAGES = 2;
  localparam int FIRST_HANDSHAKE_EDGE = RESET_SYNC_STAGES + 1;

  typedef enum int {
    CHANNEL_AXI_AW,
    CHANNEL_AXI_W,
    CHANNEL_AXI_AR,
    CHANNEL_AXIL_AW,
    CHANNEL_AXIL_W,
    CHANNEL_AXIL_AR,
    CHANNELS
  } request_channel_e;

  localparam string CHANNEL_NAMES[CHANNELS] = '{
    "AXI4 AW",
    "AXI4 W",
    "AXI4 AR",
    "AXI4-Lite AW",
    "AXI4-Lite W",
    "AXI4-Lite AR"
  };

  int first_edge[CHANNELS];

  // Counts rising edges from a release on a falling edge and records the
  // first handshake of each request channel, or -1 when there is none.
  task watch_first_handshakes(int unsigned window);
    foreach (first_edge[channel]) first_edge[channel] = -1;
    for (int edge_count = 1; edge_count <= int'(window); edge_count++) begin
      bit [CHANNELS-1:0] fired;
      @(posedge env.axi_vif.clk);
      fired[CHANNEL_AXI_AW]  = env.axi_vif.awvalid && env.axi_vif.awready;
      fired[CHANNEL_AXI_W]   = env.axi_vif.wvalid && env.axi_vif.wready;
      fired[CHANNEL_AXI_AR]  = env.axi_vif.arvalid && env.axi_vif.arready;
      fired[CHANNEL_AXIL_AW] = env.axil_vif.awvalid && env.axil_vif.awready;
      fired[CHANNEL_AXIL_W]  = env.axil_vif.wvalid && env.axil_vif.wready;
      fired[CHANNEL_AXIL_AR] = env.axil_vif.arvalid && env.axil_vif.arready;
      foreach (first_edge[channel])
      if (fired[channel] && first_edge[channel] < 0) first_edge[channel] = edge_count;
    end
  endtask

  // Every channel in the list must take its first request exactly at the
  // first edge the reset section allows.
  function void check_first_handshakes(request_channel_e channels[$]);
    foreach (channels[i]) begin
      int taken;
      taken = first_edge[channels[i]];
      ils_tb_log::info(
        $sformatf("%s first handshake at edge %0d after release", CHANNEL_NAMES[channels[i]], taken
        ));
      if (taken != FIRST_HANDSHAKE_EDGE)
        ils_tb_log::error($sformatf(
                          "%s first handshake at edge %0d after release, expected edge %0d",
                          CHANNEL_NAMES[channels[i]],
                          taken,
                          FIRST_HANDSHAKE_EDGE
                          ));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Host bursts
  // ---------------------------------------------------------------------------

  // full-width INCR write of random data, mirrored in the image when mapped
  function ils_axi_txn post_write(bit [31:0] address, int unsigned beats);
    ils_axi_txn txn;
    txn = env.axi.make(1'b1, address, beats, $clog2(TB_AXI_BYTES), AXI_BURST_INCR, rng.below(16));
    for (int unsigned beat = 0; beat < beats; beat++) begin
      axi_data_t data;
      for (int unsigned unit = 0; unit < TB_AXI_BYTES / 4; unit++) begin
        bit [31:0] here;
        data[unit*32+:32] = rng.next32();
        here              = address + beat * TB_AXI_BYTES + unit * 4;
        if (here < DMEM_BYTES)
          env.dmem_image[dmem_lane_of(here)][dmem_addr32_of(here)] = data[unit*32+:32];
      end
      txn.data.push_back(data);
      txn.strb.push_back('1);
    end
    return env.axi.post(txn);
  endfunction

  function ils_axi_txn post_read(bit [31:0] address, int unsigned beats);
    return env.axi.post(
      env.axi.make(1'b0, address, beats, $clog2(TB_AXI_BYTES), AXI_BURST_INCR, rng.below(16)));
  endfunction

  // A long program of nested loops that stores as it goes.
  function void emit_long_loop(int unsigned outer, int unsigned inner);
    int unsigned loop_end;
    emit_load_inputs(4);
    emit_output_pointer();
    void'(code.emit(asm::seta(6, AFIELD_MLEN, 64)));
    void'(code.emit(asm::seta(6, AFIELD_MBASE, output_base)));
    loop_end = code.cursor + 4;
    void'(code.emit(asm::loop(loop_end, outer)));
    void'(code.emit(asm::loop(loop_end, inner)));
    void'(code.emit(.c0(add(4, 0, 1)), .c1(mul(5, 2, 3))));
    void'(code.emit(.ls(store_next(0)), .c0(add(0, 0, 2))));
    void'(code.emit(.ls(store_next(1)), .c1(add(1, 1, 3))));
    void'(code.emit(.ls(store_next(4))));
    void'(code.emit(asm::end_op()));
  endfunction
endclass
