// =============================================================================
// ils_tb_kernel.svh : Inversion kernel on the core through AXI4
// =============================================================================

localparam int unsigned KERNEL_CASES = 1024;
localparam string KERNEL_CASES_DEFAULT = "dv/tests/cases/mmse_gram_1024.txt";
localparam real KERNEL_CYCLES_REQUIRED = (TB_LANES >= 16) ? 3.5 : 13.0;
localparam real KERNEL_COMPUTE_REQUIRED = 0.70;

class ils_test_kernel extends ils_tb_test;
  ils_kernel_pkg::ils_kernel      kernel;
  ils_kernel_pkg::kernel_input_t  cases          [$];
  ils_kernel_pkg::kernel_output_t results        [$];
  string                          cases_path;
  string                          outputs_path;
  string                          target;
  int unsigned                    batch_size;
  int unsigned                    batches;

  // totals over all batches
  counters_t                      total;
  longint                         host_cycles;
  longint                         read_beats;
  longint                         run_read_beats;
  bit                             host_active;
  bit                             core_running;

  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
    watchdog_cycles = 20_000_000;
    total           = '{default: 0};
    host_cycles     = 0;
    read_beats      = 0;
    run_read_beats  = 0;
    host_active     = 1'b0;
    core_running    = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Files
  // ---------------------------------------------------------------------------

  function bit read_cases();
    int    fd;
    string line;
    int    line_number;
    fd = $fopen(cases_path, "r");
    if (fd == 0) begin
      ils_tb_log::error($sformatf("cannot open %s", cases_path));
      return 1'b0;
    end
    line_number = 0;
    while ($fgets(
      line, fd
    ) != 0) begin
      ils_kernel_pkg::kernel_input_t words;
      int                            fields;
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
      if (fields != ils_kernel_pkg::KERNEL_ENTRIES) begin
        ils_tb_log::error($sformatf("%s line %0d: unparsed", cases_path, line_number));
        $fclose(fd);
        return 1'b0;
      end
      cases.push_back(words);
    end
    $fclose(fd);
    if (cases.size() != KERNEL_CASES) begin
      ils_tb_log::error($sformatf(
                        "%s: %0d matrices, expected %0d", cases_path, cases.size(), KERNEL_CASES));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function void write_results();
    int fd;
    fd = $fopen(outputs_path, "w");
    if (fd == 0) begin
      ils_tb_log::error($sformatf("cannot open %s", outputs_path));
      return;
    end
    foreach (results[m]) begin
      string line;
      line = "";
      foreach (results[m][entry])
      line = {line, (entry == 0) ? "" : " ", $sformatf("%016h", results[m][entry])};
      $fdisplay(fd, "%s", line);
    end
    $fclose(fd);
  endfunction

  // ---------------------------------------------------------------------------
  // Batch layout
  // ---------------------------------------------------------------------------

  // Equal batches, rounded up to whole lane rows, so that one program serves
  // every batch and no batch runs more padding than its row needs.
  function bit plan_batches();
    int unsigned capacity;
    string       problem;
    capacity   = ils_kernel_pkg::ils_kernel::capacity(TB_LANES, TB_DMEM_WORDS);
    batches    = (cases.size() + capacity - 1) / capacity;
    batch_size = (cases.size() + batches - 1) / batches;
    batch_size = ((batch_size + TB_LANES - 1) / TB_LANES) * TB_LANES;
    kernel     = new(TB_LANES, TB_DMEM_WORDS, batch_size);
    problem    = kernel.layout_error();
    if (problem != "") begin
      ils_tb_log::error($sformatf("kernel layout for %0d matrices: %s", batch_size, problem));
      return 1'b0;
    end
    ils_tb_log::info($sformatf(
                     "%0d matrices in %0d batches of %0d (capacity %0d), %0d per lane",
                     cases.size(),
                     batches,
                     batch_size,
                     capacity,
                     kernel.per_lane
                     ));
    return 1'b1;
  endfunction

  // byte span of lane words [first, first + count) in every lane
  function void region(int unsigned first, int unsigned count, output bit [31:0] low,
                       output bit [31:0] high);
    low  = dmem_byte_address(0, first);
    high = dmem_byte_address(0, first + count);
  endfunction

  // ---------------------------------------------------------------------------
  // Read channel
  // ---------------------------------------------------------------------------

  // Counts R beats and cycles of the host flow (input writes, runs and output
  // reads), and separately the beats between START and the interrupt. The
  // handshake is sampled on the falling edge before it completes, because the
  // test may close the window in the same rising edge as the last beat.
  task count_read_beats();
    forever begin
      @(negedge env.axi_vif.clk);
      if (host_active) host_cycles++;
      if (env.axi_vif.rvalid && env.axi_vif.rready) begin
        if (host_active) read_beats++;
        if (core_running) run_read_beats++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // One batch
  // ---------------------------------------------------------------------------

  task run_batch(int unsigned index);
    ils_kernel_pkg::kernel_input_t         batch        [$];
    ils_kernel_pkg::kernel_image_t         inputs;
    ils_kernel_pkg::kernel_image_t         outputs;
    ils_kernel_pkg::kernel_output_t        batch_results[$];
    int unsigned                           first;
    int unsigned                           count;
    bit                             [31:0] low;
    bit                             [31:0] high;
    bit                             [31:0] words        [$];
    bit                             [ 1:0] resp;
    int unsigned                           bad;

    first = index * batch_size;
    count = (cases.size() - first < batch_size) ? cases.size() - first : batch_size;
    for (int unsigned m = 0; m < count; m++) batch.push_back(cases[first+m]);
    inputs = kernel.input_image(batch);

    // model
    foreach (inputs[lane, word]) begin
      model.dmem_write32(lane, kernel.input_base + word, inputs[lane][word]);
      env.dmem_image[lane][kernel.input_base+word] = inputs[lane][word];
    end
    run_model();

    // inputs, run, outputs
    region(kernel.input_base, kernel.input_words(), low, high);
    env.load_dmem(low, high);
    launch();
    core_running = 1'b1;
    finish_run();
    core_running = 1'b0;

    region(kernel.output_base, kernel.output_words(), low, high);
    env.axi.read_words(low, (high - low) / 4, words, resp);
    if (resp !== AXI_RESP_OKAY)
      ils_tb_log::error($sformatf("batch %0d: output read answered %b", index, resp));
    if (words.size() != (high - low) / 4)
      ils_tb_log::error(
        $sformatf(
        "batch %0d: %0d output words read, expected %0d", index, words.size(), (high - low) / 4));

    // Scoreboard, end state and counters. The register checks are left out
    // of the host-flow cycles.
    host_active = 1'b0;
    check_run();
    host_active = 1'b1;

    // host view against the model
    outputs     = new[TB_LANES];
    foreach (outputs[lane]) outputs[lane] = new[kernel.output_words()];
    bad = 0;
    foreach (words[i]) begin
      bit          [31:0] address;
      int unsigned        lane;
      int unsigned        addr32;
      address                                  = low + 4 * i;
      lane                                     = dmem_lane_of(address);
      addr32                                   = dmem_addr32_of(address);
      outputs[lane][addr32-kernel.output_base] = words[i];
      if (words[i] != model.dmem_read32(lane, addr32) && bad++ < 4)
        ils_tb_log::error($sformatf(
                          "batch %0d: lane %0d word32 0x%0x reads 0x%08x, model 0x%08x",
                          index,
                          lane,
                          addr32,
                          words[i],
                          model.dmem_read32(
                            lane, addr32
                          )
                          ));
    end
    kernel.read_outputs(outputs, batch_results);
    for (int unsigned m = 0; m < count; m++) results.push_back(batch_results[m]);

    total.cycles += counters.cycles;
    total.bundles += counters.bundles;
    total.stall_empty += counters.stall_empty;
    total.stall_operand += counters.stall_operand;
    total.stall_order += counters.stall_order;
    total.stall_memory += counters.stall_memory;
    total.stall_semaphore += counters.stall_semaphore;
    total.compute_ops += counters.compute_ops;
    ils_tb_log::info($sformatf(
                     "batch %0d, matrices %0d to %0d: %s",
                     index,
                     first,
                     first + count - 1,
                     env.counters_text(
                       counters
                     )
                     ));
  endtask

  // ---------------------------------------------------------------------------
  // Figures
  // ---------------------------------------------------------------------------

  function string verdict(bit met);
    return met ? "met" : "not met";
  endfunction

  function void report_figures();
    real   per_inversion;
    real   host_per_inversion;
    real   compute_use;
    real   read_use;
    real   run_read_use;
    string label;
    if (total.cycles == 0 || host_cycles == 0) begin
      ils_tb_log::error("no cycles counted, so no figures");
      return;
    end
    label              = $sformatf("KERNEL %s:", target);
    per_inversion      = real'(total.cycles) / real'(cases.size());
    host_per_inversion = real'(host_cycles) / real'(cases.size());
    compute_use        = real'(total.compute_ops) / (2.0 * real'(total.cycles));
    read_use           = real'(read_beats) / real'(host_cycles);
    run_read_use       = real'(run_read_beats) / real'(total.cycles);

    $display("%s %0d matrices, %0d batches of %0d, %0d bundles per loop pass", label, cases.size(),
             batches, batch_size, kernel.body_length);
    $display("%s %s", label, env.counters_text(total));
    $display("%s cycles per inversion %0.2f, required %0.1f or fewer: %s", label, per_inversion,
             KERNEL_CYCLES_REQUIRED, verdict(per_inversion <= KERNEL_CYCLES_REQUIRED));
    $display("%s compute-slot utilization %0.1f%% (COMPUTE_OPS / (2 x CYCLES)), %s: %s", label,
             100.0 * compute_use, $sformatf("required %0.0f%% or more",
                                            100.0 * KERNEL_COMPUTE_REQUIRED), verdict(
             compute_use >= KERNEL_COMPUTE_REQUIRED));
    $display("%s read-channel utilization %0.1f%% while running (%0d R beats in %0d cycles)",
             label, 100.0 * run_read_use, run_read_beats, total.cycles);
    $display("%s read-channel utilization %0.1f%% over the host flow (%0d R beats in %0d cycles)",
             label, 100.0 * read_use, read_beats, host_cycles);
    $display("%s cycles per inversion with host transfers %0.2f", label, host_per_inversion);
  endfunction

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  virtual task body();
    ils_kernel_pkg::kernel_program_t bundles;

    if (!$value$plusargs("KERNEL_CASES=%s", cases_path)) cases_path = KERNEL_CASES_DEFAULT;
    if (!$value$plusargs("KERNEL_TARGET=%s", target))
      target = TB_LANES >= 16 ? "test-top-large" : "test-top-small";
    if (!$value$plusargs("KERNEL_OUT=%s", outputs_path)) begin
      ils_tb_log::error("no +KERNEL_OUT= file given");
      return;
    end
    if (!read_cases() || !plan_batches()) return;

    // host at full rate
    env.axi.address_delay_max = 0;
    env.axi.beat_gap_max      = 0;
    env.axi.bready_percent    = 100;
    env.axi.rready_percent    = 100;

    // program, loaded once
    bundles                   = kernel.build_program();
    if (kernel.start_pc + bundles.size() > PMEM_DEPTH) begin
      ils_tb_log::error($sformatf("kernel of %0d bundles does not fit", bundles.size()));
      return;
    end
    foreach (bundles[i]) code.put(kernel.start_pc + i, bundles[i]);
    code.start_pc = 11'(kernel.start_pc);
    prepare_model(1'b0);
    env.load_program(code);

    fork
      count_read_beats();
    join_none
    host_active = 1'b1;
    for (int unsigned index = 0; index < batches; index++) run_batch(index);
    host_active = 1'b0;

    if (results.size() != cases.size())
      ils_tb_log::error($sformatf("%0d results for %0d matrices", results.size(), cases.size()));
    write_results();
    report_figures();
  endtask
endclass
