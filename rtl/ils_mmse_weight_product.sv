// =============================================================================
// ils_mmse_weight_product.sv : Exact weight products of one row per antenna
// =============================================================================

module ils_mmse_weight_product
  import ils_mmse_pkg::*;
#(
  localparam int unsigned ROW_E_W = 9,
  localparam int unsigned K_IDX_W = $clog2(LAYERS),
  localparam int unsigned MAG_W   = WSUM_W - 1
) (
  input logic clk,
  input logic rst_n,

  // next converted row
  input  logic                      convert_product_valid,
  input  logic        [K_IDX_W-1:0] convert_product_row,
  input  logic        [ SLOT_W-1:0] convert_product_slot,
  input  mode_e                     convert_product_mode,
  input  logic signed [ROW_E_W-1:0] convert_product_exponent,
  output logic                      product_convert_take,

  // operand load
  output logic                                product_convert_load,
  output logic [K_IDX_W-1:0]                  product_convert_load_row,
  input  logic [ LAYERS-1:0][1:0][QROW_W-1:0] convert_product_q,

  // channel buffer reads
  output logic              weight_hbuf_re,
  output logic [SLOT_W-1:0] weight_hbuf_slot,
  output logic [ ROW_W-1:0] weight_hbuf_row,
  input  logic [BEAT_W-1:0] hbuf_weight_data,
  output logic              weight_hbuf_release,
  output logic [SLOT_W-1:0] weight_hbuf_release_slot,

  // staging buffers
  input  logic        [        1:0]            write_product_free,
  output logic                                 product_write_alloc,
  output logic                                 product_write_alloc_buffer,
  output logic        [K_IDX_W-1:0]            product_write_alloc_row,
  output mode_e                                product_write_alloc_mode,
  output logic signed [ROW_E_W-1:0]            product_write_alloc_exponent,
  output logic                                 product_write_valid,
  output logic                                 product_write_buffer,
  output logic        [  ROW_W-1:0]            product_write_antenna,
  output logic        [        1:0]            product_write_sign,
  output logic        [        1:0][MAG_W-1:0] product_write_magnitude
);

  localparam int unsigned PART_W = 34;
  localparam int unsigned PROD_W = 41;
  localparam int unsigned QUAD_W = 43;
  localparam int unsigned GROUPS = LAYERS / 4;
  localparam logic [ROW_W-1:0] LAST_ANTENNA = ROW_W'(ANTENNAS - 1);
  localparam logic [K_IDX_W-1:0] LAST_ROW = K_IDX_W'(LAYERS - 1);

  // ===========================================================================
  // Read issue
  // ===========================================================================

  logic               valid_s0;
  logic [  ROW_W-1:0] antenna_s0;
  logic [K_IDX_W-1:0] k_s0;
  logic [ SLOT_W-1:0] slot_s0;
  logic               buffer_s0;
  logic               alloc_buffer_q;
  logic               continue_row;
  logic               start_row;

  assign continue_row = valid_s0 && (antenna_s0 != LAST_ANTENNA);
  assign start_row = !continue_row && convert_product_valid && write_product_free[alloc_buffer_q];

  assign product_convert_take = start_row;
  assign product_write_alloc = start_row;
  assign product_write_alloc_buffer = alloc_buffer_q;
  assign product_write_alloc_row = convert_product_row;
  assign product_write_alloc_mode = convert_product_mode;
  assign product_write_alloc_exponent = convert_product_exponent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0       <= 1'b0;
      alloc_buffer_q <= 1'b0;
    end else begin
      valid_s0 <= continue_row || start_row;
      if (start_row) begin
        alloc_buffer_q <= !alloc_buffer_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (continue_row) begin
      antenna_s0 <= antenna_s0 + 1'b1;
    end else if (start_row) begin
      antenna_s0 <= '0;
      k_s0       <= convert_product_row;
      slot_s0    <= convert_product_slot;
      buffer_s0  <= alloc_buffer_q;
    end
  end

  assign weight_hbuf_re   = valid_s0;
  assign weight_hbuf_slot = slot_s0;
  assign weight_hbuf_row  = antenna_s0;

  // ===========================================================================
  // Stage s1: channel row returns
  // ===========================================================================

  logic               valid_s1;
  logic [  ROW_W-1:0] antenna_s1;
  logic [K_IDX_W-1:0] k_s1;
  logic               buffer_s1;
  logic               release_s1;
  logic [ SLOT_W-1:0] release_slot_s1;

  // The slot is released as its last row comes back, one cycle after the read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1   <= 1'b0;
      release_s1 <= 1'b0;
    end else begin
      valid_s1   <= valid_s0;
      release_s1 <= valid_s0 && (antenna_s0 == LAST_ANTENNA) && (k_s0 == LAST_ROW);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s0) begin
      antenna_s1      <= antenna_s0;
      k_s1            <= k_s0;
      buffer_s1       <= buffer_s0;
      release_slot_s1 <= slot_s0;
    end
  end

  assign weight_hbuf_release      = release_s1;
  assign weight_hbuf_release_slot = release_slot_s1;

  // The operand row changes with the first antenna of a row, in step with the
  // channel data, so the multipliers see both from the same stage.
  assign product_convert_load     = valid_s1 && (antenna_s1 == '0);
  assign product_convert_load_row = k_s1;

  // ===========================================================================
  // Stage s2: operands
  // ===========================================================================

  logic                                valid_s2;
  logic  [ ROW_W-1:0]                  antenna_s2;
  logic                                buffer_s2;
  beat_t                               channel_s2;
  logic  [LAYERS-1:0][1:0][QROW_W-1:0] operand_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      antenna_s2 <= antenna_s1;
      buffer_s2  <= buffer_s1;
      channel_s2 <= beat_t'(hbuf_weight_data);
    end
    if (product_convert_load) begin
      operand_s2 <= convert_product_q;
    end
  end

  // ===========================================================================
  // Multipliers, first half
  // ===========================================================================

  // With q = a + ib and h = c + id, q conj(h) = (ac + bd) + i(bc - ad). The
  // channel parts are split into a signed high byte and an unsigned low byte,
  // and the two halves are added back in the next stage.
  logic signed [LAYERS-1:0][PART_W-1:0] re_low_s2;
  logic signed [LAYERS-1:0][PART_W-1:0] re_high_s2;
  logic signed [LAYERS-1:0][PART_W-1:0] im_low_s2;
  logic signed [LAYERS-1:0][PART_W-1:0] im_high_s2;

  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      logic signed [PART_W-1:0] a;
      logic signed [PART_W-1:0] b;
      logic signed [PART_W-1:0] c_low;
      logic signed [PART_W-1:0] c_high;
      logic signed [PART_W-1:0] d_low;
      logic signed [PART_W-1:0] d_high;
      a                 = PART_W'($signed(operand_s2[layer][0]));
      b                 = PART_W'($signed(operand_s2[layer][1]));
      c_low             = PART_W'({1'b0, channel_s2[layer].re[7:0]});
      c_high            = PART_W'($signed(channel_s2[layer].re[15:8]));
      d_low             = PART_W'({1'b0, channel_s2[layer].im[7:0]});
      d_high            = PART_W'($signed(channel_s2[layer].im[15:8]));
      re_low_s2[layer]  = a * c_low + b * d_low;
      re_high_s2[layer] = a * c_high + b * d_high;
      im_low_s2[layer]  = b * c_low - a * d_low;
      im_high_s2[layer] = b * c_high - a * d_high;
    end
  end

  // ===========================================================================
  // Stage s3: multipliers, second half
  // ===========================================================================

  logic                                 valid_s3;
  logic        [ ROW_W-1:0]             antenna_s3;
  logic                                 buffer_s3;
  logic signed [LAYERS-1:0][PART_W-1:0] re_low_s3;
  logic signed [LAYERS-1:0][PART_W-1:0] re_high_s3;
  logic signed [LAYERS-1:0][PART_W-1:0] im_low_s3;
  logic signed [LAYERS-1:0][PART_W-1:0] im_high_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      antenna_s3 <= antenna_s2;
      buffer_s3  <= buffer_s2;
      re_low_s3  <= re_low_s2;
      re_high_s3 <= re_high_s2;
      im_low_s3  <= im_low_s2;
      im_high_s3 <= im_high_s2;
    end
  end

  logic signed [LAYERS-1:0][PROD_W-1:0] re_s3;
  logic signed [LAYERS-1:0][PROD_W-1:0] im_s3;

  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      re_s3[layer] = (PROD_W'($signed(re_high_s3[layer])) <<< 8) +
        PROD_W'($signed(re_low_s3[layer]));
      im_s3[layer] = (PROD_W'($signed(im_high_s3[layer])) <<< 8) +
        PROD_W'($signed(im_low_s3[layer]));
    end
  end

  // ===========================================================================
  // Stage s4: first adder level
  // ===========================================================================

  logic                                 valid_s4;
  logic        [ ROW_W-1:0]             antenna_s4;
  logic                                 buffer_s4;
  logic signed [LAYERS-1:0][PROD_W-1:0] re_s4;
  logic signed [LAYERS-1:0][PROD_W-1:0] im_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      antenna_s4 <= antenna_s3;
      buffer_s4  <= buffer_s3;
      re_s4      <= re_s3;
      im_s4      <= im_s3;
    end
  end

  logic signed [GROUPS-1:0][QUAD_W-1:0] re_quad_s4;
  logic signed [GROUPS-1:0][QUAD_W-1:0] im_quad_s4;

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      re_quad_s4[group] = QUAD_W'($signed(re_s4[4*group])) + QUAD_W'($signed(re_s4[4*group+1])) +
        QUAD_W'($signed(re_s4[4*group+2])) + QUAD_W'($signed(re_s4[4*group+3]));
      im_quad_s4[group] = QUAD_W'($signed(im_s4[4*group])) + QUAD_W'($signed(im_s4[4*group+1])) +
        QUAD_W'($signed(im_s4[4*group+2])) + QUAD_W'($signed(im_s4[4*group+3]));
    end
  end

  // ===========================================================================
  // Stage s5: second adder level
  // ===========================================================================

  logic                                 valid_s5;
  logic        [ ROW_W-1:0]             antenna_s5;
  logic                                 buffer_s5;
  logic signed [GROUPS-1:0][QUAD_W-1:0] re_quad_s5;
  logic signed [GROUPS-1:0][QUAD_W-1:0] im_quad_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      antenna_s5 <= antenna_s4;
      buffer_s5  <= buffer_s4;
      re_quad_s5 <= re_quad_s4;
      im_quad_s5 <= im_quad_s4;
    end
  end

  logic signed [WSUM_W-1:0] re_sum_s5;
  logic signed [WSUM_W-1:0] im_sum_s5;

  assign re_sum_s5 = WSUM_W'($signed(
    re_quad_s5[0]
  )) + WSUM_W'($signed(
    re_quad_s5[1]
  )) + WSUM_W'($signed(
    re_quad_s5[2]
  )) + WSUM_W'($signed(
    re_quad_s5[3]
  ));
  assign im_sum_s5 = WSUM_W'($signed(
    im_quad_s5[0]
  )) + WSUM_W'($signed(
    im_quad_s5[1]
  )) + WSUM_W'($signed(
    im_quad_s5[2]
  )) + WSUM_W'($signed(
    im_quad_s5[3]
  ));

  // ===========================================================================
  // Stage s6: sign and magnitude
  // ===========================================================================

  logic                     valid_s6;
  logic        [ ROW_W-1:0] antenna_s6;
  logic                     buffer_s6;
  logic signed [WSUM_W-1:0] re_sum_s6;
  logic signed [WSUM_W-1:0] im_sum_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
    end else begin
      valid_s6 <= valid_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      antenna_s6 <= antenna_s5;
      buffer_s6  <= buffer_s5;
      re_sum_s6  <= re_sum_s5;
      im_sum_s6  <= im_sum_s5;
    end
  end

  // A sum stays below 2^44 in magnitude, so the magnitude never needs the top bit
  logic [MAG_W-1:0] re_magnitude_s6;
  logic [MAG_W-1:0] im_magnitude_s6;

  assign re_magnitude_s6            = MAG_W'(re_sum_s6[WSUM_W-1] ? -re_sum_s6 : re_sum_s6);
  assign im_magnitude_s6            = MAG_W'(im_sum_s6[WSUM_W-1] ? -im_sum_s6 : im_sum_s6);

  assign product_write_valid        = valid_s6;
  assign product_write_buffer       = buffer_s6;
  assign product_write_antenna      = antenna_s6;
  assign product_write_sign         = {im_sum_s6[WSUM_W-1], re_sum_s6[WSUM_W-1]};
  assign product_write_magnitude[0] = re_magnitude_s6;
  assign product_write_magnitude[1] = im_magnitude_s6;

endmodule
