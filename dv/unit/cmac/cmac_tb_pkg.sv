// =============================================================================
// cmac_tb_pkg.sv : Complex MAC testbench classes
// =============================================================================

package cmac_tb_pkg;

  import ils_pkg::*;

  localparam int unsigned MAX_REPORTS = 20;
  localparam int unsigned RESET_CYCLES = 4;

  // ===========================================================================
  // Vector
  // ===========================================================================

  class cmac_vector;
    int unsigned               line;
    cmac_ctrl_t                ctrl;
    logic        [VDATA_W-1:0] a;
    logic        [VDATA_W-1:0] c;
    logic        [VDATA_W-1:0] acc;
    logic        [VDATA_W-1:0] expected;
    flags_t                    flags;

    function string text();
      return $sformatf(
        "line %0d func %0d fmt %0d conj_a %0d conj_c %0d neg %0d a %h c %h acc %h",
        line,
        ctrl.func,
        ctrl.fmt,
        ctrl.conj_a,
        ctrl.conj_c,
        ctrl.neg,
        a,
        c,
        acc
      );
    endfunction
  endclass

  // ===========================================================================
  // Vector file reader
  // ===========================================================================

  class cmac_vector_file;
    static function void load(string path, ref cmac_vector vectors[$]);
      int                        fd;
      int                        count;
      int unsigned               line;
      logic        [       31:0] func;
      logic        [       31:0] fmt;
      logic        [       31:0] conj_a;
      logic        [       31:0] conj_c;
      logic        [       31:0] neg;
      logic        [VDATA_W-1:0] a;
      logic        [VDATA_W-1:0] c;
      logic        [VDATA_W-1:0] acc;
      logic        [VDATA_W-1:0] expected;
      logic        [       31:0] flags;
      cmac_vector                vector;

      fd = $fopen(path, "r");
      if (fd == 0) begin
        $fatal(1, "cannot open vector file %s", path);
      end

      line = 0;
      while (1) begin
        count = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h %h\n",
          func,
          fmt,
          conj_a,
          conj_c,
          neg,
          a,
          c,
          acc,
          expected,
          flags
        );
        if (count <= 0 && $feof(fd)) begin
          break;
        end
        line++;
        if (count != 10 || func > 32'(CMAC_MOV) || fmt > 1 || conj_a > 1 || conj_c > 1
            || neg > 1 || flags > 32'h1F) begin
          $fatal(1, "%s line %0d cannot be parsed", path, line);
        end

        vector             = new();
        vector.line        = line;
        vector.ctrl.func   = cmac_func_e'(func[2:0]);
        vector.ctrl.fmt    = fmt[0];
        vector.ctrl.conj_a = conj_a[0];
        vector.ctrl.conj_c = conj_c[0];
        vector.ctrl.neg    = neg[0];
        vector.a           = a;
        vector.c           = c;
        vector.acc         = acc;
        vector.expected    = expected;
        vector.flags       = flags[FLAG_W-1:0];
        vectors.push_back(vector);
      end
      $fclose(fd);

      if (vectors.size() == 0) begin
        $fatal(1, "vector file %s holds no vectors", path);
      end
    endfunction
  endclass

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  class cmac_scoreboard;
    virtual cmac_if  vif;
    cmac_vector      expected_q[$];
    longint unsigned due_q     [$];
    int unsigned     passed;
    int unsigned     failed;

    function new(virtual cmac_if vif);
      this.vif = vif;
      passed   = 0;
      failed   = 0;
    endfunction

    function void add(cmac_vector vector, longint unsigned due);
      expected_q.push_back(vector);
      due_q.push_back(due);
    endfunction

    // Operations in flight when reset is asserted are lost
    function void flush(ref cmac_vector dropped[$]);
      dropped = expected_q;
      expected_q.delete();
      due_q.delete();
    endfunction

    function bit idle();
      return expected_q.size() == 0;
    endfunction

    function void fail(string message);
      failed++;
      if (failed <= MAX_REPORTS) begin
        $display("MISMATCH cycle %0d: %s", vif.cycle, message);
      end
    endfunction

    function void sample ();
      cmac_vector vector;

      if (due_q.size() > 0 && due_q[0] < vif.cycle) begin
        vector = expected_q.pop_front();
        void'(due_q.pop_front());
        fail($sformatf("no result checked for %s", vector.text()));
      end

      if (due_q.size() > 0 && due_q[0] == vif.cycle) begin
        vector = expected_q.pop_front();
        void'(due_q.pop_front());
        if (!vif.result_valid) begin
          fail($sformatf("valid missing for %s", vector.text()));
        end else if (vif.result !== vector.expected || vif.flags !== vector.flags) begin
          fail($sformatf(
               "%s\n  result %h flags %b\n  expect %h flags %b",
               vector.text(),
               vif.result,
               vif.flags,
               vector.expected,
               vector.flags
               ));
        end else begin
          passed++;
        end
      end else if (vif.result_valid !== 1'b0) begin
        fail($sformatf("valid %b with no operation due", vif.result_valid));
      end
    endfunction

    task run();
      forever begin
        @(negedge vif.clk);
        sample ();
      end
    endtask
  endclass

  // ===========================================================================
  // Driver
  // ===========================================================================

  class cmac_driver;
    virtual cmac_if vif;
    cmac_scoreboard scoreboard;
    int unsigned    gap_percent;
    int unsigned    gap_max;
    int unsigned    issued;
    int unsigned    resets;
    cmac_vector     pending     [$];

    function new(virtual cmac_if vif, cmac_scoreboard scoreboard);
      this.vif        = vif;
      this.scoreboard = scoreboard;
      gap_percent     = 0;
      gap_max         = 1;
      issued          = 0;
      resets          = 0;
    endfunction

    // Idle and reset cycles carry random operands, which must be ignored
    function void drive_idle(bit valid);
      vif.valid = valid;
      vif.ctrl  = $bits(cmac_ctrl_t)'($urandom);
      vif.a     = {$urandom, $urandom};
      vif.c     = {$urandom, $urandom};
      vif.acc   = {$urandom, $urandom};
    endfunction

    function void drive(cmac_vector vector);
      vif.valid = 1'b1;
      vif.ctrl  = vector.ctrl;
      vif.a     = vector.a;
      vif.c     = vector.c;
      vif.acc   = vector.acc;
      scoreboard.add(vector, vif.cycle + 64'(LAT_CMAC));
      issued++;
    endfunction

    // Switch between back-to-back bursts and sparse issue
    function void pick_pattern();
      case ($urandom_range(
        3
      ))
        0, 1: begin
          gap_percent = 0;
          gap_max     = 1;
        end
        2: begin
          gap_percent = 20;
          gap_max     = 2;
        end
        default: begin
          gap_percent = 60;
          gap_max     = 10;
        end
      endcase
    endfunction

    task reset_cycles(int unsigned cycles);
      cmac_vector dropped[$];

      @(negedge vif.clk);
      #1;
      vif.rst_n = 1'b0;
      scoreboard.flush(dropped);
      for (int index = dropped.size() - 1; index >= 0; index--) begin
        pending.push_front(dropped[index]);
      end
      for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
        drive_idle(1'($urandom_range(1)));
        @(negedge vif.clk);
      end
      drive_idle(1'b0);
      #1;
      vif.rst_n = 1'b1;
      resets++;
    endtask

    task run(cmac_vector vectors[$]);
      int unsigned reset_at[$];
      int unsigned count;

      pending = vectors;
      reset_at.push_back(vectors.size() / 3);
      reset_at.push_back(2 * vectors.size() / 3);

      vif.rst_n = 1'b0;
      drive_idle(1'b0);
      repeat (RESET_CYCLES) @(negedge vif.clk);
      vif.rst_n = 1'b1;

      count     = 0;
      while (pending.size() > 0) begin
        if (reset_at.size() > 0 && issued >= reset_at[0]) begin
          void'(reset_at.pop_front());
          reset_cycles(RESET_CYCLES);
        end
        @(negedge vif.clk);
        if (count == 0) begin
          pick_pattern();
          count = $urandom_range(400, 20);
        end
        count--;
        if ($urandom_range(99) < gap_percent) begin
          repeat ($urandom_range(
            gap_max, 1
          )) begin
            drive_idle(1'b0);
            @(negedge vif.clk);
          end
        end
        drive(pending.pop_front());
      end

      @(negedge vif.clk);
      drive_idle(1'b0);
      repeat (LAT_CMAC + 2) @(negedge vif.clk);
    endtask
  endclass

  // ===========================================================================
  // Environment
  // ===========================================================================

  class cmac_env;
    virtual cmac_if vif;
    cmac_scoreboard scoreboard;
    cmac_driver     driver;
    cmac_vector     vectors    [$];

    function new(virtual cmac_if vif, int seed);
      this.vif   = vif;
      scoreboard = new(vif);
      driver     = new(vif, scoreboard);
      void'($urandom(seed));
    endfunction

    task run(string path);
      cmac_vector_file::load(path, vectors);
      $display("loaded %0d vectors from %s", vectors.size(), path);
      fork
        scoreboard.run();
      join_none
      driver.run(vectors);
      if (!scoreboard.idle()) begin
        scoreboard.fail($sformatf("%0d operations never returned", scoreboard.expected_q.size()));
      end
    endtask

    function void report();
      $display("issued %0d operations with %0d resets in %0d cycles", driver.issued, driver.resets,
               vif.cycle);
      if (scoreboard.passed + scoreboard.failed < vectors.size()) begin
        scoreboard.fail(
          $sformatf(
          "only %0d of %0d vectors checked", scoreboard.passed + scoreboard.failed, vectors.size()
          ));
      end
      $display("%0d passed, %0d failed", scoreboard.passed, scoreboard.failed);
    endfunction
  endclass

endpackage
