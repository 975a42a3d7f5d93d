// =============================================================================
// ils_tb_mutant_tests.svh : Directed tests added for planted faults
// =============================================================================

// FAULT stays clear while the core drains and is recorded on entry to FAULTED
class ils_test_fault_record extends ils_tb_directed;
  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
  endfunction

  virtual task body();
    bit         [31:0] fault;
    run_state_e        state;
    int unsigned       polls;
    int unsigned       early;
    env.randomize_dmem_image();
    fill_f32(input_base, 16);
    env.load_dmem();

    // reductions in flight behind an illegal bundle
    code = new();
    emit_load_inputs(2, 0, 1'b0);
    emit_output_pointer();
    for (int unsigned i = 0; i < 4; i++) void'(code.emit(.c1(asm::cop(C_RED, 16 + i, i % 2))));
    void'(code.emit({S_ALU, 23'd0, 4'hC}));
    void'(code.emit(asm::end_op()));
    prepare_model(1'b1);
    run_model();
    if (model.fault_cause != 1)
      ils_tb_log::error($sformatf("model fault cause %0d, expected 1", model.fault_cause));
    load_all(1'b0);
    launch();

    // A FAULT read that shows a cause must be followed by STATUS FAULTED.
    state = RUN_RUNNING;
    early = 0;
    for (polls = 0; polls < 400 && state == RUN_RUNNING; polls++) begin
      env.reg_read(REG_FAULT, fault);
      env.read_state(state);
      if (fault[2:0] != 3'd0 && state == RUN_RUNNING) early++;
    end
    if (early != 0)
      ils_tb_log::error($sformatf("FAULT held a cause in %0d polls while STATUS read RUNNING",
                                  early));
    finish_run();
    check_run();
  endtask
endclass
