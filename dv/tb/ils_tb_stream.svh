// =============================================================================
// ils_tb_stream.svh : Streaming inversion kernel with a double-buffering host
// =============================================================================

localparam int unsigned STREAM_CASES = 1024;
localparam string STREAM_CASES_DEFAULT = "dv/tests/cases/mmse_gram_1024.txt";
localparam real STREAM_CYCLES_REQUIRED = (TB_LANES >= 16) ? 3.5 : 13.0;
localparam real STREAM_COMPUTE_REQUIRED = 0.70;
localparam string STREAM_BUILD_NAME = (TB_LANES >= 16) ? "large" : "small";

// beat counters of the register map
localparam bit [11:0] STREAM_REG_READ_BEATS = 12'h140;
localparam bit [11:0] STREAM_REG_WRITE_BEATS = 12'h148;

// Beats that the testbench count may differ from READ_BEATS by, because it
// opens its window at the START write and closes it at the interrupt.
localparam longint STREAM_BEAT_SLACK = 8;

// input rows written ahead of the semaphore posts
localparam int unsigned STREAM_WRITE_ROWS_AHEAD = 4;

// cycles the host may take to drain the last rows after DONE
localparam longint STREAM_DRAIN_LIMIT = 100_000;

class ils_test_stream extends ils_tb_test;
  ils_stream_kernel_pkg::ils_stream_kernel kernel;
  ils_kernel_pkg::kernel_input_t cases[$];
  ils_kernel_pkg::kernel_output_t results[];
  ils_kernel_pkg::kernel_output_t model_results[];
  string cases_path;
  string outputs_path;
  string target;

  // host progress in rows, each counted in row order
  int unsigned rows_written;  // input bursts posted to AXI4
  int unsigned rows_accepted;  // input bursts answered by BRESP
  int unsigned rows_posted;  // added to the input semaphore
  int unsigned rows_finished;  // posted by the core
  int unsigned rows_requested;  // output bursts posted to AXI4
  int unsigned rows_drained;  // output bursts returned
  int unsigned rows_released;  // subtracted from the output semaphore
  ils_axi_txn write_txns[$];
  int unsigned write_rows[$];
  ils_axi_txn read_txns[$];
  int unsigned read_rows[$];
  bit host_done;
  bit host_abort;
  bit slow_host;
  longint ring_full_cycles;  // next input row waits for a drain

  // read-channel count between START and the interrupt
  bit core_running;
  longint run_read_beats;
  longint run_write_beats;

  function new(string name, bit [63:0] seed, ils_tb_env env);
    super.new(name, seed, env);
    watchdog_cycles  = 20_000_000;
    run_limit        = 1_000_000;
    model_limit      = 4_000_000;
    core_running     = 1'b0;
    run_read_beats   = 0;
    run_write_beats  = 0;
    ring_full_cycles = 0;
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
    if (cases.size() != STREAM_CASES) begin
      ils_tb_log::error($sformatf(
                        "%s: %0d matrices, expected %0d", cases_path, cases.size(), STREAM_CASES));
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
  // Row images
  // ---------------------------------------------------------------------------

  function bit [31:0] input_low(int unsigned row);
    return dmem_byte_address(0, kernel.input_address(row));
  endfunction

  function bit [31:0] output_low(int unsigned row);
    return dmem_byte_address(0, kernel.output_address(row));
  endfunction

  // input words of one row in byte-address order
  function void input_words(int unsigned row, ref bit [31:0] words[$]);
    ils_kernel_pkg::kernel_input_t        lane_words[];
    bit                            [31:0] low;
    kernel.row_inputs(cases, row, lane_words);
    low = input_low(row);
    words.delete();
    for (int unsigned i = 0; i < TB_LANES * ils_stream_kernel_pkg::STREAM_INPUT_STRIDE; i++) begin
      bit          [31:0] address;
      int unsigned        lane;
      int unsigned        entry;
      address = low + 4 * i;
      lane    = dmem_lane_of(address);
      entry   = dmem_addr32_of(address) - kernel.input_address(row);
      words.push_back(lane_words[lane][entry]);
    end
  endfunction

  function bit whole_beats();
    bit [31:0] input_bytes;
    bit [31:0] output_bytes;
    input_bytes  = TB_LANES * ils_stream_kernel_pkg::STREAM_INPUT_STRIDE * 4;
    output_bytes = TB_LANES * ils_stream_kernel_pkg::STREAM_OUTPUT_STRIDE * 4;
    if (input_bytes % TB_AXI_BYTES != 0 || output_bytes % TB_AXI_BYTES != 0) return 1'b0;
    for (int unsigned row = 0; row < kernel.ring_rows; row++)
    if (input_low(row) % TB_AXI_BYTES != 0 || output_low(row) % TB_AXI_BYTES != 0) return 1'b0;
    return 1'b1;
  endfunction

  // Full-beat INCR bursts over an aligned span, split at 4 KiB
  function void span_bursts(bit write, bit [31:0] low, int unsigned beats, ref ils_axi_txn txns[$]);
    bit          [31:0] cursor;
    int unsigned        left;
    txns.delete();
    cursor = low;
    left   = beats;
    while (left != 0) begin
      int unsigned count;
      count = 0;
      while (count < left && count < 256) begin
        count++;
        if (((cursor + count * TB_AXI_BYTES) % 4096) == 0) break;
      end
      txns.push_back(env.axi.make(
                     write, cursor, count, $clog2(TB_AXI_BYTES), AXI_BURST_INCR, rng.below(16)));
      cursor += count * TB_AXI_BYTES;
      left -= count;
    end
  endfunction

  function void post_input(int unsigned row);
    bit          [31:0] words [$];
    ils_axi_txn         txns  [$];
    int unsigned        index;
    input_words(row, words);
    span_bursts(1'b1, input_low(row), words.size() * 4 / TB_AXI_BYTES, txns);
    index = 0;
    foreach (txns[t]) begin
      for (int unsigned beat = 0; beat <= txns[t].len; beat++) begin
        axi_data_t data;
        for (int unsigned unit = 0; unit < TB_AXI_BYTES / 4; unit++) begin
          data[unit*32+:32] = words[index];
          index++;
        end
        txns[t].data.push_back(data);
        txns[t].strb.push_back('1);
      end
      write_txns.push_back(env.axi.post(txns[t]));
      write_rows.push_back(row);
    end
  endfunction

  function void post_output(int unsigned row);
    ils_axi_txn txns[$];
    span_bursts(1'b0, output_low(row),
                TB_LANES * ils_stream_kernel_pkg::STREAM_OUTPUT_STRIDE * 4 / TB_AXI_BYTES, txns);
    foreach (txns[t]) begin
      read_txns.push_back(env.axi.post(txns[t]));
      read_rows.push_back(row);
    end
  endfunction

  // Stores the words of a returned output burst into the results
  function void take_output(ils_axi_txn txn, int unsigned row);
    foreach (txn.data[beat]) begin
      if (txn.rresp[beat] !== AXI_RESP_OKAY)
        ils_tb_log::error($sformatf("row %0d: output beat answered %b", row, txn.rresp[beat]));
      for (int unsigned unit = 0; unit < TB_AXI_BYTES / 4; unit++) begin
        bit          [31:0] address;
        int unsigned        lane;
        int unsigned        offset;
        int unsigned        matrix;
        address = txn.address + beat * TB_AXI_BYTES + unit * 4;
        lane    = dmem_lane_of(address);
        offset  = dmem_addr32_of(address) - kernel.output_address(row);
        matrix  = row * TB_LANES + lane;
        if (matrix >= cases.size()) continue;
        results[matrix][offset/2][32*(offset%2)+:32] = txn.data[beat][unit*32+:32];
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Host data movement
  // ---------------------------------------------------------------------------

  // Input bursts go out while their ring slot is drained, the posts and
  // releases follow from the semaphore thread. Completions are taken in
  // order, so a row counts only once every burst before it has finished.
  task move_data();
    while (rows_released < kernel.rows && !host_abort) begin
      @(posedge env.axi_vif.clk);

      while (rows_written < kernel.rows && rows_written < rows_drained + kernel.ring_rows &&
             rows_written < rows_posted + STREAM_WRITE_ROWS_AHEAD) begin
        post_input(rows_written);
        rows_written++;
      end
      if (rows_written < kernel.rows && rows_written == rows_drained + kernel.ring_rows)
        ring_full_cycles++;
      while (write_txns.size() != 0 && write_txns[0].done) begin
        int unsigned row;
        row = write_rows.pop_front();
        if (write_txns[0].lost || write_txns[0].bresp !== AXI_RESP_OKAY)
          ils_tb_log::error($sformatf("row %0d: input burst answered %b", row, write_txns[0].bresp
                            ));
        void'(write_txns.pop_front());
        if (write_rows.size() == 0 || write_rows[0] != row) rows_accepted = row + 1;
      end

      while (rows_requested < rows_finished) begin
        post_output(rows_requested);
        rows_requested++;
      end
      while (read_txns.size() != 0 && read_txns[0].done) begin
        int unsigned row;
        row = read_rows.pop_front();
        if (read_txns[0].lost) ils_tb_log::error($sformatf("row %0d: output burst lost", row));
        else take_output(read_txns[0], row);
        void'(read_txns.pop_front());
        if (read_rows.size() == 0 || read_rows[0] != row) rows_drained = row + 1;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Host semaphores
  // ---------------------------------------------------------------------------

  // One AXI4-Lite access at a time: post accepted inputs, release drained
  // outputs, otherwise poll the output semaphore. The core's posts are the
  // releases so far plus the semaphore value.
  task move_semaphores();
    bit [31:0] data;
    while (rows_released < kernel.rows && !host_abort) begin
      if (rows_accepted > rows_posted) begin
        int unsigned count;
        count = rows_accepted - rows_posted;
        env.reg_write(REG_SEM_ADD + 12'(16 * ils_stream_kernel_pkg::SEM_INPUT), 32'(count));
        rows_posted += count;
      end else if (rows_drained > rows_released) begin
        int unsigned count;
        count = rows_drained - rows_released;
        env.reg_write(REG_SEM_SUB + 12'(16 * ils_stream_kernel_pkg::SEM_OUTPUT), 32'(count));
        rows_released += count;
      end else if (rows_finished < rows_posted) begin
        env.reg_read(REG_SEM + 12'(16 * ils_stream_kernel_pkg::SEM_OUTPUT), data);
        if (rows_released + data[15:0] > rows_posted) begin
          ils_tb_log::error($sformatf(
                            "output semaphore %0d with %0d rows posted and %0d released",
                            data[15:0],
                            rows_posted,
                            rows_released
                            ));
          host_abort = 1'b1;
          break;
        end
        rows_finished = rows_released + data[15:0];
      end else begin
        @(posedge env.axi_vif.clk);
      end
    end
    host_done = !host_abort;
  endtask

  // Waits for the interrupt and closes the beat window at once, then gives
  // the host a bounded time to drain the last rows.
  task watch_core();
    longint waited;
    waited = 0;
    while (!env.axil_vif.irq && waited < run_limit && !host_abort) begin
      @(posedge env.axil_vif.clk);
      waited++;
    end
    core_running = 1'b0;
    if (!env.axil_vif.irq) begin
      ils_tb_log::error($sformatf(
                        "no interrupt within %0d cycles, %0d rows posted, %0d finished",
                        waited,
                        rows_posted,
                        rows_finished
                        ));
      host_abort = 1'b1;
      return;
    end
    waited = 0;
    while (rows_released < kernel.rows && waited < STREAM_DRAIN_LIMIT && !host_abort) begin
      @(posedge env.axil_vif.clk);
      waited++;
    end
    if (rows_released < kernel.rows && !host_abort) begin
      ils_tb_log::error($sformatf(
                        "core stopped with %0d rows posted, %0d finished and %0d released",
                        rows_posted,
                        rows_finished,
                        rows_released
                        ));
      host_abort = 1'b1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Model run
  // ---------------------------------------------------------------------------

  // The model has no cycle timing, so its host acts only when the program
  // waits on a semaphore: it drains every finished row and posts every row
  // whose slot is free. With the program's semaphores in place, every load
  // reads the same inputs and every store writes the same values as on the
  // core whatever the host timing, so the issue order, register writes,
  // stores, flags and end state are compared in full. The semaphore values
  // in between and the cycle counts depend on timing and are not compared.
  function void run_stream_model();
    int unsigned posted;
    int unsigned drained;
    int unsigned issued;
    int          code;
    model.start(this.code.start_pc);
    posted  = 0;
    drained = 0;
    issued  = 0;
    code    = ils_model_pkg::STEP_ISSUED;
    while (issued < model_limit) begin
      int unsigned earlier;
      bit          acted;
      earlier = model.issues.size();
      code    = model.run(model_limit - issued);
      issued += model.issues.size() - earlier;
      if (code != ils_model_pkg::STEP_BLOCKED) break;
      acted = 1'b0;
      while (model.sem_value(
        ils_stream_kernel_pkg::SEM_OUTPUT
      ) > 0 && drained < posted) begin
        model_drain(drained);
        model.sem_host_sub(ils_stream_kernel_pkg::SEM_OUTPUT, 1);
        drained++;
        acted = 1'b1;
      end
      while (posted < kernel.rows && posted < drained + kernel.ring_rows) begin
        model_post(posted);
        model.sem_host_add(ils_stream_kernel_pkg::SEM_INPUT, 1);
        posted++;
        acted = 1'b1;
      end
      if (!acted) begin
        ils_tb_log::error($sformatf(
                          "model waits with %0d rows posted and %0d drained", posted, drained));
        break;
      end
    end
    while (model.sem_value(
      ils_stream_kernel_pkg::SEM_OUTPUT
    ) > 0 && drained < posted) begin
      model_drain(drained);
      model.sem_host_sub(ils_stream_kernel_pkg::SEM_OUTPUT, 1);
      drained++;
    end
    model_result = code;
    if (code != ils_model_pkg::STEP_DONE)
      ils_tb_log::error($sformatf("model stopped with %0d after %0d bundles", code, issued));
    if (drained != kernel.rows)
      ils_tb_log::error($sformatf("model host drained %0d of %0d rows", drained, kernel.rows));
  endfunction

  function void model_post(int unsigned row);
    ils_kernel_pkg::kernel_input_t words[];
    kernel.row_inputs(cases, row, words);
    for (int unsigned lane = 0; lane < TB_LANES; lane++)
    for (int unsigned entry = 0; entry < ils_kernel_pkg::KERNEL_ENTRIES; entry++)
    model.dmem_write32(lane, kernel.input_address(row) + entry, words[lane][entry]);
  endfunction

  function void model_drain(int unsigned row);
    for (int unsigned lane = 0; lane < TB_LANES; lane++) begin
      int unsigned matrix;
      matrix = row * TB_LANES + lane;
      if (matrix >= cases.size()) continue;
      for (int unsigned entry = 0; entry < ils_kernel_pkg::KERNEL_ENTRIES; entry++) begin
        int unsigned address;
        address = kernel.output_address(row) + 2 * entry;
        model_results[matrix][entry] = {
          model.dmem_read32(lane, address + 1), model.dmem_read32(lane, address)
        };
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Beat count
  // ---------------------------------------------------------------------------

  // Sampled on the falling edge, before the handshake completes
  task count_beats();
    forever begin
      @(negedge env.axi_vif.clk);
      if (core_running && env.axi_vif.rvalid && env.axi_vif.rready) run_read_beats++;
      if (core_running && env.axi_vif.wvalid && env.axi_vif.wready) run_write_beats++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Figures
  // ---------------------------------------------------------------------------

  function string verdict(bit met);
    return met ? "met" : "not met";
  endfunction

  // A beat counter that answers SLVERR or reads zero over a run with beats
  // is reported as pending rather than as a figure.
  task read_beat_counter(bit [11:0] address, output longint value, output string problem);
    bit [31:0] low;
    bit [31:0] high;
    bit [ 1:0] low_resp;
    bit [ 1:0] high_resp;
    env.axil.read(address, low, low_resp);
    env.axil.read(address + 12'h4, high, high_resp);
    value   = longint'({high, low});
    problem = "";
    if (low_resp !== AXI_RESP_OKAY || high_resp !== AXI_RESP_OKAY)
      problem = (low_resp === AXI_RESP_SLVERR) ? "answers SLVERR" : $sformatf(
        "answers %b and %b", low_resp, high_resp
      );
    else if (value == 0) problem = "reads zero";
  endtask

  task report_figures();
    real    per_inversion;
    real    compute_use;
    real    read_use;
    real    bench_read_use;
    longint read_beats;
    longint write_beats;
    string  read_problem;
    string  write_problem;
    string  label;

    // SNAPSHOT was written by the end-state check after the run
    read_beat_counter(STREAM_REG_READ_BEATS, read_beats, read_problem);
    read_beat_counter(STREAM_REG_WRITE_BEATS, write_beats, write_problem);
    if (counters.cycles == 0) begin
      ils_tb_log::error("CYCLES reads zero, so no figures");
      return;
    end
    label          = $sformatf("STREAM %s:", target);
    per_inversion  = real'(counters.cycles) / real'(cases.size());
    compute_use    = real'(counters.compute_ops) / (2.0 * real'(counters.cycles));
    read_use       = real'(read_beats) / real'(counters.cycles);
    bench_read_use = real'(run_read_beats) / real'(counters.cycles);

    $display("%s %0d matrices, %0d lane rows, %0d ring rows, II %0d, %0d bundles", label,
             cases.size(), kernel.rows, kernel.ring_rows, kernel.ii, kernel.program_length);
    $display(
      "%s %s host, AXI4 address delay up to %0d, W gap up to %0d, BREADY %0d%%, RREADY %0d%%, ring full in %0d cycles",
      label, slow_host ? "slow" : "fast", env.axi.address_delay_max, env.axi.beat_gap_max,
      env.axi.bready_percent, env.axi.rready_percent, ring_full_cycles);
    $display("%s %s", label, env.counters_text(counters));

    // beat counters against the testbench count, once they are present
    if (read_problem == "" && (read_beats > run_read_beats + STREAM_BEAT_SLACK ||
                               read_beats + STREAM_BEAT_SLACK < run_read_beats))
      ils_tb_log::error($sformatf(
                        "READ_BEATS %0d, testbench counted %0d", read_beats, run_read_beats));
    if (write_problem == "" && (write_beats > run_write_beats + STREAM_BEAT_SLACK ||
                                write_beats + STREAM_BEAT_SLACK < run_write_beats))
      ils_tb_log::error($sformatf(
                        "WRITE_BEATS %0d, testbench counted %0d", write_beats, run_write_beats));

    // A slow host sets the pace, so its run gives no throughput figure
    if (slow_host) begin
      $display("%s %s %0.2f cycles per inversion with a slow host (no target)", label,
               STREAM_BUILD_NAME, per_inversion);
    end else begin
      $display("%s %s %0.2f cycles per inversion (target %0.1f): %s", label, STREAM_BUILD_NAME,
               per_inversion, STREAM_CYCLES_REQUIRED, verdict(
               per_inversion <= STREAM_CYCLES_REQUIRED));
      $display("%s %s %0.1f%% compute-slot utilization (target %0.0f%%): %s", label,
               STREAM_BUILD_NAME, 100.0 * compute_use, 100.0 * STREAM_COMPUTE_REQUIRED, verdict(
               compute_use >= STREAM_COMPUTE_REQUIRED));
    end
    if (read_problem == "")
      $display(
        "%s %s %0.1f%% read-channel utilization (READ_BEATS %0d, WRITE_BEATS %0d)",
        label,
        STREAM_BUILD_NAME,
        100.0 * read_use,
        read_beats,
        write_beats
      );
    else
      $display(
        "%s %s read-channel utilization pending, READ_BEATS %s (testbench count %0.1f%%)",
        label,
        STREAM_BUILD_NAME,
        read_problem,
        100.0 * bench_read_use
      );
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  function void compare_results();
    int unsigned bad;
    bad = 0;
    foreach (results[m]) begin
      foreach (results[m][entry]) begin
        if (results[m][entry] == model_results[m][entry]) continue;
        if (bad++ < 4)
          ils_tb_log::error($sformatf(
                            "matrix %0d entry %0d drained as 0x%016x, model 0x%016x",
                            m,
                            entry,
                            results[m][entry],
                            model_results[m][entry]
                            ));
        break;
      end
    end
    if (bad != 0) ils_tb_log::error($sformatf("%0d matrices differ from the model", bad));
  endfunction

  virtual task body();
    ils_kernel_pkg::kernel_program_t bundles;

    if (!$value$plusargs("KERNEL_CASES=%s", cases_path)) cases_path = STREAM_CASES_DEFAULT;
    if (!$value$plusargs("KERNEL_TARGET=%s", target))
      target = TB_LANES >= 16 ? "test-top-large" : "test-top-small";
    if (!$value$plusargs("KERNEL_OUT=%s", outputs_path)) begin
      ils_tb_log::error("no +KERNEL_OUT= file given");
      return;
    end
    if (!read_cases()) return;

    // program
    kernel  = new(TB_LANES, TB_DMEM_WORDS, cases.size());
    bundles = kernel.build_program();
    if (bundles.size() == 0) begin
      ils_tb_log::error($sformatf("no streaming program: %s", kernel.failure));
      return;
    end
    ils_tb_log::info($sformatf("%s", kernel.schedule_summary()));
    ils_tb_log::info($sformatf("%s", kernel.layout_summary()));
    if (!whole_beats()) begin
      ils_tb_log::error("ring rows are not whole AXI4 beats");
      return;
    end
    foreach (bundles[i]) code.put(kernel.start_pc + i, bundles[i]);
    code.start_pc = 11'(kernel.start_pc);
    results       = new[cases.size()];
    model_results = new[cases.size()];

    // model
    prepare_model(1'b0);
    run_stream_model();
    if (model_result != ils_model_pkg::STEP_DONE) return;

    // Host with random gaps on its own side of every channel. Odd seeds
    // give the figures and keep the host near full rate, even seeds slow it
    // down until the core waits on its semaphores.
    slow_host = seed[0] == 1'b0;
    if (slow_host) begin
      env.axi.address_delay_max = rng.range(2, 6);
      env.axi.beat_gap_max      = rng.range(2, 4);
      env.axi.bready_percent    = rng.range(30, 60);
      env.axi.rready_percent    = rng.range(30, 60);
    end else begin
      env.axi.address_delay_max = rng.range(0, 2);
      env.axi.beat_gap_max      = rng.range(0, 1);
      env.axi.bready_percent    = rng.range(80, 100);
      env.axi.rready_percent    = rng.range(80, 100);
    end
    env.load_program(code);

    // core and host together
    fork
      count_beats();
    join_none
    rows_written   = 0;
    rows_accepted  = 0;
    rows_posted    = 0;
    rows_finished  = 0;
    rows_requested = 0;
    rows_drained   = 0;
    rows_released  = 0;
    host_done      = 1'b0;
    host_abort     = 1'b0;
    launch();
    core_running = 1'b1;
    fork
      move_data();
      move_semaphores();
      watch_core();
    join
    if (!host_done) begin
      ils_tb_log::error("host stopped before every row was released");
      return;
    end
    env.axi.wait_idle();

    // Scoreboard and end state, then the host view against the model
    check_run();
    compare_results();
    write_results();
    report_figures();
  endtask
endclass
