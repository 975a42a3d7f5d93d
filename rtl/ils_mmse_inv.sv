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

  localparam int unsigned PORTS = 3 * LANES + 1;
  localparam int unsigned PORT_SFU = 3 * LANES;
  localparam int unsigned DST_W = ADDR_W + 3;
  localparam int unsigned SFU_STAGES = 10;
  localparam logic [31:0] SIGN = 32'h8000_0000;

  typedef struct packed {
    logic              dst_b;
    logic [ADDR_W-1:0] dst_addr;
    logic              diag;
    logic              check;
  } dst_t;

  function automatic logic is_finite(logic [7:0] exponent);
    return exponent != 8'hFF;
  endfunction

  // ===========================================================================
  // A receive half
  // ===========================================================================

  cf32_t [UPPER_ENTRIES-1:0] abuf_q;
  logic  [      UPPER_W-1:0] abuf_count_q;
  logic                      abuf_full_q;
  logic                      abuf_ready_q;
  set_t                      abuf_set_q;
  logic                      abuf_take;
  logic                      abuf_fill;
  logic                      abuf_full_d;
  logic                      seq_start;

  assign abuf_take = gram_inv_valid && inv_gram_ready;
  assign abuf_fill = abuf_take && gram_inv_last;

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
      abuf_count_q <= '0;
      abuf_full_q  <= 1'b0;
      abuf_ready_q <= 1'b0;
    end else begin
      if (abuf_take) begin
        abuf_count_q <= gram_inv_last ? '0 : abuf_count_q + 1'b1;
      end
      abuf_full_q  <= abuf_full_d;
      abuf_ready_q <= !abuf_full_d;
    end
  end

  always_ff @(posedge clk) begin
    if (abuf_take) begin
      abuf_q[abuf_count_q] <= gram_inv_entry;
    end
    if (abuf_fill) begin
      abuf_set_q <= gram_inv_set;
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
  // Operand reads
  // ===========================================================================

  logic  [PORTS-1:0][ADDR_W-1:0] read_addr_p1;
  cf32_t [PORTS-1:0]             read_data_p1;
  logic  [LANES-1:0]             lane_valid_p1;
  logic                          sfu_valid_p1;

  assign sfu_valid_p1           = seq_run_q && table_uop_q.sfu.valid;
  assign read_addr_p1[PORT_SFU] = table_uop_q.sfu.src_addr;

  // ===========================================================================
  // Entries
  // ===========================================================================

  logic  [ LANES-1:0]             lane_we_e7;
  logic  [ LANES-1:0][ADDR_W-1:0] lane_addr_e7;
  cf32_t [ LANES-1:0]             lane_data_e7;
  logic                           sfu_valid_s9;
  logic  [ADDR_W-1:0]             sfu_dst_s9;
  logic  [      31:0]             sfu_result_s9;
  logic  [ ORDER-1:0][      31:0] layer_scale_q;
  logic  [ ORDER-1:0][      31:0] file_mu;
  logic  [ ORDER-1:0][      31:0] file_sd;
  logic  [ ORDER-1:0][      31:0] file_vd;
  logic  [ ORDER-1:0][      31:0] file_nk;
  logic  [ ORDER-1:0][      31:0] file_th;
  logic  [ ORDER-1:0][      31:0] file_sp;

  ils_mmse_inv_file #(
    .PORTS(PORTS)
  ) u_file (
    .clk             (clk),
    .seq_file_load   (seq_start),
    .abuf_file_entry (abuf_q),
    .seq_file_s2     (seq_set_q.desc.s2),
    .lane_file_we    (lane_we_e7),
    .lane_file_addr  (lane_addr_e7),
    .lane_file_data  (lane_data_e7),
    .sfu_file_we     (sfu_valid_s9),
    .sfu_file_addr   (sfu_dst_s9),
    .sfu_file_data   (sfu_result_s9),
    .seq_file_addr   (read_addr_p1),
    .file_seq_data   (read_data_p1),
    .layer_file_scale(layer_scale_q),
    .file_layer_mu   (file_mu),
    .file_layer_sd   (file_sd),
    .file_layer_vd   (file_vd),
    .file_layer_nk   (file_nk),
    .file_layer_th   (file_th),
    .file_layer_sp   (file_sp)
  );

  // ===========================================================================
  // Lanes
  // ===========================================================================

  logic     [LANES-1:0] lane_valid_e1;
  lane_op_e [LANES-1:0] lane_op_e1;
  cf32_t    [LANES-1:0] lane_a_e1;
  cf32_t    [LANES-1:0] lane_c_e1;
  cf32_t    [LANES-1:0] lane_acc_e1;
  logic     [LANES-1:0] lane_forward_e1;
  dst_t     [LANES-1:0] lane_dst_e1;
  logic     [LANES-1:0] lane_valid_e7;
  cf32_t    [LANES-1:0] lane_result_e7;
  dst_t     [LANES-1:0] lane_dst_e7;
  logic     [LANES-1:0] lane_fail_e7;
  logic     [LANES-1:0] lane_bbuf_we_e7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_e1 <= '0;
    end else begin
      lane_valid_e1 <= lane_valid_p1;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    lane_uop_t uop_p1;
    cf32_t     a_p1;
    cf32_t     c_p1;
    cf32_t     acc_p1;

    assign uop_p1                 = table_uop_q.lane[lane];
    assign lane_valid_p1[lane]    = seq_run_q && uop_p1.valid;
    assign read_addr_p1[3*lane]   = uop_p1.a_addr;
    assign read_addr_p1[3*lane+1] = uop_p1.c_addr;
    assign read_addr_p1[3*lane+2] = uop_p1.acc_addr;

    // operand modifiers
    always_comb begin
      a_p1   = read_data_p1[3*lane];
      c_p1   = uop_p1.c_from_a ? read_data_p1[3*lane] : read_data_p1[3*lane+1];
      acc_p1 = read_data_p1[3*lane+2];
      if (uop_p1.a_neg) begin
        a_p1.re = a_p1.re ^ SIGN;
        a_p1.im = a_p1.im ^ SIGN;
      end
      if (uop_p1.a_conj) begin
        a_p1.im = a_p1.im ^ SIGN;
      end
      if (uop_p1.c_conj) begin
        c_p1.im = c_p1.im ^ SIGN;
      end
      if (uop_p1.acc_neg) begin
        acc_p1.re = acc_p1.re ^ SIGN;
        acc_p1.im = acc_p1.im ^ SIGN;
      end
    end

    always_ff @(posedge clk) begin
      if (lane_valid_p1[lane]) begin
        lane_op_e1[lane] <= uop_p1.op;
        lane_a_e1[lane] <= a_p1;
        lane_c_e1[lane] <= c_p1;
        lane_acc_e1[lane] <= acc_p1;
        lane_forward_e1[lane] <= uop_p1.acc_forward;
        lane_dst_e1[lane] <= '{
          dst_b: uop_p1.dst_b,
          dst_addr: uop_p1.dst_addr,
          diag: uop_p1.diag,
          check: uop_p1.check
        };
      end
    end

    ils_mmse_inv_lane #(
      .DST_W(DST_W)
    ) u_lane (
      .clk                (clk),
      .rst_n              (rst_n),
      .seq_lane_valid_e1  (lane_valid_e1[lane]),
      .seq_lane_op_e1     (lane_op_e1[lane]),
      .seq_lane_a_e1      (lane_a_e1[lane]),
      .seq_lane_c_e1      (lane_c_e1[lane]),
      .seq_lane_acc_e1    (lane_acc_e1[lane]),
      .seq_lane_forward_e1(lane_forward_e1[lane]),
      .seq_lane_tag_e1    (lane_dst_e1[lane]),
      .lane_seq_valid_e7  (lane_valid_e7[lane]),
      .lane_seq_result_e7 (lane_result_e7[lane]),
      .lane_seq_tag_e7    (lane_dst_e7[lane])
    );

    // diagonal entries of X keep an imaginary part of +0
    always_comb begin
      lane_data_e7[lane] = lane_result_e7[lane];
      if (lane_dst_e7[lane].diag) begin
        lane_data_e7[lane].im = F32_ZERO;
      end
      lane_addr_e7[lane] = lane_dst_e7[lane].dst_addr;
      lane_we_e7[lane] = lane_valid_e7[lane] && !lane_dst_e7[lane].dst_b;
      lane_bbuf_we_e7[lane] = lane_valid_e7[lane] && lane_dst_e7[lane].dst_b;
      lane_fail_e7[lane] = lane_valid_e7[lane] && lane_dst_e7[lane].check &&
        !(is_finite(lane_data_e7[lane].re[30:23]) && is_finite(lane_data_e7[lane].im[30:23]));
    end
  end

  // ===========================================================================
  // Reciprocal and reciprocal square root
  // ===========================================================================

  logic                                         sfu_valid_s0;
  logic                                         sfu_rsqrt_s0;
  logic                                         sfu_pivot_s0;
  logic            [          31:0]             sfu_operand_s0;
  logic            [SFU_STAGES-1:0]             sfu_valid_s;
  logic            [SFU_STAGES-1:0][ADDR_W-1:0] sfu_dst_s;
  logic                                         sfu_pivot_fail_s0;
  ils_pkg::flags_t                              sfu_flags_s9;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfu_valid_s <= '0;
    end else begin
      sfu_valid_s <= {sfu_valid_s[SFU_STAGES-2:0], sfu_valid_p1};
    end
  end

  always_ff @(posedge clk) begin
    if (sfu_valid_p1) begin
      sfu_rsqrt_s0   <= table_uop_q.sfu.rsqrt;
      sfu_pivot_s0   <= table_uop_q.sfu.pivot;
      sfu_operand_s0 <= read_data_p1[PORT_SFU].re;
      sfu_dst_s[0]   <= table_uop_q.sfu.dst_addr;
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

  cf32_t    [B_ENTRIES-1:0] bbuf_q      [2];
  inv_set_t                 bbuf_set_q  [2];
  logic     [          1:0] bbuf_zero_q;
  logic                     bbuf_read_q;
  logic     [          3:0] bbuf_row_q;
  inv_set_t                 seq_record;
  logic                     seq_zero;
  logic                     bbuf_send;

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
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (lane_bbuf_we_e7[lane]) begin
        bbuf_q[bbuf_write_q][lane_addr_e7[lane][7:0]] <= lane_data_e7[lane];
      end
    end
    if (seq_finish) begin
      bbuf_set_q[bbuf_write_q]  <= seq_record;
      bbuf_zero_q[bbuf_write_q] <= seq_zero;
    end
  end

  // ===========================================================================
  // Rows of B
  // ===========================================================================

  always_comb begin
    for (int unsigned j = 0; j < ORDER; j++) begin
      inv_weight_row[j] = bbuf_zero_q[bbuf_read_q] ? '0 : bbuf_q[bbuf_read_q][{bbuf_row_q, 4'(j)}];
    end
  end

  assign inv_weight_valid = bbuf_full_q[bbuf_read_q];
  assign inv_weight_last  = bbuf_row_q == 4'd15;
  assign inv_weight_set   = bbuf_set_q[bbuf_read_q];

endmodule
