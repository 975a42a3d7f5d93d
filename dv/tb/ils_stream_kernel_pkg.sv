// =============================================================================
// ils_stream_kernel_pkg.sv : Software-pipelined streaming inversion kernel
// =============================================================================

package ils_stream_kernel_pkg;

  import ils_encoder_pkg::*;
  import ils_kernel_pkg::*;

  // ===========================================================================
  // Limits and targets
  // ===========================================================================

  localparam int unsigned STREAM_II_TARGET   = 35;
  localparam int unsigned STREAM_II_LIMIT    = 48;
  localparam int unsigned STREAM_COPIES_MAX  = 8;
  localparam int unsigned STREAM_VREGS       = 32;
  localparam int unsigned STREAM_ACCS        = 4;
  localparam int unsigned STREAM_PMEM_DEPTH  = 2048;
  localparam int unsigned STREAM_LOOP_MAX    = 1023;

  // Words of one matrix in its ring, 32-bit units
  localparam int unsigned STREAM_INPUT_STRIDE  = KERNEL_INPUT_WORDS32;
  localparam int unsigned STREAM_OUTPUT_STRIDE = KERNEL_OUTPUT_WORDS32;

  // Semaphores
  localparam int unsigned SEM_INPUT  = 0;
  localparam int unsigned SEM_OUTPUT = 1;

  // Address registers
  localparam int unsigned AREG_INPUT  = 0;
  localparam int unsigned AREG_OUTPUT = 1;
  localparam int unsigned AREG_SPILL  = 2;

  // Annealing
  localparam int unsigned ANNEAL_STEPS     = 150000;
  localparam int unsigned ANNEAL_ATTEMPTS  = 2;
  localparam int unsigned ANNEAL_SEED      = 32'h1F2E_3D4C;
  localparam int          WEIGHT_CONFLICT  = 400;
  localparam int          WEIGHT_OVERFLOW  = 100;
  localparam int          WEIGHT_LIFETIME  = 2;
  localparam int          WEIGHT_LENGTH    = 1;
  localparam real         ANNEAL_HEAT      = 100.0;
  localparam int unsigned LIVE_VREG_TARGET  = 31;
  localparam int unsigned LIVE_ACC_TARGET   = 4;
  localparam int unsigned ASSIGN_NODE_LIMIT = 5000;

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef enum int {
    STREAM_LOAD,
    STREAM_STORE,
    STREAM_CONVERT,
    STREAM_RECIPROCAL,
    STREAM_MUL,
    STREAM_MAC,
    STREAM_ADD
  } stream_kind_e;

  // Issue slots seen by the scheduler
  typedef enum int {
    UNIT_LS = 0,
    UNIT_C0 = 1,
    UNIT_C1 = 2
  } stream_unit_e;

  typedef enum int {
    PLACE_LS,
    PLACE_C1,
    PLACE_ANY
  } stream_place_e;

  typedef enum int {
    RING_INPUT  = 0,
    RING_OUTPUT = 1,
    RING_SPILL  = 2,
    RING_NONE   = 3
  } stream_ring_e;

  typedef enum int {
    CLASS_VREG,
    CLASS_ACC
  } stream_class_e;

  // Sources: a, c and the accumulator input of MAC. ADD takes its
  // accumulator as a and the base as c.
  typedef struct {
    stream_kind_e  kind;
    stream_place_e place;
    int            dst;
    int            src[3];
    bit [2:0]      modifiers;
    int unsigned   element;
    stream_ring_e  ring;
    int            offset;
    int            chain;
    int            after;
  } stream_op_t;

  typedef struct {
    string         name;
    stream_class_e value_class;
    int            producer;
  } stream_value_t;

  typedef struct {
    int total;
    int conflicts;
    int overflow;
    int lifetime;
    int length;
  } stream_cost_t;

  // ===========================================================================
  // Streaming kernel
  // ===========================================================================
  // Every lane starts one matrix each II cycles. Matrix m of a lane belongs
  // to lane row m, and the rows pass through three rings in the lane memory.
  //
  //   input ring   rows x 10 words, Q15 upper triangle as loaded by the host
  //   output ring  rows x 20 words, binary32 upper triangle stored by the core
  //   spill ring   depth x 14 words, long-lived values of matrices in flight
  //
  // Input row j and output row j sit in ring slot j mod rows. Semaphore 0
  // counts rows that the host has posted and semaphore 1 counts rows that the
  // core has finished. Both must be zero at START.
  //
  //   host   writes the inputs of row j into every lane, waits for BRESP and
  //          adds 1 to semaphore 0, only once it has drained row j - rows
  //   core   waits for 1 on semaphore 0 in the bundle of the first load of a
  //          row and posts 1 to semaphore 1 in the bundle of the last store
  //   host   on semaphore 1 reads output row j from every lane and subtracts
  //          1, which also frees input slot j because the core posts only
  //          after every load of the row
  //
  // Each post of the host therefore also hands the core the output slot of
  // the row, so the core waits on one semaphore only. SPOST takes effect
  // after the stores of its bundle, so the host never reads a partial row.

  class ils_stream_kernel;

    // =========================================================================
    // Configuration and results
    // =========================================================================

    int unsigned lanes;
    int unsigned dmem_words;
    int unsigned rows;             // lane rows, one matrix per lane each
    int unsigned ring_rows;        // slots of the input and output rings
    int unsigned spill_depth;      // matrices held by the spill ring
    int unsigned input_base;
    int unsigned output_base;
    int unsigned spill_base;
    int unsigned spill_stride;
    int unsigned start_pc;
    int unsigned anneal_steps;
    int unsigned anneal_seed;
    int unsigned ii_first;         // first interval tried, zero for the resource bound

    // Schedule
    int unsigned ii;
    int unsigned span;             // cycles from the first to the last bundle of a matrix
    int unsigned stages;
    int unsigned copies;           // body copies for modulo variable expansion
    int unsigned acc_copies;
    int unsigned live_vregs;       // most vector registers live in one cycle
    int unsigned wait_time;
    int unsigned post_time;

    // Program
    int unsigned prologue_length;  // setup and ramp-up bundles before the loop body
    int unsigned body_start;
    int unsigned body_length;
    int unsigned loop_count;
    int unsigned drain_length;
    int unsigned program_length;
    int unsigned compute_ops;      // per matrix
    int unsigned memory_ops;       // per matrix, loads, stores and spills
    string       failure;

    // =========================================================================
    // Operation graph
    // =========================================================================

    stream_op_t    ops[$];
    stream_value_t values[$];
    local int      chain_count;
    local int      pred_op[][$];
    local int      pred_latency[][$];
    local int      succ_op[][$];
    local int      succ_latency[][$];
    local int      value_users[][$];

    // Placement, one entry per operation
    int            op_time[$];
    stream_unit_e  op_unit[$];
    local int      best_time[$];
    local stream_unit_e best_unit[$];

    // Registers, per value and copy
    int            value_register[$][STREAM_COPIES_MAX];
    local int      best_register[$][STREAM_COPIES_MAX];
    local int      best_copies;
    local int      best_acc_copies;

    // Cost counts
    local stream_cost_t cost_now;
    local int      issue_use[3][STREAM_II_LIMIT];
    local int      land_use[STREAM_II_LIMIT];
    local int      live_vreg[STREAM_II_LIMIT];
    local int      live_acc[2][STREAM_II_LIMIT];

    local int unsigned random_state;

    function new(int unsigned lanes, int unsigned dmem_words, int unsigned matrices = 1024);
      this.lanes        = lanes;
      this.dmem_words   = dmem_words;
      this.rows         = (matrices + lanes - 1) / lanes;
      this.start_pc     = 0;
      this.anneal_steps = ANNEAL_STEPS;
      this.anneal_seed  = ANNEAL_SEED;
      this.ii_first     = 0;
      this.failure      = "";
    endfunction

    // =========================================================================
    // Ring addresses, 32-bit units from the start of the lane memory
    // =========================================================================

    function int unsigned input_address(int unsigned row);
      return input_base + (row % ring_rows) * STREAM_INPUT_STRIDE;
    endfunction

    function int unsigned output_address(int unsigned row);
      return output_base + (row % ring_rows) * STREAM_OUTPUT_STRIDE;
    endfunction

    function int unsigned output_end();
      return output_base + ring_rows * STREAM_OUTPUT_STRIDE;
    endfunction

    function int unsigned spill_end();
      return spill_base + spill_depth * spill_stride;
    endfunction

    // =========================================================================
    // Program
    // =========================================================================

    // Empty on failure, with the reason in failure
    function kernel_program_t build_program();
      kernel_program_t bundles;

      build_graph();
      if (!find_schedule()) return bundles;
      place_semaphores();
      if (!plan_layout()) return bundles;
      bundles = emit_program();
      return bundles;
    endfunction

    // =========================================================================
    // Operations of one matrix
    // =========================================================================
    // The compute operations and their operand order follow the non-streaming
    // kernel exactly, so that the results agree bit for bit. Inputs that are
    // converted late are loaded a second time from the input ring rather than
    // held in registers, and the inverse of the top-left block and X are
    // spilled between their early and late uses.

    local function void build_graph();
      int w0, w1, w2, w2_late, w3, w3_late, w4;
      int m00, m01, m02, m03, m11, m12, m13, m22, m23, m33;
      int det, rdet, ai11, ai12, ai22, x11, x12, x21, x22;
      int s11, s12, s22, dets, rdets, si11, si12, si22;
      int tr11, tr12, tr21, tr22, tl11, tl12, tl22;
      int ai11_late, ai12_late, ai22_late, x11_late, x12_late, x21_late, x22_late;
      int spill_slot = 0;

      ops.delete();
      values.delete();
      chain_count = 0;

      // Loads and conversions
      w0       = load("w0", 0);
      w2       = load("w2", 4);
      m00      = convert("m00", w0, 0);
      m01      = convert("m01", w0, 1);
      m11      = convert("m11", w2, 0);
      w1       = load("w1", 2);
      w2_late  = load("w2_late", 4);
      w3       = load("w3", 6);
      w3_late  = load("w3_late", 6);
      w4       = load("w4", 8);
      m02      = convert("m02", w1, 0);
      m12      = convert("m12", w2_late, 1);
      m03      = convert("m03", w1, 1);
      m13      = convert("m13", w3, 0);
      m22      = convert("m22", w3_late, 1);
      m23      = convert("m23", w4, 0);
      m33      = convert("m33", w4, 1);

      // Inverse of A by adjugate
      det  = sum2("det", m00, m11, MOD_NONE, m01, m01, MOD_NEG | MOD_CONJ_A);
      rdet = reciprocal("rdet", det);
      ai11 = multiply("ai11", m11, rdet, MOD_NONE);
      ai12 = multiply("ai12", m01, rdet, MOD_NEG);
      ai22 = multiply("ai22", m00, rdet, MOD_NONE);

      // X = A^-1 B
      x11 = sum2("x11", ai11, m02, MOD_NONE, ai12, m12, MOD_NONE);
      x12 = sum2("x12", ai11, m03, MOD_NONE, ai12, m13, MOD_NONE);
      x21 = sum2("x21", ai12, m02, MOD_CONJ_A, ai22, m12, MOD_NONE);
      x22 = sum2("x22", ai12, m03, MOD_CONJ_A, ai22, m13, MOD_NONE);

      // S = D - B^H X and its inverse
      s11   = difference2("s11", m22, m02, x11, MOD_CONJ_A, m12, x21, MOD_CONJ_A);
      s12   = difference2("s12", m23, m02, x12, MOD_CONJ_A, m12, x22, MOD_CONJ_A);
      s22   = difference2("s22", m33, m03, x12, MOD_CONJ_A, m13, x22, MOD_CONJ_A);
      dets  = sum2("dets", s11, s22, MOD_NONE, s12, s12, MOD_NEG | MOD_CONJ_A);
      rdets = reciprocal("rdets", dets);
      si11  = multiply("si11", s22, rdets, MOD_NONE);
      si12  = multiply("si12", s12, rdets, MOD_NEG);
      si22  = multiply("si22", s11, rdets, MOD_NONE);
      store(si11, ils_kernel::E22);
      store(si12, ils_kernel::E23);
      store(si22, ils_kernel::E33);

      // Spills across the second reciprocal
      x11_late  = spill(x11, spill_slot);
      x12_late  = spill(x12, spill_slot);
      x21_late  = spill(x21, spill_slot);
      x22_late  = spill(x22, spill_slot);
      ai11_late = spill(ai11, spill_slot);
      ai12_late = spill(ai12, spill_slot);
      ai22_late = spill(ai22, spill_slot);
      spill_stride = 2 * spill_slot;

      // Top right, -X S^-1
      tr11 = sum2("tr11", x11_late, si11, MOD_NEG, x12_late, si12, MOD_NEG | MOD_CONJ_C);
      tr12 = sum2("tr12", x11_late, si12, MOD_NEG, x12_late, si22, MOD_NEG);
      tr21 = sum2("tr21", x21_late, si11, MOD_NEG, x22_late, si12, MOD_NEG | MOD_CONJ_C);
      tr22 = sum2("tr22", x21_late, si12, MOD_NEG, x22_late, si22, MOD_NEG);
      store(tr11, ils_kernel::E02);
      store(tr12, ils_kernel::E03);
      store(tr21, ils_kernel::E12);
      store(tr22, ils_kernel::E13);

      // Top left, A^-1 - (top right) X^H
      tl11 = difference2("tl11", ai11_late, tr11, x11_late, MOD_CONJ_C, tr12, x12_late, MOD_CONJ_C);
      tl12 = difference2("tl12", ai12_late, tr11, x21_late, MOD_CONJ_C, tr12, x22_late, MOD_CONJ_C);
      tl22 = difference2("tl22", ai22_late, tr21, x21_late, MOD_CONJ_C, tr22, x22_late, MOD_CONJ_C);
      store(tl11, ils_kernel::E00);
      store(tl12, ils_kernel::E01);
      store(tl22, ils_kernel::E11);

      link_graph();
    endfunction

    // =========================================================================
    // Operation builders
    // =========================================================================

    local function int new_value(string name, stream_class_e value_class);
      stream_value_t value;
      value.name        = name;
      value.value_class = value_class;
      value.producer    = ops.size();
      values.push_back(value);
      return values.size() - 1;
    endfunction

    local function void add_op(stream_kind_e kind, stream_place_e place, int dst, int a, int c, int acc,
                               bit [2:0] modifiers, int unsigned element, stream_ring_e ring, int offset,
                               int chain, int after);
      stream_op_t op;
      op.kind      = kind;
      op.place     = place;
      op.dst       = dst;
      op.src[0]    = a;
      op.src[1]    = c;
      op.src[2]    = acc;
      op.modifiers = modifiers;
      op.element   = element;
      op.ring      = ring;
      op.offset    = offset;
      op.chain     = chain;
      op.after     = after;
      ops.push_back(op);
    endfunction

    local function int load(string name, int offset);
      int value = new_value(name, CLASS_VREG);
      add_op(STREAM_LOAD, PLACE_LS, value, -1, -1, -1, MOD_NONE, 0, RING_INPUT, offset, -1, -1);
      return value;
    endfunction

    local function void store(int value, int unsigned entry);
      add_op(STREAM_STORE, PLACE_LS, -1, value, -1, -1, MOD_NONE, 0, RING_OUTPUT, int'(2 * entry), -1, -1);
    endfunction

    // Returns the reloaded value for the late uses
    local function int spill(int value, inout int slot);
      int store_op = ops.size();
      int reloaded;
      add_op(STREAM_STORE, PLACE_LS, -1, value, -1, -1, MOD_NONE, 0, RING_SPILL, 2 * slot, -1, -1);
      reloaded = new_value({values[value].name, "_late"}, CLASS_VREG);
      add_op(STREAM_LOAD, PLACE_LS, reloaded, -1, -1, -1, MOD_NONE, 0, RING_SPILL, 2 * slot, -1, store_op);
      slot++;
      return reloaded;
    endfunction

    local function int convert(string name, int source, int unsigned element);
      int value = new_value(name, CLASS_VREG);
      add_op(STREAM_CONVERT, PLACE_C1, value, source, -1, -1, MOD_NONE, element, RING_NONE, 0, -1, -1);
      return value;
    endfunction

    local function int reciprocal(string name, int source);
      int value = new_value(name, CLASS_VREG);
      add_op(STREAM_RECIPROCAL, PLACE_C1, value, source, -1, -1, MOD_NONE, 0, RING_NONE, 0, -1, -1);
      return value;
    endfunction

    local function int multiply(string name, int a, int c, bit [2:0] modifiers);
      int value = new_value(name, CLASS_VREG);
      add_op(STREAM_MUL, PLACE_ANY, value, a, c, -1, modifiers, 0, RING_NONE, 0, -1, -1);
      return value;
    endfunction

    // a1 x c1 + a2 x c2 through an accumulator
    local function int sum2(string name, int a1, int c1, bit [2:0] modifiers1, int a2, int c2,
                            bit [2:0] modifiers2);
      int partial = new_value({name, "_acc"}, CLASS_ACC);
      int value;
      add_op(STREAM_MUL, PLACE_ANY, partial, a1, c1, -1, modifiers1, 0, RING_NONE, 0, chain_count, -1);
      value = new_value(name, CLASS_VREG);
      add_op(STREAM_MAC, PLACE_ANY, value, a2, c2, partial, modifiers2, 0, RING_NONE, 0, chain_count, -1);
      chain_count++;
      return value;
    endfunction

    // base - (a1 x c1 + a2 x c2), the products negated into the accumulator
    local function int difference2(string name, int base, int a1, int c1, bit [2:0] modifiers1, int a2, int c2,
                                   bit [2:0] modifiers2);
      int first = new_value({name, "_acc"}, CLASS_ACC);
      int second;
      int value;
      add_op(STREAM_MUL, PLACE_ANY, first, a1, c1, -1, modifiers1 | MOD_NEG, 0, RING_NONE, 0, chain_count, -1);
      second = new_value({name, "_sum"}, CLASS_ACC);
      add_op(STREAM_MAC, PLACE_ANY, second, a2, c2, first, modifiers2 | MOD_NEG, 0, RING_NONE, 0, chain_count, -1);
      value = new_value(name, CLASS_VREG);
      add_op(STREAM_ADD, PLACE_ANY, value, second, base, -1, MOD_NONE, 0, RING_NONE, 0, chain_count, -1);
      chain_count++;
      return value;
    endfunction

    // =========================================================================
    // Dependence edges
    // =========================================================================

    function int unsigned latency(stream_kind_e kind);
      case (kind)
        STREAM_LOAD, STREAM_STORE:           return 4;
        STREAM_CONVERT, STREAM_RECIPROCAL:   return 10;
        default:                             return 8;
      endcase
    endfunction

    local function void add_edge(int from, int to, int edge_latency);
      pred_op[to].push_back(from);
      pred_latency[to].push_back(edge_latency);
      succ_op[from].push_back(to);
      succ_latency[from].push_back(edge_latency);
    endfunction

    // A reload issues at least one bundle after its spill store, which is
    // enough because the store reaches its sub-bank before the load reads.
    local function void link_graph();
      pred_op      = new[ops.size()];
      pred_latency = new[ops.size()];
      succ_op      = new[ops.size()];
      succ_latency = new[ops.size()];
      value_users  = new[values.size()];

      compute_ops = 0;
      memory_ops  = 0;
      foreach (ops[i]) begin
        if (ops[i].place == PLACE_LS) memory_ops++;
        else compute_ops++;
        foreach (ops[i].src[k]) begin
          int value = ops[i].src[k];
          if (value < 0) continue;
          value_users[value].push_back(i);
          add_edge(values[value].producer, i, int'(latency(ops[values[value].producer].kind)));
        end
        if (ops[i].after >= 0) add_edge(ops[i].after, i, 1);
      end
    endfunction

    // =========================================================================
    // Modulo scheduling
    // =========================================================================
    // Simulated annealing over issue times and compute slots at a fixed
    // initiation interval. Slot conflicts, the slot 1 result path and live
    // registers above the targets are penalties, so the search can pass
    // through illegal placements. Each conflict-free placement within the
    // targets that beats the previous such placement is offered to the
    // register assignment, and the last one that gets registers is kept.
    // Intervals are tried from the resource bound upward, each with a few
    // seeds. The seeds are fixed, so every run builds the same program.

    local function bit find_schedule();
      int unsigned lower = (compute_ops + 1) / 2;
      if (memory_ops > lower) lower = memory_ops;
      if (ii_first > lower) lower = ii_first;
      for (int unsigned interval = lower; interval <= STREAM_II_LIMIT; interval++) begin
        for (int attempt = 0; attempt < ANNEAL_ATTEMPTS; attempt++) begin
          if (anneal(interval, attempt)) begin
            ii = interval;
            return 1'b1;
          end
        end
      end
      failure = $sformatf("no schedule up to an interval of %0d", STREAM_II_LIMIT);
      return 1'b0;
    endfunction

    local function int unsigned random_next();
      random_state ^= random_state << 13;
      random_state ^= random_state >> 17;
      random_state ^= random_state << 5;
      return random_state;
    endfunction

    local function int random_range(int low, int high);
      return low + int'(random_next() % 32'(high - low + 1));
    endfunction

    local function real random_unit();
      return real'(random_next() >> 8) / 16777216.0;
    endfunction

    local function int wrap(int cycle, int interval);
      int m = cycle % interval;
      return (m < 0) ? m + interval : m;
    endfunction

    function int last_use(int value);
      int last = op_time[values[value].producer];
      foreach (value_users[value][k]) if (op_time[value_users[value][k]] > last) last = op_time[value_users[value][k]];
      return last;
    endfunction

    // Dependence window of one operation. An open side spans one interval.
    local function void window(int i, int interval, output int low, output int high);
      bit has_low  = 1'b0;
      bit has_high = 1'b0;
      low  = 0;
      high = 0;
      foreach (pred_op[i][k]) begin
        int bound = op_time[pred_op[i][k]] + pred_latency[i][k];
        if (!has_low || bound > low) low = bound;
        has_low = 1'b1;
      end
      foreach (succ_op[i][k]) begin
        int bound = op_time[succ_op[i][k]] - succ_latency[i][k];
        if (!has_high || bound < high) high = bound;
        has_high = 1'b1;
      end
      if (!has_low) low = high - interval + 1;
      if (!has_high) high = low + interval - 1;
    endfunction

    // Counts behind the cost are kept up to date move by move. A move takes
    // out the contributions of the operations and values it touches, changes
    // them and puts them back, and a rejected move is undone the same way.

    // Change of the excess over target when a count moves by delta
    local function int excess_change(int counter, int target, int delta);
      if (delta > 0 && counter >= target) return 1;
      if (delta < 0 && counter > target) return -1;
      return 0;
    endfunction

    local function void count_op(int i, int interval, int delta);
      int unit     = int'(op_unit[i]);
      int position = wrap(op_time[i], interval);
      cost_now.conflicts += excess_change(issue_use[unit][position], 1, delta);
      issue_use[unit][position] += delta;
      if (op_unit[i] == UNIT_C1) begin
        position = wrap(op_time[i] + int'(latency(ops[i].kind)) + 2, interval);
        cost_now.conflicts += excess_change(land_use[position], 1, delta);
        land_use[position] += delta;
      end
    endfunction

    local function void count_value(int v, int interval, int delta);
      int start  = op_time[values[v].producer];
      int finish = last_use(v);
      int side   = (op_unit[values[v].producer] == UNIT_C1) ? 1 : 0;
      cost_now.lifetime += delta * (finish - start);
      for (int t = start; t < finish; t++) begin
        int position = wrap(t, interval);
        if (values[v].value_class == CLASS_VREG) begin
          cost_now.overflow += excess_change(live_vreg[position], LIVE_VREG_TARGET, delta);
          live_vreg[position] += delta;
        end else begin
          cost_now.overflow += excess_change(live_acc[side][position], LIVE_ACC_TARGET, delta);
          live_acc[side][position] += delta;
        end
      end
    endfunction

    local function void count_all(int interval, int delta);
      foreach (ops[i]) count_op(i, interval, delta);
      foreach (values[v]) count_value(v, interval, delta);
    endfunction

    local function void count_moved(const ref int moved_ops[$], const ref int moved_values[$], input int interval,
                                    input int delta);
      foreach (moved_ops[k]) count_op(moved_ops[k], interval, delta);
      foreach (moved_values[k]) count_value(moved_values[k], interval, delta);
    endfunction

    local function void total_cost();
      int first = op_time[0];
      int last  = op_time[0];
      foreach (op_time[i]) begin
        if (op_time[i] < first) first = op_time[i];
        if (op_time[i] > last) last = op_time[i];
      end
      cost_now.length = last - first;
      cost_now.total  = WEIGHT_CONFLICT * cost_now.conflicts + WEIGHT_OVERFLOW * cost_now.overflow +
                        WEIGHT_LIFETIME * cost_now.lifetime + WEIGHT_LENGTH * cost_now.length;
    endfunction

    // Moves operation i, whose own counts are out, to a random free slot
    // position of its window
    local function bit pick_free(int i, int interval, int low, int high);
      int           times[$];
      stream_unit_e units[$];
      int           choice;
      for (int t = low; t <= high && t < low + 2 * interval; t++) begin
        for (int u = UNIT_LS; u <= UNIT_C1; u++) begin
          stream_unit_e unit = stream_unit_e'(u);
          if (ops[i].place == PLACE_LS && unit != UNIT_LS) continue;
          if (ops[i].place != PLACE_LS && unit == UNIT_LS) continue;
          if ((ops[i].place == PLACE_C1 || ops[i].chain >= 0) && unit != op_unit[i]) continue;
          if (issue_use[u][wrap(t, interval)] != 0) continue;
          if (unit == UNIT_C1 && land_use[wrap(t + int'(latency(ops[i].kind)) + 2, interval)] != 0) continue;
          times.push_back(t);
          units.push_back(unit);
        end
      end
      if (times.size() == 0) return 1'b0;
      choice     = random_range(0, times.size() - 1);
      op_time[i] = times[choice];
      op_unit[i] = units[choice];
      return 1'b1;
    endfunction

    local function void add_value(ref int moved_values[$], input int v);
      foreach (moved_values[k]) if (moved_values[k] == v) return;
      moved_values.push_back(v);
    endfunction

    // As soon as possible, every chain in compute slot 0
    local function void initial_placement();
      op_time = {};
      op_unit = {};
      foreach (ops[i]) begin
        int t = 0;
        foreach (pred_op[i][k]) if (op_time[pred_op[i][k]] + pred_latency[i][k] > t)
          t = op_time[pred_op[i][k]] + pred_latency[i][k];
        op_time.push_back(t);
        case (ops[i].place)
          PLACE_LS: op_unit.push_back(UNIT_LS);
          PLACE_C1: op_unit.push_back(UNIT_C1);
          default:  op_unit.push_back(UNIT_C0);
        endcase
      end
    endfunction

    local function bit anneal(int interval, int attempt);
      int best_total = -1;
      int record     = -1;

      random_state = anneal_seed ^ (32'(interval) * 32'h9E37_79B9) ^ (32'(attempt) * 32'h85EB_CA6B);
      initial_placement();
      for (int m = 0; m < interval; m++) begin
        foreach (issue_use[unit]) issue_use[unit][m] = 0;
        land_use[m]    = 0;
        live_vreg[m]   = 0;
        live_acc[0][m] = 0;
        live_acc[1][m] = 0;
      end
      cost_now = '{default: 0};
      count_all(interval, 1);
      total_cost();

      for (int step = 0; step < int'(anneal_steps); step++) begin
        real          heat = ANNEAL_HEAT * (1.0 - real'(step) / anneal_steps) ** 2 + 0.05;
        int           i    = random_range(0, ops.size() - 1);
        int           before_total = cost_now.total;
        int           moved_ops[$];
        int           moved_values[$];
        int           saved_time[$];
        stream_unit_e saved_unit[$];
        int           low;
        int           high;
        bit           retime = random_unit() < 0.8 || ops[i].chain < 0;

        // Operations and values the move touches
        if (retime) begin
          window(i, interval, low, high);
          if (high < low) continue;
          moved_ops.push_back(i);
        end else begin
          foreach (ops[j]) if (ops[j].chain == ops[i].chain) moved_ops.push_back(j);
        end
        foreach (moved_ops[k]) begin
          int j = moved_ops[k];
          if (ops[j].dst >= 0) add_value(moved_values, ops[j].dst);
          if (retime) foreach (ops[j].src[s]) if (ops[j].src[s] >= 0) add_value(moved_values, ops[j].src[s]);
          saved_time.push_back(op_time[j]);
          saved_unit.push_back(op_unit[j]);
        end

        count_moved(moved_ops, moved_values, interval, -1);
        if (retime) begin
          if (random_unit() >= 0.5 || !pick_free(i, interval, low, high)) begin
            op_time[i] = random_range(low, high);
            if (ops[i].place == PLACE_ANY && ops[i].chain < 0) op_unit[i] = (random_next() % 2 == 1) ? UNIT_C1 : UNIT_C0;
          end
        end else begin
          foreach (moved_ops[k]) op_unit[moved_ops[k]] = (op_unit[moved_ops[k]] == UNIT_C0) ? UNIT_C1 : UNIT_C0;
        end
        count_moved(moved_ops, moved_values, interval, 1);
        total_cost();

        if (cost_now.total > before_total &&
            random_unit() >= $exp(real'(before_total - cost_now.total) / heat)) begin
          count_moved(moved_ops, moved_values, interval, -1);
          foreach (moved_ops[k]) begin
            op_time[moved_ops[k]] = saved_time[k];
            op_unit[moved_ops[k]] = saved_unit[k];
          end
          count_moved(moved_ops, moved_values, interval, 1);
          total_cost();
          continue;
        end

        if (cost_now.conflicts != 0 || cost_now.overflow != 0 || (record >= 0 && cost_now.total >= record)) continue;
        record = cost_now.total;
        if (assign_registers(interval)) begin
          best_total      = cost_now.total;
          best_time       = op_time;
          best_unit       = op_unit;
          best_register   = value_register;
          best_copies     = int'(copies);
          best_acc_copies = int'(acc_copies);
        end
      end

      if (best_total < 0) return 1'b0;
      op_time        = best_time;
      op_unit        = best_unit;
      value_register = best_register;
      copies         = best_copies;
      acc_copies     = best_acc_copies;
      normalize();
      return 1'b1;
    endfunction

    // Times from zero
    local function void normalize();
      int first = op_time[0];
      int last  = op_time[0];
      foreach (op_time[i]) if (op_time[i] < first) first = op_time[i];
      foreach (op_time[i]) op_time[i] -= first;
      foreach (op_time[i]) if (op_time[i] > last) last = op_time[i];
      span = last + 1;
    endfunction

    // =========================================================================
    // Register assignment
    // =========================================================================
    // Modulo variable expansion: copy j of a value serves the matrices m with
    // m mod copies = j, so its lifetime is an arc on a circle of copies x II
    // cycles. A value occupies its register from the issue of its producer to
    // the issue of its last reader, and the next value may be written by the
    // reader's own bundle, because a bundle reads before it writes. Vector
    // registers are placed greedily after cutting the circle at a quiet
    // cycle, and the few accumulator arcs by an exhaustive search, because
    // at four per slot the greedy placement often needs a fifth.

    local function bit assign_registers(int interval);
      int longest = 0;
      int fewest;

      value_register = {};
      foreach (values[v]) begin
        int life = last_use(v) - op_time[values[v].producer];
        value_register.push_back('{default: -1});
        if (values[v].value_class == CLASS_VREG && life > longest) longest = life;
      end
      fewest = (longest + interval - 1) / interval;
      if (fewest < 1) fewest = 1;

      // More copies than the lifetimes need give the arcs other phases
      for (int vreg_copies = fewest; vreg_copies <= fewest + 2 && vreg_copies <= STREAM_COPIES_MAX; vreg_copies++) begin
        if (!assign_class(interval, vreg_copies, CLASS_VREG, UNIT_LS, STREAM_VREGS)) continue;
        acc_copies = 1;
        if (!assign_class(interval, 1, CLASS_ACC, UNIT_C0, STREAM_ACCS) ||
            !assign_class(interval, 1, CLASS_ACC, UNIT_C1, STREAM_ACCS)) begin
          acc_copies = vreg_copies;
          if (!assign_class(interval, vreg_copies, CLASS_ACC, UNIT_C0, STREAM_ACCS) ||
              !assign_class(interval, vreg_copies, CLASS_ACC, UNIT_C1, STREAM_ACCS)) continue;
        end
        copies = vreg_copies;
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // The unit selects the accumulator side and is ignored for vector registers
    local function bit assign_class(int interval, int arc_copies, stream_class_e value_class,
                                    stream_unit_e unit, int registers);
      int length = arc_copies * interval;
      int arc_start[$];
      int arc_life[$];
      int arc_value[$];
      int arc_copy[$];
      int live[$];
      int cuts[$];
      int quiet = 0;

      foreach (values[v]) begin
        int start = op_time[values[v].producer];
        int life  = last_use(v) - start;
        if (values[v].value_class != value_class) continue;
        if (value_class == CLASS_ACC && op_unit[values[v].producer] != unit) continue;
        if (life > length) return 1'b0;
        for (int j = 0; j < arc_copies; j++) begin
          arc_start.push_back(start + j * interval);
          arc_life.push_back(life);
          arc_value.push_back(v);
          arc_copy.push_back(j);
        end
      end

      if (value_class == CLASS_ACC) return assign_exact(length, registers, arc_start, arc_life, arc_value, arc_copy);

      // Cut the circle at one of its quietest cycles
      for (int t = 0; t < length; t++) live.push_back(0);
      foreach (arc_start[a]) for (int t = 0; t < arc_life[a]; t++) live[wrap(arc_start[a] + t, length)]++;
      foreach (live[t]) if (live[t] < live[quiet]) quiet = t;
      foreach (live[t]) if (live[t] == live[quiet] && cuts.size() < 4) cuts.push_back(t);
      foreach (cuts[k]) if (assign_cut(length, cuts[k], registers, arc_start, arc_life, arc_value, arc_copy)) return 1'b1;
      return 1'b0;
    endfunction

    // Depth-first search with a node budget, for the few accumulator arcs
    local function bit assign_exact(int length, int registers, const ref int arc_start[$], const ref int arc_life[$],
                                    const ref int arc_value[$], const ref int arc_copy[$]);
      int order[$];
      int colour[$];
      int depth = 0;
      int nodes = 0;

      foreach (arc_start[a]) begin
        int position = order.size();
        int start    = wrap(arc_start[a], length);
        while (position > 0 && wrap(arc_start[order[position-1]], length) > start) position--;
        order.insert(position, a);
        colour.push_back(-1);
      end
      while (depth >= 0 && depth < order.size()) begin
        int a     = order[depth];
        bit clash = 1'b1;
        if (++nodes > ASSIGN_NODE_LIMIT) return 1'b0;
        while (clash && colour[depth] < registers - 1) begin
          colour[depth]++;
          clash = 1'b0;
          for (int k = 0; k < depth; k++) begin
            int b      = order[k];
            int ahead  = wrap(arc_start[a] - arc_start[b], length);
            int behind = wrap(arc_start[b] - arc_start[a], length);
            if (colour[k] == colour[depth] && (ahead < arc_life[b] || behind < arc_life[a])) clash = 1'b1;
          end
        end
        if (clash) begin
          colour[depth] = -1;
          depth--;
        end else begin
          depth++;
        end
      end
      if (depth < 0) return 1'b0;
      foreach (order[k]) value_register[arc_value[order[k]]][arc_copy[order[k]]] = colour[k];
      return 1'b1;
    endfunction

    local function bit assign_cut(int length, int cut, int registers, const ref int arc_start[$],
                                  const ref int arc_life[$], const ref int arc_value[$], const ref int arc_copy[$]);
      int start[$];
      int order[$];
      int free_from[$];
      int limit[$];
      int crossing = 0;

      foreach (arc_start[a]) start.push_back(wrap(arc_start[a] - cut, length));
      for (int r = 0; r < registers; r++) begin
        free_from.push_back(0);
        limit.push_back(length);
      end

      // Arcs across the cut, then the rest by start
      foreach (start[a]) begin
        if (start[a] + arc_life[a] <= length) begin
          int position = order.size();
          while (position > 0 && start[order[position-1]] > start[a]) position--;
          order.insert(position, a);
          continue;
        end
        if (crossing == registers) return 1'b0;
        free_from[crossing] = start[a] + arc_life[a] - length;
        limit[crossing]     = start[a];
        value_register[arc_value[a]][arc_copy[a]] = crossing;
        crossing++;
      end
      foreach (order[k]) begin
        int a      = order[k];
        int finish = start[a] + arc_life[a];
        int chosen = -1;
        for (int r = 0; r < registers; r++) begin
          if (free_from[r] > start[a] || finish > limit[r]) continue;
          if (chosen < 0 || limit[r] < limit[chosen] || (limit[r] == limit[chosen] && free_from[r] > free_from[chosen]))
            chosen = r;
        end
        if (chosen < 0) return 1'b0;
        free_from[chosen] = finish;
        value_register[arc_value[a]][arc_copy[a]] = chosen;
      end
      return 1'b1;
    endfunction

    // =========================================================================
    // Semaphores and layout
    // =========================================================================

    // The wait goes with the first input load and the post with the last
    // output store, one bundle later if both fall on one slot position.
    local function void place_semaphores();
      bit seen_load  = 1'b0;
      bit seen_store = 1'b0;
      foreach (ops[i]) begin
        if (ops[i].ring == RING_INPUT && (!seen_load || op_time[i] < int'(wait_time))) begin
          wait_time = op_time[i];
          seen_load = 1'b1;
        end
        if (ops[i].ring == RING_OUTPUT && (!seen_store || op_time[i] > int'(post_time))) begin
          post_time  = op_time[i];
          seen_store = 1'b1;
        end
      end
      if (post_time % ii == wait_time % ii) post_time++;
      if (post_time + 1 > span) span = post_time + 1;
      stages = (span + ii - 1) / ii;

      live_vregs = 0;
      for (int m = 0; m < int'(ii); m++) begin
        int live = 0;
        foreach (values[v]) begin
          if (values[v].value_class != CLASS_VREG) continue;
          for (int t = op_time[values[v].producer]; t < last_use(v); t++) if (t % ii == m) live++;
        end
        if (live > int'(live_vregs)) live_vregs = live;
      end
    endfunction

    // Spill ring first, the input and output rings share what is left
    local function bit plan_layout();
      int unsigned longest = 0;
      int unsigned words   = dmem_words * 2;

      foreach (ops[i]) begin
        if (ops[i].ring == RING_SPILL && ops[i].kind == STREAM_LOAD) begin
          int unsigned held = op_time[i] - op_time[ops[i].after];
          if (held > longest) longest = held;
        end
      end
      spill_depth = longest / ii + 1;
      if (spill_depth < stages + 1) spill_depth = stages + 1;

      if (spill_depth * spill_stride >= words) begin
        failure = "spill ring does not fit the lane memory";
        return 1'b0;
      end
      ring_rows   = (words - spill_depth * spill_stride) / (STREAM_INPUT_STRIDE + STREAM_OUTPUT_STRIDE);
      input_base  = 0;
      output_base = input_base + ring_rows * STREAM_INPUT_STRIDE;
      spill_base  = output_base + ring_rows * STREAM_OUTPUT_STRIDE;
      if (ring_rows < stages + 1) begin
        failure = $sformatf("%0d ring rows cannot cover %0d stages", ring_rows, stages);
        return 1'b0;
      end
      return 1'b1;
    endfunction

    // =========================================================================
    // Code generation
    // =========================================================================
    // The program is first laid out flat, matrix m issuing operation o in
    // cycle m x II + time(o), with addresses taken from a simulated pointer.
    // Bundles in the steady state repeat every copies x II cycles, and that
    // repetition is checked before it is folded into the loop.

    local function int unsigned ring_stride(stream_ring_e ring);
      case (ring)
        RING_INPUT:  return STREAM_INPUT_STRIDE;
        RING_OUTPUT: return STREAM_OUTPUT_STRIDE;
        default:     return spill_stride;
      endcase
    endfunction

    local function int unsigned ring_base(stream_ring_e ring);
      case (ring)
        RING_INPUT:  return input_base;
        RING_OUTPUT: return output_base;
        default:     return spill_base;
      endcase
    endfunction

    local function int unsigned ring_length(stream_ring_e ring);
      case (ring)
        RING_INPUT:  return ring_rows * STREAM_INPUT_STRIDE;
        RING_OUTPUT: return ring_rows * STREAM_OUTPUT_STRIDE;
        default:     return spill_depth * spill_stride;
      endcase
    endfunction

    local function int unsigned ring_register(stream_ring_e ring);
      case (ring)
        RING_INPUT:  return AREG_INPUT;
        RING_OUTPUT: return AREG_OUTPUT;
        default:     return AREG_SPILL;
      endcase
    endfunction

    local function int register_of(int value, int unsigned matrix);
      int unsigned value_copies = (values[value].value_class == CLASS_ACC) ? acc_copies : copies;
      return value_register[value][matrix%value_copies];
    endfunction

    local function bit [31:0] encode_compute(int i, int unsigned matrix);
      stream_op_t op = ops[i];
      bit dacc = values[op.dst].value_class == CLASS_ACC;
      int dst  = register_of(op.dst, matrix);
      case (op.kind)
        STREAM_CONVERT:
          return enc_cop(ENC_C_Q2F32, 0, 0, dst, 0, register_of(op.src[0], matrix), 0, 0, 0, 0, 0, 0, op.element);
        STREAM_RECIPROCAL:
          return enc_cop(ENC_C_RCP, 0, 0, dst, 0, register_of(op.src[0], matrix), 0, 0, 0, 0, 0, 0, 0);
        STREAM_MUL:
          return enc_cop(ENC_C_MUL, 0, dacc, dst, 0, register_of(op.src[0], matrix), register_of(op.src[1], matrix),
                         0, 0, op.modifiers[2], op.modifiers[1], op.modifiers[0], 0);
        STREAM_MAC:
          return enc_cop(ENC_C_MAC, 0, dacc, dst, 0, register_of(op.src[0], matrix), register_of(op.src[1], matrix),
                         1, register_of(op.src[2], matrix), op.modifiers[2], op.modifiers[1], op.modifiers[0], 0);
        default:
          return enc_cop(ENC_C_ADD, 0, 0, dst, 1, register_of(op.src[0], matrix), register_of(op.src[1], matrix),
                         0, 0, 0, 0, 0, 0);
      endcase
    endfunction

    local function kernel_program_t emit_program();
      kernel_program_t flat;
      kernel_program_t bundles;
      int              increment_op[3];
      int              pointer[3];
      int unsigned     total = (rows - 1) * ii + span;
      int unsigned     window_start;
      int unsigned     window_end;
      int unsigned     period = copies * ii;
      int unsigned     body_first;
      bit              loop_alone = 1'b0;
      int unsigned     setup_pc;

      // The first access of each ring in a matrix advances its pointer
      foreach (increment_op[r]) increment_op[r] = -1;
      foreach (ops[i]) begin
        int r = int'(ops[i].ring);
        if (ops[i].ring == RING_NONE) continue;
        if (increment_op[r] < 0 || op_time[i] < op_time[increment_op[r]]) increment_op[r] = i;
      end
      foreach (pointer[r]) pointer[r] = ops[increment_op[r]].offset;

      // Flat bundles
      for (int unsigned cycle = 0; cycle < total; cycle++) begin
        bit [127:0] bundle = '0;
        foreach (ops[i]) begin
          int unsigned matrix;
          if (cycle < op_time[i] || (cycle - op_time[i]) % ii != 0) continue;
          matrix = (cycle - op_time[i]) / ii;
          if (matrix >= rows) continue;
          if (ops[i].place == PLACE_LS) begin
            int r       = int'(ops[i].ring);
            int address = int'(matrix * ring_stride(ops[i].ring)) + ops[i].offset;
            int vreg    = (ops[i].kind == STREAM_LOAD) ? register_of(ops[i].dst, matrix)
                                                       : register_of(ops[i].src[0], matrix);
            int mode    = ENC_MODE_OFFSET;
            int imm     = address - pointer[r];
            if (i == increment_op[r]) begin
              if (imm != 0) failure = $sformatf("pointer of ring %0d off by %0d", r, imm);
              mode = ENC_MODE_POST;
              imm  = int'(ring_stride(ops[i].ring));
              pointer[r] += imm;
            end else if (imm >= int'(ring_length(ops[i].ring)) || imm < -int'(ring_length(ops[i].ring))) begin
              failure = $sformatf("offset %0d beyond ring %0d", imm, r);
            end
            bundle[63:32] = (ops[i].kind == STREAM_LOAD)
                          ? enc_ld64(vreg, ring_register(ops[i].ring), mode, 0, imm)
                          : enc_st64(vreg, ring_register(ops[i].ring), mode, 0, imm);
          end else begin
            bundle[32*(int'(op_unit[i])+1)+:32] = encode_compute(i, matrix);
          end
        end
        if (cycle >= wait_time && (cycle - wait_time) % ii == 0 && (cycle - wait_time) / ii < rows)
          bundle[31:0] = enc_swait(SEM_INPUT, 1);
        if (cycle >= post_time && (cycle - post_time) % ii == 0 && (cycle - post_time) / ii < rows)
          bundle[31:0] = enc_spost(SEM_OUTPUT, 1);
        flat.push_back(bundle);
      end

      // Steady window and loop
      window_start = (stages - 1) * ii;
      window_end   = rows * ii;
      loop_count   = (window_end > window_start) ? (window_end - window_start) / period : 0;
      if (loop_count > STREAM_LOOP_MAX) begin
        failure = $sformatf("%0d loop passes exceed the immediate count", loop_count);
        return bundles;
      end
      body_first = window_start;
      if (loop_count > 0) begin
        int unsigned slack = window_end - window_start - loop_count * period;
        loop_alone = 1'b1;
        for (int unsigned first = window_start; first <= window_start + slack; first++) begin
          if (flat[first-1][31:0] == 0) begin
            body_first = first;
            loop_alone = 1'b0;
            break;
          end
        end
        for (int unsigned cycle = body_first; cycle < body_first + loop_count * period; cycle++) begin
          if (flat[cycle] != flat[body_first+(cycle-body_first)%period])
            failure = $sformatf("bundle %0d breaks the loop period", cycle);
        end
      end

      // Setup
      setup_pc = start_pc;
      for (int r = 0; r < 3; r++) begin
        stream_ring_e ring = stream_ring_e'(r);
        int unsigned  areg = ring_register(ring);
        bundles.push_back(enc_bundle(enc_seta(areg, ENC_FIELD_BASE, 0, 0, ring_base(ring)), 0, 0, 0));
        bundles.push_back(enc_bundle(enc_seta(areg, ENC_FIELD_LENGTH, 0, 0, ring_length(ring)), 0, 0, 0));
        bundles.push_back(enc_bundle(enc_seta(areg, ENC_FIELD_POINTER, 0, 0,
                                              ring_base(ring) + ops[increment_op[r]].offset), 0, 0, 0));
      end

      // Ramp-up, loop body and drain
      if (loop_count == 0) begin
        foreach (flat[cycle]) bundles.push_back(flat[cycle]);
        prologue_length = bundles.size();
        body_start      = setup_pc + bundles.size();
        body_length     = 0;
      end else begin
        for (int unsigned cycle = 0; cycle < body_first; cycle++) bundles.push_back(flat[cycle]);
        body_start = setup_pc + bundles.size() + (loop_alone ? 1 : 0);
        if (loop_alone) bundles.push_back(enc_bundle(enc_loop(body_start + period - 1, 0, loop_count, 0, 0), 0, 0, 0));
        else bundles[bundles.size()-1][31:0] = enc_loop(body_start + period - 1, 0, loop_count, 0, 0);
        prologue_length = bundles.size();
        for (int unsigned cycle = body_first; cycle < body_first + period; cycle++) bundles.push_back(flat[cycle]);
        body_length = period;
        for (int unsigned cycle = body_first + loop_count * period; cycle < total; cycle++)
          bundles.push_back(flat[cycle]);
      end
      if (bundles[bundles.size()-1][31:0] == 0) bundles[bundles.size()-1][31:0] = enc_end();
      else bundles.push_back(enc_bundle(enc_end(), 0, 0, 0));

      drain_length   = bundles.size() - prologue_length - body_length;
      program_length = bundles.size();
      if (start_pc + program_length > STREAM_PMEM_DEPTH) failure = $sformatf("%0d bundles exceed program memory", program_length);
      if (failure != "") bundles.delete();
      return bundles;
    endfunction

    // =========================================================================
    // Data images
    // =========================================================================

    // Inputs of one lane row, padded with a scaled identity past the batch
    function void row_inputs(const ref kernel_input_t batch[$], input int unsigned row,
                             ref kernel_input_t words[]);
      words = new[lanes];
      for (int unsigned lane = 0; lane < lanes; lane++) begin
        int unsigned matrix = row * lanes + lane;
        for (int unsigned entry = 0; entry < KERNEL_ENTRIES; entry++) begin
          if (matrix < batch.size()) words[lane][entry] = batch[matrix][entry];
          else words[lane][entry] = (entry inside {ils_kernel::E00, ils_kernel::E11, ils_kernel::E22, ils_kernel::E33}) ? KERNEL_PAD_DIAGONAL : '0;
        end
      end
    endfunction

    // =========================================================================
    // Report
    // =========================================================================

    function string schedule_summary();
      return $sformatf("II %0d, %0d-cycle span in %0d stages, %0d body copies, %0d live vector registers, %0d memory operations per matrix",
                       ii, span, stages, copies, live_vregs, memory_ops);
    endfunction

    function string layout_summary();
      return $sformatf("%0d ring rows, input at %0d, output at %0d, spill ring of %0d at %0d, %0d bundles (%0d before the loop, %0d x %0d, %0d after)",
                       ring_rows, input_base, output_base, spill_depth, spill_base, program_length,
                       prologue_length, loop_count, body_length, drain_length);
    endfunction

    function void write_schedule(int fd);
      int order[$];
      foreach (ops[i]) begin
        int position = order.size();
        while (position > 0 && op_time[order[position-1]] > op_time[i]) position--;
        order.insert(position, i);
      end
      foreach (order[k]) begin
        int    i    = order[k];
        string name = (ops[i].dst >= 0) ? values[ops[i].dst].name : $sformatf("store %s", values[ops[i].src[0]].name);
        $fdisplay(fd, "%4d %3d %s %s", op_time[i], op_time[i] % ii, op_unit[i].name(), name);
      end
    endfunction

  endclass

  // ===========================================================================
  // Issue timing estimate
  // ===========================================================================
  // Replays an issue trace against the interlock rules with the latencies of
  // the specification, for a core without AXI4 traffic whose semaphores are
  // always ready. Loop passes cost no cycle.

  class ils_issue_timer;

    localparam int unsigned RESOURCES = 32 + 8 + 1;   // vector registers, accumulators, lane offset
    localparam int unsigned LANE_OFFSET = 40;

    longint unsigned cycles;       // issue cycle of the last bundle plus one
    longint unsigned finish;       // cycle in which the last result lands
    longint unsigned stalls;
    longint unsigned window_stalls;
    longint unsigned compute_ops;

    local longint ready[RESOURCES];
    local longint land[RESOURCES];
    local longint slot1_latency[longint];

    local function int unsigned compute_latency(bit [4:0] op);
      case (op)
        ENC_C_RCP, ENC_C_RSQ, ENC_C_Q2F32, ENC_C_Q2F16, ENC_C_F2Q: return 10;
        ENC_C_BCAST, ENC_C_BFLY:                                 return 4;
        ENC_C_RED:                                               return 14;
        default:                                                 return 8;
      endcase
    endfunction

    // Bundles with pc in [window_first, window_last] count as the steady state
    function void run(const ref kernel_program_t bundles, const ref int unsigned trace[$],
                      input int unsigned start_pc, input int unsigned window_first, input int unsigned window_last);
      longint issue = -1;

      foreach (ready[r]) begin
        ready[r] = 0;
        land[r]  = 0;
      end
      slot1_latency.delete();
      stalls        = 0;
      window_stalls = 0;
      compute_ops   = 0;
      finish        = 0;

      foreach (trace[k]) begin
        bit [127:0] bundle = bundles[trace[k]-start_pc];
        bit [31:0]  ls     = bundle[63:32];
        int         reads[$];
        int         writes[$];
        longint     write_latency[$];
        longint     slot1 = -1;
        longint     at = issue + 1;

        // Load-store slot
        case (ls[31:27])
          ENC_L_LD64, ENC_L_LD32: begin
            writes.push_back(int'(ls[26:22]));
            write_latency.push_back(4);
            if (ls[16]) reads.push_back(LANE_OFFSET);
          end
          ENC_L_ST64, ENC_L_ST32: begin
            reads.push_back(int'(ls[26:22]));
            if (ls[16]) reads.push_back(LANE_OFFSET);
          end
          ENC_L_VMOV: begin
            reads.push_back(int'(ls[4:0]));
            writes.push_back(int'(ls[26:22]));
            write_latency.push_back(4);
          end
          ENC_L_SPLAT: begin
            writes.push_back(int'(ls[26:22]));
            write_latency.push_back(4);
          end
          ENC_L_LOFSV: begin
            reads.push_back(int'(ls[4:0]));
            writes.push_back(LANE_OFFSET);
            write_latency.push_back(4);
          end
          default: ;
        endcase

        // Compute slots
        for (int slot = 0; slot < 2; slot++) begin
          bit [31:0] op = bundle[64+32*slot+:32];
          int        acc_base = 32 + 4 * slot;
          if (op[31:27] == ENC_C_NOP) continue;
          compute_ops++;
          reads.push_back(op[19] ? acc_base + int'(op[15:14]) : int'(op[18:14]));
          if (op[31:27] inside {ENC_C_MUL, ENC_C_MAC, ENC_C_ADD, ENC_C_SUB}) reads.push_back(int'(op[13:9]));
          if (op[31:27] == ENC_C_MAC && op[8]) reads.push_back(acc_base + int'(op[7:6]));
          writes.push_back(op[25] ? acc_base + int'(op[21:20]) : int'(op[24:20]));
          write_latency.push_back(longint'(compute_latency(op[31:27])));
          if (slot == 1) slot1 = longint'(compute_latency(op[31:27]));
        end

        // Operands ready, writes in order, free slot 1 result path
        foreach (reads[r]) if (ready[reads[r]] > at) at = ready[reads[r]];
        foreach (writes[w]) if (land[writes[w]] - write_latency[w] - 2 + 1 > at)
          at = land[writes[w]] - write_latency[w] - 2 + 1;
        if (slot1 >= 0) begin
          while (slot1_latency.exists(at + slot1 + 2) && slot1_latency[at+slot1+2] != slot1) at++;
        end

        if (at > issue + 1) begin
          stalls += at - issue - 1;
          if (trace[k] >= window_first && trace[k] <= window_last) window_stalls += at - issue - 1;
        end
        issue = at;
        foreach (writes[w]) begin
          ready[writes[w]] = issue + write_latency[w];
          land[writes[w]]  = issue + write_latency[w] + 2;
          if (land[writes[w]] > finish) finish = land[writes[w]];
        end
        if (slot1 >= 0) slot1_latency[issue+slot1+2] = slot1;
        if (ls[31:27] inside {ENC_L_ST64, ENC_L_ST32} && issue + 4 > finish) finish = issue + 4;
      end
      cycles = issue + 1;
      if (cycles > finish + 1) finish = cycles - 1;
    endfunction

  endclass

endpackage
