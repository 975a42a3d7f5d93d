// =============================================================================
// ils_mmse_weight_write.sv : Weight staging, rounding and bank writes
// =============================================================================

module ils_mmse_weight_write
  import ils_mmse_pkg::*;
#(
  localparam int unsigned ROW_E_W = 9,
  localparam int unsigned K_IDX_W = $clog2(LAYERS),
  localparam int unsigned MAG_W   = WSUM_W - 1
) (
  input logic clk,
  input logic rst_n,

  // staging buffers
  output logic        [        1:0]            write_product_free,
  input  logic                                 product_write_alloc,
  input  logic                                 product_write_alloc_buffer,
  input  logic        [K_IDX_W-1:0]            product_write_alloc_row,
  input  mode_e                                product_write_alloc_mode,
  input  logic signed [ROW_E_W-1:0]            product_write_alloc_exponent,
  input  logic                                 product_write_valid,
  input  logic                                 product_write_buffer,
  input  logic        [  ROW_W-1:0]            product_write_antenna,
  input  logic        [        1:0]            product_write_sign,
  input  logic        [        1:0][MAG_W-1:0] product_write_magnitude,

  // apply shadow bank
  output logic        weight_apply_we,
  output logic  [1:0] weight_apply_tile,
  output logic  [3:0] weight_apply_index,
  output logic        weight_apply_column,
  output beat_t       weight_apply_data,
  input  logic        apply_weight_commit_ready,

  // commit
  input  logic                         commit_write_fire,
  output logic                         write_commit_last,
  output logic [LAYERS-1:0][EXP_W-1:0] write_commit_exponent
);

  localparam int unsigned BUFFERS = 2;
  localparam int unsigned P_W = $clog2(MAG_W);
  localparam int unsigned ALIGN_SHIFT_W = 6;
  localparam int unsigned ALIGN_W = MAG_W + 17;
  localparam int unsigned TILE_W = 2;
  localparam logic [ROW_W-1:0] LAST_ANTENNA = ROW_W'(ANTENNAS - 1);
  localparam logic [K_IDX_W-1:0] LAST_ROW = K_IDX_W'(LAYERS - 1);
  localparam logic [TILE_W-1:0] LAST_TILE = TILE_W'(TILES - 1);
  localparam logic signed [ROW_E_W:0] DETECT_OFFSET = 10'sd22;
  localparam logic signed [ROW_E_W:0] PRECODE_OFFSET = 10'sd24;

  typedef enum logic [1:0] {
    BUFFER_FREE    = 2'd0,
    BUFFER_FILLING = 2'd1,
    BUFFER_FULL    = 2'd2
  } buffer_state_e;

  // ===========================================================================
  // Staging buffers
  // ===========================================================================

  buffer_state_e                                state_q    [BUFFERS];
  logic          [ K_IDX_W-1:0]                 row_q      [BUFFERS];
  mode_e                                        mode_q     [BUFFERS];
  logic signed   [ ROW_E_W-1:0]                 exponent_q [BUFFERS];
  logic          [   MAG_W-1:0]                 peak_q     [BUFFERS];
  logic          [ANTENNAS-1:0][1:0]            sign_q     [BUFFERS];
  logic          [ANTENNAS-1:0][1:0][MAG_W-1:0] magnitude_q[BUFFERS];

  logic                                         valid_w0;
  logic                                         buffer_w0;
  logic          [  TILE_W-1:0]                 tile_w0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q[0] <= BUFFER_FREE;
      state_q[1] <= BUFFER_FREE;
    end else begin
      for (int buffer = 0; buffer < BUFFERS; buffer++) begin
        if (product_write_alloc && (product_write_alloc_buffer == 1'(buffer))) begin
          state_q[buffer] <= BUFFER_FILLING;
        end else if (product_write_valid && (product_write_buffer == 1'(buffer))
                     && (product_write_antenna == LAST_ANTENNA)) begin
          state_q[buffer] <= BUFFER_FULL;
        end else if (valid_w0 && (buffer_w0 == 1'(buffer)) && (tile_w0 == LAST_TILE)) begin
          state_q[buffer] <= BUFFER_FREE;
        end
      end
    end
  end

  // The row peak is the OR of every magnitude, enough to find the top bit
  always_ff @(posedge clk) begin
    for (int buffer = 0; buffer < BUFFERS; buffer++) begin
      if (product_write_alloc && (product_write_alloc_buffer == 1'(buffer))) begin
        row_q[buffer]      <= product_write_alloc_row;
        mode_q[buffer]     <= product_write_alloc_mode;
        exponent_q[buffer] <= product_write_alloc_exponent;
      end
      if (product_write_valid && (product_write_buffer == 1'(buffer))) begin
        if (product_write_antenna == '0) begin
          peak_q[buffer] <= product_write_magnitude[0] | product_write_magnitude[1];
        end else begin
          peak_q[buffer] <= peak_q[buffer] | product_write_magnitude[0]
                          | product_write_magnitude[1];
        end
      end
      for (int antenna = 0; antenna < ANTENNAS; antenna++) begin
        if (product_write_valid && (product_write_buffer == 1'(buffer))
            && (product_write_antenna == ROW_W'(antenna))) begin
          sign_q[buffer][antenna]      <= product_write_sign;
          magnitude_q[buffer][antenna] <= product_write_magnitude;
        end
      end
    end
  end

  assign write_product_free[0] = state_q[0] == BUFFER_FREE;
  assign write_product_free[1] = state_q[1] == BUFFER_FREE;

  // ===========================================================================
  // Tile issue
  // ===========================================================================

  // After the last row of a set is issued, nothing more is issued until the
  // commit, and the bank is written only while the apply unit offers it.
  logic              read_buffer_q;
  logic              hold_q;
  logic              issue;
  logic [TILE_W-1:0] tile_q;
  logic              set_last_issue;

  assign issue = (state_q[read_buffer_q] == BUFFER_FULL) && apply_weight_commit_ready && !hold_q;
  assign set_last_issue = issue && (tile_q == LAST_TILE) && (row_q[read_buffer_q] == LAST_ROW);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_buffer_q <= 1'b0;
      tile_q        <= '0;
      hold_q        <= 1'b0;
      valid_w0      <= 1'b0;
    end else begin
      valid_w0 <= issue;
      if (issue) begin
        tile_q <= tile_q + 1'b1;
        if (tile_q == LAST_TILE) begin
          read_buffer_q <= !read_buffer_q;
        end
      end
      if (set_last_issue) begin
        hold_q <= 1'b1;
      end else if (commit_write_fire) begin
        hold_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      buffer_w0 <= read_buffer_q;
      tile_w0   <= tile_q;
    end
  end

  // ===========================================================================
  // Row scale
  // ===========================================================================

  logic        [          P_W-1:0] peak_bit_w0;
  logic                            peak_zero_w0;
  logic signed [        ROW_E_W:0] detect_exponent_w0;
  logic signed [        ROW_E_W:0] precode_shift_w0;
  logic        [ALIGN_SHIFT_W-1:0] shift_w0;
  logic        [        EXP_W-1:0] row_exponent_w0;
  mode_e                           mode_w0;
  logic signed [      ROW_E_W-1:0] exponent_w0;
  logic        [        MAG_W-1:0] peak_w0;

  assign mode_w0     = mode_q[buffer_w0];
  assign exponent_w0 = exponent_q[buffer_w0];
  assign peak_w0     = peak_q[buffer_w0];

  always_comb begin
    peak_bit_w0 = '0;
    for (int bit_index = 0; bit_index < MAG_W; bit_index++) begin
      if (peak_w0[bit_index]) begin
        peak_bit_w0 = P_W'(bit_index);
      end
    end
    peak_zero_w0 = peak_w0 == '0;

    // Detection aligns the peak to bit 14, precoding scales by 2^(E-8). The
    // shift counts down from 17 fraction bits, with one kept for rounding.
    detect_exponent_w0 = $signed({4'b0, peak_bit_w0}) + (ROW_E_W + 1)'(exponent_w0) - DETECT_OFFSET;
    precode_shift_w0 = PRECODE_OFFSET - (ROW_E_W + 1)'(exponent_w0);

    if (mode_w0 == MODE_DETECT) begin
      shift_w0 = ALIGN_SHIFT_W'(peak_bit_w0) + ALIGN_SHIFT_W'(2);
      if (peak_zero_w0) begin
        row_exponent_w0 = '0;
      end else if (detect_exponent_w0 < (ROW_E_W + 1)'(EXP_MIN)) begin
        row_exponent_w0 = EXP_MIN;
      end else if (detect_exponent_w0 > (ROW_E_W + 1)'(EXP_MAX)) begin
        row_exponent_w0 = EXP_MAX;
      end else begin
        row_exponent_w0 = EXP_W'(detect_exponent_w0);
      end
    end else begin
      if (precode_shift_w0 < 0) begin
        shift_w0 = '0;
      end else if (precode_shift_w0 > (ROW_E_W + 1)'(2 ** ALIGN_SHIFT_W - 1)) begin
        shift_w0 = '1;
      end else begin
        shift_w0 = ALIGN_SHIFT_W'(precode_shift_w0);
      end
      row_exponent_w0 = EXP_PRECODE;
    end
  end

  logic [LAYERS-1:0][EXP_W-1:0] row_exponent_q;

  always_ff @(posedge clk) begin
    for (int row = 0; row < LAYERS; row++) begin
      if (valid_w0 && (row_q[buffer_w0] == K_IDX_W'(row))) begin
        row_exponent_q[row] <= row_exponent_w0;
      end
    end
  end

  assign write_commit_exponent = row_exponent_q;

  // ===========================================================================
  // Stage w1: tile read
  // ===========================================================================

  logic                                      valid_w1;
  logic                                      last_w1;
  logic  [       TILE_W-1:0]                 tile_w1;
  logic  [      K_IDX_W-1:0]                 row_w1;
  mode_e                                     mode_w1;
  logic  [ALIGN_SHIFT_W-1:0]                 shift_w1;
  logic  [    TILE_SIZE-1:0][1:0]            sign_w1;
  logic  [    TILE_SIZE-1:0][1:0][MAG_W-1:0] magnitude_w1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_w1 <= 1'b0;
    end else begin
      valid_w1 <= valid_w0;
    end
  end

  // precoding writes conj(W), so the imaginary sign flips
  always_ff @(posedge clk) begin
    if (valid_w0) begin
      last_w1  <= (tile_w0 == LAST_TILE) && (row_q[buffer_w0] == LAST_ROW);
      tile_w1  <= tile_w0;
      row_w1   <= row_q[buffer_w0];
      mode_w1  <= mode_w0;
      shift_w1 <= shift_w0;
      for (int entry = 0; entry < TILE_SIZE; entry++) begin
        sign_w1[entry][0] <= sign_q[buffer_w0][{tile_w0, 4'(entry)}][0];
        sign_w1[entry][1] <= sign_q[buffer_w0][{tile_w0, 4'(entry)}][1] ^ (mode_w0 == MODE_PRECODE);
        magnitude_w1[entry] <= magnitude_q[buffer_w0][{tile_w0, 4'(entry)}];
      end
    end
  end

  // ===========================================================================
  // Stage w2: alignment
  // ===========================================================================

  logic                             valid_w2;
  logic                             last_w2;
  logic  [   TILE_W-1:0]            tile_w2;
  logic  [  K_IDX_W-1:0]            row_w2;
  mode_e                            mode_w2;
  logic  [TILE_SIZE-1:0][1:0]       sign_w2;
  logic  [TILE_SIZE-1:0][1:0]       large_w2;
  logic  [TILE_SIZE-1:0][1:0][16:0] half_w2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_w2 <= 1'b0;
    end else begin
      valid_w2 <= valid_w1;
    end
  end

  // The value times two, truncated, sits in the low 17 bits after the shift.
  // Anything left above them saturates whatever the sign.
  logic [TILE_SIZE-1:0][1:0]       large_w1;
  logic [TILE_SIZE-1:0][1:0][16:0] half_w1;

  always_comb begin
    for (int entry = 0; entry < TILE_SIZE; entry++) begin
      for (int part = 0; part < 2; part++) begin
        logic [ALIGN_W-1:0] aligned;
        aligned               = {magnitude_w1[entry][part], 17'b0} >> shift_w1;
        large_w1[entry][part] = aligned[ALIGN_W-1:17] != '0;
        half_w1[entry][part]  = aligned[16:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_w1) begin
      last_w2  <= last_w1;
      tile_w2  <= tile_w1;
      row_w2   <= row_w1;
      mode_w2  <= mode_w1;
      sign_w2  <= sign_w1;
      large_w2 <= large_w1;
      half_w2  <= half_w1;
    end
  end

  // ===========================================================================
  // Stage w3: rounding and saturation
  // ===========================================================================

  logic                write_valid_w3;
  logic                last_w3;
  logic  [ TILE_W-1:0] tile_w3;
  logic  [K_IDX_W-1:0] row_w3;
  mode_e               mode_w3;
  beat_t               data_w3;
  beat_t               data_w2;

  always_comb begin
    for (int entry = 0; entry < TILE_SIZE; entry++) begin
      logic [1:0][15:0] value;
      for (int part = 0; part < 2; part++) begin
        logic [16:0] rounded;
        rounded = 17'(({1'b0, half_w2[entry][part]} + 18'd1) >> 1);
        if (!sign_w2[entry][part]) begin
          value[part] = (large_w2[entry][part] || rounded > 17'd32767) ? 16'h7FFF : rounded[15:0];
        end else begin
          value[part] = (large_w2[entry][part] || rounded > 17'd32768) ? 16'h8000 : 16'(-rounded);
        end
      end
      data_w2[entry].re = value[0];
      data_w2[entry].im = value[1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_w3 <= 1'b0;
    end else begin
      write_valid_w3 <= valid_w2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_w2) begin
      last_w3 <= last_w2;
      tile_w3 <= tile_w2;
      row_w3  <= row_w2;
      mode_w3 <= mode_w2;
      data_w3 <= data_w2;
    end
  end

  assign weight_apply_we     = write_valid_w3;
  assign weight_apply_tile   = tile_w3;
  assign weight_apply_index  = row_w3;
  assign weight_apply_column = mode_w3 == MODE_PRECODE;
  assign weight_apply_data   = data_w3;
  assign write_commit_last   = write_valid_w3 && last_w3;

endmodule
