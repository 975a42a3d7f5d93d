// =============================================================================
// ils_mmse_apply.sv : MMSE weight banks, apply array and output streams
// =============================================================================

module ils_mmse_apply
  import ils_mmse_pkg::*;
#(
  parameter int unsigned ARRAY_ROWS = TILE_SIZE
) (
  input logic clk,
  input logic rst_n,

  // weight banks
  input  logic              weight_apply_we,
  input  logic        [1:0] weight_apply_tile,
  input  logic        [3:0] weight_apply_index,
  input  logic              weight_apply_column,
  input  beat_t             weight_apply_data,
  input  logic              weight_apply_commit_valid,
  output logic              apply_weight_commit_ready,
  input  weight_set_t       weight_apply_set,

  // sample beats
  input  logic [BEAT_W-1:0] s_axis_in_tdata,
  input  logic              s_axis_in_tvalid,
  output logic              s_axis_in_tready,
  input  logic              s_axis_in_tlast,
  input  logic [ SEQ_W-1:0] s_axis_in_tuser,

  // output beats
  output logic [BEAT_W-1:0] m_axis_out_tdata,
  output logic              m_axis_out_tvalid,
  input  logic              m_axis_out_tready,
  output logic              m_axis_out_tlast,

  // info records
  output logic [BEAT_W-1:0] m_axis_info_tdata,
  output logic              m_axis_info_tvalid,
  input  logic              m_axis_info_tready,
  output logic              m_axis_info_tlast,

  // events
  output logic    apply_csr_busy,
  output logic    apply_csr_stall_weight,
  output logic    apply_csr_stall_input,
  output logic    apply_csr_stall_output,
  output logic    apply_csr_re_in,
  output logic    apply_csr_re_out,
  output logic    apply_csr_set_done,
  output status_t apply_csr_set_status,
  output logic    apply_csr_sample_old
);

  localparam int unsigned SHIFT_LIMIT_W = 7;
  localparam int unsigned OUT_DEPTH = 12;
  localparam int unsigned INFO_DEPTH = 2;
  localparam int unsigned HEADER_W = INFO_LATENCY_LSB + TIME_W;
  localparam int unsigned LAST_STAGE = 7;

  typedef struct packed {
    logic pass;
    logic first;
    logic emit;
    logic last;
    logic re_end;
    logic set_end;
    logic wait_drop;
  } tag_t;

  typedef struct packed {
    logic  re_end;
    logic  last;
    beat_t data;
  } out_entry_t;

  typedef struct packed {
    logic [SEQ_W-1:0]  seq;
    logic              last;
    logic [BEAT_W-1:0] data;
  } sample_entry_t;

  // ===========================================================================
  // Weight banks
  // ===========================================================================

  logic                                           issue_bank_release;
  logic        [          1:0]                    issue_bank_tile;
  logic                                           bank_issue_loaded;
  weight_set_t                                    bank_issue_set;
  logic        [     RE_W-2:0]                    bank_issue_re_last;
  logic signed [TILE_SIZE-1:0][SHIFT_LIMIT_W-1:0] bank_issue_shift;
  // rows beyond ARRAY_ROWS are read by no one and pruned by synthesis
  /* verilator lint_off UNUSEDSIGNAL */
  beat_t       [TILE_SIZE-1:0]                    bank_issue_tile;
  /* verilator lint_on UNUSEDSIGNAL */
  // bank state and FIFO flags, sampled by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                           bank_active;
  logic        [          1:0]                    bank_loaded;
  logic                                           bank_commit;
  logic                                           out_fifo_ready;
  logic                                           info_fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  ils_mmse_apply_bank #(
    .SHIFT_LIMIT_W(SHIFT_LIMIT_W)
  ) u_bank (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .weight_apply_we          (weight_apply_we),
    .weight_apply_tile        (weight_apply_tile),
    .weight_apply_index       (weight_apply_index),
    .weight_apply_column      (weight_apply_column),
    .weight_apply_data        (weight_apply_data),
    .weight_apply_commit_valid(weight_apply_commit_valid),
    .apply_weight_commit_ready(apply_weight_commit_ready),
    .weight_apply_set         (weight_apply_set),
    .issue_bank_release       (issue_bank_release),
    .issue_bank_tile          (issue_bank_tile),
    .bank_issue_loaded        (bank_issue_loaded),
    .bank_issue_set           (bank_issue_set),
    .bank_issue_re_last       (bank_issue_re_last),
    .bank_issue_shift         (bank_issue_shift),
    .bank_issue_tile          (bank_issue_tile),
    .bank_active              (bank_active),
    .bank_loaded              (bank_loaded),
    .bank_commit              (bank_commit)
  );

  // ===========================================================================
  // Sample slice
  // ===========================================================================

  // The slice decouples TREADY from the framing decision, which reads TUSER
  // and TLAST, and holds two beats so that the stream runs without a bubble.
  sample_entry_t in_skid_entry;
  sample_entry_t skid_issue_entry;
  logic          skid_issue_valid;
  logic          issue_skid_pop;
  logic          issue_skid_open;

  assign in_skid_entry.seq  = s_axis_in_tuser;
  assign in_skid_entry.last = s_axis_in_tlast;
  assign in_skid_entry.data = s_axis_in_tdata;

  ils_mmse_skid #(
    .entry_t(sample_entry_t)
  ) u_in_skid (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (s_axis_in_tvalid),
    .in_data  (in_skid_entry),
    .in_ready (s_axis_in_tready),
    .in_open  (issue_skid_open),
    .out_valid(skid_issue_valid),
    .out_data (skid_issue_entry),
    .out_ready(issue_skid_pop)
  );

  // ===========================================================================
  // Framing and issue
  // ===========================================================================

  logic                 issue_array_pass_p0;
  logic                 issue_array_first_p0;
  logic                 issue_array_emit_p0;
  logic                 issue_array_last_p0;
  logic                 issue_array_re_end_p0;
  logic                 issue_array_set_end_p0;
  logic                 issue_array_wait_drop_p0;
  beat_t                issue_array_sample_p0;
  logic                 out_issue_pop;
  logic                 info_issue_pop;
  logic                 issue_info_push;
  logic  [HEADER_W-1:0] issue_info_header;
  logic  [  BEAT_W-1:0] issue_info_values;
  logic                 issue_info_drop_long;

  ils_mmse_apply_issue #(
    .OUT_DEPTH (OUT_DEPTH),
    .INFO_DEPTH(INFO_DEPTH),
    .HEADER_W  (HEADER_W)
  ) u_issue (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .skid_issue_valid        (skid_issue_valid),
    .skid_issue_data         (skid_issue_entry.data),
    .skid_issue_last         (skid_issue_entry.last),
    .skid_issue_seq          (skid_issue_entry.seq),
    .issue_skid_pop          (issue_skid_pop),
    .issue_skid_open         (issue_skid_open),
    .s_axis_in_tvalid        (s_axis_in_tvalid),
    .issue_bank_release      (issue_bank_release),
    .issue_bank_tile         (issue_bank_tile),
    .bank_issue_loaded       (bank_issue_loaded),
    .bank_issue_set          (bank_issue_set),
    .bank_issue_re_last      (bank_issue_re_last),
    .issue_array_pass_p0     (issue_array_pass_p0),
    .issue_array_first_p0    (issue_array_first_p0),
    .issue_array_emit_p0     (issue_array_emit_p0),
    .issue_array_last_p0     (issue_array_last_p0),
    .issue_array_re_end_p0   (issue_array_re_end_p0),
    .issue_array_set_end_p0  (issue_array_set_end_p0),
    .issue_array_wait_drop_p0(issue_array_wait_drop_p0),
    .issue_array_sample_p0   (issue_array_sample_p0),
    .out_issue_pop           (out_issue_pop),
    .info_issue_pop          (info_issue_pop),
    .issue_info_push         (issue_info_push),
    .issue_info_header       (issue_info_header),
    .issue_info_values       (issue_info_values),
    .issue_info_drop_long    (issue_info_drop_long),
    .apply_csr_busy          (apply_csr_busy),
    .apply_csr_stall_weight  (apply_csr_stall_weight),
    .apply_csr_stall_input   (apply_csr_stall_input),
    .apply_csr_stall_output  (apply_csr_stall_output),
    .apply_csr_re_in         (apply_csr_re_in),
    .apply_csr_sample_old    (apply_csr_sample_old)
  );

  // ===========================================================================
  // Pass tags
  // ===========================================================================

  tag_t                                           tag_p0;
  tag_t                                           stage_tag_q  [  1:LAST_STAGE];
  logic signed [TILE_SIZE-1:0][SHIFT_LIMIT_W-1:0] stage_shift_q[1:LAST_STAGE-1];

  always_comb begin
    tag_p0.pass      = issue_array_pass_p0;
    tag_p0.first     = issue_array_first_p0;
    tag_p0.emit      = issue_array_emit_p0;
    tag_p0.last      = issue_array_last_p0;
    tag_p0.re_end    = issue_array_re_end_p0;
    tag_p0.set_end   = issue_array_set_end_p0;
    tag_p0.wait_drop = issue_array_wait_drop_p0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 1; s <= LAST_STAGE; s++) begin
        stage_tag_q[s] <= '0;
      end
    end else begin
      stage_tag_q[1] <= tag_p0;
      for (int s = 2; s <= LAST_STAGE; s++) begin
        stage_tag_q[s] <= stage_tag_q[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tag_p0.pass) begin
      stage_shift_q[1] <= bank_issue_shift;
    end
    for (int s = 2; s < LAST_STAGE; s++) begin
      if (stage_tag_q[s-1].pass) begin
        stage_shift_q[s] <= stage_shift_q[s-1];
      end
    end
  end

  // ===========================================================================
  // Operands
  // ===========================================================================

  // The sample sums are formed once per column for every row. The weight sums
  // are formed as the tile is read, which takes far fewer adders and flops
  // than keeping a sum beside every weight of both banks.
  function automatic logic [OPERAND_SUM_W-1:0] operand_sum(input cq15_t value);
    return OPERAND_SUM_W'($signed(value.re)) + OPERAND_SUM_W'($signed(value.im));
  endfunction

  function automatic logic [OPERAND_SUM_W-1:0] operand_difference(input cq15_t value);
    return OPERAND_SUM_W'($signed(value.im)) - OPERAND_SUM_W'($signed(value.re));
  endfunction

  apply_sample_t [ TILE_SIZE-1:0]                sample_p0;
  apply_weight_t [ARRAY_ROWS-1:0][TILE_SIZE-1:0] weight_p0;
  apply_sample_t [ TILE_SIZE-1:0]                sample_p1;
  apply_weight_t [ARRAY_ROWS-1:0][TILE_SIZE-1:0] weight_p1;

  always_comb begin
    for (int c = 0; c < TILE_SIZE; c++) begin
      sample_p0[c].re          = issue_array_sample_p0[c].re;
      sample_p0[c].re_plus_im  = operand_sum(issue_array_sample_p0[c]);
      sample_p0[c].im_minus_re = operand_difference(issue_array_sample_p0[c]);
    end
    for (int r = 0; r < ARRAY_ROWS; r++) begin
      for (int c = 0; c < TILE_SIZE; c++) begin
        weight_p0[r][c].value      = bank_issue_tile[r][c];
        weight_p0[r][c].re_plus_im = operand_sum(bank_issue_tile[r][c]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tag_p0.pass) begin
      sample_p1 <= sample_p0;
      weight_p1 <= weight_p0;
    end
  end

  // ===========================================================================
  // Array rows
  // ===========================================================================

  beat_t                   out_beat_p7;
  logic  [2*TILE_SIZE-1:0] saturated_p7;

  for (genvar r = 0; r < TILE_SIZE; r++) begin : g_row
    if (r < ARRAY_ROWS) begin : g_built
      ils_mmse_apply_row #(
        .SHIFT_LIMIT_W(SHIFT_LIMIT_W)
      ) u_row (
        .clk                 (clk),
        .issue_row_valid_p1  (stage_tag_q[1].pass),
        .issue_row_weight_p1 (weight_p1[r]),
        .issue_row_sample_p1 (sample_p1),
        .issue_row_valid_p2  (stage_tag_q[2].pass),
        .issue_row_valid_p3  (stage_tag_q[3].pass),
        .issue_row_valid_p4  (stage_tag_q[4].pass),
        .issue_row_valid_p5  (stage_tag_q[5].pass),
        .issue_row_first_p5  (stage_tag_q[5].first),
        .issue_row_emit_p6   (stage_tag_q[6].emit),
        .issue_row_shift_p6  (stage_shift_q[6][r]),
        .row_out_sample_p7   (out_beat_p7[r]),
        .row_out_saturated_p7(saturated_p7[2*r+:2])
      );
    end else begin : g_empty
      assign out_beat_p7[r]       = '0;
      assign saturated_p7[2*r+:2] = '0;
    end
  end

  // ===========================================================================
  // Output beats
  // ===========================================================================

  // Every emitting pass holds a credit for its entry, so the FIFO never fills
  out_entry_t out_entry_p7;
  out_entry_t out_head;
  logic       out_fire;

  assign out_entry_p7.re_end = stage_tag_q[LAST_STAGE].re_end;
  assign out_entry_p7.last   = stage_tag_q[LAST_STAGE].last;
  assign out_entry_p7.data   = out_beat_p7;

  ils_fifo #(
    .entry_t(out_entry_t),
    .DEPTH  (OUT_DEPTH)
  ) u_out_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (stage_tag_q[LAST_STAGE].emit),
    .in_data  (out_entry_p7),
    .in_ready (out_fifo_ready),
    .out_valid(m_axis_out_tvalid),
    .out_data (out_head),
    .out_ready(m_axis_out_tready)
  );

  assign m_axis_out_tdata = out_head.data;
  assign m_axis_out_tlast = out_head.last;
  assign out_fire         = m_axis_out_tvalid && m_axis_out_tready;
  assign out_issue_pop    = out_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_csr_re_out <= 1'b0;
    end else begin
      apply_csr_re_out <= out_fire && out_head.re_end;
    end
  end

  // ===========================================================================
  // Info records
  // ===========================================================================

  ils_mmse_apply_info #(
    .INFO_DEPTH(INFO_DEPTH),
    .HEADER_W  (HEADER_W)
  ) u_info (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .issue_info_push        (issue_info_push),
    .issue_info_header      (issue_info_header),
    .issue_info_values      (issue_info_values),
    .issue_info_drop_long   (issue_info_drop_long),
    .array_info_emit_p7     (stage_tag_q[LAST_STAGE].emit),
    .array_info_saturated_p7(saturated_p7),
    .array_info_set_end_p7  (stage_tag_q[LAST_STAGE].set_end),
    .array_info_wait_drop_p7(stage_tag_q[LAST_STAGE].wait_drop),
    .out_info_pop           (out_fire),
    .m_axis_info_tdata      (m_axis_info_tdata),
    .m_axis_info_tvalid     (m_axis_info_tvalid),
    .m_axis_info_tready     (m_axis_info_tready),
    .m_axis_info_tlast      (m_axis_info_tlast),
    .info_issue_pop         (info_issue_pop),
    .info_fifo_ready        (info_fifo_ready),
    .apply_csr_set_done     (apply_csr_set_done),
    .apply_csr_set_status   (apply_csr_set_status)
  );

endmodule
