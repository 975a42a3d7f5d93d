// =============================================================================
// ils_mmse_inv_checker.sv : Inversion unit hand-over and buffer assertions
// =============================================================================

module ils_mmse_inv_checker
  import ils_mmse_pkg::*;
  import ils_mmse_inv_pkg::*;
(
  input logic                   clk,
  input logic                   rst_n,
  input logic                   gram_inv_valid,
  input logic                   inv_gram_ready,
  input cf32_t                  gram_inv_entry,
  input logic                   gram_inv_last,
  input set_t                   gram_inv_set,
  input logic                   inv_weight_valid,
  input logic                   weight_inv_ready,
  input frow_t                  inv_weight_row,
  input logic                   inv_weight_last,
  input inv_set_t               inv_weight_set,
  input logic                   abuf_full_q,
  input logic                   seq_start,
  input logic                   seq_run_q,
  input logic                   seq_finish,
  input logic      [STEP_W-1:0] seq_step_q,
  input logic      [       1:0] bbuf_full_q,
  input logic                   bbuf_write_q,
  input logic                   bbuf_read_q,
  input logic      [ LANES-1:0] lane_bbuf_we_e7,
  input lane_tag_t [ LANES-1:0] lane_tag_e7,
  input logic      [ LANES-1:0] lane_valid_p2,
  input lane_sel_t [ LANES-1:0] lane_sel_p2
);

  localparam int unsigned SETS_MAX = 3;

  logic take_in;
  logic take_out;

  assign take_in  = gram_inv_valid && inv_gram_ready;
  assign take_out = inv_weight_valid && weight_inv_ready;

  // ===========================================================================
  // Beat and set counts
  // ===========================================================================

  logic     [UPPER_W-1:0] beat_in_q;
  logic     [        3:0] row_out_q;
  logic     [        2:0] sets_q;
  set_t                   set_in_q;
  inv_set_t               set_out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_in_q <= '0;
      row_out_q <= '0;
      sets_q    <= '0;
    end else begin
      if (take_in) begin
        beat_in_q <= gram_inv_last ? '0 : beat_in_q + 1'b1;
      end
      if (take_out) begin
        row_out_q <= row_out_q + 1'b1;
      end
      sets_q <= sets_q + 3'(take_in && gram_inv_last) - 3'(take_out && inv_weight_last);
    end
  end

  always_ff @(posedge clk) begin
    if (take_in) begin
      set_in_q <= gram_inv_set;
    end
    if (take_out) begin
      set_out_q <= inv_weight_set;
    end
  end

  // ===========================================================================
  // Reset
  // ===========================================================================

  // Reset is sampled as data here. The check starts at the second clock,
  // because a reset that is low from power-up clears the flops only then.
  /* verilator lint_off SYNCASYNCNET */
  a_reset_quiet :
  assert property (@(posedge clk) ##1 !rst_n |-> !inv_gram_ready && !inv_weight_valid)
  else $error("ils_mmse_inv: ready or valid high in reset");
  /* verilator lint_on SYNCASYNCNET */

  // ===========================================================================
  // Entries of A
  // ===========================================================================

  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    gram_inv_valid && !inv_gram_ready |=> gram_inv_valid
    && $stable(
    gram_inv_entry
  ) && $stable(
    gram_inv_last
  ) && $stable(
    gram_inv_set
  ))
  else $error("ils_mmse_inv: A beat dropped or changed before it was taken");

  a_in_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_in |-> gram_inv_last == (beat_in_q == UPPER_W'(UPPER - 1)))
  else $error("ils_mmse_inv: A last not on the 136th beat");

  a_in_set_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_in && (beat_in_q != '0) |-> gram_inv_set == set_in_q)
  else $error("ils_mmse_inv: set record changed inside the A beats");

  // ===========================================================================
  // Rows of B
  // ===========================================================================

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    inv_weight_valid && !weight_inv_ready |=> inv_weight_valid
    && $stable(
    inv_weight_row
  ) && $stable(
    inv_weight_last
  ) && $stable(
    inv_weight_set
  ))
  else $error("ils_mmse_inv: B row dropped or changed before it was taken");

  a_out_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    inv_weight_valid |-> inv_weight_last == (row_out_q == 4'd15))
  else $error("ils_mmse_inv: B last not on row 15");

  a_out_set_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    inv_weight_valid && (row_out_q != '0) |-> inv_weight_set == set_out_q)
  else $error("ils_mmse_inv: set record changed inside the B rows");

  a_out_zero_failed :
  assert property (@(posedge clk) disable iff (!rst_n)
    inv_weight_valid && (inv_weight_set.set.status.inv_failed
                         || inv_weight_set.set.status.desc_illegal)
    |-> (inv_weight_row == '0) && (inv_weight_set.value == '0)
        && (inv_weight_set.dropped == '0))
  else $error("ils_mmse_inv: failed or illegal set with nonzero B or values");

  a_out_dropped_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    inv_weight_valid |-> inv_weight_set.set.status.layer_dropped
    == (inv_weight_set.dropped != '0))
  else $error("ils_mmse_inv: LAYER_DROPPED disagrees with the dropped mask");

  // ===========================================================================
  // Buffer ownership
  // ===========================================================================

  a_abuf_write_free :
  assert property (@(posedge clk) disable iff (!rst_n) take_in |-> !abuf_full_q)
  else $error("ils_mmse_inv: A half written while it holds a set");

  a_abuf_start_full :
  assert property (@(posedge clk) disable iff (!rst_n) seq_start |-> abuf_full_q && !seq_run_q)
  else $error("ils_mmse_inv: set started without a received A");

  a_bbuf_start_free :
  assert property (@(posedge clk) disable iff (!rst_n) seq_start |-> !bbuf_full_q[bbuf_write_q])
  else $error("ils_mmse_inv: set started into a B half that is not read out");

  a_bbuf_write_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    (lane_bbuf_we_e7 != '0) || seq_finish |-> !bbuf_full_q[bbuf_write_q])
  else $error("ils_mmse_inv: B half overwritten before it was read out");

  a_bbuf_read_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    inv_weight_valid |-> bbuf_full_q[bbuf_read_q])
  else $error("ils_mmse_inv: B rows offered from an empty half");

  a_bbuf_finish_running :
  assert property (@(posedge clk) disable iff (!rst_n) seq_finish |-> seq_run_q)
  else $error("ils_mmse_inv: set finished while not running");

  a_step_range :
  assert property (@(posedge clk) disable iff (!rst_n) seq_run_q |-> seq_step_q != '1)
  else $error("ils_mmse_inv: schedule ran past the step counter");

  // ===========================================================================
  // Sets inside the unit
  // ===========================================================================

  a_sets_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(sets_q) == 32'(abuf_full_q) + 32'(seq_run_q) + 32'(bbuf_full_q[0])
                   + 32'(bbuf_full_q[1]))
  else $error("ils_mmse_inv: sets inside the unit do not match the buffer states");

  a_sets_max :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(sets_q) <= SETS_MAX)
  else $error("ils_mmse_inv: more than three sets inside the unit");

  // ===========================================================================
  // B bank writes
  // ===========================================================================

  logic write_clash;

  always_comb begin
    write_clash = 1'b0;
    for (int unsigned first = 0; first < LANES; first++) begin
      for (int unsigned second = first + 1; second < LANES; second++) begin
        if (lane_bbuf_we_e7[first] && lane_bbuf_we_e7[second]
            && (lane_tag_e7[first].column == lane_tag_e7[second].column)) begin
          write_clash = 1'b1;
        end
      end
    end
  end

  a_write_clash :
  assert property (@(posedge clk) disable iff (!rst_n) !write_clash)
  else $error("ils_mmse_inv: two lanes write one B bank in one cycle");

  // ===========================================================================
  // Read reach
  // ===========================================================================

  logic [LANES-1:0] acc_foreign;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      acc_foreign[lane] = lane_valid_p2[lane] && (lane_sel_p2[lane].acc < SEL_CB)
                        && (lane_sel_p2[lane].acc[3:1] != LANE_W'(lane));
    end
  end

  a_acc_own :
  assert property (@(posedge clk) disable iff (!rst_n) acc_foreign == '0)
  else $error("ils_mmse_inv: acc select names another lane's bank");

endmodule

bind ils_mmse_inv ils_mmse_inv_checker u_inv_checker (
  .clk             (clk),
  .rst_n           (rst_n),
  .gram_inv_valid  (gram_inv_valid),
  .inv_gram_ready  (inv_gram_ready),
  .gram_inv_entry  (gram_inv_entry),
  .gram_inv_last   (gram_inv_last),
  .gram_inv_set    (gram_inv_set),
  .inv_weight_valid(inv_weight_valid),
  .weight_inv_ready(weight_inv_ready),
  .inv_weight_row  (inv_weight_row),
  .inv_weight_last (inv_weight_last),
  .inv_weight_set  (inv_weight_set),
  .abuf_full_q     (abuf_full_q),
  .seq_start       (seq_start),
  .seq_run_q       (seq_run_q),
  .seq_finish      (seq_finish),
  .seq_step_q      (seq_step_q),
  .bbuf_full_q     (bbuf_full_q),
  .bbuf_write_q    (bbuf_write_q),
  .bbuf_read_q     (bbuf_read_q),
  .lane_bbuf_we_e7 (lane_bbuf_we_e7),
  .lane_tag_e7     (lane_tag_e7),
  .lane_valid_p2   (lane_valid_p2),
  .lane_sel_p2     (lane_sel_p2)
);
