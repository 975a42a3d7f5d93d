// =============================================================================
// ils_kernel_model_tb.sv : Inversion kernel on the reference model
// =============================================================================

module ils_kernel_model_tb #(
  parameter int unsigned LANES      = 16,
  parameter int unsigned DMEM_WORDS = 1024
);

  import ils_model_pkg::*;
  import ils_kernel_pkg::*;

  localparam int unsigned CASES = 1024;
  localparam int unsigned REPORT_LIMIT = 30;

  // Signaling NaN left in output words that no store reaches
  localparam bit [31:0] POISON = 32'h7FA0_0000;

  localparam bit [4:0] FLAGS_FORBIDDEN = FLAG_NV | FLAG_DZ | FLAG_OF;

  int unsigned    passed;
  int unsigned    failed;
  kernel_input_t  cases  [$];
  kernel_output_t results[$];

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
  // One batch
  // ===========================================================================

  function automatic void run_batch(ils_model model, int unsigned first, int unsigned count);
    ils_kernel       kernel = new(LANES, DMEM_WORDS, count);
    kernel_program_t bundles;
    kernel_input_t   batch                                   [$];
    kernel_image_t   inputs;
    kernel_image_t   outputs;
    kernel_output_t  batch_results                           [$];
    string           error = kernel.layout_error();
    string           name = $sformatf("batch at %0d", first);
    int              code;
    int unsigned     stray = 0;

    check(error == "", {name, ": layout: ", error});
    if (error != "") return;

    bundles = kernel.build_program();
    foreach (bundles[i]) model.pmem_write(kernel.start_pc + i, bundles[i]);
    for (int unsigned m = 0; m < count; m++) batch.push_back(cases[first+m]);
    inputs = kernel.input_image(batch);
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      foreach (inputs[lane][word])
      model.dmem_write32(lane, kernel.input_base + word, inputs[lane][word]);
      for (int unsigned word = 0; word < kernel.output_words(); word++)
      model.dmem_write32(lane, kernel.output_base + word, POISON);
      model.sticky[lane] = '0;
    end

    // Run
    model.start(11'(kernel.start_pc));
    code = model.run(bundles.size() * (kernel.per_lane + 1));
    check(code == STEP_DONE, $sformatf(
          "%s: run ended with code %0d, fault cause %0d at 0x%0h",
          name,
          code,
          model.fault_cause,
          model.fault_pc
          ));
    check(model.issues.size() == KERNEL_PROLOGUE + kernel.per_lane * kernel.body_length + 1,
          $sformatf("%s: %0d bundles issued", name, model.issues.size()));

    // Stores stay in the output region
    foreach (model.stores[i]) begin
      int unsigned address = model.stores[i].addr32;
      if (address < kernel.output_base || address >= kernel.output_base + kernel.output_words())
        stray++;
    end
    check(stray == 0, $sformatf("%s: %0d stores outside the output region", name, stray));
    check(model.stores.size() == LANES * kernel.per_lane * KERNEL_ENTRIES, $sformatf(
          "%s: %0d stores", name, model.stores.size()));

    for (int unsigned lane = 0; lane < LANES; lane++)
    check((model.sticky[lane] & FLAGS_FORBIDDEN) == 0, $sformatf(
          "%s: lane %0d sticky flags 0x%0h", name, lane, model.sticky[lane]));

    // Results
    outputs = new[LANES];
    foreach (outputs[lane]) begin
      outputs[lane] = new[kernel.output_words()];
      foreach (outputs[lane][word])
      outputs[lane][word] = model.dmem_read32(lane, kernel.output_base + word);
    end
    kernel.read_outputs(outputs, batch_results);
    foreach (batch_results[m]) results.push_back(batch_results[m]);

    if (first == 0)
      $display(
        "kernel: %0d bundles per iteration, %0d compute operations per matrix, %0d matrices per lane",
        kernel.body_length,
        kernel.compute_ops,
        kernel.per_lane
      );
  endfunction

  // ===========================================================================
  // Output file
  // ===========================================================================

  function automatic void write_results(string path);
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

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string       cases_path;
    string       outputs_path;
    int unsigned capacity;
    ils_model    model;

    capacity = ils_kernel::capacity(LANES, DMEM_WORDS);
    model    = new(LANES, DMEM_WORDS);
    passed   = 0;
    failed   = 0;
    if (!$value$plusargs("cases=%s", cases_path)) check(1'b0, "no +cases file given");
    else if (!$value$plusargs("outputs=%s", outputs_path)) check(1'b0, "no +outputs file given");
    else if (read_cases(cases_path)) begin
      for (int unsigned first = 0; first < cases.size(); first += capacity)
      run_batch(model, first, (cases.size() - first < capacity) ? cases.size() - first : capacity);
      check(results.size() == cases.size(), $sformatf("%0d results", results.size()));
      write_results(outputs_path);
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
