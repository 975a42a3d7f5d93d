// =============================================================================
// ils_mmse_apply_bank.sv : Apply weight banks and bank swap
// =============================================================================

module ils_mmse_apply_bank
  import ils_mmse_pkg::*;
#(
  parameter int unsigned SHIFT_LIMIT_W = 7
) (
  input logic clk,
  input logic rst_n,

  // shadow bank writes and commit
  input  logic              weight_apply_we,
  input  logic        [1:0] weight_apply_tile,
  input  logic        [3:0] weight_apply_index,
  input  logic              weight_apply_column,
  input  beat_t             weight_apply_data,
  input  logic              weight_apply_commit_valid,
  output logic              apply_weight_commit_ready,
  input  weight_set_t       weight_apply_set,

  // active bank
  input  logic                                           issue_bank_release,
  input  logic        [          1:0]                    issue_bank_tile,
  output logic                                           bank_issue_loaded,
  output weight_set_t                                    bank_issue_set,
  output logic        [     RE_W-2:0]                    bank_issue_re_last,
  output logic signed [TILE_SIZE-1:0][SHIFT_LIMIT_W-1:0] bank_issue_shift,
  output beat_t       [TILE_SIZE-1:0]                    bank_issue_tile,

  // bank state, for the checker
  output logic       bank_active,
  output logic [1:0] bank_loaded,
  output logic       bank_commit
);

  localparam int unsigned BANKS = 2;
  localparam int signed SHIFT_LEFT_MAX = 16;
  localparam int signed SHIFT_RIGHT_MAX = -40;

  // ===========================================================================
  // Bank state
  // ===========================================================================

  logic             active_q;
  logic [BANKS-1:0] loaded_q;
  logic             commit_ready_q;
  logic             shadow;
  logic             commit_fire;
  logic             active_next;
  logic [BANKS-1:0] loaded_next;

  assign shadow      = !active_q;
  assign commit_fire = weight_apply_commit_valid && commit_ready_q;

  // A freed bank with the next set committed, even in this cycle, swaps at
  // once, so the next set's first pass can follow the last weight read.
  always_comb begin
    loaded_next = loaded_q;
    if (issue_bank_release) begin
      loaded_next[active_q] = 1'b0;
    end
    if (commit_fire) begin
      loaded_next[shadow] = 1'b1;
    end
    active_next = active_q;
    if (!loaded_next[active_q]) begin
      if (loaded_next[shadow]) begin
        active_next = shadow;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q       <= 1'b0;
      loaded_q       <= '0;
      commit_ready_q <= 1'b0;
    end else begin
      active_q       <= active_next;
      loaded_q       <= loaded_next;
      commit_ready_q <= !loaded_next[!active_next];
    end
  end

  assign apply_weight_commit_ready = commit_ready_q;
  assign bank_issue_loaded         = loaded_q[active_q];
  assign bank_active               = active_q;
  assign bank_loaded               = loaded_q;
  assign bank_commit               = commit_fire;

  // ===========================================================================
  // Set records
  // ===========================================================================

  weight_set_t                                    set_q        [BANKS];
  logic        [     RE_W-2:0]                    re_last_q    [BANKS];
  logic signed [TILE_SIZE-1:0][SHIFT_LIMIT_W-1:0] shift_q      [BANKS];
  logic        [     RE_W-2:0]                    re_last_next;
  logic signed [TILE_SIZE-1:0][SHIFT_LIMIT_W-1:0] shift_next;
  logic        [     RE_W-1:0]                    re_count;
  logic signed [      EXP_W:0]                    shift_sum;

  // RES out of range runs 4,096 REs
  always_comb begin
    re_count     = weight_apply_set.inv.set.desc.re_count;
    re_last_next = re_count[RE_W-2:0] - 1'b1;
    if (re_count == '0 || re_count > RE_W'(RE_MAX)) begin
      re_last_next = '1;
    end
  end

  always_comb begin
    for (int r = 0; r < TILE_SIZE; r++) begin
      if (weight_apply_set.inv.set.desc.mode == MODE_PRECODE) begin
        shift_sum = (EXP_W + 1)'(EXP_PRECODE);
      end else begin
        shift_sum = (EXP_W + 1)'($signed(weight_apply_set.exponent[r]));
      end
      shift_sum = shift_sum + (EXP_W + 1)'(weight_apply_set.inv.set.desc.shift);
      if (shift_sum > (EXP_W + 1)'(SHIFT_LEFT_MAX)) begin
        shift_next[r] = SHIFT_LIMIT_W'(SHIFT_LEFT_MAX);
      end else if (shift_sum < (EXP_W + 1)'(SHIFT_RIGHT_MAX)) begin
        shift_next[r] = SHIFT_LIMIT_W'(SHIFT_RIGHT_MAX);
      end else begin
        shift_next[r] = SHIFT_LIMIT_W'(shift_sum);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      if (commit_fire && shadow == 1'(b)) begin
        set_q[b]     <= weight_apply_set;
        re_last_q[b] <= re_last_next;
        shift_q[b]   <= shift_next;
      end
    end
  end

  assign bank_issue_set     = set_q[active_q];
  assign bank_issue_re_last = re_last_q[active_q];
  assign bank_issue_shift   = shift_q[active_q];

  // ===========================================================================
  // Weights
  // ===========================================================================

  beat_t [TILE_SIZE-1:0] weight_rows[BANKS][TILES];

  // Each row is its own register, so that elaboration sees 2,048 small
  // enabled flops rather than one array under 2,048 partial writes.
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar t = 0; t < TILES; t++) begin : g_tile
      for (genvar r = 0; r < TILE_SIZE; r++) begin : g_row
        beat_t                 row_q;
        logic                  row_write;
        logic  [TILE_SIZE-1:0] column_write;

        // A row write fills row index of the tile, a column write column index
        assign row_write = weight_apply_we && shadow == 1'(b) && weight_apply_tile == 2'(t)
                         && !weight_apply_column && weight_apply_index == 4'(r);

        for (genvar c = 0; c < TILE_SIZE; c++) begin : g_cell
          assign column_write[c] = weight_apply_we && shadow == 1'(b)
                                 && weight_apply_tile == 2'(t) && weight_apply_column
                                 && weight_apply_index == 4'(c);

          always_ff @(posedge clk) begin
            if (row_write) begin
              row_q[c] <= weight_apply_data[c];
            end else if (column_write[c]) begin
              row_q[c] <= weight_apply_data[r];
            end
          end
        end

        assign weight_rows[b][t][r] = row_q;
      end
    end
  end

  assign bank_issue_tile = weight_rows[active_q][issue_bank_tile];

endmodule
