// =============================================================================
// ils_mmse_apply_info.sv : Apply saturation count and info records
// =============================================================================

module ils_mmse_apply_info
  import ils_mmse_pkg::*;
#(
  parameter int unsigned INFO_DEPTH = 2,
  parameter int unsigned HEADER_W   = 192,
  parameter int unsigned MARK_W     = 18
) (
  input logic clk,
  input logic rst_n,

  // record of a closed set, from the issue stage
  input logic                issue_info_push,
  input logic [HEADER_W-1:0] issue_info_header,
  input logic [  BEAT_W-1:0] issue_info_values,
  input logic                issue_info_drop_long,

  // rounded beats leaving the array
  input logic                   array_info_emit_p7,
  input logic [2*TILE_SIZE-1:0] array_info_saturated_p7,
  input logic                   array_info_set_end_p7,
  input logic                   array_info_wait_drop_p7,

  // output beats sent
  input logic out_info_pop,

  // info records
  output logic [BEAT_W-1:0] m_axis_info_tdata,
  output logic              m_axis_info_tvalid,
  input  logic              m_axis_info_tready,
  output logic              m_axis_info_tlast,

  output logic info_issue_pop,
  output logic info_fifo_ready,

  // record events
  output logic    apply_csr_set_done,
  output status_t apply_csr_set_status
);

  localparam int unsigned SAT_COUNT_W = 32;
  localparam int unsigned POP_W = $clog2(2 * TILE_SIZE + 1);

  typedef struct packed {
    logic [BEAT_W-1:0]   values;
    logic [HEADER_W-1:0] header;
  } record_t;

  typedef struct packed {
    logic [SAT_COUNT_W-1:0] count;
    logic [MARK_W-1:0]      mark;
  } closing_t;

  // ===========================================================================
  // Saturation count
  // ===========================================================================

  logic [SAT_COUNT_W-1:0] sat_count_q;
  logic [     MARK_W-1:0] push_count_q;
  logic [     MARK_W-1:0] pop_count_q;
  logic [      POP_W-1:0] beat_saturated_p7;
  logic [SAT_COUNT_W-1:0] sat_sum_p7;
  logic [     MARK_W-1:0] push_count_next;

  always_comb begin
    beat_saturated_p7 = '0;
    for (int i = 0; i < 2 * TILE_SIZE; i++) begin
      beat_saturated_p7 = beat_saturated_p7 + POP_W'(array_info_saturated_p7[i]);
    end
    if (!array_info_emit_p7) begin
      beat_saturated_p7 = '0;
    end
    sat_sum_p7      = sat_count_q + SAT_COUNT_W'(beat_saturated_p7);
    push_count_next = push_count_q + MARK_W'(array_info_emit_p7);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_count_q  <= '0;
      push_count_q <= '0;
      pop_count_q  <= '0;
    end else begin
      push_count_q <= push_count_next;
      if (out_info_pop) begin
        pop_count_q <= pop_count_q + 1'b1;
      end
      if (array_info_set_end_p7) begin
        sat_count_q <= '0;
      end else if (array_info_emit_p7) begin
        sat_count_q <= sat_sum_p7;
      end
    end
  end

  // ===========================================================================
  // Closed sets
  // ===========================================================================

  // A set that ended with SAMPLE_LONG waits here until the dropped tail of
  // its sample packet has passed, so that its record follows that TLAST.
  logic     closing_valid_q;
  logic     closing_wait_q;
  closing_t closing_q;
  logic     closing_push;

  assign closing_push = closing_valid_q && !(closing_wait_q && issue_info_drop_long);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closing_valid_q <= 1'b0;
      closing_wait_q  <= 1'b0;
    end else begin
      if (array_info_set_end_p7) begin
        closing_valid_q <= 1'b1;
        closing_wait_q  <= array_info_wait_drop_p7;
      end else if (closing_push) begin
        closing_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (array_info_set_end_p7) begin
      closing_q.count <= sat_sum_p7;
      closing_q.mark  <= push_count_next;
    end
  end

  // ===========================================================================
  // Record queues
  // ===========================================================================

  record_t  record_in;
  record_t  record_head;
  logic     record_valid;
  logic     closing_valid;
  closing_t closing_head;
  logic     record_pop;
  logic     record_ready;
  logic     closing_ready;

  assign record_in.values = issue_info_values;
  assign record_in.header = issue_info_header;

  ils_fifo #(
    .entry_t(record_t),
    .DEPTH  (INFO_DEPTH)
  ) u_record_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (issue_info_push),
    .in_data  (record_in),
    .in_ready (record_ready),
    .out_valid(record_valid),
    .out_data (record_head),
    .out_ready(record_pop)
  );

  ils_fifo #(
    .entry_t(closing_t),
    .DEPTH  (INFO_DEPTH)
  ) u_closing_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (closing_push),
    .in_data  (closing_q),
    .in_ready (closing_ready),
    .out_valid(closing_valid),
    .out_data (closing_head),
    .out_ready(record_pop)
  );

  // ===========================================================================
  // Info beats
  // ===========================================================================

  // The record waits until every output beat of its set has been sent
  logic                 beats_sent;
  logic    [MARK_W-1:0] mark_distance;
  logic                 info_valid_q;
  logic                 info_second_q;
  logic                 info_fire;
  status_t              status;
  logic    [BEAT_W-1:0] header_beat;

  assign mark_distance = pop_count_q - closing_head.mark;
  assign beats_sent    = !mark_distance[MARK_W-1];
  assign info_fire     = info_valid_q && m_axis_info_tready;
  assign record_pop    = info_fire && info_second_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_valid_q  <= 1'b0;
      info_second_q <= 1'b0;
    end else begin
      if (info_fire) begin
        info_second_q <= !info_second_q;
        if (info_second_q) begin
          info_valid_q <= 1'b0;
        end
      end else if (!info_valid_q) begin
        info_valid_q <= record_valid && closing_valid && beats_sent;
      end
    end
  end

  always_comb begin
    status = status_t'(record_head.header[INFO_STATUS_LSB+:STATUS_W]);
    status.saturated = closing_head.count != '0;
    header_beat = BEAT_W'(record_head.header);
    header_beat[INFO_STATUS_LSB+:STATUS_W] = status;
    header_beat[INFO_SAT_LSB+:SAT_COUNT_W] = closing_head.count;
  end

  assign m_axis_info_tvalid = info_valid_q;
  assign m_axis_info_tdata  = info_second_q ? record_head.values : header_beat;
  assign m_axis_info_tlast  = info_second_q;
  assign info_issue_pop     = record_pop;
  assign info_fifo_ready    = record_ready && closing_ready;

  // ===========================================================================
  // Events
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_csr_set_done   <= 1'b0;
      apply_csr_set_status <= '0;
    end else begin
      apply_csr_set_done <= record_pop;
      if (record_pop) begin
        apply_csr_set_status <= status;
      end
    end
  end

endmodule
