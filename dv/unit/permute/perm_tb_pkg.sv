// =============================================================================
// perm_tb_pkg.sv : Permute unit testbench classes
// =============================================================================

package perm_tb_pkg;

  import ils_pkg::*;

  typedef enum {
    ITEM_OP,
    ITEM_RESET,
    ITEM_END
  } item_kind_e;

  // ===========================================================================
  // One vector line
  // ===========================================================================

  class perm_item #(
    parameter int unsigned LANES = 16
  );
    item_kind_e                kind;
    int unsigned               gap;
    int unsigned               reset_cycles;
    int unsigned               dropped;
    bit                        valid;
    cfunc_e                    func;
    bit                        fmt;
    bit          [        3:0] sel;
    bit                        result;
    flags_t                    flags;
    logic        [VDATA_W-1:0] operands     [LANES];
    logic        [VDATA_W-1:0] expected     [LANES];
    int unsigned               line;
  endclass

  // ===========================================================================
  // Vector file reader
  // ===========================================================================

  class perm_reader #(
    parameter int unsigned LANES = 16
  );
    int          fd;
    string       path;
    int unsigned line;

    function new(string path);
      this.path = path;
      fd        = $fopen(path, "r");
      if (fd == 0) begin
        $fatal(1, "cannot open vector file %s", path);
      end
    endfunction

    // Every line must parse, because a skipped line would hide a check.
    function perm_item#(LANES) next();
      perm_item #(LANES)               item;
      string                           text;
      string                           word;
      int                              code;
      int                              value;
      int                              fields;
      logic              [VDATA_W-1:0] word_value;

      forever begin
        if ($fgets(text, fd) == 0) begin
          $fatal(1, "%s ends without an end line", path);
        end
        line++;
        if (text.len() > 0 && text[0] != "#" && text != "\n") begin
          break;
        end
      end

      item      = new();
      item.line = line;
      code      = $sscanf(text, "%s", word);
      if (word == "end") begin
        item.kind = ITEM_END;
        return item;
      end

      if (word == "reset") begin
        item.kind = ITEM_RESET;
        code      = $sscanf(text, "reset %d %d %d", item.gap, item.reset_cycles, item.dropped);
        if (code != 3) begin
          $fatal(1, "%s:%0d: bad reset line", path, line);
        end
        return item;
      end

      if (word != "op") begin
        $fatal(1, "%s:%0d: unknown line '%s'", path, line, word);
      end

      item.kind = ITEM_OP;
      fields    = 0;
      text      = text.substr(3, text.len() - 1);
      fields += take_decimal(text, value);
      item.gap = value;
      fields += take_decimal(text, value);
      item.valid = value[0];
      fields += take_decimal(text, value);
      item.func = cfunc_e'(value);
      fields += take_decimal(text, value);
      item.fmt = value[0];
      fields += take_decimal(text, value);
      item.sel = value[3:0];
      fields += take_decimal(text, value);
      item.result = value[0];
      fields += take_hex(text, word_value);
      item.flags = flags_t'(word_value[FLAG_W-1:0]);
      for (int lane = 0; lane < LANES; lane++) begin
        fields += take_hex(text, item.operands[lane]);
      end
      for (int lane = 0; lane < LANES; lane++) begin
        fields += take_hex(text, item.expected[lane]);
      end
      if (fields != 7 + 2 * LANES || take_word(text) != "") begin
        $fatal(1, "%s:%0d: expected %0d fields for %0d lanes", path, line, 7 + 2 * LANES, LANES);
      end
      return item;
    endfunction

    // split off the next blank-separated word
    static function string take_word(ref string text);
      int start;
      int stop;
      start = 0;
      while (start < text.len() && (text[start] == " " || text[start] == "\n")) begin
        start++;
      end
      stop = start;
      while (stop < text.len() && text[stop] != " " && text[stop] != "\n") begin
        stop++;
      end
      take_word = (stop > start) ? text.substr(start, stop - 1) : "";
      text      = (stop < text.len()) ? text.substr(stop, text.len() - 1) : "";
    endfunction

    static function int take_decimal(ref string text, output int value);
      string word;
      word  = take_word(text);
      value = word.atoi();
      return (word.len() > 0) ? 1 : 0;
    endfunction

    static function int take_hex(ref string text, output logic [VDATA_W-1:0] value);
      string word;
      word  = take_word(text);
      value = '0;
      if (word.len() == 0 || word.len() > VDATA_W / 4) begin
        return 0;
      end
      return $sscanf(word, "%h", value);
    endfunction
  endclass

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  class perm_scoreboard #(
    parameter int unsigned LANES = 16
  );
    perm_item #(LANES) pending[int unsigned];
    int unsigned       passed;
    int unsigned       failed;
    int unsigned       reported;

    // Two results due in one cycle only occur in the collision run, which the
    // checker ends.
    function void expect_at(int unsigned cycle, perm_item#(LANES) item);
      if (pending.exists(cycle)) begin
        report($sformatf("line %0d: two results due in cycle %0d", item.line, cycle));
        return;
      end
      pending[cycle] = item;
    endfunction

    function void report(string message);
      failed++;
      if (reported < 20) begin
        $display("FAIL: %s", message);
      end
      reported++;
    endfunction

    function void check(int unsigned cycle, logic valid, logic [LANES-1:0][VDATA_W-1:0] results,
                        flags_t flags);
      perm_item #(LANES) item;
      int                first_bad;

      if (!pending.exists(cycle)) begin
        if (valid !== 1'b0) begin
          report($sformatf("cycle %0d: result valid with no operation due", cycle));
        end
        return;
      end

      item = pending[cycle];
      pending.delete(cycle);
      if (valid !== 1'b1) begin
        report($sformatf("cycle %0d: line %0d result missing", cycle, item.line));
        return;
      end

      first_bad = -1;
      for (int lane = LANES - 1; lane >= 0; lane--) begin
        if (results[lane] !== item.expected[lane]) begin
          first_bad = lane;
        end
      end

      if (first_bad < 0 && flags === item.flags) begin
        passed++;
      end else if (first_bad < 0) begin
        report($sformatf(
               "cycle %0d: line %0d %s flags %05b expected %05b",
               cycle,
               item.line,
               item.func.name(),
               flags,
               item.flags
               ));
      end else begin
        report($sformatf(
               "cycle %0d: line %0d %s lane %0d got %016x expected %016x",
               cycle,
               item.line,
               item.func.name(),
               first_bad,
               results[first_bad],
               item.expected[first_bad]
               ));
      end
    endfunction

    // in-flight operations die with the reset
    function void drop(perm_item#(LANES) item);
      if (pending.size() != item.dropped) begin
        report($sformatf(
               "line %0d: reset drops %0d results, vectors say %0d",
               item.line,
               pending.size(),
               item.dropped
               ));
      end else begin
        passed++;
      end
      pending.delete();
    endfunction

    function void finish();
      foreach (pending[cycle]) begin
        report($sformatf(
               "line %0d: result due in cycle %0d never checked", pending[cycle].line, cycle));
      end
    endfunction
  endclass

  // ===========================================================================
  // Driver
  // ===========================================================================

  class perm_driver #(
    parameter int unsigned LANES = 16
  );
    virtual perm_if #(.LANES(LANES)) vif;
    perm_reader #(LANES)             reader;
    perm_scoreboard #(LANES)         scoreboard;
    perm_item #(LANES)               x_item;
    int unsigned                     cycle;
    bit                              in_reset;

    function new(virtual perm_if #(.LANES(LANES)) vif, string path);
      this.vif   = vif;
      reader     = new(path);
      scoreboard = new();
    endfunction

    function dist_cop_t idle_cop();
      dist_cop_t cop;
      cop       = dist_cop_t'({$urandom(), $urandom()});
      cop.valid = 1'b0;
      return cop;
    endfunction

    // One clock: check the outputs, then drive the X and R stages.
    task step(perm_item#(LANES) item);
      dist_cop_t cop;

      @(negedge vif.clk);
      cycle++;
      if (!in_reset) begin
        scoreboard.check(cycle, vif.perm_lane_valid_w, vif.perm_lane_result_w,
                         vif.perm_lane_flags_w);
      end

      for (int lane = 0; lane < LANES; lane++) begin
        vif.lane_perm_operand_r[lane] = (x_item != null) ? x_item.operands[lane]
                                                         : {$urandom(), $urandom()};
      end

      cop = idle_cop();
      if (item != null) begin
        cop.valid = item.valid;
        cop.func  = item.func;
        cop.fmt   = item.fmt;
        cop.sel   = item.sel;
        if (item.result) begin
          scoreboard.expect_at(cycle + 1 + cfunc_latency(item.func), item);
        end
      end
      vif.issue_perm_cop_x = cop;
      x_item               = item;
    endtask

    task idle(int unsigned cycles);
      repeat (cycles) begin
        step(null);
      end
    endtask

    task apply_reset(perm_item#(LANES) item);
      step(null);
      vif.rst_n = 1'b0;
      in_reset  = 1'b1;
      scoreboard.drop(item);
      idle(item.reset_cycles);
      vif.rst_n = 1'b1;
      in_reset  = 1'b0;
    endtask

    task run();
      perm_item #(LANES) item;

      vif.issue_perm_cop_x = idle_cop();
      vif.rst_n            = 1'b0;
      in_reset             = 1'b1;
      idle(4);
      vif.rst_n = 1'b1;
      in_reset  = 1'b0;

      forever begin
        item = reader.next();
        if (item.kind == ITEM_END) begin
          break;
        end
        idle(item.gap);
        if (item.kind == ITEM_RESET) begin
          apply_reset(item);
        end else begin
          step(item);
        end
      end

      idle(LAT_PERM_RED + 4);
      scoreboard.finish();
    endtask
  endclass

endpackage
