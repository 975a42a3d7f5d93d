// =============================================================================
// ils_progen_pkg.sv : Constrained-random program generator
// =============================================================================

package ils_progen_pkg;

  import ils_encoder_pkg::*;

  // ===========================================================================
  // Generator
  // ===========================================================================

  typedef struct {
    int unsigned setup_pc;
    int unsigned items_left;
    int unsigned multiplicity;
    bit          advance;
    int unsigned ar;
    bit          final_end;
  } open_loop_t;

  typedef struct {
    int unsigned last;
    int unsigned ar;
  } loop_advance_t;

  typedef struct {
    int unsigned base;
    int unsigned length;
    int unsigned step_limit;
  } ring_t;

  class ils_progen;

    // =========================================================================
    // Options
    // =========================================================================

    int unsigned lanes;
    int unsigned dmem_words;
    int unsigned dmem_limit32;  // lane addresses at or above are never accessed
    int unsigned start_pc = 0;
    int unsigned body_items = 150;
    int unsigned max_multiplicity = 12;  // product of the counts of nested loops
    bit allow_sfu = 1'b1;
    bit allow_perm = 1'b1;
    bit allow_loops = 1'b1;
    bit allow_semaphore = 1'b1;
    int unsigned hazard_percent = 60;  // sources taken from recent destinations

    // =========================================================================
    // Results
    // =========================================================================

    bit [127:0] bundles[$];
    bit [31:0] dmem_image[][];  // [lane][addr32], addresses below dmem_limit32
    int unsigned prologue_length;

    // =========================================================================
    // Internal state
    // =========================================================================

    local longint unsigned rng_state;
    local ring_t rings[8];
    local int unsigned table_base;  // lane-offset table rows, 64-bit words
    local int unsigned max_offset;
    local int unsigned recent_vreg[$];
    local int unsigned recent_acc[2][$];
    local open_loop_t open_loops[$];
    local loop_advance_t advances[$];

    localparam int unsigned RING_REGS = 6;  // a0 to a5 keep a ring
    localparam int unsigned FREE_AREG = 6;  // no ring, pointer set before each use
    localparam int unsigned TABLE_AREG = 7;
    localparam int unsigned OFFSET_VREG = 31;  // holds lane offsets, loaded only from the table
    localparam int unsigned TABLE_ROWS = 4;
    localparam int unsigned RECENT_DEPTH = 6;

    function new(int unsigned lanes, int unsigned dmem_words, longint unsigned seed);
      this.lanes        = lanes;
      this.dmem_words   = dmem_words;
      this.dmem_limit32 = dmem_words * 2 * 3 / 4;
      rng_state         = seed;
    endfunction

    // =========================================================================
    // Random numbers (splitmix64, independent of the simulator)
    // =========================================================================

    function longint unsigned next64();
      longint unsigned z;
      rng_state = rng_state + 64'h9E37_79B9_7F4A_7C15;
      z         = rng_state;
      z         = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      z         = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
      return z ^ (z >> 31);
    endfunction

    function int unsigned below(int unsigned n);
      if (n == 0) return 0;
      return int'(next64() % longint'(n));
    endfunction

    function int range(int low, int high);
      return low + int'(below(high - low + 1));
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction

    // =========================================================================
    // Operand values
    // =========================================================================

    function bit [15:0] half_value();
      bit [15:0] pool[16] = '{
        16'h0000,
        16'h8000,
        16'h3C00,
        16'hBC00,
        16'h7BFF,
        16'hFBFF,
        16'h0001,
        16'h03FF,
        16'h0400,
        16'h7C00,
        16'hFC00,
        16'h7E00,
        16'h7C01,
        16'h2000,
        16'h5BFF,
        16'h3555
      };
      case (below(
        4
      ))
        0:       return pool[below(16)];
        1:       return 16'(next64());
        default: return {1'(below(2)), 5'(range(12, 17)), 10'(next64())};
      endcase
    endfunction

    function bit [31:0] single_value();
      bit [31:0] pool[16] = '{
        32'h0000_0000,
        32'h8000_0000,
        32'h3F80_0000,
        32'hBF80_0000,
        32'h7F7F_FFFF,
        32'h7E00_0000,
        32'h0080_0000,
        32'h0000_0001,
        32'h007F_FFFF,
        32'h1F80_0000,
        32'h7F80_0000,
        32'hFF80_0000,
        32'h7FC0_0000,
        32'h7F80_0001,
        32'h3EAA_AAAB,
        32'h4049_0FDB
      };
      case (below(
        4
      ))
        0:       return pool[below(16)];
        1:       return 32'(next64());
        default: return {1'(below(2)), 8'(range(120, 134)), 23'(next64())};
      endcase
    endfunction

    function bit [31:0] data_value();
      return chance(50) ? single_value() : {half_value(), half_value()};
    endfunction

    // =========================================================================
    // Register choice
    // =========================================================================

    function void note_vreg(int unsigned index);
      recent_vreg.push_front(index);
      if (recent_vreg.size() > RECENT_DEPTH) void'(recent_vreg.pop_back());
    endfunction

    function void note_acc(int unsigned slot, int unsigned index);
      recent_acc[slot].push_front(index);
      if (recent_acc[slot].size() > RECENT_DEPTH) void'(recent_acc[slot].pop_back());
    endfunction

    function int unsigned source_vreg();
      if (recent_vreg.size() > 0 && chance(hazard_percent))
        return recent_vreg[below(recent_vreg.size())];
      return below(32);
    endfunction

    function int unsigned source_acc(int unsigned slot);
      if (recent_acc[slot].size() > 0 && chance(hazard_percent))
        return recent_acc[slot][below(recent_acc[slot].size())];
      return below(4);
    endfunction

    // Destination distinct from the vector registers already taken in the bundle
    function int unsigned dest_vreg(int unsigned taken[$]);
      int unsigned index;
      for (int attempt = 0; attempt < 16; attempt++) begin
        if (recent_vreg.size() > 0 && chance(40)) index = recent_vreg[below(recent_vreg.size())];
        else index = below(OFFSET_VREG);
        if (index != OFFSET_VREG && !(index inside {taken})) return index;
      end
      for (index = 0; index < OFFSET_VREG; index++) if (!(index inside {taken})) break;
      return index;
    endfunction

    // =========================================================================
    // Address registers
    // =========================================================================

    function void plan_memory();
      int unsigned lane_words32 = dmem_words * 2;
      int unsigned work;
      int unsigned aliases = 65536 / lane_words32;

      table_base = (dmem_limit32 / 2) - TABLE_ROWS;
      work       = table_base * 2;
      max_offset = work / 4;
      for (int ar = 0; ar < RING_REGS; ar++) begin
        int unsigned length = range(8, work / 4);
        int unsigned base = below(work - max_offset - length + 1);
        if (chance(30)) begin
          int unsigned alias_index = below(aliases);
          if (base + alias_index * lane_words32 + length < 65536)
            base += alias_index * lane_words32;
        end
        rings[ar] = '{base: base, length: length, step_limit: length / 4};
      end
      rings[FREE_AREG]  = '{base: 0, length: 0, step_limit: 0};
      rings[TABLE_AREG] = '{base: table_base * 2, length: 0, step_limit: 0};
    endfunction

    function int unsigned ring_pointer(int unsigned ar);
      return rings[ar].base + below(rings[ar].length);
    endfunction

    function int ring_step(int unsigned ar);
      return range(-int'(rings[ar].step_limit), int'(rings[ar].step_limit));
    endfunction

    // Leaves room for the largest offset of the access that follows
    function int unsigned free_pointer();
      return below(table_base * 2 - max_offset - 66);
    endfunction

    // =========================================================================
    // Slot builders
    // =========================================================================

    // Memory access through a ring register, or a plain one set just before
    function bit [31:0] mem_access(bit [4:0] op, int unsigned vreg, int unsigned ar);
      int unsigned mode = below(3);
      int          imm;
      bit          lofs = chance(50);
      case (mode)
        ENC_MODE_OFFSET: imm = range(-int'(rings[ar].length), int'(rings[ar].length));
        ENC_MODE_POST:   imm = ring_step(ar);
        default:         imm = 0;
      endcase
      return enc_mem(op, vreg, ar, mode, lofs, imm);
    endfunction

    function bit [31:0] ls_slot(ref int unsigned taken[$], input int avoid_ar);
      int unsigned ar;
      int unsigned choice = below(100);
      do ar = below(RING_REGS); while (int'(ar) == avoid_ar);
      if (choice < 22) begin
        int unsigned vd = dest_vreg(taken);
        taken.push_back(vd);
        note_vreg(vd);
        return mem_access(chance(50) ? ENC_L_LD64 : ENC_L_LD32, vd, ar);
      end
      if (choice < 44) return mem_access(chance(50) ? ENC_L_ST64 : ENC_L_ST32, source_vreg(), ar);
      if (choice < 56) begin
        int unsigned vd = dest_vreg(taken);
        taken.push_back(vd);
        note_vreg(vd);
        return enc_vmov(vd, source_vreg());
      end
      if (choice < 75) begin
        int unsigned vd = dest_vreg(taken);
        taken.push_back(vd);
        note_vreg(vd);
        return enc_splat(vd, below(16), below(16));
      end
      if (choice < 80) return enc_lofsv(OFFSET_VREG);
      return enc_nop();
    endfunction

    function bit [31:0] compute_slot(int unsigned slot, ref int unsigned taken[$]);
      bit          [4:0] op;
      bit                fmt = chance(50);
      bit                dacc = chance(25);
      bit                aacc = chance(20);
      int unsigned       dst;
      int unsigned       a;
      int unsigned       c = source_vreg();
      bit                acc_en = 1'b0;
      int unsigned       acc = 0;
      bit          [2:0] modifiers = 3'(below(8));
      int unsigned       sub = 0;
      int unsigned       choice = below(100);
      int unsigned       lane_bits = $clog2(lanes);

      // Operation
      if (slot == 1 && allow_sfu && choice < 25) begin
        case (below(
          5
        ))
          0:       op = ENC_C_RCP;
          1:       op = ENC_C_RSQ;
          2:       op = ENC_C_Q2F32;
          3:       op = ENC_C_Q2F16;
          default: op = ENC_C_F2Q;
        endcase
      end else if (slot == 1 && allow_perm && choice >= 25 && choice < 40) begin
        case (below(
          3
        ))
          0:       op = ENC_C_BCAST;
          1:       op = ENC_C_BFLY;
          default: op = ENC_C_RED;
        endcase
      end else begin
        case (below(
          6
        ))
          0:       op = ENC_C_MUL;
          1, 2:    op = ENC_C_MAC;
          3:       op = ENC_C_ADD;
          4:       op = ENC_C_SUB;
          default: op = ENC_C_MOV;
        endcase
      end

      // Fields the operation uses
      case (op)
        ENC_C_MUL, ENC_C_ADD, ENC_C_SUB: ;
        ENC_C_MAC: begin
          acc_en = chance(70);
          if (acc_en) acc = source_acc(slot);
        end
        ENC_C_MOV: begin
          fmt       = 1'b0;
          c         = 0;
          modifiers = 0;
        end
        ENC_C_Q2F32, ENC_C_BCAST: begin
          fmt       = 1'b0;
          modifiers = 0;
          sub       = below(2);
          c         = (op == ENC_C_BCAST) ? below(16) : 0;
        end
        ENC_C_BFLY: begin
          fmt       = 1'b0;
          c         = 0;
          modifiers = 0;
          sub       = below(lane_bits);
        end
        default: begin
          if (op == ENC_C_Q2F16) fmt = 1'b1;
          c         = 0;
          modifiers = 0;
        end
      endcase
      a = aacc ? source_acc(slot) : source_vreg();
      if (dacc) begin
        dst = below(4);
        note_acc(slot, dst);
      end else begin
        dst = dest_vreg(taken);
        taken.push_back(dst);
        note_vreg(dst);
      end
      return enc_cop(
        op, fmt, dacc, dst, aacc, a, c, acc_en, acc, modifiers[2], modifiers[1], modifiers[0], sub
      );
    endfunction

    function bit [31:0] scalar_slot(ref int seta_ar);
      int unsigned choice = below(100);
      seta_ar = -1;
      if (choice < 20) return enc_alu(below(16), below(16), below(16), below(12));
      if (choice < 30) return enc_addi(below(16), below(16), range(-16384, 16383));
      if (choice < 42) return enc_movi(below(16), int'(data_value()));
      if (choice < 52) return enc_movhi(below(16), data_value() >> 16);
      if (choice < 64) begin
        int unsigned ar = below(RING_REGS);
        seta_ar = ar;
        if (chance(70)) return enc_seta(ar, ENC_FIELD_POINTER, 1'b0, 0, ring_pointer(ar));
        return enc_seta(ar, ENC_FIELD_STEP, 1'b0, 0, 32'(ring_step(ar)) & 32'hFFFF);
      end
      if (choice < 70) return enc_lofs(1'b0, 0, below(max_offset / (lanes - 1) + 1));
      return enc_nop();
    endfunction

    // A bundle with random slots, scalar slot given or chosen here
    function bit [127:0] random_bundle(bit [31:0] sc = 32'b0, bit choose_scalar = 1'b1);
      int unsigned taken        [$];
      int          seta_ar = -1;
      bit [31:0] ls, c0, c1;

      if (choose_scalar && chance(45)) sc = scalar_slot(seta_ar);
      if (sc[31:27] == ENC_S_SETA) seta_ar = int'(sc[26:24]);
      ls = chance(65) ? ls_slot(taken, seta_ar) : enc_nop();
      if (sc[31:27] == ENC_S_LOFS && ls[31:27] == ENC_L_LOFSV) ls = enc_nop();
      c0 = chance(65) ? compute_slot(0, taken) : enc_nop();
      c1 = chance(65) ? compute_slot(1, taken) : enc_nop();
      return enc_bundle(sc, ls, c0, c1);
    endfunction

    // =========================================================================
    // Items
    // =========================================================================

    function void emit(bit [127:0] bundle);
      bundles.push_back(bundle);
    endfunction

    function int unsigned here();
      return start_pc + bundles.size();
    endfunction

    function int unsigned multiplicity();
      return (open_loops.size() > 0) ? open_loops[$].multiplicity : 1;
    endfunction

    // Scalar value written one bundle ahead of its use
    function void pair_item();
      int unsigned rs = below(16);
      case (below(
        3
      ))
        0: begin
          int unsigned ar = below(RING_REGS);
          emit(random_bundle(enc_movi(rs, int'(ring_pointer(ar))), 1'b0));
          emit(random_bundle(enc_seta(ar, ENC_FIELD_POINTER, 1'b1, rs, 0), 1'b0));
        end
        1: begin
          emit(random_bundle(enc_movi(rs, int'(below(max_offset / (lanes - 1) + 1))), 1'b0));
          emit(random_bundle(enc_lofs(1'b1, rs, 0), 1'b0));
        end
        default: begin
          bit [127:0] bundle;
          emit(random_bundle(enc_seta(FREE_AREG, ENC_FIELD_POINTER, 1'b0, 0, free_pointer()), 1'b0
               ));
          bundle = random_bundle(enc_nop(), 1'b0);
          bundle[63:32] = chance(
            50
          ) ? enc_mem(
            chance(
              50
            ) ? ENC_L_ST64 : ENC_L_ST32,
            source_vreg(),
            FREE_AREG,
            ENC_MODE_POST,
            chance(
              50
            ),
            range(
              -64, 64)
          ) : enc_mem(
            ENC_L_ST32, source_vreg(), FREE_AREG, ENC_MODE_OFFSET, chance(50), range(0, 64)
          );
          emit(bundle);
        end
      endcase
    endfunction

    // Lane offsets reloaded from the table, then used at once
    function void offset_item();
      bit [127:0] bundle = random_bundle();
      bit [127:0] next;
      bundle[63:32] =
        enc_ld64(OFFSET_VREG, TABLE_AREG, ENC_MODE_OFFSET, 1'b0, below(TABLE_ROWS) * 2);
      if (bundle[31:27] == ENC_S_LOFS) bundle[31:0] = 0;
      emit(bundle);
      next        = random_bundle();
      next[63:32] = enc_lofsv(OFFSET_VREG);
      if (next[31:27] == ENC_S_LOFS) next[31:0] = 0;
      emit(next);
    endfunction

    // A post and up to two waits that take no more than it gave. They sit in
    // one loop body and run equally often, so every wait completes whatever
    // the value was, also when the post saturated. A wait on the next bundle
    // meets its post in flight.
    function void semaphore_item();
      int unsigned sem = below(4);
      int unsigned count = chance(30) ? range(64, 255) : range(0, 8);
      int unsigned left = count;
      emit(random_bundle(enc_spost(sem, count), 1'b0));
      repeat (below(
        3
      )) begin
        int unsigned take = chance(50) ? left : below(left + 1);
        repeat (chance(50) ? 0 : below(4)) emit(random_bundle());
        emit(random_bundle(enc_swait(sem, take), 1'b0));
        left -= take;
      end
    endfunction

    function void open_loop(bit final_end);
      int unsigned        count;
      int unsigned        items = range(1, 6);
      bit                 creg = chance(25);
      bit                 advance = chance(40);
      int unsigned        ar = below(RING_REGS);
      int unsigned        rs = below(16);
      int unsigned        limit = max_multiplicity / multiplicity();
      bit          [31:0] setup;

      case (below(
        10
      ))
        0:       count = 0;
        1, 2:    count = 1;
        default: count = range(2, (limit < 2) ? 2 : ((limit > 4) ? 4 : limit));
      endcase
      if (count > limit) count = 1;

      // Make the inner loop the last item sometimes, so ends are shared
      if (open_loops.size() > 0) begin
        if (chance(30)) open_loops[$].items_left = 0;
        else if (open_loops[$].items_left > 0) open_loops[$].items_left--;
      end
      if (creg) begin
        emit(random_bundle(enc_movi(rs, int'(count)), 1'b0));
        setup = enc_loop(0, 1'b1, rs, advance, advance ? ar : 0);
      end else begin
        setup = enc_loop(0, 1'b0, count, advance, advance ? ar : 0);
      end
      open_loops.push_back('{setup_pc: here(), items_left: items,
                           multiplicity: multiplicity() * ((count > 0) ? count : 1),
                           advance: advance, ar: ar, final_end: final_end});
      emit(random_bundle(setup, 1'b0));
    endfunction

    function void close_loop();
      open_loop_t  loop = open_loops.pop_back();
      int unsigned last = here() - 1;
      bundles[loop.setup_pc-start_pc][26:16] = 11'(last);
      if (loop.advance) advances.push_back('{last: last, ar: loop.ar});
      if (loop.final_end) bundles[last-start_pc][31:0] = enc_end();
    endfunction

    // Every open loop gets the rest of its items, so no body is empty
    function void finish_loops();
      while (open_loops.size() > 0) begin
        body_item();
        while (open_loops.size() > 0 && open_loops[$].items_left == 0) close_loop();
      end
    endfunction

    function void body_item();
      int unsigned choice = below(100);
      if (allow_loops && open_loops.size() < 3 && choice < 12 && multiplicity() < max_multiplicity) begin
        open_loop(1'b0);
        return;
      end
      if (open_loops.size() > 0) open_loops[$].items_left--;
      if (choice < 20) pair_item();
      else if (choice < 24) offset_item();
      else if (choice < 28 && allow_semaphore) semaphore_item();
      else emit(random_bundle());
    endfunction

    // =========================================================================
    // Prologue
    // =========================================================================
    // Vector registers and accumulators are undefined after reset, so every
    // one is written before the body. Address registers get their rings.

    function void prologue();
      bit          [31:0] scalar_ops[$];
      bit          [31:0] ls_ops    [$];
      bit          [31:0] c0_ops    [$];
      bit          [31:0] c1_ops    [$];
      int unsigned        length;

      for (int s = 0; s < 16; s++) begin
        bit [31:0] value = data_value();
        scalar_ops.push_back(enc_movi(s, int'(value[15:0])));
        scalar_ops.push_back(enc_movhi(s, value >> 16));
      end
      // The table register goes first because the prologue loads through it
      for (int index = 0; index < 8; index++) begin
        int unsigned ar = (index + TABLE_AREG) % 8;
        int unsigned pointer = (ar == TABLE_AREG) ? rings[ar].base :
                               (ar == FREE_AREG) ? free_pointer() : ring_pointer(
          ar
        );
        scalar_ops.push_back(enc_seta(ar, ENC_FIELD_BASE, 1'b0, 0, rings[ar].base));
        scalar_ops.push_back(enc_seta(ar, ENC_FIELD_LENGTH, 1'b0, 0, rings[ar].length));
        scalar_ops.push_back(enc_seta(ar, ENC_FIELD_POINTER, 1'b0, 0, pointer));
        scalar_ops.push_back(enc_seta(ar, ENC_FIELD_STEP, 1'b0, 0, 32'(ring_step(ar)) & 32'hFFFF));
      end

      // Splats start once every scalar register holds its value
      repeat (32) ls_ops.push_back(enc_nop());
      for (int v = 0; v < OFFSET_VREG; v++) ls_ops.push_back(enc_splat(v, below(16), below(16)));
      ls_ops.push_back(enc_ld64(OFFSET_VREG, TABLE_AREG, ENC_MODE_OFFSET, 1'b0, 0));
      repeat (ls_ops.size()) begin
        c0_ops.push_back(enc_nop());
        c1_ops.push_back(enc_nop());
      end
      for (int acc = 0; acc < 4; acc++) begin
        c0_ops.push_back(enc_cop(ENC_C_MOV, 0, 1, acc, 0, below(OFFSET_VREG), 0, 0, 0, 0, 0, 0, 0));
        c1_ops.push_back(enc_cop(ENC_C_MOV, 0, 1, acc, 0, below(OFFSET_VREG), 0, 0, 0, 0, 0, 0, 0));
      end

      length = scalar_ops.size();
      if (ls_ops.size() > length) length = ls_ops.size();
      if (c0_ops.size() > length) length = c0_ops.size();
      for (int i = 0; i < length; i++) begin
        emit(enc_bundle(
             (i < scalar_ops.size()) ? scalar_ops[i] : 0,
             (i < ls_ops.size()) ? ls_ops[i] : 0,
             (i < c0_ops.size()) ? c0_ops[i] : 0,
             (i < c1_ops.size()) ? c1_ops[i] : 0
             ));
      end
      prologue_length = bundles.size();
      for (int acc = 0; acc < 4; acc++) begin
        note_acc(0, acc);
        note_acc(1, acc);
      end
    endfunction

    // =========================================================================
    // Data memory image
    // =========================================================================

    function void build_image();
      dmem_image = new[lanes];
      foreach (dmem_image[lane]) begin
        dmem_image[lane] = new[dmem_limit32];
        foreach (dmem_image[lane][addr]) dmem_image[lane][addr] = data_value();
        for (int row = 0; row < TABLE_ROWS; row++) begin
          dmem_image[lane][(table_base+row)*2]   = {16'(next64()), 16'(below(max_offset + 1))};
          dmem_image[lane][(table_base+row)*2+1] = 32'(next64());
        end
      end
    endfunction

    // =========================================================================
    // Build
    // =========================================================================

    function void build();
      bundles.delete();
      open_loops.delete();
      advances.delete();
      recent_vreg.delete();
      recent_acc[0].delete();
      recent_acc[1].delete();

      if (dmem_limit32 < 256 || dmem_limit32 > dmem_words * 2)
        $fatal(1, "ils_progen: memory limit %0d outside 256 to %0d", dmem_limit32, dmem_words * 2);
      plan_memory();
      build_image();
      prologue();

      for (int unsigned item = 0; item < body_items; item++) begin
        body_item();
        while (open_loops.size() > 0 && open_loops[$].items_left == 0) close_loop();
      end
      finish_loops();

      // End inside a loop, ignored while the loop branches back
      if (allow_loops && chance(40)) begin
        open_loop(1'b1);
        finish_loops();
      end
      emit(random_bundle(enc_end(), 1'b0));

      if (here() > 2048) $fatal(1, "ils_progen: program ends at %0d, past program memory", here());

      // A register set by SETA must not be advanced by a loop ending there
      foreach (advances[i]) begin
        bit [31:0] sc = bundles[advances[i].last-start_pc][31:0];
        if (sc[31:27] == ENC_S_SETA && 32'(sc[26:24]) == advances[i].ar)
          bundles[advances[i].last-start_pc][31:0] = 0;
      end
    endfunction

  endclass

endpackage
