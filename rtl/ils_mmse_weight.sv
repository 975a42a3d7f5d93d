// =============================================================================
// ils_mmse_weight.sv : MMSE weight products and apply bank writes
// =============================================================================

module ils_mmse_weight
  import ils_mmse_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic [TIME_W-1:0] time_weight_now,

  // rows of B from the inversion
  input  logic     inv_weight_valid,
  output logic     weight_inv_ready,
  input  frow_t    inv_weight_row,
  input  logic     inv_weight_last,
  input  inv_set_t inv_weight_set,

  // channel buffer reads
  output logic              weight_hbuf_re,
  output logic [SLOT_W-1:0] weight_hbuf_slot,
  output logic [ ROW_W-1:0] weight_hbuf_row,
  input  logic [BEAT_W-1:0] hbuf_weight_data,
  output logic              weight_hbuf_release,
  output logic [SLOT_W-1:0] weight_hbuf_release_slot,

  // apply shadow bank
  output logic              weight_apply_we,
  output logic        [1:0] weight_apply_tile,
  output logic        [3:0] weight_apply_index,
  output logic              weight_apply_column,
  output beat_t             weight_apply_data,
  output logic              weight_apply_commit_valid,
  input  logic              apply_weight_commit_ready,
  output weight_set_t       weight_apply_set
);

  localparam int unsigned ROW_E_W = 9;
  localparam int unsigned K_IDX_W = $clog2(LAYERS);
  localparam int unsigned MAG_W = WSUM_W - 1;
  localparam int unsigned RECORDS = 2;

  // ===========================================================================
  // Set records
  // ===========================================================================

  // A record enters with row 0 of its set and leaves with the commit
  logic     convert_record_push;
  logic     record_convert_ready;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic     record_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  inv_set_t record;
  logic     commit_fire;

  ils_fifo #(
    .entry_t(inv_set_t),
    .DEPTH  (RECORDS)
  ) u_records (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (convert_record_push),
    .in_data  (inv_weight_set),
    .in_ready (record_convert_ready),
    .out_valid(record_valid),
    .out_data (record),
    .out_ready(commit_fire)
  );

  // ===========================================================================
  // Row conversion
  // ===========================================================================

  logic                                       convert_product_valid;
  logic        [K_IDX_W-1:0]                  convert_product_row;
  logic        [ SLOT_W-1:0]                  convert_product_slot;
  mode_e                                      convert_product_mode;
  logic signed [ROW_E_W-1:0]                  convert_product_exponent;
  logic                                       product_convert_take;
  logic                                       product_convert_load;
  logic        [K_IDX_W-1:0]                  product_convert_load_row;
  logic        [ LAYERS-1:0][1:0][QROW_W-1:0] convert_product_q;

  ils_mmse_weight_convert u_convert (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .inv_weight_valid        (inv_weight_valid),
    .weight_inv_ready        (weight_inv_ready),
    .inv_weight_row          (inv_weight_row),
    .inv_weight_last         (inv_weight_last),
    .inv_convert_slot        (inv_weight_set.set.slot),
    .inv_convert_mode        (inv_weight_set.set.desc.mode),
    .record_convert_ready    (record_convert_ready),
    .convert_record_push     (convert_record_push),
    .convert_product_valid   (convert_product_valid),
    .convert_product_row     (convert_product_row),
    .convert_product_slot    (convert_product_slot),
    .convert_product_mode    (convert_product_mode),
    .convert_product_exponent(convert_product_exponent),
    .product_convert_take    (product_convert_take),
    .product_convert_load    (product_convert_load),
    .product_convert_load_row(product_convert_load_row),
    .convert_product_q       (convert_product_q)
  );

  // ===========================================================================
  // Products
  // ===========================================================================

  logic        [        1:0]            write_product_free;
  logic                                 product_write_alloc;
  logic                                 product_write_alloc_buffer;
  logic        [K_IDX_W-1:0]            product_write_alloc_row;
  mode_e                                product_write_alloc_mode;
  logic signed [ROW_E_W-1:0]            product_write_alloc_exponent;
  logic                                 product_write_valid;
  logic                                 product_write_buffer;
  logic        [  ROW_W-1:0]            product_write_antenna;
  logic        [        1:0]            product_write_sign;
  logic        [        1:0][MAG_W-1:0] product_write_magnitude;

  ils_mmse_weight_product u_product (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .convert_product_valid       (convert_product_valid),
    .convert_product_row         (convert_product_row),
    .convert_product_slot        (convert_product_slot),
    .convert_product_mode        (convert_product_mode),
    .convert_product_exponent    (convert_product_exponent),
    .product_convert_take        (product_convert_take),
    .product_convert_load        (product_convert_load),
    .product_convert_load_row    (product_convert_load_row),
    .convert_product_q           (convert_product_q),
    .weight_hbuf_re              (weight_hbuf_re),
    .weight_hbuf_slot            (weight_hbuf_slot),
    .weight_hbuf_row             (weight_hbuf_row),
    .hbuf_weight_data            (hbuf_weight_data),
    .weight_hbuf_release         (weight_hbuf_release),
    .weight_hbuf_release_slot    (weight_hbuf_release_slot),
    .write_product_free          (write_product_free),
    .product_write_alloc         (product_write_alloc),
    .product_write_alloc_buffer  (product_write_alloc_buffer),
    .product_write_alloc_row     (product_write_alloc_row),
    .product_write_alloc_mode    (product_write_alloc_mode),
    .product_write_alloc_exponent(product_write_alloc_exponent),
    .product_write_valid         (product_write_valid),
    .product_write_buffer        (product_write_buffer),
    .product_write_antenna       (product_write_antenna),
    .product_write_sign          (product_write_sign),
    .product_write_magnitude     (product_write_magnitude)
  );

  // ===========================================================================
  // Rounding and bank writes
  // ===========================================================================

  logic                         write_commit_last;
  logic [LAYERS-1:0][EXP_W-1:0] write_commit_exponent;

  ils_mmse_weight_write u_write (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .write_product_free          (write_product_free),
    .product_write_alloc         (product_write_alloc),
    .product_write_alloc_buffer  (product_write_alloc_buffer),
    .product_write_alloc_row     (product_write_alloc_row),
    .product_write_alloc_mode    (product_write_alloc_mode),
    .product_write_alloc_exponent(product_write_alloc_exponent),
    .product_write_valid         (product_write_valid),
    .product_write_buffer        (product_write_buffer),
    .product_write_antenna       (product_write_antenna),
    .product_write_sign          (product_write_sign),
    .product_write_magnitude     (product_write_magnitude),
    .weight_apply_we             (weight_apply_we),
    .weight_apply_tile           (weight_apply_tile),
    .weight_apply_index          (weight_apply_index),
    .weight_apply_column         (weight_apply_column),
    .weight_apply_data           (weight_apply_data),
    .apply_weight_commit_ready   (apply_weight_commit_ready),
    .commit_write_fire           (commit_fire),
    .write_commit_last           (write_commit_last),
    .write_commit_exponent       (write_commit_exponent)
  );

  // ===========================================================================
  // Commit
  // ===========================================================================

  logic              commit_valid_q;
  logic [TIME_W-1:0] latency_q;

  assign commit_fire = commit_valid_q && apply_weight_commit_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_valid_q <= 1'b0;
    end else begin
      if (write_commit_last) begin
        commit_valid_q <= 1'b1;
      end else if (commit_fire) begin
        commit_valid_q <= 1'b0;
      end
    end
  end

  // latency wraps with the time base
  always_ff @(posedge clk) begin
    if (write_commit_last) begin
      latency_q <= time_weight_now - record.set.chan_time;
    end
  end

  assign weight_apply_commit_valid = commit_valid_q;
  assign weight_apply_set = '{inv: record, exponent: write_commit_exponent, latency: latency_q};

endmodule
