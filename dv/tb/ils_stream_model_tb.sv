// =============================================================================
// ils_stream_model_tb.sv : Streaming inversion kernel on the reference model
// =============================================================================

module ils_stream_model_tb #(
  parameter int unsigned LANES      = 16,
  parameter int unsigned DMEM_WORDS = 1024
);

  import ils_model_pkg::*;
  import ils_kernel_pkg::*;
  import ils_stream_kernel_pkg::*;

  localparam int unsigned CASES = 1024;
  localparam int unsigned REPORT_LIMIT = 30;
  localparam int unsigned HOST_SEED = 7;

  // Cycles per inversion and compute-slot use required of each build
  localparam real CYCLES_TARGET = (LANES >= 16) ? 3.5 : 13.0;
  localparam real UTILIZATION_TARGET = 0.70;

  // Signaling NaN in free output and spill slots, full-scale Q15 in free input slots
  localparam bit [31:0] OUTPUT_POISON = 32'h7FA0_0000;
  localparam bit [31:0] INPUT_POISON = 32'h7FFF_7FFF;

  localparam bit [4:0] FLAGS_FORBIDDEN = FLAG_NV | FLAG_DZ | FLAG_OF;

  typedef enum int {
    HOST_EAGER,   // acts when the core waits, posts every free row
    HOST_SLICED,  // acts between short runs by random amounts
    HOST_SINGLE   // acts when the core waits, posts one row
  } host_mode_e;

  int unsigned    passed;
  int unsigned    failed;
  kernel_input_t  cases   [$];
  kernel_output_t expected[$];

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= REPORT_LIMIT) $display("FAIL %s", what);
    end
  endfunction

  // ===========================================================================
  // Case file
  // ===========================================================================

  function automatic bit read_cases(string path);
    int    fd;
    string line;
    int    line_number = 0;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      check(1'b0, $sformatf("cannot open %s", path));
      return 1'b0;
    end
    while ($fgets(
      line, fd
    ) != 0) begin
      kernel_input_t words;
      int            fields;
      line_number++;
      if (line.len() > 0 && line[0] == "#") continue;
      fields = $sscanf(
        line,
        "%h %h %h %h %h %h %h %h %h %h",
        words[0],
        words[1],
        words[2],
        words[3],
        words[4],
        words[5],
        words[6],
        words[7],
        words[8],
        words[9]
      );
      if (fields != KERNEL_ENTRIES) begin
        check(1'b0, $sformatf("%s line %0d: unparsed", path, line_number));
        $fclose(fd);
        return 1'b0;
      end
      cases.push_back(words);
    end
    $fclose(fd);
    check(cases.size() == CASES, $sformatf(
          "%s: %0d matrices, expected %0d", path, cases.size(), CASES));
    return cases.size() == CASES;
  endfunction

  // ===========================================================================
  // Expected results from the non-streaming kernel
  // ===========================================================================

  function automatic void reference_batch(ils_model model, int unsigned first, int unsigned count);
    ils_kernel       kernel = new(LANES, DMEM_WORDS, count);
    kernel_program_t bundles;
    kernel_input_t   batch                                  [$];
    kernel_image_t   inputs;
    kernel_image_t   outputs;
    kernel_output_t  batch_results                          [$];
    string           error = kernel.layout_error();
    int              code;

    check(error == "", $sformatf("reference batch at %0d: layout: %s", first, error));
    if (error != "") return;

    bundles = kernel.build_program();
    foreach (bundles[i]) model.pmem_write(kernel.start_pc + i, bundles[i]);
    for (int unsigned m = 0; m < count; m++) batch.push_back(cases[first+m]);
    inputs = kernel.input_image(batch);
    for (int unsigned lane = 0; lane < LANES; lane++)
    foreach (inputs[lane][word])
    model.dmem_write32(lane, kernel.input_base + word, inputs[lane][word]);

    model.start(11'(kernel.start_pc));
    code = model.run(bundles.size() * (kernel.per_lane + 1));
    check(code == STEP_DONE, $sformatf(
          "reference batch at %0d: run ended with code %0d", first, code));

    outputs = new[LANES];
    foreach (outputs[lane]) begin
      outputs[lane] = new[kernel.output_words()];
      foreach (outputs[lane][word])
      outputs[lane][word] = model.dmem_read32(lane, kernel.output_base + word);
    end
    kernel.read_outputs(outputs, batch_results);
    foreach (batch_results[m]) expected.push_back(batch_results[m]);
  endfunction

  function automatic void reference_run();
    ils_model    model = new(LANES, DMEM_WORDS);
    int unsigned capacity = ils_kernel::capacity(LANES, DMEM_WORDS);
    for (int unsigned first = 0; first < cases.size(); first += capacity)
    reference_batch(model, first,
                    (cases.size() - first < capacity) ? cases.size() - first : capacity);
    check(expected.size() == cases.size(), $sformatf("reference: %0d results", expected.size()));
  endfunction

  // ===========================================================================
  // Streaming run with an emulated host
  // ===========================================================================

  class host_state;
    int unsigned    posted;
    int unsigned    drained;
    int unsigned    store_index;
    int unsigned    overruns;
    int unsigned    strays;
    int unsigned    mismatches;
    int unsigned    slot_stores [LANES] [];
    kernel_output_t results     [CASES];
  endclass

  function automatic void post_row(ils_model model, ils_stream_kernel kernel, host_state host);
    kernel_input_t words[];
    kernel.row_inputs(cases, host.posted, words);
    for (int unsigned lane = 0; lane < LANES; lane++)
    for (int unsigned entry = 0; entry < KERNEL_ENTRIES; entry++)
    model.dmem_write32(lane, kernel.input_address(host.posted) + entry, words[lane][entry]);
    model.sem_host_add(SEM_INPUT, 1);
    host.posted++;
  endfunction

  function automatic bit can_post(ils_stream_kernel kernel, host_state host);
    return host.posted < kernel.rows && host.posted - host.drained < kernel.ring_rows;
  endfunction

  // Reads one finished row, compares it and frees both of its slots
  function automatic void drain_row(ils_model model, ils_stream_kernel kernel, host_state host,
                                    string name);
    int unsigned row = host.drained;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      int unsigned    matrix = row * LANES + lane;
      kernel_output_t value;
      for (int unsigned entry = 0; entry < KERNEL_ENTRIES; entry++) begin
        int unsigned address = kernel.output_address(row) + 2 * entry;
        value[entry] = {model.dmem_read32(lane, address + 1), model.dmem_read32(lane, address)};
        model.dmem_write32(lane, address, OUTPUT_POISON);
        model.dmem_write32(lane, address + 1, OUTPUT_POISON);
        model.dmem_write32(lane, kernel.input_address(row) + entry, INPUT_POISON);
      end
      if (matrix >= CASES) continue;
      host.results[matrix] = value;
      for (int unsigned entry = 0; entry < KERNEL_ENTRIES; entry++) begin
        if (value[entry] == expected[matrix][entry]) continue;
        host.mismatches++;
        if (host.mismatches <= 5)
          check(1'b0, $sformatf(
                "%s: matrix %0d entry %0d is %016h, the non-streaming kernel gives %016h",
                name,
                matrix,
                entry,
                value[entry],
                expected[matrix][entry]
                ));
        break;
      end
    end
    model.sem_host_sub(SEM_OUTPUT, 1);
    host.drained++;
  endfunction

  // Every store lands in the spill ring or in the slot of a row that the
  // host has posted and not yet drained. A slot takes ten stores per row in
  // each lane, which tells the row from the slot.
  function automatic void scan_stores(ils_model model, ils_stream_kernel kernel, host_state host);
    for (int unsigned k = host.store_index; k < model.stores.size(); k++) begin
      int unsigned lane = model.stores[k].lane;
      int unsigned address = model.stores[k].addr32;
      if (address >= kernel.output_base && address < kernel.output_end()) begin
        int unsigned slot = (address - kernel.output_base) / STREAM_OUTPUT_STRIDE;
        int unsigned row  = slot + kernel.ring_rows * (host.slot_stores[lane][slot] / KERNEL_ENTRIES);
        host.slot_stores[lane][slot]++;
        if (row < host.drained || row >= host.posted) host.overruns++;
      end else if (address < kernel.spill_base || address >= kernel.spill_end()) begin
        host.strays++;
      end
    end
    host.store_index = model.stores.size();
  endfunction

  function automatic void stream_pass(ils_model model, ils_stream_kernel kernel,
                                      const ref kernel_program_t bundles, input host_mode_e mode,
                                      ref kernel_output_t results[$], ref int unsigned trace[$]);
    host_state   host = new();
    string       name = $sformatf("stream %s", mode.name());
    int          code = STEP_ISSUED;
    int unsigned budget = bundles.size() * (kernel.rows + 1) + 4 * kernel.rows;
    int unsigned issued = 0;
    int unsigned rounds = 0;
    bit          stuck = 1'b0;

    check(model.sem_value(SEM_INPUT) == 0 && model.sem_value(SEM_OUTPUT) == 0, $sformatf(
          "%s: semaphores %0d and %0d at start",
          name,
          model.sem_value(
            SEM_INPUT
          ),
          model.sem_value(
            SEM_OUTPUT
          )
          ));
    foreach (host.slot_stores[lane]) host.slot_stores[lane] = new[kernel.ring_rows];
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned word = kernel.input_base; word < kernel.output_base; word++)
      model.dmem_write32(lane, word, INPUT_POISON);
      for (int unsigned word = kernel.output_base; word < kernel.spill_end(); word++)
      model.dmem_write32(lane, word, OUTPUT_POISON);
      model.sticky[lane] = '0;
    end
    model.semaphore_error = 1'b0;
    foreach (bundles[i]) model.pmem_write(kernel.start_pc + i, bundles[i]);
    model.start(11'(kernel.start_pc));

    // A slice can end with nothing issued, so the rounds are bounded too
    while (issued < budget && rounds < budget) begin
      int unsigned slice = (mode == HOST_SLICED) ? 1 + $urandom % (2 * kernel.ii) : budget - issued;
      int unsigned previous = model.issues.size();
      bit acted = 1'b0;

      code = model.run(slice);
      issued += model.issues.size() - previous;
      rounds++;
      scan_stores(model, kernel, host);
      if (code == STEP_DONE || code == STEP_FAULT) break;
      if (mode != HOST_SLICED && code != STEP_BLOCKED) continue;

      // Host
      case (mode)
        HOST_SLICED: begin
          int unsigned drains = $urandom % 3;
          int unsigned posts = $urandom % 3;
          while (drains > 0 && model.sem_value(
            SEM_OUTPUT
          ) > 0) begin
            drain_row(model, kernel, host, name);
            drains--;
            acted = 1'b1;
          end
          while (posts > 0 && can_post(
            kernel, host
          )) begin
            post_row(model, kernel, host);
            posts--;
            acted = 1'b1;
          end
        end
        default: begin
          while (model.sem_value(
            SEM_OUTPUT
          ) > 0) begin
            drain_row(model, kernel, host, name);
            acted = 1'b1;
          end
          while (can_post(
            kernel, host
          ) && (mode == HOST_EAGER || model.sem_value(
            SEM_INPUT
          ) == 0)) begin
            post_row(model, kernel, host);
            acted = 1'b1;
          end
        end
      endcase

      // A waiting core with a host that can do nothing is a deadlock
      if (code == STEP_BLOCKED && !acted && model.sem_value(
          SEM_OUTPUT
        ) == 0 && !can_post(
          kernel, host
        )) begin
        stuck = 1'b1;
        break;
      end
    end

    // Rows finished after the last host action
    while (model.sem_value(
      SEM_OUTPUT
    ) > 0 && host.drained < host.posted)
    drain_row(model, kernel, host, name);

    check(code == STEP_DONE, $sformatf(
          "%s: run ended with code %0d, fault cause %0d at 0x%0h",
          name,
          code,
          model.fault_cause,
          model.fault_pc
          ));
    check(!stuck, $sformatf(
          "%s: core waits with %0d rows posted and %0d drained", name, host.posted, host.drained));
    check(host.posted == kernel.rows && host.drained == kernel.rows, $sformatf(
          "%s: %0d rows posted, %0d drained of %0d", name, host.posted, host.drained, kernel.rows));
    check(host.overruns == 0, $sformatf(
          "%s: %0d stores into rows the host has not posted or has drained", name, host.overruns));
    check(host.strays == 0, $sformatf(
          "%s: %0d stores outside the output and spill rings", name, host.strays));
    check(model.highest_access32 < kernel.spill_end(), $sformatf(
          "%s: access at %0d beyond the spill ring", name, model.highest_access32));
    check(host.mismatches == 0, $sformatf(
          "%s: %0d matrices differ from the non-streaming kernel", name, host.mismatches));
    check(model.sem_value(SEM_INPUT) == 0 && model.sem_value(SEM_OUTPUT
          ) == 0 && !model.semaphore_error, $sformatf(
          "%s: semaphores %0d and %0d, error %0b at the end",
          name,
          model.sem_value(
            SEM_INPUT
          ),
          model.sem_value(
            SEM_OUTPUT
          ),
          model.semaphore_error
          ));
    for (int unsigned lane = 0; lane < LANES; lane++)
    check((model.sticky[lane] & FLAGS_FORBIDDEN) == 0, $sformatf(
          "%s: lane %0d sticky flags 0x%0h", name, lane, model.sticky[lane]));

    results = {};
    foreach (host.results[m]) results.push_back(host.results[m]);
    trace = {};
    foreach (model.issues[k]) trace.push_back(32'(model.issues[k].pc));
  endfunction

  // ===========================================================================
  // Timing estimate
  // ===========================================================================

  function automatic void estimate(ils_stream_kernel kernel, const ref kernel_program_t bundles,
                                   const ref int unsigned trace[$]);
    ils_issue_timer timer = new();
    real            cycles;
    real            per_inversion;
    real            utilization;

    timer.run(bundles, trace, kernel.start_pc, kernel.body_start,
              kernel.body_start + kernel.body_length - 1);
    cycles        = real'(timer.finish + 1);
    per_inversion = cycles / CASES;
    utilization   = real'(timer.compute_ops) / (2.0 * cycles);
    $display(
      "estimate: %0d bundles, %0d cycles, %0d stall cycles (%0d in the loop), %0.2f cycles per inversion, compute slots %0.1f%% busy",
      trace.size(), longint'(cycles), timer.stalls, timer.window_stalls, per_inversion,
      100.0 * utilization);

    check(kernel.body_length > 0, "estimate: program has no loop");
    check(timer.window_stalls == 0, $sformatf(
          "estimate: %0d stall cycles in the loop", timer.window_stalls));
    check(timer.compute_ops == kernel.compute_ops * kernel.rows, $sformatf(
          "estimate: %0d compute operations issued", timer.compute_ops));
    check(per_inversion <= CYCLES_TARGET, $sformatf(
          "estimate: %0.2f cycles per inversion above %0.1f", per_inversion, CYCLES_TARGET));
    check(utilization >= UTILIZATION_TARGET, $sformatf(
          "estimate: compute slots %0.1f%% busy", 100.0 * utilization));
  endfunction

  // ===========================================================================
  // Files
  // ===========================================================================

  function automatic void write_results(string path, const ref kernel_output_t results[$]);
    int fd = $fopen(path, "w");
    if (fd == 0) begin
      check(1'b0, $sformatf("cannot open %s", path));
      return;
    end
    foreach (results[m]) begin
      string line = "";
      foreach (results[m][entry])
      line = {line, (entry == 0) ? "" : " ", $sformatf("%016h", results[m][entry])};
      $fdisplay(fd, "%s", line);
    end
    $fclose(fd);
  endfunction

  function automatic void write_program(string path, ils_stream_kernel kernel,
                                        const ref kernel_program_t bundles);
    int fd = $fopen(path, "w");
    if (fd == 0) begin
      check(1'b0, $sformatf("cannot open %s", path));
      return;
    end
    $fdisplay(fd, "# %s", kernel.schedule_summary());
    $fdisplay(fd, "# %s", kernel.layout_summary());
    $fdisplay(fd, "# time, position, slot, value");
    kernel.write_schedule(fd);
    $fdisplay(fd, "# program");
    foreach (bundles[i])
    $fdisplay(fd, "%4d %s", kernel.start_pc + i, ils_encoder_pkg::dis_bundle(bundles[i]));
    $fclose(fd);
  endfunction

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string            cases_path;
    string            outputs_path;
    string            program_path;
    ils_stream_kernel kernel;
    kernel_program_t  bundles;
    ils_model         model;
    kernel_output_t   results      [$];
    kernel_output_t   first_results[$];
    int unsigned      trace        [$];
    host_mode_e       modes        [3];

    passed = 0;
    failed = 0;
    modes  = '{HOST_EAGER, HOST_SLICED, HOST_SINGLE};
    void'($urandom(HOST_SEED));
    if (!$value$plusargs("cases=%s", cases_path)) check(1'b0, "no +cases file given");
    else if (!$value$plusargs("outputs=%s", outputs_path)) check(1'b0, "no +outputs file given");
    else if (read_cases(cases_path)) begin
      reference_run();

      kernel  = new(LANES, DMEM_WORDS, CASES);
      bundles = kernel.build_program();
      check(bundles.size() > 0, $sformatf("stream: no program, %s", kernel.failure));
      if (bundles.size() > 0) begin
        $display("stream: %s", kernel.schedule_summary());
        $display("stream: %s", kernel.layout_summary());
        check(kernel.compute_ops == 56, $sformatf(
              "stream: %0d compute operations per matrix", kernel.compute_ops));
        check(kernel.ii <= STREAM_II_TARGET, $sformatf(
              "stream: II %0d above %0d", kernel.ii, STREAM_II_TARGET));
        if ($value$plusargs("program=%s", program_path))
          write_program(program_path, kernel, bundles);

        model = new(LANES, DMEM_WORDS);
        foreach (modes[k]) begin
          stream_pass(model, kernel, bundles, modes[k], results, trace);
          if (k == 0) begin
            first_results = results;
            estimate(kernel, bundles, trace);
          end
        end
        write_results(outputs_path, first_results);
      end
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
