// =============================================================================
// ils_mmse_apply_checker.sv : Apply unit stream, bank and event assertions
// =============================================================================

module ils_mmse_apply_checker
  import ils_mmse_pkg::*;
#(
  parameter int unsigned PASS_LATENCY = 7,
  parameter int unsigned ARRAY_ROWS   = TILE_SIZE
) (
  input logic clk,
  input logic rst_n,

  input logic              weight_apply_we,
  input logic              weight_apply_commit_valid,
  input logic              apply_weight_commit_ready,
  input logic              s_axis_in_tvalid,
  input logic              s_axis_in_tready,
  input logic [BEAT_W-1:0] m_axis_out_tdata,
  input logic              m_axis_out_tvalid,
  input logic              m_axis_out_tready,
  input logic              m_axis_out_tlast,
  input logic [BEAT_W-1:0] m_axis_info_tdata,
  input logic              m_axis_info_tvalid,
  input logic              m_axis_info_tready,
  input logic              m_axis_info_tlast,

  input logic apply_csr_busy,
  input logic apply_csr_stall_weight,
  input logic apply_csr_stall_input,
  input logic apply_csr_stall_output,
  input logic apply_csr_set_done,

  input logic        bank_active,
  input logic  [1:0] bank_loaded,
  input logic        bank_commit,
  input logic        bank_release,
  input logic  [1:0] bank_tile,
  input mode_e       bank_mode,

  input logic skid_valid,
  input logic issue_take,
  input logic issue_open,
  input logic issue_pass,
  input logic issue_emit,
  input logic issue_set_end,
  input logic out_push,
  input logic out_fifo_ready,
  input logic info_push,
  input logic info_fifo_ready,

  input logic                                          operand_valid,
  input apply_sample_t [ TILE_SIZE-1:0]                operand_sample,
  input apply_weight_t [ARRAY_ROWS-1:0][TILE_SIZE-1:0] operand_weight
);

  logic active_loaded;
  logic shadow_loaded;

  assign active_loaded = bank_loaded[bank_active];
  assign shadow_loaded = bank_loaded[!bank_active];

  // ===========================================================================
  // Reset
  // ===========================================================================

  // Reset is sampled as data here, and the check starts at the second clock
  // because the flops may see the reset edge only at the first one.
  /* verilator lint_off SYNCASYNCNET */
  a_reset_quiet :
  assert property (@(posedge clk)
    ##1 !rst_n |-> !s_axis_in_tready && !m_axis_out_tvalid && !m_axis_info_tvalid
               && !apply_weight_commit_ready)
  else $error("ils_mmse_apply: ready or valid high in reset");
  /* verilator lint_on SYNCASYNCNET */

  // ===========================================================================
  // Sample slice
  // ===========================================================================

  logic [1:0] held_q;
  logic       running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q    <= '0;
      running_q <= 1'b0;
    end else begin
      held_q    <= held_q + 2'(s_axis_in_tvalid && s_axis_in_tready) - 2'(issue_take);
      running_q <= 1'b1;
    end
  end

  a_slice_held :
  assert property (@(posedge clk) disable iff (!rst_n) held_q <= 2'd2)
  else $error("ils_mmse_apply: sample slice holds more than two beats");

  a_slice_valid :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid == (held_q != '0))
  else $error("ils_mmse_apply: sample slice head disagrees with the beats held");

  // Ready stays low up to the first clock after reset and from then on is
  // high exactly while a beat has room and the slice was open a cycle before.
  a_slice_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    running_q |-> s_axis_in_tready == (held_q != 2'd2 && $past(
    issue_open
  )))
  else $error("ils_mmse_apply: sample TREADY low with room or high without");

  a_take_held :
  assert property (@(posedge clk) disable iff (!rst_n) issue_take |-> skid_valid)
  else $error("ils_mmse_apply: sample beat taken from an empty slice");

  // ===========================================================================
  // Output streams
  // ===========================================================================

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_out_tvalid && !m_axis_out_tready
    |=> m_axis_out_tvalid && $stable(
    m_axis_out_tdata
  ) && $stable(
    m_axis_out_tlast
  ))
  else $error("ils_mmse_apply: output beat dropped or changed before it was taken");

  a_info_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_info_tvalid && !m_axis_info_tready
    |=> m_axis_info_tvalid && $stable(
    m_axis_info_tdata
  ) && $stable(
    m_axis_info_tlast
  ))
  else $error("ils_mmse_apply: info beat dropped or changed before it was taken");

  logic info_second_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_second_q <= 1'b0;
    end else if (m_axis_info_tvalid && m_axis_info_tready) begin
      info_second_q <= !info_second_q;
    end
  end

  a_info_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_info_tvalid |-> m_axis_info_tlast == info_second_q)
  else $error("ils_mmse_apply: info TLAST not on the second beat of a record");

  a_set_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_info_tvalid && m_axis_info_tready && m_axis_info_tlast |=> apply_csr_set_done)
  else $error("ils_mmse_apply: record sent without its event");

  // ===========================================================================
  // Weight banks
  // ===========================================================================

  a_write_shadow :
  assert property (@(posedge clk) disable iff (!rst_n)
    weight_apply_we |-> apply_weight_commit_ready && !shadow_loaded)
  else $error("ils_mmse_apply: weight write to a bank that holds a set");

  a_write_not_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(weight_apply_we && weight_apply_commit_valid))
  else $error("ils_mmse_apply: weight write in the cycle of a commit");

  a_pass_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) issue_pass || bank_release |-> active_loaded)
  else $error("ils_mmse_apply: pass or release without a set in the active bank");

  // An idle unit takes a committed set at once, a busy one after the last
  // weight read of its set.
  a_swap_time :
  assert property (@(posedge clk) disable iff (!rst_n) bank_active != $past(
    bank_active
  ) |-> $past(
    bank_release || (bank_commit && !active_loaded)
  ))
  else $error("ils_mmse_apply: banks swapped outside the end of a set");

  a_swap_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) bank_active != $past(
    bank_active
  ) |-> active_loaded)
  else $error("ils_mmse_apply: banks swapped to an empty bank");

  a_precode_last_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    bank_release && issue_pass && bank_mode == MODE_PRECODE |-> bank_tile == 2'd3)
  else $error("ils_mmse_apply: precoding set released before its fourth tile pass");

  a_precode_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_pass && bank_mode == MODE_PRECODE |-> issue_take == (bank_tile == 2'd3))
  else $error("ils_mmse_apply: precoding beat taken before its fourth tile pass");

  a_ready_release :
  assert property (@(posedge clk) disable iff (!rst_n)
    bank_release && shadow_loaded |=> !shadow_loaded)
  else $error("ils_mmse_apply: shadow bank still taken after the swap");

  // ===========================================================================
  // Events
  // ===========================================================================

  a_one_condition :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
    {apply_csr_busy, apply_csr_stall_weight, apply_csr_stall_input, apply_csr_stall_output}
  ))
  else $error("ils_mmse_apply: more than one cycle condition");

  a_busy_pass :
  assert property (@(posedge clk) disable iff (!rst_n) $past(issue_pass) |-> apply_csr_busy)
  else $error("ils_mmse_apply: tile pass not counted as busy");

  a_busy_only_pass :
  assert property (@(posedge clk) disable iff (!rst_n) apply_csr_busy |-> $past(issue_pass))
  else $error("ils_mmse_apply: busy without a tile pass");

  a_stall_weight :
  assert property (@(posedge clk) disable iff (!rst_n) apply_csr_stall_weight |-> $past(
    (skid_valid || s_axis_in_tvalid) && !active_loaded
  ))
  else $error("ils_mmse_apply: weight stall with weights or without a beat");

  a_stall_input :
  assert property (@(posedge clk) disable iff (!rst_n) apply_csr_stall_input |-> $past(
    !skid_valid && active_loaded
  ))
  else $error("ils_mmse_apply: input stall with a beat waiting or without weights");

  // ===========================================================================
  // Operand sums
  // ===========================================================================

  // A sample keeps re, re + im and im - re, so only the difference of its
  // two sums (twice re) can be checked. A weight keeps both parts.
  logic operand_sums_exact;

  always_comb begin
    operand_sums_exact = 1'b1;
    for (int c = 0; c < TILE_SIZE; c++) begin
      if (operand_sample[c].re_plus_im - operand_sample[c].im_minus_re
          != {operand_sample[c].re, 1'b0}) begin
        operand_sums_exact = 1'b0;
      end
    end
    for (int r = 0; r < ARRAY_ROWS; r++) begin
      for (int c = 0; c < TILE_SIZE; c++) begin
        if (operand_weight[r][c].re_plus_im
            != {operand_weight[r][c].value.re[15], operand_weight[r][c].value.re}
            + {operand_weight[r][c].value.im[15], operand_weight[r][c].value.im}) begin
          operand_sums_exact = 1'b0;
        end
      end
    end
  end

  a_operand_sums :
  assert property (@(posedge clk) disable iff (!rst_n) operand_valid |-> operand_sums_exact)
  else $error("ils_mmse_apply: operand sums disagree with their components");

  // ===========================================================================
  // Output beats
  // ===========================================================================

  // Every emitting pass leaves the array a fixed number of cycles later into
  // room that its credit kept, so no beat is lost or made up.
  localparam int unsigned FLIGHT_W = 32;

  logic [FLIGHT_W-1:0] passes_q;
  logic [FLIGHT_W-1:0] beats_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passes_q <= '0;
      beats_q  <= '0;
    end else begin
      passes_q <= passes_q + FLIGHT_W'(issue_emit);
      beats_q  <= beats_q + FLIGHT_W'(out_push);
    end
  end

  a_beat_per_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    passes_q - beats_q <= FLIGHT_W'(PASS_LATENCY)
    && (passes_q - beats_q != FLIGHT_W'(PASS_LATENCY) || out_push))
  else $error("ils_mmse_apply: emitting pass and output beat counts disagree");

  a_beat_latency :
  assert property (@(posedge clk) disable iff (!rst_n) ##PASS_LATENCY 1'b1 |-> out_push == $past(
    issue_emit, PASS_LATENCY
  ))
  else $error("ils_mmse_apply: output beat without its pass or pass without its beat");

  a_emit_pass :
  assert property (@(posedge clk) disable iff (!rst_n) issue_emit |-> issue_pass)
  else $error("ils_mmse_apply: output beat reserved without a pass");

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_fifo_ready)
  else $error("ils_mmse_apply: output beat pushed into a full FIFO");

  a_info_room :
  assert property (@(posedge clk) disable iff (!rst_n) info_push |-> info_fifo_ready)
  else $error("ils_mmse_apply: info record pushed into a full FIFO");

  a_set_end_release :
  assert property (@(posedge clk) disable iff (!rst_n) issue_set_end == bank_release)
  else $error("ils_mmse_apply: set closed without releasing its bank");

endmodule

bind ils_mmse_apply ils_mmse_apply_checker #(
  .ARRAY_ROWS(ARRAY_ROWS)
) u_apply_checker (
  .clk                      (clk),
  .rst_n                    (rst_n),
  .weight_apply_we          (weight_apply_we),
  .weight_apply_commit_valid(weight_apply_commit_valid),
  .apply_weight_commit_ready(apply_weight_commit_ready),
  .s_axis_in_tvalid         (s_axis_in_tvalid),
  .s_axis_in_tready         (s_axis_in_tready),
  .m_axis_out_tdata         (m_axis_out_tdata),
  .m_axis_out_tvalid        (m_axis_out_tvalid),
  .m_axis_out_tready        (m_axis_out_tready),
  .m_axis_out_tlast         (m_axis_out_tlast),
  .m_axis_info_tdata        (m_axis_info_tdata),
  .m_axis_info_tvalid       (m_axis_info_tvalid),
  .m_axis_info_tready       (m_axis_info_tready),
  .m_axis_info_tlast        (m_axis_info_tlast),
  .apply_csr_busy           (apply_csr_busy),
  .apply_csr_stall_weight   (apply_csr_stall_weight),
  .apply_csr_stall_input    (apply_csr_stall_input),
  .apply_csr_stall_output   (apply_csr_stall_output),
  .apply_csr_set_done       (apply_csr_set_done),
  .bank_active              (bank_active),
  .bank_loaded              (bank_loaded),
  .bank_commit              (bank_commit),
  .bank_release             (issue_bank_release),
  .bank_tile                (issue_bank_tile),
  .bank_mode                (bank_issue_set.inv.set.desc.mode),
  .skid_valid               (skid_issue_valid),
  .issue_take               (issue_skid_pop),
  .issue_open               (issue_skid_open),
  .issue_pass               (issue_array_pass_p0),
  .issue_emit               (issue_array_emit_p0),
  .issue_set_end            (issue_array_set_end_p0),
  .out_push                 (stage_tag_q[7].emit),
  .out_fifo_ready           (out_fifo_ready),
  .info_push                (issue_info_push),
  .info_fifo_ready          (info_fifo_ready),
  .operand_valid            (stage_tag_q[1].pass),
  .operand_sample           (sample_p1),
  .operand_weight           (weight_p1)
);
