// =============================================================================
// ils_fetch_tb_pkg.sv : Fetch testbench programs and bundle-sequence model
// =============================================================================

package ils_fetch_tb_pkg;

  import ils_pkg::*;

  // ===========================================================================
  // Bundle encoder
  // ===========================================================================

  function automatic logic [SLOT_W-1:0] encode_loop(int unsigned last, int unsigned count,
                                                    bit ar_en = 1'b0, int unsigned ar = 0);
    s_loop_t slot;
    slot            = '0;
    slot.op         = S_LOOP;
    slot.end_pc     = PC_W'(last);
    slot.count_sreg = 1'b0;
    slot.count      = 10'(count);
    slot.ar_en      = ar_en;
    slot.ar         = ar_en ? AREG_W'(ar) : '0;
    return slot;
  endfunction

  function automatic logic [SLOT_W-1:0] encode_loop_reg(int unsigned last, int unsigned sreg,
                                                        bit ar_en = 1'b0, int unsigned ar = 0);
    s_loop_t slot;
    slot            = '0;
    slot.op         = S_LOOP;
    slot.end_pc     = PC_W'(last);
    slot.count_sreg = 1'b1;
    slot.count      = 10'(sreg % SREG_N);
    slot.ar_en      = ar_en;
    slot.ar         = ar_en ? AREG_W'(ar) : '0;
    return slot;
  endfunction

  function automatic logic [SLOT_W-1:0] encode_end();
    return {S_END, 27'd0};
  endfunction

  // Any scalar operation other than LOOP and END, with a random payload.
  // Fetch forwards these unchanged, so their fields need not be legal.
  function automatic logic [SLOT_W-1:0] random_scalar();
    sop_e ops[9];
    ops = '{S_NOP, S_ALU, S_ADDI, S_MOVI, S_MOVHI, S_SETA, S_SWAIT, S_SPOST, S_LOFS};
    return {ops[$urandom_range(8, 0)], 27'($urandom)};
  endfunction

  function automatic bundle_t random_bundle();
    bundle_t bundle;
    bundle.sc = random_scalar();
    bundle.ls = $urandom;
    bundle.c0 = $urandom;
    bundle.c1 = $urandom;
    return bundle;
  endfunction

  // ===========================================================================
  // Program
  // ===========================================================================

  class ils_fetch_program;
    string                          name;
    int unsigned                    start_pc;
    int unsigned                    limit;
    bundle_t                        image    [PMEM_DEPTH];
    logic        [LOOP_COUNT_W-1:0] sreg     [    SREG_N];

    function new(string name, int unsigned start_pc);
      this.name     = name;
      this.start_pc = start_pc;
      this.limit    = 4000;
      foreach (image[pc]) begin
        image[pc] = random_bundle();
      end
      foreach (sreg[index]) begin
        sreg[index] = LOOP_COUNT_W'($urandom_range(4, 0));
      end
    endfunction

    function void put(int unsigned pc, logic [SLOT_W-1:0] scalar);
      image[pc].sc = scalar;
    endfunction

    // Structured random code with nested loops, shared ends, zero and
    // register counts, occasional bad setups and early END bundles.
    function void randomize_body(int unsigned base, int unsigned length, bit final_end);
      int unsigned open_last [$];
      int unsigned last_body;

      last_body = base + length - 1;
      for (int unsigned pc = base; pc <= last_body; pc++) begin
        int unsigned roll;
        while (open_last.size() > 0 && open_last[0] < pc) begin
          void'(open_last.pop_front());
        end
        roll = $urandom_range(99, 0);
        if (roll < 22 && pc < last_body) begin
          int unsigned enclosing;
          int unsigned last;
          int unsigned count;
          bit          bad;
          enclosing = (open_last.size() > 0) ? open_last[0] : last_body;
          bad       = $urandom_range(99, 0) < 4;
          if (pc >= enclosing && !bad) begin
            continue;
          end
          if (open_last.size() >= LOOP_LEVELS && $urandom_range(9, 0) != 0) begin
            continue;
          end
          if (bad) begin
            last = $urandom_range(enclosing + 3, (pc >= 2) ? pc - 2 : 0);
          end else if ($urandom_range(2, 0) == 0 || enclosing - pc <= 2) begin
            last = enclosing;
          end else begin
            last = $urandom_range((enclosing < pc + 8) ? enclosing : pc + 8, pc + 1);
          end
          if (last >= PMEM_DEPTH) begin
            last = PMEM_DEPTH - 1;
          end
          if ($urandom_range(3, 0) == 0) begin
            put(pc, encode_loop_reg(last, $urandom_range(15, 0), 1'($urandom), $urandom_range(7, 0)
                ));
          end else begin
            case ($urandom_range(
              9, 0
            ))
              0, 1:    count = 0;
              2, 3:    count = 1;
              4:       count = $urandom_range(12, 5);
              default: count = $urandom_range(4, 2);
            endcase
            put(pc, encode_loop(last, count, 1'($urandom), $urandom_range(7, 0)));
          end
          if (!bad && last > pc && last <= enclosing) begin
            open_last.push_front(last);
          end
        end else if (roll < 24) begin
          put(pc, encode_end());
        end
      end
      if (final_end) begin
        put(last_body, encode_end());
      end
      foreach (sreg[index]) begin
        sreg[index] =
          LOOP_COUNT_W'(($urandom_range(9, 0) == 0) ? $urandom_range(9, 5) : $urandom_range(3, 0));
      end
    endfunction
  endclass

  // ===========================================================================
  // Bundle-sequence model
  // ===========================================================================

  // Sequential interpreter of the code-flow rules. It produces, for every
  // entry that fetch hands to decode, the pc, bundle, loop-end advances, live
  // END mark, register-count mark and fault.
  class ils_fetch_model;
    typedef struct {
      int unsigned start;
      int unsigned last;
      int unsigned count;
      bit          ar_en;
      int unsigned ar;
    } loop_rec_t;

    loop_rec_t    loops    [$];
    fetch_entry_t expected [$];
    bit           terminal;

    // Loop-end evaluation of one bundle, innermost loop first
    function void evaluate(int unsigned pc, output advance_t [LOOP_LEVELS-1:0] advance,
                           output bit branch, output int unsigned next_pc);
      int unsigned level;
      advance = '0;
      branch  = 1'b0;
      next_pc = pc + 1;
      level   = 0;
      while (loops.size() > 0 && loops[0].last == pc) begin
        if (loops[0].ar_en) begin
          advance[level].valid = 1'b1;
          advance[level].ar    = AREG_W'(loops[0].ar);
        end
        if (loops[0].count > 1) begin
          loops[0].count--;
          branch  = 1'b1;
          next_pc = loops[0].start;
          return;
        end
        void'(loops.pop_front());
        level++;
      end
    endfunction

    function void run(ils_fetch_program code);
      int unsigned pc;
      pc = code.start_pc;
      loops.delete();
      expected.delete();
      terminal = 1'b0;

      while (expected.size() < code.limit) begin
        fetch_entry_t entry;
        bit           branch;
        int unsigned  next_pc;

        entry = '0;
        if (pc >= PMEM_DEPTH) begin
          entry.fault = FAULT_FETCH_END;
          expected.push_back(entry);
          terminal = 1'b1;
          return;
        end

        entry.pc     = PC_W'(pc);
        entry.bundle = code.image[pc];

        if (sop_e'(entry.bundle.sc[31:27]) == S_LOOP) begin
          s_loop_t     setup;
          int unsigned count;
          loop_rec_t   saved [$];

          setup = s_loop_t'(entry.bundle.sc);
          if (loops.size() == LOOP_LEVELS) begin
            entry.fault = FAULT_LOOP_DEPTH;
          end else if (int'(setup.end_pc) <= pc
                       || (loops.size() > 0 && int'(setup.end_pc) > loops[0].last)) begin
            entry.fault = FAULT_LOOP_NEST;
          end
          if (entry.fault != FAULT_NONE) begin
            expected.push_back(entry);
            terminal = 1'b1;
            return;
          end

          count = setup.count_sreg ? int'(code.sreg[setup.count[SREG_W-1:0]]) : int'(setup.count);
          entry.loop_count_wait = setup.count_sreg;

          // A setup that can skip carries the advances of the loops around its
          // end. With a register count they are applied only for a zero count.
          next_pc = pc + 1;
          if (setup.count_sreg || count == 0) begin
            saved = loops;
            evaluate(int'(setup.end_pc), entry.advance, branch, next_pc);
            if (count != 0) begin
              loops   = saved;
              next_pc = pc + 1;
            end
          end
          expected.push_back(entry);

          if (count != 0) begin
            loops.push_front('{pc + 1, int'(setup.end_pc), count, setup.ar_en, int'(setup.ar)});
          end
          pc = next_pc;
        end else begin
          evaluate(pc, entry.advance, branch, next_pc);
          entry.end_live = sop_e'(entry.bundle.sc[31:27]) == S_END && !branch;
          expected.push_back(entry);
          if (entry.end_live) begin
            terminal = 1'b1;
            return;
          end
          pc = next_pc;
        end
      end
    endfunction
  endclass

  // ===========================================================================
  // Reporting
  // ===========================================================================

  function automatic string entry_text(fetch_entry_t entry);
    return $sformatf(
      "pc %03h adv %0d:%0d %0d:%0d %0d:%0d end %0d wait %0d fault %0d sc %08h",
      entry.pc,
      entry.advance[0].valid,
      entry.advance[0].ar,
      entry.advance[1].valid,
      entry.advance[1].ar,
      entry.advance[2].valid,
      entry.advance[2].ar,
      entry.end_live,
      entry.loop_count_wait,
      entry.fault,
      entry.bundle.sc
    );
  endfunction

endpackage
