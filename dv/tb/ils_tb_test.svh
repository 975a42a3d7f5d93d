// =============================================================================
// ils_tb_test.svh : Test base with the load, run and compare flow
// =============================================================================

// Cycles that a program may spend after its last bundle while the
// operations in flight complete. No stall counter counts in them.
localparam longint DRAIN_CYCLES_MAX = 32;

class ils_tb_test;
  string                          name;
  bit                      [63:0] seed;
  ils_tb_env                      env;
  ils_tb_rng                      rng;
  ils_model_pkg::ils_model        model;
  ils_tb_program                  code;
  ils_tb_scoreboard               scoreboard;
  longint                         watchdog_cycles = 2_000_000;
  longint                         run_limit       = 200_000;
  int unsigned                    model_limit     = 200_000;
  int                             model_result    = 0;
  run_state_e                     final_state;
  int unsigned                    stops           = 0;
  counters_t                      counters;

  function new(string name, bit [63:0] seed, ils_tb_env env);
    this.name = name;
    this.seed = seed;
    this.env  = env;
    rng       = new(seed + 7);
    code      = new();
  endfunction

  virtual task body();
  endtask

  // reset, then the values every reset leaves
  virtual task prologue();
    env.reset();
    env.reg_expect(REG_ID, ID_VALUE, "ID");
    env.reg_expect(REG_CONFIG, {
                   8'd0, 8'($clog2(TB_AXI_BYTES)), 8'($clog2(TB_DMEM_WORDS)), 8'(TB_LANES)},
                   "CONFIG");
    env.reg_expect(REG_STATUS, 32'(RUN_IDLE), "STATUS after reset", 32'h107);
  endtask

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------

  // The model object lives across runs of one test, so sticky flags,
  // semaphores and memories carry over as they do in the core.
  function void prepare_model(bit reload_dmem);
    if (model == null) model = new(TB_LANES, TB_DMEM_WORDS);
    for (int unsigned pc = 0; pc < PMEM_DEPTH; pc++) model.pmem_write(pc, code.image[pc]);
    if (reload_dmem)
      for (int unsigned lane = 0; lane < TB_LANES; lane++)
      for (int unsigned addr32 = 0; addr32 < TB_DMEM_WORDS * 2; addr32++)
      model.dmem_write32(lane, addr32, env.dmem_image[lane][addr32]);
  endfunction

  function void run_model();
    model.start(code.start_pc);
    model_result = model.run(model_limit);
    if (model_result != ils_model_pkg::STEP_DONE && model_result != ils_model_pkg::STEP_FAULT)
      ils_tb_log::error(
        $sformatf("model stopped with %0d after %0d bundles", model_result, model.issues.size()));
  endfunction

  // ---------------------------------------------------------------------------
  // Core run
  // ---------------------------------------------------------------------------

  task load_all(bit reload_dmem = 1'b1);
    env.load_program(code);
    if (reload_dmem) env.load_dmem();
  endtask

  task launch();
    ils_monitor_hub::clear();
    ils_monitor_hub::armed = 1'b1;
    env.reg_write(REG_IRQ_ENABLE, 32'h3);
    env.start(code.start_pc);
  endtask

  task finish_run();
    bit timed_out;
    env.wait_stop(run_limit, final_state, timed_out);
  endtask

  // model first, then the core, then every comparison
  task execute(bit reload_dmem = 1'b1);
    prepare_model(reload_dmem);
    run_model();
    load_all(reload_dmem);
    launch();
    finish_run();
    check_run();
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  function ils_tb_scoreboard new_scoreboard();
    ils_tb_scoreboard board;
    board = new(model, code);
    return board;
  endfunction

  task check_run();
    scoreboard = new_scoreboard();
    scoreboard.compare_all();
    if ($test$plusargs("TRACE")) dump_trace();
    check_end_state();
  endtask

  // lane 0 events in cycle order, for triage with +TRACE
  function void dump_trace();
    foreach (ils_monitor_hub::issues[i])
    $display(
      "TRACE %0d issue %0d pc 0x%03x %032x",
      ils_monitor_hub::issues[i].cycle,
      i,
      ils_monitor_hub::issues[i].pc,
      code.image[ils_monitor_hub::issues[i].pc]
    );
    foreach (ils_monitor_hub::loads[i])
    if (ils_monitor_hub::loads[i].lane == 0)
      $display(
        "TRACE %0d load word32 0x%0x",
        ils_monitor_hub::loads[i].cycle,
        ils_monitor_hub::loads[i].addr32
      );
    foreach (ils_monitor_hub::stores[i])
    if (ils_monitor_hub::stores[i].lane == 0)
      $display(
        "TRACE %0d store word32 0x%0x mask %b data 0x%016x",
        ils_monitor_hub::stores[i].cycle,
        ils_monitor_hub::stores[i].addr32,
        ils_monitor_hub::stores[i].mask,
        ils_monitor_hub::stores[i].data
      );
    foreach (ils_monitor_hub::writes[i])
    if (ils_monitor_hub::writes[i].lane == 0)
      $display(
        "TRACE %0d write %s %0d = 0x%016x",
        ils_monitor_hub::writes[i].cycle,
        ils_monitor_hub::writes[i].kind.name(),
        ils_monitor_hub::writes[i].index,
        ils_monitor_hub::writes[i].value
      );
    foreach (ils_monitor_hub::flags[i])
    if (ils_monitor_hub::flags[i].lane == 0)
      $display(
        "TRACE %0d flags slot %0d %b",
        ils_monitor_hub::flags[i].cycle,
        ils_monitor_hub::flags[i].slot,
        ils_monitor_hub::flags[i].flags
      );
  endfunction

  task check_end_state();
    bit         [31:0] data;
    run_state_e        expected_state;
    longint            stalls;
    longint            compute_ops;

    expected_state = model_result == ils_model_pkg::STEP_FAULT ? RUN_FAULTED : RUN_DONE;
    env.reg_read(REG_STATUS, data);
    if (data[2:0] != expected_state)
      ils_tb_log::error($sformatf("STATUS state %0d, model %0d", data[2:0], expected_state));
    if (data[8] != model.semaphore_error)
      ils_tb_log::error($sformatf(
                        "STATUS semaphore error %0d, model %0d", data[8], model.semaphore_error));
    if (expected_state == RUN_FAULTED)
      env.reg_expect(REG_FAULT, {4'd0, 12'(model.fault_pc), 13'd0, 3'(model.fault_cause)}, "FAULT",
                     32'h0FFF_0007);
    else env.reg_expect(REG_FAULT, 32'h0, "FAULT after START");

    for (int unsigned lane = 0; lane < TB_LANES; lane++)
      env.reg_expect(REG_FLAGS + 12'(4 * lane), 32'(model.sticky[lane]), $sformatf(
                     "FLAGS of lane %0d", lane), 32'h1F);
    for (int unsigned sem = 0; sem < SEM_N; sem++)
      env.reg_expect(REG_SEM + 12'(16 * sem), model.sem_value(sem), $sformatf("SEM %0d", sem),
                     32'hFFFF);

    // counters
    env.read_counters(counters);
    compute_ops = 0;
    foreach (model.issues[i]) compute_ops += code.compute_ops(model.issues[i].pc);
    stalls = counters.stall_empty + counters.stall_operand + counters.stall_order +
             counters.stall_memory + counters.stall_semaphore;
    if (counters.bundles != model.issues.size())
      ils_tb_log::error($sformatf(
                        "BUNDLES %0d, model issued %0d", counters.bundles, model.issues.size()));
    if (counters.compute_ops != compute_ops)
      ils_tb_log::error($sformatf("COMPUTE_OPS %0d, expected %0d", counters.compute_ops, compute_ops
                        ));
    // every HALT or STEP adds a drain of its own
    if (counters.cycles < counters.bundles + stalls ||
        counters.cycles > counters.bundles + stalls + DRAIN_CYCLES_MAX * (1 + stops))
      ils_tb_log::error($sformatf("counters disagree: %s", env.counters_text(counters)));

    // interrupt
    env.reg_expect(REG_IRQ_STATUS, expected_state == RUN_FAULTED ? 32'h2 : 32'h1, "IRQ_STATUS",
                   32'h3);
    env.reg_write(REG_IRQ_STATUS, 32'h3);
    env.clocks(2);
    if (env.axil_vif.irq) ils_tb_log::error("interrupt still high after IRQ_STATUS was cleared");
  endtask
endclass
