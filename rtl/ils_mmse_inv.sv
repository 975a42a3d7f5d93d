// =============================================================================
// ils_mmse_inv.sv : MMSE inversion unit
// =============================================================================

module ils_mmse_inv
  import ils_mmse_pkg::*;
  import ils_mmse_inv_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // entries of A
  input  logic  gram_inv_valid,
  output logic  inv_gram_ready,
  input  cf32_t gram_inv_entry,
  input  logic  gram_inv_last,
  input  set_t  gram_inv_set,

  // rows of B
  output logic     inv_weight_valid,
  input  logic     weight_inv_ready,
  output frow_t    inv_weight_row,
  output logic     inv_weight_last,
  output inv_set_t inv_weight_set
);

  localparam int unsigned SFU_STAGES = 10;
  localparam int unsigned WRITE_AHEAD = 7;
  localparam logic [31:0] SIGN = 32'h8000_0000;

  typedef struct packed {
    logic              dst_r;
    logic [LANE_W-1:0] lane;
    logic [BANK_W-1:0] word;
  } sfu_dst_t;

  typedef enum logic [1:0] {
    OUT_LOW   = 2'd0,
    OUT_HIGH  = 2'd1,
    OUT_OFFER = 2'd2
  } out_state_e;

  function automatic logic is_finite(logic [7:0] exponent);
    return exponent != 8'hFF;
  endfunction

  function automatic logic [LANE_W-1:0] row_lane(logic [3:0] row);
    return row[3] ? LANE_W'(4'd15 - row) : LANE_W'(row);
  endfunction

  // ===========================================================================
  // A receive half
  // ===========================================================================

  // Beat n of A holds A_ji for j <= i, which is c_ij = conj(A_ji) below the
  // diagonal and c_jj = A_jj on it. It is written straight into word j of
  // row i in the entry bank of row i's lane.
  logic  [       3:0] abuf_row_q;
  logic  [       3:0] abuf_column_q;
  logic               abuf_full_q;
  logic               abuf_ready_q;
  set_t               abuf_set_q;
  logic               abuf_take;
  logic               abuf_fill;
  logic               abuf_full_d;
  logic  [       3:0] abuf_row_next;
  logic  [       3:0] abuf_column_next;
  logic  [ LANES-1:0] bank_busy_next;
  logic  [HALF_W-1:0] abuf_word;
  cf32_t              abuf_data;
  logic               seq_start;

  assign abuf_take = gram_inv_valid && inv_gram_ready;
  assign abuf_fill = abuf_take && gram_inv_last;

  always_comb begin
    abuf_row_next    = abuf_row_q;
    abuf_column_next = abuf_column_q;
    if (abuf_take) begin
      if (gram_inv_last) begin
        abuf_row_next    = '0;
        abuf_column_next = '0;
      end else if (abuf_row_q == 4'd15) begin
        abuf_row_next    = abuf_column_q + 4'd1;
        abuf_column_next = abuf_column_q + 4'd1;
      end else begin
        abuf_row_next = abuf_row_q + 4'd1;
      end
    end
  end

  always_comb begin
    abuf_full_d = abuf_full_q;
    if (abuf_fill) begin
      abuf_full_d = 1'b1;
    end else if (seq_start) begin
      abuf_full_d = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abuf_row_q    <= '0;
      abuf_column_q <= '0;
      abuf_full_q   <= 1'b0;
      abuf_ready_q  <= 1'b0;
    end else begin
      abuf_row_q    <= abuf_row_next;
      abuf_column_q <= abuf_column_next;
      abuf_full_q   <= abuf_full_d;
      abuf_ready_q  <= !abuf_full_d && !bank_busy_next[row_lane(abuf_row_next)];
    end
  end

  always_ff @(posedge clk) begin
    if (abuf_fill) begin
      abuf_set_q <= gram_inv_set;
    end
  end

  always_comb begin
    abuf_word = HALF_W'(abuf_column_q);
    if (abuf_row_q[3]) begin
      abuf_word = HALF_W'(abuf_column_q) + HALF_W'(5'd16 - {1'b0, abuf_row_q});
    end
    abuf_data = gram_inv_entry;
    if (abuf_row_q != abuf_column_q) begin
      abuf_data.im = gram_inv_entry.im ^ SIGN;
    end
  end

  assign inv_gram_ready = abuf_ready_q;

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  logic               seq_run_q;
  logic  [STEP_W-1:0] seq_step_q;
  set_t               seq_set_q;
  logic               seq_fail_q;
  logic               seq_half_q;
  logic               seq_finish;
  logic               seq_fail_set;
  step_t              table_uop_q;
  logic               bbuf_write_q;
  logic  [       1:0] bbuf_full_q;

  assign seq_start  = !seq_run_q && abuf_full_q && !bbuf_full_q[bbuf_write_q];
  assign seq_finish = seq_run_q && table_uop_q.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_run_q  <= 1'b0;
      seq_step_q <= '0;
      seq_fail_q <= 1'b0;
      seq_half_q <= 1'b0;
    end else begin
      if (seq_start) begin
        seq_run_q <= 1'b1;
      end else if (seq_finish) begin
        seq_run_q <= 1'b0;
      end
      if (seq_start) begin
        seq_step_q <= '0;
      end else if (seq_run_q) begin
        seq_step_q <= seq_step_q + 1'b1;
      end
      if (seq_start) begin
        seq_fail_q <= 1'b0;
      end else if (seq_fail_set) begin
        seq_fail_q <= 1'b1;
      end
      if (seq_start) begin
        seq_half_q <= !seq_half_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (seq_start) begin
      seq_set_q <= abuf_set_q;
    end
  end

  ils_mmse_inv_table u_table (
    .clk            (clk),
    .seq_table_en   (seq_start || seq_run_q),
    .seq_table_step (seq_start ? '0 : seq_step_q + 1'b1),
    .table_seq_uop_q(table_uop_q)
  );

  // ===========================================================================
  // Selects, one cycle behind the bank reads
  // ===========================================================================

  logic      [LANES-1:0] lane_valid_p1;
  logic      [LANES-1:0] lane_valid_p2;
  lane_sel_t [LANES-1:0] lane_sel_p2;
  lane_ctl_t [LANES-1:0] lane_ctl_p2;
  logic                  sfu_valid_p1;
  logic                  sfu_valid_p2;
  sfu_op_t               sfu_op_p2;

  assign sfu_valid_p1 = seq_run_q && table_uop_q.sfu.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_p2 <= '0;
      sfu_valid_p2  <= 1'b0;
    end else begin
      lane_valid_p2 <= lane_valid_p1;
      sfu_valid_p2  <= sfu_valid_p1;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_select
    assign lane_valid_p1[lane] = seq_run_q && table_uop_q.lane[lane].valid;

    always_ff @(posedge clk) begin
      if (lane_valid_p1[lane]) begin
        lane_sel_p2[lane] <= table_uop_q.lane[lane].sel;
        lane_ctl_p2[lane] <= table_uop_q.lane[lane].ctl;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sfu_valid_p1) begin
      sfu_op_p2 <= table_uop_q.sfu.op;
    end
  end

  // ===========================================================================
  // Entries
  // ===========================================================================

  cf32_t     [LANES-1:0]             file_a_p2;
  cf32_t     [LANES-1:0]             file_c_p2;
  cf32_t     [LANES-1:0]             file_acc_p2;
  logic      [     31:0]             file_sfu_p2;
  logic      [LANES-1:0]             lane_we_e7;
  lane_tag_t [LANES-1:0]             lane_tag_e7;
  dst_e      [LANES-1:0]             lane_dst_e7;
  logic      [LANES-1:0][BANK_W-1:0] lane_word_e7;
  cf32_t     [LANES-1:0]             lane_data_e7;
  logic                              sfu_valid_s9;
  sfu_dst_t                          sfu_dst_s9;
  logic      [     31:0]             sfu_result_s9;
  logic      [ORDER-1:0][      31:0] layer_scale_q;
  logic      [ORDER-1:0][      31:0] file_mu;
  logic      [ORDER-1:0][      31:0] file_sd;
  logic      [ORDER-1:0][      31:0] file_vd;
  logic      [ORDER-1:0][      31:0] file_nk;
  logic      [ORDER-1:0][      31:0] file_th;
  logic      [ORDER-1:0][      31:0] file_sp;

  ils_mmse_inv_file u_file (
    .clk                 (clk),
    .rst_n               (rst_n),
    .seq_file_re_p1      (seq_run_q),
    .seq_file_read_p1    (table_uop_q.read),
    .seq_file_half       (seq_half_q),
    .seq_file_s2         (seq_set_q.desc.s2),
    .seq_file_sel_p2     (lane_sel_p2),
    .seq_file_sfu_lane_p2(sfu_op_p2.src_lane),
    .seq_file_sfu_port_p2(sfu_op_p2.src_port),
    .file_seq_a_p2       (file_a_p2),
    .file_seq_c_p2       (file_c_p2),
    .file_seq_acc_p2     (file_acc_p2),
    .file_seq_sfu_p2     (file_sfu_p2),
    .lane_file_we_e7     (lane_we_e7),
    .lane_file_dst_e7    (lane_dst_e7),
    .lane_file_word_e7   (lane_word_e7),
    .lane_file_data_e7   (lane_data_e7),
    .sfu_file_we_s9      (sfu_valid_s9),
    .sfu_file_dst_r_s9   (sfu_dst_s9.dst_r),
    .sfu_file_lane_s9    (sfu_dst_s9.lane),
    .sfu_file_word_s9    (sfu_dst_s9.word),
    .sfu_file_data_s9    (sfu_result_s9),
    .abuf_file_we        (abuf_take),
    .abuf_file_lane      (row_lane(abuf_row_q)),
    .abuf_file_word      (abuf_word),
    .abuf_file_data      (abuf_data),
    .layer_file_scale_q  (layer_scale_q),
    .file_layer_mu       (file_mu),
    .file_layer_sd       (file_sd),
    .file_layer_vd       (file_vd),
    .file_layer_nk       (file_nk),
    .file_layer_th       (file_th),
    .file_layer_sp       (file_sp)
  );

  // ===========================================================================
  // Entry bank writes ahead
  // ===========================================================================

  // A lane writes its entry bank eight cycles after issue. The beat of A
  // that would meet such a write, or a special-function write, waits.
  logic     [     LANES-1:0][WRITE_AHEAD-1:0] lane_cb_write_q;
  logic     [SFU_STAGES-1:0]                  sfu_valid_s;
  sfu_dst_t [SFU_STAGES-1:0]                  sfu_dst_s;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_ahead
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lane_cb_write_q[lane] <= '0;
      end else begin
        lane_cb_write_q[lane] <= {
          lane_cb_write_q[lane][WRITE_AHEAD-2:0],
          lane_valid_p1[lane] && (table_uop_q.lane[lane].ctl.dst == DST_CB)
        };
      end
    end

    assign bank_busy_next[lane] = lane_cb_write_q[lane][WRITE_AHEAD-1]
                                || (sfu_valid_s[SFU_STAGES-2] && !sfu_dst_s[SFU_STAGES-2].dst_r
                                    && (sfu_dst_s[SFU_STAGES-2].lane == LANE_W'(lane)));
  end

  // ===========================================================================
  // Lanes
  // ===========================================================================

  logic      [LANES-1:0] lane_valid_e1;
  lane_op_e  [LANES-1:0] lane_op_e1;
  cf32_t     [LANES-1:0] lane_a_e1;
  cf32_t     [LANES-1:0] lane_c_e1;
  cf32_t     [LANES-1:0] lane_acc_e1;
  logic      [LANES-1:0] lane_forward_e1;
  lane_tag_t [LANES-1:0] lane_tag_e1;
  logic      [LANES-1:0] lane_valid_e7;
  cf32_t     [LANES-1:0] lane_result_e7;
  logic      [LANES-1:0] lane_fail_e7;
  logic      [LANES-1:0] lane_bbuf_we_e7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_e1 <= '0;
    end else begin
      lane_valid_e1 <= lane_valid_p2;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    lane_ctl_t uop_p2;
    cf32_t     a_p2;
    cf32_t     c_p2;
    cf32_t     acc_p2;

    assign uop_p2 = lane_ctl_p2[lane];

    // operand modifiers
    always_comb begin
      a_p2   = file_a_p2[lane];
      c_p2   = uop_p2.c_from_a ? file_a_p2[lane] : file_c_p2[lane];
      acc_p2 = file_acc_p2[lane];
      if (uop_p2.a_neg) begin
        a_p2.re = a_p2.re ^ SIGN;
        a_p2.im = a_p2.im ^ SIGN;
      end
      if (uop_p2.a_conj) begin
        a_p2.im = a_p2.im ^ SIGN;
      end
      if (uop_p2.c_conj) begin
        c_p2.im = c_p2.im ^ SIGN;
      end
      if (uop_p2.acc_neg) begin
        acc_p2.re = acc_p2.re ^ SIGN;
        acc_p2.im = acc_p2.im ^ SIGN;
      end
    end

    always_ff @(posedge clk) begin
      if (lane_valid_p2[lane]) begin
        lane_op_e1[lane] <= uop_p2.op;
        lane_a_e1[lane] <= a_p2;
        lane_c_e1[lane] <= c_p2;
        lane_acc_e1[lane] <= acc_p2;
        lane_forward_e1[lane] <= uop_p2.acc_forward;
        lane_tag_e1[lane] <= '{
          dst: uop_p2.dst,
          word: uop_p2.dst_word,
          column: uop_p2.dst_column,
          diag: uop_p2.diag,
          check: uop_p2.check
        };
      end
    end

    ils_mmse_inv_lane #(
      .DST_W(TAG_BITS)
    ) u_lane (
      .clk                (clk),
      .rst_n              (rst_n),
      .seq_lane_valid_e1  (lane_valid_e1[lane]),
      .seq_lane_op_e1     (lane_op_e1[lane]),
      .seq_lane_a_e1      (lane_a_e1[lane]),
      .seq_lane_c_e1      (lane_c_e1[lane]),
      .seq_lane_acc_e1    (lane_acc_e1[lane]),
      .seq_lane_forward_e1(lane_forward_e1[lane]),
      .seq_lane_tag_e1    (lane_tag_e1[lane]),
      .lane_seq_valid_e7  (lane_valid_e7[lane]),
      .lane_seq_result_e7 (lane_result_e7[lane]),
      .lane_seq_tag_e7    (lane_tag_e7[lane])
    );

    // diagonal entries of X keep an imaginary part of +0
    always_comb begin
      lane_data_e7[lane] = lane_result_e7[lane];
      if (lane_tag_e7[lane].diag) begin
        lane_data_e7[lane].im = F32_ZERO;
      end
      lane_dst_e7[lane] = lane_tag_e7[lane].dst;
      lane_word_e7[lane] = lane_tag_e7[lane].word;
      lane_we_e7[lane] = lane_valid_e7[lane] && (lane_tag_e7[lane].dst != DST_B);
      lane_bbuf_we_e7[lane] = lane_valid_e7[lane] && (lane_tag_e7[lane].dst == DST_B);
      lane_fail_e7[lane] = lane_valid_e7[lane] && lane_tag_e7[lane].check &&
        !(is_finite(lane_data_e7[lane].re[30:23]) && is_finite(lane_data_e7[lane].im[30:23]));
    end
  end

  // ===========================================================================
  // Reciprocal and reciprocal square root
  // ===========================================================================

  logic                   sfu_valid_s0;
  logic                   sfu_rsqrt_s0;
  logic                   sfu_pivot_s0;
  logic            [31:0] sfu_operand_s0;
  logic                   sfu_pivot_fail_s0;
  ils_pkg::flags_t        sfu_flags_s9;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfu_valid_s <= '0;
    end else begin
      sfu_valid_s <= {sfu_valid_s[SFU_STAGES-2:0], sfu_valid_p2};
    end
  end

  always_ff @(posedge clk) begin
    if (sfu_valid_p2) begin
      sfu_rsqrt_s0 <= sfu_op_p2.rsqrt;
      sfu_pivot_s0 <= sfu_op_p2.pivot;
      sfu_operand_s0 <= file_sfu_p2;
      sfu_dst_s[0] <= '{
        dst_r: sfu_op_p2.dst_r,
        lane: sfu_op_p2.dst_lane,
        word: sfu_op_p2.dst_word
      };
    end
    for (int unsigned stage = 1; stage < SFU_STAGES; stage++) begin
      if (sfu_valid_s[stage-1]) begin
        sfu_dst_s[stage] <= sfu_dst_s[stage-1];
      end
    end
  end

  assign sfu_valid_s0 = sfu_valid_s[0];

  // a pivot must be a positive normal number
  assign sfu_pivot_fail_s0 = sfu_valid_s0 && sfu_pivot_s0
                           && (sfu_operand_s0[31] || (sfu_operand_s0[30:23] == 8'h00)
                               || (sfu_operand_s0[30:23] == 8'hFF));

  ils_sfu_newton u_sfu (
    .clk                  (clk),
    .rst_n                (rst_n),
    .sfu_newton_valid_s0  (sfu_valid_s0),
    .sfu_newton_rsqrt_s0  (sfu_rsqrt_s0),
    .sfu_newton_half_s0   (1'b0),
    .sfu_newton_operand_s0(sfu_operand_s0),
    .newton_sfu_result_s9 (sfu_result_s9),
    .newton_sfu_flags_s9  (sfu_flags_s9)
  );

  assign sfu_valid_s9 = sfu_valid_s[SFU_STAGES-1];
  assign sfu_dst_s9   = sfu_dst_s[SFU_STAGES-1];

  ils_pkg::flags_t unused_sfu_flags;

  assign unused_sfu_flags = sfu_flags_s9;
  assign seq_fail_set     = sfu_pivot_fail_s0 || (|lane_fail_e7);

  // ===========================================================================
  // Layer values
  // ===========================================================================

  logic [ORDER-1:0][31:0] layer_value;
  logic [ORDER-1:0]       layer_dropped;

  ils_mmse_inv_layer u_layer (
    .clk               (clk),
    .seq_layer_en      (seq_run_q),
    .seq_layer_mode    (seq_set_q.desc.mode),
    .seq_layer_k       (seq_set_q.desc.k),
    .file_layer_mu     (file_mu),
    .file_layer_sd     (file_sd),
    .file_layer_vd     (file_vd),
    .file_layer_nk     (file_nk),
    .file_layer_th     (file_th),
    .file_layer_sp     (file_sp),
    .layer_file_scale_q(layer_scale_q),
    .layer_seq_value   (layer_value),
    .layer_seq_dropped (layer_dropped)
  );

  // ===========================================================================
  // B halves
  // ===========================================================================

  inv_set_t               bbuf_set_q  [2];
  logic       [      1:0] bbuf_zero_q;
  logic                   bbuf_read_q;
  logic       [      3:0] bbuf_row_q;
  out_state_e             out_state_q;
  logic                   out_re;
  logic                   out_high;
  cf32_t      [LANES-1:0] out_data;
  cf32_t      [LANES-1:0] out_low_q;
  inv_set_t               seq_record;
  logic                   seq_zero;
  logic                   bbuf_send;

  always_comb begin
    seq_zero                            = seq_fail_q || seq_set_q.status.desc_illegal;
    seq_record.set                      = seq_set_q;
    seq_record.set.status.inv_failed    = seq_fail_q && !seq_set_q.status.desc_illegal;
    seq_record.dropped                  = seq_zero ? '0 : layer_dropped;
    seq_record.set.status.layer_dropped = |seq_record.dropped;
    seq_record.value                    = seq_zero ? '0 : layer_value;
  end

  assign bbuf_send = inv_weight_valid && weight_inv_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bbuf_full_q  <= '0;
      bbuf_write_q <= 1'b0;
      bbuf_read_q  <= 1'b0;
      bbuf_row_q   <= '0;
    end else begin
      if (seq_finish) begin
        bbuf_full_q[bbuf_write_q] <= 1'b1;
        bbuf_write_q              <= !bbuf_write_q;
      end
      if (bbuf_send) begin
        bbuf_row_q <= bbuf_row_q + 1'b1;
        if (inv_weight_last) begin
          bbuf_full_q[bbuf_read_q] <= 1'b0;
          bbuf_read_q              <= !bbuf_read_q;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (seq_finish) begin
      bbuf_set_q[bbuf_write_q]  <= seq_record;
      bbuf_zero_q[bbuf_write_q] <= seq_zero;
    end
  end

  ils_mmse_inv_bbuf u_bbuf (
    .clk              (clk),
    .rst_n            (rst_n),
    .lane_bbuf_we_e7  (lane_bbuf_we_e7),
    .lane_bbuf_tag_e7 (lane_tag_e7),
    .lane_bbuf_data_e7(lane_data_e7),
    .seq_bbuf_half    (bbuf_write_q),
    .out_bbuf_re      (out_re),
    .out_bbuf_half    (bbuf_read_q),
    .out_bbuf_row     (bbuf_row_q),
    .out_bbuf_high    (out_high),
    .bbuf_out_data    (out_data)
  );

  // ===========================================================================
  // Rows of B
  // ===========================================================================

  // A row is read as columns 0 to 7 and then 8 to 15. The second read stays
  // on the bank outputs while the row is offered, because no read follows
  // until the row is taken.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_state_q <= OUT_LOW;
    end else begin
      case (out_state_q)
        OUT_LOW: begin
          if (bbuf_full_q[bbuf_read_q]) begin
            out_state_q <= OUT_HIGH;
          end
        end
        OUT_HIGH: out_state_q <= OUT_OFFER;
        OUT_OFFER: begin
          if (bbuf_send) begin
            out_state_q <= OUT_LOW;
          end
        end
        default:  out_state_q <= OUT_LOW;
      endcase
    end
  end

  assign out_re   = ((out_state_q == OUT_LOW) && bbuf_full_q[bbuf_read_q])
                  || (out_state_q == OUT_HIGH);
  assign out_high = out_state_q == OUT_HIGH;

  always_ff @(posedge clk) begin
    if (out_state_q == OUT_HIGH) begin
      out_low_q <= out_data;
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < ORDER; j++) begin
      if (bbuf_zero_q[bbuf_read_q]) begin
        inv_weight_row[j] = '0;
      end else if (j < LANES) begin
        inv_weight_row[j] = out_low_q[j];
      end else begin
        inv_weight_row[j] = out_data[j-LANES];
      end
    end
  end

  assign inv_weight_valid = (out_state_q == OUT_OFFER) && bbuf_full_q[bbuf_read_q];
  assign inv_weight_last  = bbuf_row_q == 4'd15;
  assign inv_weight_set   = bbuf_set_q[bbuf_read_q];

endmodule
