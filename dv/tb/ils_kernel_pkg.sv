// =============================================================================
// ils_kernel_pkg.sv : 4x4 Hermitian inversion kernel and data images
// =============================================================================

package ils_kernel_pkg;

  import ils_encoder_pkg::*;

  // ===========================================================================
  // Sizes and types
  // ===========================================================================

  localparam int unsigned KERNEL_ENTRIES = 10;  // upper triangle, row order
  localparam int unsigned KERNEL_INPUT_WORDS32 = 10;  // one Q15 complex entry per 32-bit word
  localparam int unsigned KERNEL_OUTPUT_WORDS32 = 20;  // one binary32 complex entry per 64-bit word
  localparam int unsigned KERNEL_COUNT_MAX = 1023;  // immediate loop count
  localparam int unsigned KERNEL_PROLOGUE = 3;

  // Scaled identity, placed in lanes that a short batch leaves without a matrix
  localparam bit [31:0] KERNEL_PAD_DIAGONAL = 32'h0000_4000;

  typedef bit [127:0] kernel_program_t[$];
  typedef bit [31:0] kernel_input_t[KERNEL_ENTRIES];
  typedef bit [63:0] kernel_output_t[KERNEL_ENTRIES];
  typedef bit [31:0] kernel_image_t[][];  // [lane][word], 32-bit words from a region base

  typedef enum int {
    KERNEL_SLOT_LS,
    KERNEL_SLOT_ANY,
    KERNEL_SLOT_C0,
    KERNEL_SLOT_C1
  } kernel_slot_e;

  // Operand modifiers {conj_a, conj_c, neg}
  localparam bit [2:0] MOD_NONE = 3'b000;
  localparam bit [2:0] MOD_NEG = 3'b001;
  localparam bit [2:0] MOD_CONJ_C = 3'b010;
  localparam bit [2:0] MOD_CONJ_A = 3'b100;

  // Resources seen by the bundle packer
  localparam int KERNEL_RES_ACC = 32;  // 4 x slot + index
  localparam int KERNEL_RES_AREG = 40;
  localparam int KERNEL_RES_N = 48;
  localparam int KERNEL_RES_NONE = -1;

  typedef struct {
    bit [31:0]    word;
    kernel_slot_e slot;
    int           reads[3];
    int           writes[2];
  } kernel_op_t;

  // ===========================================================================
  // Kernel
  // ===========================================================================

  class ils_kernel;

    // =========================================================================
    // Configuration
    // =========================================================================

    int unsigned lanes;
    int unsigned dmem_words;
    int unsigned batch_size;
    int unsigned per_lane;
    int unsigned input_base;  // lane address, 32-bit units
    int unsigned output_base;
    int unsigned start_pc;

    // Filled by build_program
    int unsigned body_start;
    int unsigned body_length;
    int unsigned compute_ops;  // per matrix

    // =========================================================================
    // Registers
    // =========================================================================

    localparam int unsigned INPUT_AREG = 0;
    localparam int unsigned OUTPUT_AREG = 1;

    // Loaded words, entries 2k and 2k+1
    localparam int unsigned W0 = 0;
    localparam int unsigned W1 = 1;
    localparam int unsigned W2 = 2;
    localparam int unsigned W3 = 3;
    localparam int unsigned W4 = 4;

    // Converted entries
    localparam int unsigned M00 = 5;
    localparam int unsigned M01 = 6;
    localparam int unsigned M02 = 7;
    localparam int unsigned M03 = 8;
    localparam int unsigned M11 = 9;
    localparam int unsigned M12 = 10;
    localparam int unsigned M13 = 11;
    localparam int unsigned M22 = 12;
    localparam int unsigned M23 = 13;
    localparam int unsigned M33 = 14;

    // Inverse of the top-left block
    localparam int unsigned DET = 15;
    localparam int unsigned RDET = 16;
    localparam int unsigned AI11 = 17;
    localparam int unsigned AI12 = 18;
    localparam int unsigned AI22 = 19;

    // X = A^-1 B
    localparam int unsigned X11 = 20;
    localparam int unsigned X12 = 21;
    localparam int unsigned X21 = 22;
    localparam int unsigned X22 = 23;

    // Schur complement and its inverse
    localparam int unsigned S11 = 24;
    localparam int unsigned S12 = 25;
    localparam int unsigned S22 = 26;
    localparam int unsigned DETS = 27;
    localparam int unsigned RDETS = 28;
    localparam int unsigned SI11 = 29;
    localparam int unsigned SI12 = 30;
    localparam int unsigned SI22 = 31;

    // Result blocks reuse registers that are dead by then
    localparam int unsigned TR11 = M00;
    localparam int unsigned TR12 = M01;
    localparam int unsigned TR21 = M11;
    localparam int unsigned TR22 = DET;
    localparam int unsigned TL11 = RDET;
    localparam int unsigned TL12 = DETS;
    localparam int unsigned TL22 = RDETS;

    // Output entries in row order of the upper triangle
    localparam int unsigned E00 = 0;
    localparam int unsigned E01 = 1;
    localparam int unsigned E02 = 2;
    localparam int unsigned E03 = 3;
    localparam int unsigned E11 = 4;
    localparam int unsigned E12 = 5;
    localparam int unsigned E13 = 6;
    localparam int unsigned E22 = 7;
    localparam int unsigned E23 = 8;
    localparam int unsigned E33 = 9;

    // =========================================================================
    // Program state
    // =========================================================================

    local kernel_op_t  ops          [$];
    local int unsigned store_ops    [$];
    local int unsigned store_sources[$];
    local int unsigned store_entries[$];

    // Output base -1 places the outputs right after the inputs
    function new(int unsigned lanes, int unsigned dmem_words, int unsigned batch_size,
                 int unsigned input_base = 0, int output_base = -1);
      this.lanes = lanes;
      this.dmem_words = dmem_words;
      this.batch_size = batch_size;
      this.per_lane = (batch_size + lanes - 1) / lanes;
      this.input_base = input_base;
      this.output_base = (output_base < 0) ? input_base + per_lane * KERNEL_INPUT_WORDS32
                                           : int'(output_base);
      this.start_pc = 0;
    endfunction

    // Largest batch whose inputs and outputs fit one lane's memory
    static function int unsigned capacity(int unsigned lanes, int unsigned dmem_words);
      int unsigned fit = dmem_words * 2 / (KERNEL_INPUT_WORDS32 + KERNEL_OUTPUT_WORDS32);
      return lanes * ((fit < KERNEL_COUNT_MAX) ? fit : KERNEL_COUNT_MAX);
    endfunction

    // Empty when the configuration is usable
    function string layout_error();
      int unsigned input_end = input_base + per_lane * KERNEL_INPUT_WORDS32;
      int unsigned output_end = output_base + per_lane * KERNEL_OUTPUT_WORDS32;
      if (batch_size == 0) return "empty batch";
      if (per_lane > KERNEL_COUNT_MAX)
        return $sformatf("%0d matrices per lane exceed the loop count", per_lane);
      if (input_base[0] || output_base[0]) return "region base not on a 64-bit word";
      if (input_end > dmem_words * 2 || output_end > dmem_words * 2)
        return "region beyond lane memory";
      if (input_base < output_end && output_base < input_end)
        return "input and output regions overlap";
      return "";
    endfunction

    // =========================================================================
    // Program
    // =========================================================================

    function kernel_program_t build_program();
      kernel_program_t bundles;
      kernel_program_t body;
      int unsigned     first_output;

      ops.delete();
      store_ops.delete();
      store_sources.delete();
      store_entries.delete();
      emit_kernel();
      link_stores();
      body        = pack();

      body_start  = start_pc + KERNEL_PROLOGUE;
      body_length = body.size();
      compute_ops = 0;
      foreach (ops[i]) if (ops[i].slot != KERNEL_SLOT_LS) compute_ops++;
      first_output = output_base + 2 * store_entries[0];

      // Pointers and loop
      bundles.push_back(enc_bundle(
                        enc_seta(INPUT_AREG, ENC_FIELD_POINTER, 0, 0, input_base), 0, 0, 0));
      bundles.push_back(enc_bundle(
                        enc_seta(OUTPUT_AREG, ENC_FIELD_POINTER, 0, 0, first_output), 0, 0, 0));
      bundles.push_back(enc_bundle(
                        enc_loop(body_start + body_length - 1, 0, per_lane, 0, 0), 0, 0, 0));

      foreach (body[i]) bundles.push_back(body[i]);
      bundles.push_back(enc_bundle(enc_end(), 0, 0, 0));
      return bundles;
    endfunction

    // One pass of the loop body, as a sequence the packer may reorder
    local function void emit_kernel();

      // Load and convert
      load(W0);
      load(W1);
      load(W2);
      load(W3);
      load(W4);
      convert(M00, W0, 0);
      convert(M01, W0, 1);
      convert(M11, W2, 0);

      // Inverse of A by adjugate
      sum2(DET, 0, 0, M00, M11, MOD_NONE, M01, M01, MOD_NEG | MOD_CONJ_A);
      reciprocal(RDET, DET);

      // Rest of the matrix, behind the reciprocal on slot 1
      convert(M02, W1, 0);
      convert(M12, W2, 1);
      convert(M03, W1, 1);
      convert(M13, W3, 0);
      convert(M22, W3, 1);
      convert(M23, W4, 0);
      convert(M33, W4, 1);

      // A^-1 from the adjugate
      multiply(AI11, M11, RDET, MOD_NONE);
      multiply(AI12, M01, RDET, MOD_NEG);
      multiply(AI22, M00, RDET, MOD_NONE);

      // X = A^-1 B
      sum2(X11, 0, 1, AI11, M02, MOD_NONE, AI12, M12, MOD_NONE);
      sum2(X12, 1, 0, AI11, M03, MOD_NONE, AI12, M13, MOD_NONE);
      sum2(X21, 0, 2, AI12, M02, MOD_CONJ_A, AI22, M12, MOD_NONE);
      sum2(X22, 1, 1, AI12, M03, MOD_CONJ_A, AI22, M13, MOD_NONE);

      // S = D - B^H X
      difference2(S11, M22, 0, 3, M02, X11, MOD_CONJ_A, M12, X21, MOD_CONJ_A);
      difference2(S12, M23, 1, 2, M02, X12, MOD_CONJ_A, M12, X22, MOD_CONJ_A);
      difference2(S22, M33, 0, 0, M03, X12, MOD_CONJ_A, M13, X22, MOD_CONJ_A);

      // Inverse of S by adjugate
      sum2(DETS, 1, 3, S11, S22, MOD_NONE, S12, S12, MOD_NEG | MOD_CONJ_A);
      reciprocal(RDETS, DETS);
      multiply(SI11, S22, RDETS, MOD_NONE);
      multiply(SI12, S12, RDETS, MOD_NEG);
      multiply(SI22, S11, RDETS, MOD_NONE);
      store(SI11, E22);
      store(SI12, E23);
      store(SI22, E33);

      // Top right, -X S^-1
      sum2(TR11, 0, 1, X11, SI11, MOD_NEG, X12, SI12, MOD_NEG | MOD_CONJ_C);
      sum2(TR12, 1, 0, X11, SI12, MOD_NEG, X12, SI22, MOD_NEG);
      sum2(TR21, 0, 2, X21, SI11, MOD_NEG, X22, SI12, MOD_NEG | MOD_CONJ_C);
      sum2(TR22, 1, 1, X21, SI12, MOD_NEG, X22, SI22, MOD_NEG);
      store(TR11, E02);
      store(TR12, E03);
      store(TR21, E12);
      store(TR22, E13);

      // Top left, A^-1 - (top right) X^H
      difference2(TL11, AI11, 0, 3, TR11, X11, MOD_CONJ_C, TR12, X12, MOD_CONJ_C);
      difference2(TL12, AI12, 1, 2, TR11, X21, MOD_CONJ_C, TR12, X22, MOD_CONJ_C);
      difference2(TL22, AI22, 0, 0, TR21, X21, MOD_CONJ_C, TR22, X22, MOD_CONJ_C);
      store(TL11, E00);
      store(TL12, E01);
      store(TL22, E11);
    endfunction

    // =========================================================================
    // Operation builders
    // =========================================================================

    local function void add_op(bit [31:0] word, kernel_slot_e slot, int read0, int read1, int read2,
                               int write0, int write1);
      kernel_op_t op;
      op.word      = word;
      op.slot      = slot;
      op.reads[0]  = read0;
      op.reads[1]  = read1;
      op.reads[2]  = read2;
      op.writes[0] = write0;
      op.writes[1] = write1;
      ops.push_back(op);
    endfunction

    local function int acc_resource(int unsigned slot, int unsigned index);
      return KERNEL_RES_ACC + int'(4 * slot + index);
    endfunction

    local function kernel_slot_e acc_slot(int unsigned slot);
      return (slot == 0) ? KERNEL_SLOT_C0 : KERNEL_SLOT_C1;
    endfunction

    local function void load(int unsigned vd);
      int ar = KERNEL_RES_AREG + int'(INPUT_AREG);
      add_op(enc_ld64(vd, INPUT_AREG, ENC_MODE_POST, 0, 2), KERNEL_SLOT_LS, ar, KERNEL_RES_NONE,
             KERNEL_RES_NONE, int'(vd), ar);
    endfunction

    // The increment is filled in once the store order is known
    local function void store(int unsigned vs, int unsigned entry);
      int ar = KERNEL_RES_AREG + int'(OUTPUT_AREG);
      store_ops.push_back(ops.size());
      store_sources.push_back(vs);
      store_entries.push_back(entry);
      add_op(enc_st64(vs, OUTPUT_AREG, ENC_MODE_POST, 0, 0), KERNEL_SLOT_LS, int'(vs), ar,
             KERNEL_RES_NONE, ar, KERNEL_RES_NONE);
    endfunction

    local function void convert(int unsigned vd, int unsigned va, int unsigned element);
      add_op(enc_cop(ENC_C_Q2F32, 0, 0, vd, 0, va, 0, 0, 0, 0, 0, 0, element), KERNEL_SLOT_C1,
             int'(va), KERNEL_RES_NONE, KERNEL_RES_NONE, int'(vd), KERNEL_RES_NONE);
    endfunction

    local function void reciprocal(int unsigned vd, int unsigned va);
      add_op(enc_cop(ENC_C_RCP, 0, 0, vd, 0, va, 0, 0, 0, 0, 0, 0, 0), KERNEL_SLOT_C1, int'(va),
             KERNEL_RES_NONE, KERNEL_RES_NONE, int'(vd), KERNEL_RES_NONE);
    endfunction

    // vd = a x c in either compute slot
    local function void multiply(int unsigned vd, int unsigned a, int unsigned c,
                                 bit [2:0] modifiers);
      add_op(enc_cop(ENC_C_MUL, 0, 0, vd, 0, a, c, 0, 0, modifiers[2], modifiers[1], modifiers[0], 0
             ), KERNEL_SLOT_ANY, int'(a), int'(c), KERNEL_RES_NONE, int'(vd), KERNEL_RES_NONE);
    endfunction

    // dst = a1 x c1 + a2 x c2 through one accumulator of the slot
    local function void sum2(int unsigned dst, int unsigned slot, int unsigned acc, int unsigned a1,
                             int unsigned c1, bit [2:0] modifiers1, int unsigned a2,
                             int unsigned c2, bit [2:0] modifiers2);
      int partial = acc_resource(slot, acc);
      add_op(enc_cop(
             ENC_C_MUL, 0, 1, acc, 0, a1, c1, 0, 0, modifiers1[2], modifiers1[1], modifiers1[0], 0),
             acc_slot(slot), int'(a1), int'(c1), KERNEL_RES_NONE, partial, KERNEL_RES_NONE);
      add_op(enc_cop(
             ENC_C_MAC, 0, 0, dst, 0, a2, c2, 1, acc, modifiers2[2], modifiers2[1], modifiers2[0], 0
             ), acc_slot(slot), int'(a2), int'(c2), partial, int'(dst), KERNEL_RES_NONE);
    endfunction

    // dst = base - (a1 x c1 + a2 x c2), the products negated into the accumulator
    local function void difference2(int unsigned dst, int unsigned base, int unsigned slot,
                                    int unsigned acc, int unsigned a1, int unsigned c1,
                                    bit [2:0] modifiers1, int unsigned a2, int unsigned c2,
                                    bit [2:0] modifiers2);
      int       partial = acc_resource(slot, acc);
      bit [2:0] negated1 = modifiers1 | MOD_NEG;
      bit [2:0] negated2 = modifiers2 | MOD_NEG;
      add_op(enc_cop(ENC_C_MUL, 0, 1, acc, 0, a1, c1, 0, 0, negated1[2], negated1[1], negated1[0], 0
             ), acc_slot(slot), int'(a1), int'(c1), KERNEL_RES_NONE, partial, KERNEL_RES_NONE);
      add_op(enc_cop(
             ENC_C_MAC, 0, 1, acc, 0, a2, c2, 1, acc, negated2[2], negated2[1], negated2[0], 0),
             acc_slot(slot), int'(a2), int'(c2), partial, partial, KERNEL_RES_NONE);
      add_op(enc_cop(ENC_C_ADD, 0, 0, dst, 1, acc, base, 0, 0, 0, 0, 0, 0), acc_slot(slot), partial,
             int'(base), KERNEL_RES_NONE, int'(dst), KERNEL_RES_NONE);
    endfunction

    // Post-increments walk the stores in program order and end on the first
    // entry of the next matrix, so the output pointer needs no loop advance.
    local function void link_stores();
      bit [KERNEL_ENTRIES-1:0] covered = '0;
      foreach (store_ops[k]) begin
        int unsigned entry = store_entries[k];
        int          next = (k + 1 < store_ops.size()) ? int'(2 * store_entries[k+1])
                                                       : int'(KERNEL_OUTPUT_WORDS32 + 2 * store_entries[0]);
        int increment = next - int'(2 * entry);
        ops[store_ops[k]].word =
          enc_st64(store_sources[k], OUTPUT_AREG, ENC_MODE_POST, 0, increment);
        covered[entry] = 1'b1;
      end
      if (store_ops.size() != KERNEL_ENTRIES || !(&covered))
        $fatal(1, "ils_kernel: stores do not cover every output entry once");
    endfunction

    // =========================================================================
    // Bundle packer
    // =========================================================================
    // Places each operation in the earliest bundle after the writers of its
    // sources and the last writer of its destinations, and not before the last
    // reader of a destination. A reader in the same bundle still sees the old
    // value, so the result matches the sequence order. Timing is left to the
    // interlocks.

    local function kernel_program_t pack();
      kernel_program_t bundles;
      int              last_write[KERNEL_RES_N];
      int              last_read [KERNEL_RES_N];

      foreach (last_write[r]) begin
        last_write[r] = -1;
        last_read[r]  = 0;
      end

      foreach (ops[i]) begin
        int earliest = 0;
        int placed = -1;
        int position = 0;

        foreach (ops[i].reads[k]) begin
          int r = ops[i].reads[k];
          if (r >= 0 && last_write[r] + 1 > earliest) earliest = last_write[r] + 1;
        end
        foreach (ops[i].writes[k]) begin
          int w = ops[i].writes[k];
          if (w >= 0 && last_write[w] + 1 > earliest) earliest = last_write[w] + 1;
          if (w >= 0 && last_read[w] > earliest) earliest = last_read[w];
        end

        // First bundle with the slot free
        for (int b = earliest; placed < 0; b++) begin
          if (b >= bundles.size()) bundles.push_back('0);
          case (ops[i].slot)
            KERNEL_SLOT_LS: position = 1;
            KERNEL_SLOT_C0: position = 2;
            KERNEL_SLOT_C1: position = 3;
            default:        position = (bundles[b][64+:32] == 0) ? 2 : 3;
          endcase
          if (bundles[b][32*position+:32] == 0) begin
            bundles[b][32*position+:32] = ops[i].word;
            placed                      = b;
          end
        end

        foreach (ops[i].reads[k]) begin
          int r = ops[i].reads[k];
          if (r >= 0 && placed > last_read[r]) last_read[r] = placed;
        end
        foreach (ops[i].writes[k]) begin
          int w = ops[i].writes[k];
          if (w >= 0) last_write[w] = placed;
        end
      end
      return bundles;
    endfunction

    // =========================================================================
    // Data images
    // =========================================================================

    function int unsigned lane_of(int unsigned matrix);
      return matrix % lanes;
    endfunction

    function int unsigned input_address(int unsigned matrix);
      return input_base + (matrix / lanes) * KERNEL_INPUT_WORDS32;
    endfunction

    function int unsigned output_address(int unsigned matrix);
      return output_base + (matrix / lanes) * KERNEL_OUTPUT_WORDS32;
    endfunction

    function int unsigned input_words();
      return per_lane * KERNEL_INPUT_WORDS32;
    endfunction

    function int unsigned output_words();
      return per_lane * KERNEL_OUTPUT_WORDS32;
    endfunction

    // Lane-major input words from input_base, padded to a whole lane row
    function kernel_image_t input_image(const ref kernel_input_t batch[$]);
      kernel_image_t image = new[lanes];
      foreach (image[lane]) image[lane] = new[input_words()];
      for (int unsigned matrix = 0; matrix < per_lane * lanes; matrix++) begin
        int unsigned lane = lane_of(matrix);
        int unsigned word = input_address(matrix) - input_base;
        for (int unsigned entry = 0; entry < KERNEL_ENTRIES; entry++) begin
          if (matrix < batch.size()) image[lane][word+entry] = batch[matrix][entry];
          else
            image[lane][word+entry] = (entry inside {E00, E11, E22, E33}) ? KERNEL_PAD_DIAGONAL : '0;
        end
      end
      return image;
    endfunction

    // Results of the batch from lane-major output words read from output_base
    function void read_outputs(const ref kernel_image_t image, ref kernel_output_t results[$]);
      results.delete();
      for (int unsigned matrix = 0; matrix < batch_size; matrix++) begin
        kernel_output_t value;
        int unsigned    lane = lane_of(matrix);
        int unsigned    word = output_address(matrix) - output_base;
        for (int unsigned entry = 0; entry < KERNEL_ENTRIES; entry++)
        value[entry] = {image[lane][word+2*entry+1], image[lane][word+2*entry]};
        results.push_back(value);
      end
    endfunction

  endclass

endpackage
