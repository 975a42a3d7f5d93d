// =============================================================================
// ils_axi_tb_core.svh : Core load and store traffic on the sub-banks
// =============================================================================

typedef enum int {
  CORE_OFF,
  CORE_RANDOM,
  CORE_HAMMER,
  CORE_CHASE
} core_mode_e;

class core_op;
  bit          valid;
  bit          store;
  bit          wide;
  int          word_index  [LANES];
  int          half        [LANES];
  logic [63:0] data        [LANES];
  logic [63:0] expect_data [LANES];
  bit   [ 1:0] expect_known[LANES];

  function logic [1:0] mask(int lane);
    return wide ? 2'b11 : (half[lane] != 0) ? 2'b10 : 2'b01;
  endfunction
endclass

class core_traffic;
  virtual ils_axi_tb_if #(
    .LANES     (LANES),
    .DMEM_WORDS(DMEM_WORDS),
    .AXI_DATA_W(AXI_DATA_W)
  ) vif;
  ref_memory mem;

  core_mode_e mode = CORE_OFF;
  bit ignore_withhold;
  int unsigned op_pct = 50;
  int unsigned store_pct = 50;
  int unsigned hot_words = 8;
  int unsigned hammer_sub;
  int unsigned hammer_left;

  // issued in cycles x-3 .. x, oldest first
  core_op pipe[4];
  core_op op_m;
  core_op op_d;

  longint unsigned ops;
  longint unsigned withheld;
  longint unsigned halves_checked;

  function new(
    virtual ils_axi_tb_if #(
      .LANES     (LANES),
      .DMEM_WORDS(DMEM_WORDS),
      .AXI_DATA_W(AXI_DATA_W)
    ) vif,
    ref_memory mem);
    this.vif = vif;
    this.mem = mem;
    abort();
  endfunction

  function void abort();
    foreach (pipe[stage]) begin
      pipe[stage] = new();
    end
    op_m            = new();
    op_d            = new();
    vif.core_use_a  = '0;
    vif.core_req_m  = '0;
    vif.core_we_m   = '0;
    vif.core_mask_m = '0;
  endfunction

  function int unsigned pick_sub(int lane);
    case (mode)
      CORE_HAMMER: return hammer_sub;
      CORE_CHASE: begin
        if (vif.wr_beat_valid && (vif.wr_beat_halves[lane] != '0)) begin
          return vif.wr_beat_sub;
        end
        if (vif.rd_beat_valid && vif.rd_beat_lanes[lane]) begin
          return vif.rd_beat_sub;
        end
        return $urandom_range(SUB_BANKS - 1);
      end
      default:     return $urandom_range(SUB_BANKS - 1);
    endcase
  endfunction

  function core_op new_op();
    core_op op = new();
    if ((mode == CORE_OFF) || !vif.rst_n) begin
      return op;
    end
    if (vif.issue_withhold && !ignore_withhold) begin
      withheld++;
      return op;
    end
    if ((mode == CORE_RANDOM) && ($urandom_range(99) >= op_pct)) begin
      return op;
    end
    if (mode == CORE_HAMMER) begin
      if (hammer_left == 0) begin
        hammer_sub  = $urandom_range(SUB_BANKS - 1);
        hammer_left = $urandom_range(20, 80);
      end
      hammer_left--;
    end
    op.valid = 1'b1;
    op.store = $urandom_range(99) < store_pct;
    op.wide  = $urandom_range(1);
    for (int lane = 0; lane < LANES; lane++) begin
      int row;
      if ($urandom_range(99) < 70) begin
        row = $urandom_range((hot_words + SUB_BANKS - 1) / SUB_BANKS - 1);
      end else begin
        row = $urandom_range(ROWS - 1);
      end
      op.word_index[lane] = row * SUB_BANKS + int'(pick_sub(lane));
      op.half[lane]       = $urandom_range(1);
      op.data[lane]       = {$urandom, $urandom};
    end
    ops++;
    return op;
  endfunction

  // =========================================================================
  // Negedge: issue, then drive the A and M stages of the next cycle
  // =========================================================================

  function void drive();
    core_op op = new_op();
    pipe[0] = pipe[1];
    pipe[1] = pipe[2];
    pipe[2] = pipe[3];
    pipe[3] = op;

    for (int lane = 0; lane < LANES; lane++) begin
      vif.core_use_a[lane] = pipe[1].valid
                               ? SUB_BANKS'(1) << (pipe[1].word_index[lane] % SUB_BANKS) : '0;
      vif.core_req_m[lane] = pipe[0].valid;
      vif.core_we_m[lane] = pipe[0].valid && pipe[0].store;
      vif.core_row_m[lane] = ROW_W'(pipe[0].word_index[lane] / SUB_BANKS);
      vif.core_sub_m[lane] = SUB_BANK_W'(pipe[0].word_index[lane] % SUB_BANKS);
      vif.core_mask_m[lane] = pipe[0].valid ? pipe[0].mask(lane) : 2'b00;
      vif.core_data_m[lane] = pipe[0].data[lane];
    end
    op_m = pipe[0];
  endfunction

  // =========================================================================
  // Posedge: load data of the last cycle, then this cycle's M stage
  // =========================================================================

  function void check_d();
    if (!op_d.valid || op_d.store) begin
      return;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      for (int half = 0; half < 2; half++) begin
        if (op_d.mask(lane) [half] && op_d.expect_known[lane][half]) begin
          halves_checked++;
          if (vif.core_data_d[lane][32*half+:32] !== op_d.expect_data[lane][32*half+:32]) begin
            tb_error($sformatf(
                     "core load lane %0d word %0d half %0d read %h, expected %h",
                     lane,
                     op_d.word_index[lane],
                     half,
                     vif.core_data_d[lane][32*half+:32],
                     op_d.expect_data[lane][32*half+:32]
                     ));
          end
        end
      end
    end
  endfunction

  function void sample_reads();
    op_d = op_m;
    if (!op_m.valid) begin
      return;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      int sub = op_m.word_index[lane] % SUB_BANKS;
      if ((vif.wr_mask_m[lane] != '0) && (int'(vif.wr_sub_m) == sub)) begin
        tb_error($sformatf(
                 "lane %0d sub-bank %0d written by the host under a core access", lane, sub));
      end
      if (vif.rd_req_m[lane] && (int'(vif.rd_sub_m) == sub)) begin
        tb_error($sformatf("lane %0d sub-bank %0d read by the host under a core access", lane, sub
                 ));
      end
      if (!op_m.store) begin
        op_m.expect_data[lane]  = mem.word[lane][op_m.word_index[lane]];
        op_m.expect_known[lane] = mem.word_known[lane][op_m.word_index[lane]];
      end
    end
  endfunction

  function void sample_writes();
    if (!op_m.valid || !op_m.store) begin
      return;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      for (int half = 0; half < 2; half++) begin
        if (op_m.mask(lane) [half]) begin
          mem.write_half(lane, op_m.word_index[lane], half, op_m.data[lane][32*half+:32]);
        end
      end
    end
  endfunction
endclass
