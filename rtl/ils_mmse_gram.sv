// =============================================================================
// ils_mmse_gram.sv : Exact Gram matrix with noise loading
// =============================================================================

module ils_mmse_gram
  import ils_mmse_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // set from ingress
  input  logic chan_gram_valid,
  output logic gram_chan_ready,
  input  set_t chan_gram_set,

  // slot rows, data in the cycle after the request
  output logic              gram_hbuf_re,
  output logic [SLOT_W-1:0] gram_hbuf_slot,
  output logic [ ROW_W-1:0] gram_hbuf_row,
  input  logic [BEAT_W-1:0] hbuf_gram_data,

  // entries of A to the inversion
  output logic  gram_inv_valid,
  input  logic  inv_gram_ready,
  output cf32_t gram_inv_entry,
  output logic  gram_inv_last,
  output set_t  gram_inv_set
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned LANES = 16;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned GROUPS = (UPPER + LANES - 1) / LANES;
  localparam int unsigned GROUP_W = 4;
  localparam int unsigned TABLE_SIZE = (1 << GROUP_W) * LANES;
  localparam int unsigned INDEX_W = $clog2(LAYERS);
  localparam int unsigned PARTS = 2;
  localparam int unsigned PART_RE = 0;
  localparam int unsigned PART_IM = 1;

  localparam int unsigned PRODUCT_W = 32;
  localparam int unsigned TERM_W = PRODUCT_W + 1;
  localparam int unsigned LOW_W = 20;
  localparam int unsigned HIGH_W = GRAM_W - LOW_W;

  localparam int unsigned FIFO_DEPTH = 16;
  localparam int unsigned CREDIT_W = $clog2(FIFO_DEPTH + 1);

  localparam logic [GROUP_W-1:0] LAST_GROUP = GROUP_W'(GROUPS - 1);
  localparam logic [LANE_W-1:0] LAST_LANE = LANE_W'(LANES - 1);
  localparam logic [LANE_W-1:0] LAST_GROUP_LANE = LANE_W'((UPPER - 1) % LANES);
  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(ANTENNAS - 1);
  localparam logic [CREDIT_W-1:0] CREDITS = CREDIT_W'(FIFO_DEPTH);

  // ===========================================================================
  // Entry table
  // ===========================================================================

  typedef struct packed {
    logic [INDEX_W-1:0] row;
    logic [INDEX_W-1:0] col;
  } pair_t;

  // Entry n of the upper triangle, row-major, sits at index n. Lane l of
  // group g is entry 16g + l, and the unused tail of the table repeats (15,15).
  function automatic pair_t [TABLE_SIZE-1:0] build_pairs();
    pair_t       [TABLE_SIZE-1:0] pairs;
    int unsigned                  entry;

    pairs = '1;
    entry = 0;
    for (int unsigned row = 0; row < LAYERS; row++) begin
      for (int unsigned col = row; col < LAYERS; col++) begin
        pairs[entry].row = INDEX_W'(row);
        pairs[entry].col = INDEX_W'(col);
        entry++;
      end
    end
    return pairs;
  endfunction

  localparam pair_t [TABLE_SIZE-1:0] PAIRS = build_pairs();

  function automatic logic [K_W-1:0] used_layers(logic [K_W-1:0] k);
    return (k > K_W'(LAYERS)) ? K_W'(LAYERS) : k;
  endfunction

  // ===========================================================================
  // Set records
  // ===========================================================================

  // Two records, so the next set can be read while the last groups of the
  // previous one are still sent. Each row and entry in flight carries the
  // one-bit tag of its record.
  set_t               record_q         [2];
  logic [    K_W-1:0] record_layers_q  [2];
  logic [        1:0] record_busy_q;
  logic [        1:0] record_busy_next;
  logic               write_tag_q;
  logic               write_tag_next;
  logic               ready_q;
  logic               ready_next;
  logic               accept;
  logic               send_done;
  logic               head_tag;

  logic               read_active_q;
  logic               read_active_next;
  logic               read_tag_q;
  logic [GROUP_W-1:0] read_group_q;
  logic [  ROW_W-1:0] read_row_q;
  logic               read_row_last;
  logic               read_set_last;
  logic               read_go;
  logic               hold_full_q;

  assign accept          = chan_gram_valid && ready_q;
  assign gram_chan_ready = ready_q;

  assign read_row_last   = read_row_q == LAST_ROW;
  assign read_set_last   = read_row_last && (read_group_q == LAST_GROUP);

  // The last row of a group waits until the holding bank is empty, so the
  // group lands on a free bank eight cycles later.
  assign read_go         = read_active_q && (!read_row_last || !hold_full_q);

  always_comb begin
    read_active_next = read_active_q;
    if (accept) begin
      read_active_next = 1'b1;
    end else if (read_go && read_set_last) begin
      read_active_next = 1'b0;
    end

    record_busy_next = record_busy_q;
    if (send_done) begin
      record_busy_next[head_tag] = 1'b0;
    end
    if (accept) begin
      record_busy_next[write_tag_q] = 1'b1;
    end

    write_tag_next = write_tag_q ^ accept;
    ready_next     = !read_active_next && !record_busy_next[write_tag_next];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_active_q <= 1'b0;
      record_busy_q <= '0;
      write_tag_q   <= 1'b0;
      ready_q       <= 1'b0;
      read_tag_q    <= 1'b0;
      read_group_q  <= '0;
      read_row_q    <= '0;
    end else begin
      read_active_q <= read_active_next;
      record_busy_q <= record_busy_next;
      write_tag_q   <= write_tag_next;
      ready_q       <= ready_next;
      if (accept) begin
        read_tag_q   <= write_tag_q;
        read_group_q <= '0;
        read_row_q   <= '0;
      end else if (read_go) begin
        read_row_q <= read_row_q + 1'b1;
        if (read_row_last) begin
          read_group_q <= read_group_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int tag = 0; tag < 2; tag++) begin
      if (accept && (write_tag_q == 1'(tag))) begin
        record_q[tag]        <= chan_gram_set;
        record_layers_q[tag] <= used_layers(chan_gram_set.desc.k);
      end
    end
  end

  // ===========================================================================
  // Row pipeline control
  // ===========================================================================

  typedef struct packed {
    logic [GROUP_W-1:0] group;
    logic               tag;
    logic               first;
    logic               last;
  } row_ctrl_t;

  logic                   valid_a0;
  logic                   valid_a1;
  logic                   valid_a2;
  logic                   valid_a3;
  logic                   valid_a4;
  logic                   valid_a5;
  logic                   valid_a6;
  logic      [ ROW_W-1:0] row_a0;
  logic      [SLOT_W-1:0] slot_a0;
  row_ctrl_t              ctrl_a0;
  row_ctrl_t              ctrl_a1;
  row_ctrl_t              ctrl_a2;
  row_ctrl_t              ctrl_a3;
  row_ctrl_t              ctrl_a4;
  row_ctrl_t              ctrl_a5;
  row_ctrl_t              ctrl_a6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_a0 <= 1'b0;
      valid_a1 <= 1'b0;
      valid_a2 <= 1'b0;
      valid_a3 <= 1'b0;
      valid_a4 <= 1'b0;
      valid_a5 <= 1'b0;
      valid_a6 <= 1'b0;
    end else begin
      valid_a0 <= read_go;
      valid_a1 <= valid_a0;
      valid_a2 <= valid_a1;
      valid_a3 <= valid_a2;
      valid_a4 <= valid_a3;
      valid_a5 <= valid_a4;
      valid_a6 <= valid_a5;
    end
  end

  always_ff @(posedge clk) begin
    if (read_go) begin
      row_a0        <= read_row_q;
      slot_a0       <= record_q[read_tag_q].slot;
      ctrl_a0.group <= read_group_q;
      ctrl_a0.tag   <= read_tag_q;
      ctrl_a0.first <= read_row_q == '0;
      ctrl_a0.last  <= read_row_last;
    end
    if (valid_a0) begin
      ctrl_a1 <= ctrl_a0;
    end
    if (valid_a1) begin
      ctrl_a2 <= ctrl_a1;
    end
    if (valid_a2) begin
      ctrl_a3 <= ctrl_a2;
    end
    if (valid_a3) begin
      ctrl_a4 <= ctrl_a3;
    end
    if (valid_a4) begin
      ctrl_a5 <= ctrl_a4;
    end
    if (valid_a5) begin
      ctrl_a6 <= ctrl_a5;
    end
  end

  assign gram_hbuf_re   = valid_a0;
  assign gram_hbuf_slot = slot_a0;
  assign gram_hbuf_row  = row_a0;

  // ===========================================================================
  // Row capture and operand select
  // ===========================================================================

  beat_t beat_a2;
  pair_t pair_a2 [LANES];
  cq15_t left_a3 [LANES];
  cq15_t right_a3[LANES];

  always_ff @(posedge clk) begin
    if (valid_a1) begin
      beat_a2 <= hbuf_gram_data;
      for (int lane = 0; lane < LANES; lane++) begin
        pair_a2[lane] <= PAIRS[{ctrl_a1.group, LANE_W'(lane)}];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_a2) begin
      for (int lane = 0; lane < LANES; lane++) begin
        left_a3[lane]  <= beat_a2[pair_a2[lane].row];
        right_a3[lane] <= beat_a2[pair_a2[lane].col];
      end
    end
  end

  // ===========================================================================
  // Products and terms
  // ===========================================================================

  // conj(left) * right: real part re*re + im*im, imaginary part re*im - im*re
  typedef struct packed {
    logic signed [PRODUCT_W-1:0] re_re;
    logic signed [PRODUCT_W-1:0] im_im;
    logic signed [PRODUCT_W-1:0] re_im;
    logic signed [PRODUCT_W-1:0] im_re;
  } products_t;

  products_t                products_a4[LANES];
  logic signed [TERM_W-1:0] term_a5    [LANES] [PARTS];

  always_ff @(posedge clk) begin
    if (valid_a3) begin
      for (int lane = 0; lane < LANES; lane++) begin
        products_a4[lane].re_re <= $signed(left_a3[lane].re) * $signed(right_a3[lane].re);
        products_a4[lane].im_im <= $signed(left_a3[lane].im) * $signed(right_a3[lane].im);
        products_a4[lane].re_im <= $signed(left_a3[lane].re) * $signed(right_a3[lane].im);
        products_a4[lane].im_re <= $signed(left_a3[lane].im) * $signed(right_a3[lane].re);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_a4) begin
      for (int lane = 0; lane < LANES; lane++) begin
        term_a5[lane][PART_RE] <= TERM_W'(products_a4[lane].re_re)
                                + TERM_W'(products_a4[lane].im_im);
        term_a5[lane][PART_IM] <= TERM_W'(products_a4[lane].re_im)
                                - TERM_W'(products_a4[lane].im_re);
      end
    end
  end

  // ===========================================================================
  // Accumulate
  // ===========================================================================

  // The 39-bit sum is split in two. The low 20 bits add first and pass their
  // carry to the high 19 bits one cycle later.
  logic [GRAM_W-1:0] wide_term_a5[LANES][PARTS];
  logic [   LOW_W:0] low_sum_a5  [LANES][PARTS];
  logic [ LOW_W-1:0] acc_low_a6  [LANES][PARTS];
  logic              carry_a6    [LANES][PARTS];
  logic [HIGH_W-1:0] high_term_a6[LANES][PARTS];
  logic [HIGH_W-1:0] high_sum_a6 [LANES][PARTS];
  logic [HIGH_W-1:0] acc_high_a7 [LANES][PARTS];
  logic              land;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int part = 0; part < PARTS; part++) begin
        wide_term_a5[lane][part] = GRAM_W'(term_a5[lane][part]);
        low_sum_a5[lane][part] = (ctrl_a5.first ? '0 : {1'b0, acc_low_a6[lane][part]})
                               + {1'b0, wide_term_a5[lane][part][LOW_W-1:0]};
        high_sum_a6[lane][part] = (ctrl_a6.first ? '0 : acc_high_a7[lane][part])
                                + high_term_a6[lane][part] + HIGH_W'(carry_a6[lane][part]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_a5) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int part = 0; part < PARTS; part++) begin
          acc_low_a6[lane][part]   <= low_sum_a5[lane][part][LOW_W-1:0];
          carry_a6[lane][part]     <= low_sum_a5[lane][part][LOW_W];
          high_term_a6[lane][part] <= wide_term_a5[lane][part][GRAM_W-1:LOW_W];
        end
      end
    end
    if (valid_a6) begin
      acc_high_a7 <= high_sum_a6;
    end
  end

  // ===========================================================================
  // Holding bank
  // ===========================================================================

  logic [  GRAM_W-1:0] hold_q          [LANES][PARTS];
  logic [ GROUP_W-1:0] hold_group_q;
  logic                hold_tag_q;
  logic [  LANE_W-1:0] issue_lane_q;
  logic [CREDIT_W-1:0] pending_q;
  logic                issue;
  logic [  LANE_W-1:0] group_last_lane;
  logic                issue_lane_last;
  logic                pop;

  assign land            = valid_a6 && ctrl_a6.last;
  assign issue           = hold_full_q && (pending_q != CREDITS);
  assign group_last_lane = (hold_group_q == LAST_GROUP) ? LAST_GROUP_LANE : LAST_LANE;
  assign issue_lane_last = issue_lane_q == group_last_lane;

  always_ff @(posedge clk) begin
    if (land) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int part = 0; part < PARTS; part++) begin
          hold_q[lane][part] <= {high_sum_a6[lane][part], acc_low_a6[lane][part]};
        end
      end
      hold_group_q <= ctrl_a6.group;
      hold_tag_q   <= ctrl_a6.tag;
    end
  end

  // Entries issued and not yet taken by the inversion never exceed the FIFO
  // depth, so the FIFO always has room when an entry leaves the FMA.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_full_q  <= 1'b0;
      issue_lane_q <= '0;
      pending_q    <= '0;
    end else begin
      if (land) begin
        hold_full_q <= 1'b1;
      end else if (issue && issue_lane_last) begin
        hold_full_q <= 1'b0;
      end
      if (issue) begin
        issue_lane_q <= issue_lane_last ? '0 : issue_lane_q + 1'b1;
      end
      pending_q <= pending_q + CREDIT_W'(issue) - CREDIT_W'(pop);
    end
  end

  // ===========================================================================
  // Entry select
  // ===========================================================================

  // Unused entries become the integers 1 (identity diagonal) or 0 before the
  // conversion, which gives exactly 1.0 and +0.
  typedef struct packed {
    logic tag;
    logic last;
  } entry_ctrl_t;

  typedef struct packed {
    entry_ctrl_t ctrl;
    logic        add_s2;
  } convert_side_t;

  pair_t                                 issue_pair;
  logic                                  issue_used;
  logic                                  issue_diagonal;
  convert_side_t                         issue_side;
  logic          [PARTS-1:0][GRAM_W-1:0] issue_value;
  logic          [PARTS-1:0]             issue_keep;
  logic                                  issue_one;

  always_comb begin
    issue_pair           = PAIRS[{hold_group_q, issue_lane_q}];
    issue_used           = {1'b0, issue_pair.col} < record_layers_q[hold_tag_q];
    issue_diagonal       = issue_pair.row == issue_pair.col;
    issue_value[PART_RE] = hold_q[issue_lane_q][PART_RE];
    issue_value[PART_IM] = hold_q[issue_lane_q][PART_IM];
    issue_keep[PART_RE]  = issue_used;
    issue_keep[PART_IM]  = issue_used && !issue_diagonal;
    issue_one            = !issue_used && issue_diagonal;
    issue_side.ctrl.tag  = hold_tag_q;
    issue_side.ctrl.last = (hold_group_q == LAST_GROUP) && issue_lane_last;
    issue_side.add_s2    = issue_used && issue_diagonal;
  end

  // ===========================================================================
  // Integer to binary32
  // ===========================================================================

  logic                            valid_c4;
  convert_side_t                   side_c4;
  logic          [PARTS-1:0][31:0] float_c4;
  entry_ctrl_t                     ctrl_c4;
  logic                            add_s2_c4;

  ils_mmse_gram_convert #(
    .side_t(convert_side_t)
  ) u_convert (
    .clk                  (clk),
    .rst_n                (rst_n),
    .gram_convert_valid   (issue),
    .gram_convert_side    (issue_side),
    .gram_convert_value   (issue_value),
    .gram_convert_keep    (issue_keep),
    .gram_convert_one     (issue_one),
    .convert_gram_valid_c4(valid_c4),
    .convert_gram_side_c4 (side_c4),
    .convert_gram_float_c4(float_c4)
  );

  assign ctrl_c4   = side_c4.ctrl;
  assign add_s2_c4 = side_c4.add_s2;

  // ===========================================================================
  // Noise loading
  // ===========================================================================

  // Every real part passes the FMA as x * 1.0 + c, with c = S2 on a used
  // diagonal and -0 elsewhere, which returns x unchanged. The addend is
  // selected a cycle early and enters the FMA add stage straight from a flop,
  // because that stage has no room for the record select.
  logic                   valid_c5;
  logic                   valid_c6;
  logic                   valid_c7;
  logic                   valid_c8;
  entry_ctrl_t            ctrl_c5;
  entry_ctrl_t            ctrl_c6;
  entry_ctrl_t            ctrl_c7;
  entry_ctrl_t            ctrl_c8;
  logic                   add_s2_c5;
  logic            [31:0] imag_c5;
  logic            [31:0] imag_c6;
  logic            [31:0] imag_c7;
  logic            [31:0] imag_c8;
  logic            [31:0] addend_c6;
  logic            [31:0] real_c8;
  // The FMA flags are not kept.
  /* verilator lint_off UNUSEDSIGNAL */
  ils_pkg::flags_t        fma_flags_c8;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c5 <= 1'b0;
      valid_c6 <= 1'b0;
      valid_c7 <= 1'b0;
      valid_c8 <= 1'b0;
    end else begin
      valid_c5 <= valid_c4;
      valid_c6 <= valid_c5;
      valid_c7 <= valid_c6;
      valid_c8 <= valid_c7;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_c4) begin
      ctrl_c5   <= ctrl_c4;
      add_s2_c5 <= add_s2_c4;
      imag_c5   <= float_c4[PART_IM];
    end
    if (valid_c5) begin
      ctrl_c6   <= ctrl_c5;
      imag_c6   <= imag_c5;
      addend_c6 <= add_s2_c5 ? record_q[ctrl_c5.tag].desc.s2 : F32_NEG_ZERO;
    end
    if (valid_c6) begin
      ctrl_c7 <= ctrl_c6;
      imag_c7 <= imag_c6;
    end
    if (valid_c7) begin
      ctrl_c8 <= ctrl_c7;
      imag_c8 <= imag_c7;
    end
  end

  ils_fma #(
    .FMT       (1'b0),
    .PROD_DELAY(0)
  ) u_fma_diagonal (
    .clk                (clk),
    .rst_n              (rst_n),
    .cmac_fma_valid_mul1(valid_c4),
    .cmac_fma_a_mul1    (float_c4[PART_RE]),
    .cmac_fma_b_mul1    (F32_ONE),
    .cmac_fma_c_add     (addend_c6),
    .fma_cmac_result_out(real_c8),
    .fma_cmac_flags_out (fma_flags_c8)
  );

  // ===========================================================================
  // Output queue
  // ===========================================================================

  typedef struct packed {
    logic  tag;
    logic  last;
    cf32_t entry;
  } out_entry_t;

  out_entry_t fifo_in_data;
  out_entry_t fifo_out_data;
  // Ready is checked by an assertion only, since the credits keep room.
  /* verilator lint_off UNUSEDSIGNAL */
  logic       fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fifo_in_data.tag      = ctrl_c8.tag;
  assign fifo_in_data.last     = ctrl_c8.last;
  assign fifo_in_data.entry.re = real_c8;
  assign fifo_in_data.entry.im = imag_c8;

  ils_fifo #(
    .entry_t(out_entry_t),
    .DEPTH  (FIFO_DEPTH)
  ) u_out_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (valid_c8),
    .in_data  (fifo_in_data),
    .in_ready (fifo_in_ready),
    .out_valid(gram_inv_valid),
    .out_data (fifo_out_data),
    .out_ready(inv_gram_ready)
  );

  assign pop            = gram_inv_valid && inv_gram_ready;
  assign send_done      = pop && fifo_out_data.last;
  assign head_tag       = fifo_out_data.tag;
  assign gram_inv_entry = fifo_out_data.entry;
  assign gram_inv_last  = fifo_out_data.last;
  assign gram_inv_set   = record_q[head_tag];

endmodule
