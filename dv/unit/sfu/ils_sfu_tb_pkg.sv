// =============================================================================
// ils_sfu_tb_pkg.sv : Special-function unit testbench classes
// =============================================================================

package ils_sfu_tb_pkg;

  import ils_pkg::*;

  localparam longint unsigned MAX_REPORTS = 8;

  typedef struct {
    int unsigned        group;
    logic [2:0]         func;
    logic               fmt;
    logic               elem;
    logic [VDATA_W-1:0] a;
    logic [VDATA_W-1:0] result;
    logic [4:0]         flags;
    longint unsigned    issue_cycle;
  } sfu_vector_t;

  // ===========================================================================
  // Check tally
  // ===========================================================================

  class sfu_tally;
    string           names     [$];
    longint unsigned operations[$];
    longint unsigned errors    [$];
    longint unsigned expected  [$];

    function int unsigned add(string name, longint unsigned count);
      names.push_back(name);
      operations.push_back(0);
      errors.push_back(0);
      expected.push_back(count);
      return names.size() - 1;
    endfunction

    function void fail(int unsigned group, string message);
      errors[group]++;
      if (errors[group] <= MAX_REPORTS) begin
        $display("  %s: %s", names[group], message);
      end
    endfunction

    function void report();
      for (int group = 0; group < names.size(); group++) begin
        if (operations[group] != expected[group] && errors[group] == 0) begin
          errors[group]++;
          $display("  %s: %0d of %0d operations checked", names[group], operations[group],
                   expected[group]);
        end
        if (errors[group] == 0) begin
          $display("PASS %s: %0d operations", names[group], operations[group]);
        end else begin
          $display("FAIL %s: %0d errors in %0d operations", names[group], errors[group],
                   operations[group]);
        end
      end
    endfunction
  endclass

  // ===========================================================================
  // Vector files
  // ===========================================================================

  // Each vector is a 24-byte big-endian record: operand, result, function,
  // format, element, flags and four bytes of padding.
  localparam int unsigned RECORD_W = 192;
  localparam int unsigned RECORD_BYTES = RECORD_W / 8;
  localparam int unsigned CHUNK = 4096;

  typedef logic [RECORD_W-1:0] record_t;

  class sfu_source;
    string           paths      [    $];
    string           titles     [    $];
    longint unsigned counts     [    $];
    int              file;
    int              current;
    record_t         chunk      [CHUNK];
    int unsigned     chunk_size;
    int unsigned     chunk_next;

    function new(string listing);
      int              list_file;
      string           line;
      string           path;
      string           title;
      longint unsigned count;
      int              offset;
      list_file = $fopen(listing, "r");
      if (list_file == 0) begin
        $fatal(1, "cannot open %s", listing);
      end
      while ($fgets(
        line, list_file
      ) > 0) begin
        if ($sscanf(line, "%s %d", path, count) != 2) begin
          $fatal(1, "bad line in %s: %s", listing, line);
        end
        // the title is the rest of the line after path and count
        offset = path.len() + 1;
        while (line[offset] != " ") offset++;
        title = line.substr(offset + 1, line.len() - 2);
        paths.push_back(path);
        titles.push_back(title);
        counts.push_back(count);
      end
      $fclose(list_file);
      current    = -1;
      file       = 0;
      chunk_size = 0;
      chunk_next = 0;
    endfunction

    // next vector, or 0 at the end of all files
    function bit next(ref sfu_vector_t vector);
      int bytes;
      forever begin
        if (chunk_next < chunk_size) begin
          vector.group  = current;
          vector.a      = chunk[chunk_next][191:128];
          vector.result = chunk[chunk_next][127:64];
          vector.func   = chunk[chunk_next][58:56];
          vector.fmt    = chunk[chunk_next][48];
          vector.elem   = chunk[chunk_next][40];
          vector.flags  = chunk[chunk_next][36:32];
          chunk_next++;
          return 1'b1;
        end
        if (file != 0) begin
          bytes = $fread(chunk, file);
          if (bytes > 0) begin
            if (bytes % RECORD_BYTES != 0) begin
              $fatal(1, "truncated record in %s", paths[current]);
            end
            chunk_size = bytes / RECORD_BYTES;
            chunk_next = 0;
            continue;
          end
          $fclose(file);
          file = 0;
        end
        current++;
        if (current >= paths.size()) begin
          return 1'b0;
        end
        file = $fopen(paths[current], "rb");
        if (file == 0) begin
          $fatal(1, "cannot open %s", paths[current]);
        end
      end
    endfunction
  endclass

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  class sfu_scoreboard;
    sfu_tally        tally;
    sfu_vector_t     pending       [$];
    int unsigned     latency_group;
    longint unsigned stray;

    function new(sfu_tally tally, int unsigned latency_group);
      this.tally         = tally;
      this.latency_group = latency_group;
    endfunction

    function void expect_result(sfu_vector_t vector);
      pending.push_back(vector);
    endfunction

    // called once per cycle with the outputs of that cycle
    function void observe(longint unsigned cycle, logic valid, logic [VDATA_W-1:0] result,
                          logic [4:0] flags);
      sfu_vector_t vector;
      if (pending.size() != 0 && pending[0].issue_cycle + 64'(LAT_SFU) < cycle) begin
        vector = pending.pop_front();
        tally.fail(latency_group, $sformatf(
                   "no result for the operation issued in cycle %0d", vector.issue_cycle));
      end
      if (valid !== 1'b1) begin
        if (valid !== 1'b0) begin
          tally.fail(latency_group, $sformatf("valid unknown in cycle %0d", cycle));
        end
        return;
      end
      if (pending.size() == 0 || pending[0].issue_cycle + 64'(LAT_SFU) != cycle) begin
        stray++;
        tally.fail(latency_group, $sformatf("result without operation in cycle %0d", cycle));
        return;
      end
      vector = pending.pop_front();
      tally.operations[latency_group]++;
      tally.operations[vector.group]++;
      if (result !== vector.result || flags !== vector.flags) begin
        tally.fail(vector.group, $sformatf(
                   "func %0d fmt %0d elem %0d a %016h: %s",
                   vector.func,
                   vector.fmt,
                   vector.elem,
                   vector.a,
                   $sformatf(
                     "got %016h flags %02h, expected %016h flags %02h",
                     result,
                     flags,
                     vector.result,
                     vector.flags
                   )
                   ));
      end
    endfunction

    function bit idle();
      return pending.size() == 0;
    endfunction
  endclass

  // ===========================================================================
  // Environment
  // ===========================================================================

  class sfu_env;
    virtual ils_sfu_tb_if bus;
    sfu_tally             tally;
    sfu_source            source;
    sfu_scoreboard        scoreboard;
    longint unsigned      cycle;
    int unsigned          idle_percent;
    int unsigned          latency_group;
    int unsigned          reset_group;

    function new(virtual ils_sfu_tb_if bus, string listing, int unsigned idle_percent);
      this.bus          = bus;
      this.idle_percent = idle_percent;
      tally             = new();
      source            = new(listing);
      for (int group = 0; group < source.paths.size(); group++) begin
        void'(tally.add(source.titles[group], source.counts[group]));
      end
      latency_group = tally.add("latency and valid", 0);
      reset_group   = tally.add("reset with operations in flight", 1);
      scoreboard    = new(tally, latency_group);
    endfunction

    // idle cycles carry random control and data that must be ignored
    function void drive_idle();
      bus.valid     = 1'b0;
      bus.ctrl.func = sfu_func_e'($urandom_range(4, 0));
      bus.ctrl.fmt  = 1'($urandom());
      bus.ctrl.elem = 1'($urandom());
      bus.a         = {$urandom(), $urandom()};
    endfunction

    function void drive(sfu_vector_t vector);
      bus.valid     = 1'b1;
      bus.ctrl.func = sfu_func_e'(vector.func);
      bus.ctrl.fmt  = vector.fmt;
      bus.ctrl.elem = vector.elem;
      bus.a         = vector.a;
    endfunction

    task step();
      @(negedge bus.clk);
      cycle++;
      scoreboard.observe(cycle, bus.out_valid, bus.result, bus.flags);
    endtask

    task reset_start();
      bus.rst_n = 1'b0;
      drive_idle();
      repeat (3) @(negedge bus.clk);
      bus.rst_n = 1'b1;
      repeat (2) @(negedge bus.clk);
    endtask

    task run_vectors();
      sfu_vector_t vector;
      bit          more;
      more = source.next(vector);
      while (more) begin
        step();
        if ($urandom_range(99, 0) < idle_percent) begin
          drive_idle();
        end else begin
          vector.issue_cycle = cycle;
          drive(vector);
          scoreboard.expect_result(vector);
          more = source.next(vector);
        end
      end
      step();
      drive_idle();
      repeat (LAT_SFU + 2) step();
      tally.expected[latency_group] = tally.operations[latency_group];
      if (!scoreboard.idle()) begin
        tally.fail(latency_group, "operations left without a result");
      end
    endtask

    // A reset in the middle of a burst must drop every operation in flight.
    task run_reset();
      sfu_vector_t vector;
      vector = '{
        group: reset_group,
        func: 3'(SFU_RCP),
        fmt: 1'b0,
        elem: 1'b0,
        a: 64'h3f80_0000,
        result: '0,
        flags: '0,
        issue_cycle: 0
      };
      for (int count = 0; count < LAT_SFU / 2; count++) begin
        @(negedge bus.clk);
        drive(vector);
      end
      @(posedge bus.clk);
      #1;
      bus.rst_n = 1'b0;
      #1;
      if (bus.out_valid !== 1'b0) begin
        tally.fail(reset_group, "valid not cleared by reset");
      end
      drive_idle();
      repeat (2) @(negedge bus.clk);
      bus.rst_n = 1'b1;
      for (int count = 0; count < 2 * LAT_SFU; count++) begin
        @(negedge bus.clk);
        if (bus.out_valid !== 1'b0) begin
          tally.fail(reset_group, $sformatf("result %0d cycles after reset", count + 1));
        end
      end
      tally.operations[reset_group]++;
    endtask

    task run();
      reset_start();
      run_vectors();
      run_reset();
      tally.report();
      $display("testbench done");
    endtask
  endclass

endpackage
