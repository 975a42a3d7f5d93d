// =============================================================================
// ils_mmse_weight_convert.sv : Row conversion of B to fixed point
// =============================================================================

module ils_mmse_weight_convert
  import ils_mmse_pkg::*;
#(
  localparam int unsigned PARTS   = 2 * LAYERS,
  localparam int unsigned ROW_E_W = 9,
  localparam int unsigned K_IDX_W = $clog2(LAYERS)
) (
  input logic clk,
  input logic rst_n,

  // rows of B
  input  logic               inv_weight_valid,
  output logic               weight_inv_ready,
  input  frow_t              inv_weight_row,
  input  logic               inv_weight_last,
  input  logic  [SLOT_W-1:0] inv_convert_slot,
  input  mode_e              inv_convert_mode,

  // set record queue
  input  logic record_convert_ready,
  output logic convert_record_push,

  // next row for the products
  output logic                      convert_product_valid,
  output logic        [K_IDX_W-1:0] convert_product_row,
  output logic        [ SLOT_W-1:0] convert_product_slot,
  output mode_e                     convert_product_mode,
  output logic signed [ROW_E_W-1:0] convert_product_exponent,
  input  logic                      product_convert_take,

  // operand load, which frees the row
  input  logic                                product_convert_load,
  input  logic [K_IDX_W-1:0]                  product_convert_load_row,
  output logic [ LAYERS-1:0][1:0][QROW_W-1:0] convert_product_q
);

  localparam int unsigned SIG_W = 24;
  localparam int unsigned FIELD_W = 8;
  localparam int unsigned DISTANCE_W = 5;
  localparam logic [FIELD_W-1:0] BIAS = 8'd127;

  // ===========================================================================
  // Accept
  // ===========================================================================

  logic               active_q;
  logic [K_IDX_W-1:0] in_row_q;
  logic [ LAYERS-1:0] row_busy_q;
  logic               accept;

  // Ready waits for active_q, since the row flags reset to free
  assign weight_inv_ready = active_q && !row_busy_q[in_row_q]
                          && ((in_row_q != '0) || record_convert_ready);
  assign accept = inv_weight_valid && weight_inv_ready;
  assign convert_record_push = accept && (in_row_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      in_row_q <= '0;
    end else begin
      active_q <= 1'b1;
      if (accept) begin
        in_row_q <= inv_weight_last ? '0 : in_row_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Stage c1: row register
  // ===========================================================================

  logic                valid_c1;
  frow_t               row_c1;
  logic  [K_IDX_W-1:0] k_c1;
  logic  [ SLOT_W-1:0] slot_c1;
  mode_e               mode_c1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c1 <= 1'b0;
    end else begin
      valid_c1 <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      row_c1  <= inv_weight_row;
      k_c1    <= in_row_q;
      slot_c1 <= inv_convert_slot;
      mode_c1 <= inv_convert_mode;
    end
  end

  // ===========================================================================
  // Decode and largest exponent
  // ===========================================================================

  // Subnormals share exponent field 1 with the smallest normals, and zero
  // components take field 0 so that they never win the maximum.
  logic [  PARTS-1:0]              sign_c1;
  logic [  PARTS-1:0][  SIG_W-1:0] sig_c1;
  logic [  PARTS-1:0][FIELD_W-1:0] field_c1;
  logic [FIELD_W-1:0]              max_field_c1;

  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      logic [31:0] bits;
      bits          = (part % 2 == 0) ? row_c1[part/2].re : row_c1[part/2].im;
      sign_c1[part] = bits[31];
      sig_c1[part]  = {bits[30:23] != '0, bits[22:0]};
      if (bits[30:0] == '0) begin
        field_c1[part] = '0;
      end else if (bits[30:23] == '0) begin
        field_c1[part] = 8'd1;
      end else begin
        field_c1[part] = bits[30:23];
      end
    end
  end

  // balanced maximum tree
  logic [   PARTS-1:0][FIELD_W-1:0] max_level1;
  logic [ PARTS/2-1:0][FIELD_W-1:0] max_level2;
  logic [ PARTS/4-1:0][FIELD_W-1:0] max_level3;
  logic [ PARTS/8-1:0][FIELD_W-1:0] max_level4;
  logic [PARTS/16-1:0][FIELD_W-1:0] max_level5;

  always_comb begin
    max_level1 = field_c1;
    for (int i = 0; i < PARTS / 2; i++) begin
      max_level2[i] = (max_level1[2*i] > max_level1[2*i+1]) ? max_level1[2*i] : max_level1[2*i+1];
    end
    for (int i = 0; i < PARTS / 4; i++) begin
      max_level3[i] = (max_level2[2*i] > max_level2[2*i+1]) ? max_level2[2*i] : max_level2[2*i+1];
    end
    for (int i = 0; i < PARTS / 8; i++) begin
      max_level4[i] = (max_level3[2*i] > max_level3[2*i+1]) ? max_level3[2*i] : max_level3[2*i+1];
    end
    for (int i = 0; i < PARTS / 16; i++) begin
      max_level5[i] = (max_level4[2*i] > max_level4[2*i+1]) ? max_level4[2*i] : max_level4[2*i+1];
    end
    max_field_c1 = (max_level5[0] > max_level5[1]) ? max_level5[0] : max_level5[1];
  end

  // ===========================================================================
  // Stage c2: alignment
  // ===========================================================================

  logic                             valid_c2;
  logic  [  PARTS-1:0]              sign_c2;
  logic  [  PARTS-1:0][  SIG_W-1:0] sig_c2;
  logic  [  PARTS-1:0][FIELD_W-1:0] field_c2;
  logic  [FIELD_W-1:0]              max_field_c2;
  logic  [K_IDX_W-1:0]              k_c2;
  logic  [ SLOT_W-1:0]              slot_c2;
  mode_e                            mode_c2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c2 <= 1'b0;
    end else begin
      valid_c2 <= valid_c1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_c1) begin
      sign_c2      <= sign_c1;
      sig_c2       <= sig_c1;
      field_c2     <= field_c1;
      max_field_c2 <= max_field_c1;
      k_c2         <= k_c1;
      slot_c2      <= slot_c1;
      mode_c2      <= mode_c1;
    end
  end

  // Each significand is shifted with one extra fraction bit, which the
  // rounding step adds in. Distances past the significand give zero.
  logic        [  PARTS-1:0][SIG_W:0] half_c2;
  logic signed [ROW_E_W-1:0]          exponent_c2;

  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      logic [   FIELD_W-1:0] distance;
      logic [DISTANCE_W-1:0] shift;
      distance = max_field_c2 - field_c2[part];
      shift = (distance > FIELD_W'(SIG_W + 1)) ? DISTANCE_W'(SIG_W + 1) : distance[DISTANCE_W-1:0];
      half_c2[part] = {sig_c2[part], 1'b0} >> shift;
    end
    if (max_field_c2 == '0) begin
      exponent_c2 = '0;
    end else begin
      exponent_c2 = $signed({1'b0, max_field_c2}) - $signed({1'b0, BIAS});
    end
  end

  // ===========================================================================
  // Stage c3: rounding and sign
  // ===========================================================================

  logic                               valid_c3;
  logic        [  PARTS-1:0]          sign_c3;
  logic        [  PARTS-1:0][SIG_W:0] half_c3;
  logic signed [ROW_E_W-1:0]          exponent_c3;
  logic        [K_IDX_W-1:0]          k_c3;
  logic        [ SLOT_W-1:0]          slot_c3;
  mode_e                              mode_c3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c3 <= 1'b0;
    end else begin
      valid_c3 <= valid_c2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_c2) begin
      sign_c3     <= sign_c2;
      half_c3     <= half_c2;
      exponent_c3 <= exponent_c2;
      k_c3        <= k_c2;
      slot_c3     <= slot_c2;
      mode_c3     <= mode_c2;
    end
  end

  // ties round away from zero on the magnitude
  logic [LAYERS-1:0][1:0][QROW_W-1:0] q_c3;

  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      logic [SIG_W:0] rounded;
      rounded              = (half_c3[part] + 1'b1) >> 1;
      q_c3[part/2][part%2] = sign_c3[part] ? QROW_W'(-rounded) : QROW_W'(rounded);
    end
  end

  // ===========================================================================
  // Row store
  // ===========================================================================

  // Row k of every set lands in entry k. An entry is claimed when its row is
  // accepted and freed when the products load it as their operand.
  logic        [ LAYERS-1:0]                              row_full_q;
  logic        [K_IDX_W-1:0]                              head_q;
  logic        [ LAYERS-1:0][LAYERS-1:0][1:0][QROW_W-1:0] store_q_q;
  logic        [ LAYERS-1:0][SLOT_W-1:0]                  store_slot_q;
  logic        [ LAYERS-1:0]                              store_mode_q;
  logic signed [ROW_E_W-1:0]                              store_exponent_q[LAYERS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_busy_q <= '0;
      row_full_q <= '0;
      head_q     <= '0;
    end else begin
      for (int row = 0; row < LAYERS; row++) begin
        if (accept && (in_row_q == K_IDX_W'(row))) begin
          row_busy_q[row] <= 1'b1;
        end else if (product_convert_load && (product_convert_load_row == K_IDX_W'(row))) begin
          row_busy_q[row] <= 1'b0;
        end
        if (valid_c3 && (k_c3 == K_IDX_W'(row))) begin
          row_full_q[row] <= 1'b1;
        end else if (product_convert_take && (head_q == K_IDX_W'(row))) begin
          row_full_q[row] <= 1'b0;
        end
      end
      if (product_convert_take) begin
        head_q <= head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int row = 0; row < LAYERS; row++) begin
      if (valid_c3 && (k_c3 == K_IDX_W'(row))) begin
        store_q_q[row]        <= q_c3;
        store_slot_q[row]     <= slot_c3;
        store_mode_q[row]     <= mode_c3;
        store_exponent_q[row] <= exponent_c3;
      end
    end
  end

  assign convert_product_valid    = row_full_q[head_q];
  assign convert_product_row      = head_q;
  assign convert_product_slot     = store_slot_q[head_q];
  assign convert_product_mode     = mode_e'(store_mode_q[head_q]);
  assign convert_product_exponent = store_exponent_q[head_q];
  assign convert_product_q        = store_q_q[product_convert_load_row];

endmodule
