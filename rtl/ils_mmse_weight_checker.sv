// =============================================================================
// ils_mmse_weight_checker.sv : Bound assertions for the MMSE weight stage
// =============================================================================

module ils_mmse_weight_checker
  import ils_mmse_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic                     inv_weight_valid,
  input logic                     weight_inv_ready,
  input frow_t                    inv_weight_row,
  input logic                     inv_weight_last,
  input inv_set_t                 inv_weight_set,
  input logic                     weight_hbuf_re,
  input logic        [SLOT_W-1:0] weight_hbuf_slot,
  input logic                     weight_hbuf_release,
  input logic        [SLOT_W-1:0] weight_hbuf_release_slot,
  input logic                     weight_apply_we,
  input logic                     weight_apply_commit_valid,
  input logic                     apply_weight_commit_ready,
  input weight_set_t              weight_apply_set,
  input logic                     record_valid
);

  // ===========================================================================
  // Row count of the inversion hand-over
  // ===========================================================================

  logic [3:0] beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (inv_weight_valid && weight_inv_ready) begin
      beat_q <= beat_q + 1'b1;
    end
  end

  // ===========================================================================
  // Reset
  // ===========================================================================

  // The property samples reset as data, and starts at the second clock
  // because the synchronized reset can be low from power-up with no edge.
  /* verilator lint_off SYNCASYNCNET */
  a_reset_quiet :
  assert property (@(posedge clk) ##1 !rst_n |-> !weight_inv_ready && !weight_hbuf_re
    && !weight_hbuf_release && !weight_apply_we && !weight_apply_commit_valid);
  /* verilator lint_on SYNCASYNCNET */

  // ===========================================================================
  // Inversion hand-over
  // ===========================================================================

  a_inv_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    inv_weight_valid && !weight_inv_ready |=> inv_weight_valid && $stable(
    inv_weight_row
  ) && $stable(
    inv_weight_last
  ) && $stable(
    inv_weight_set
  ));

  a_inv_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    inv_weight_valid |-> inv_weight_last == (beat_q == 4'd15));

  // ===========================================================================
  // Channel buffer
  // ===========================================================================

  a_release_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    weight_hbuf_release |=> !weight_hbuf_release);

  a_release_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    weight_hbuf_release |-> !(weight_hbuf_re && weight_hbuf_slot == weight_hbuf_release_slot));

  // ===========================================================================
  // Shadow bank and commit
  // ===========================================================================

  a_write_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    weight_apply_we |-> apply_weight_commit_ready);

  a_write_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(weight_apply_we && weight_apply_commit_valid));

  a_commit_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    weight_apply_commit_valid && !apply_weight_commit_ready |=> weight_apply_commit_valid
      && $stable(
    weight_apply_set
  ));

  a_commit_record :
  assert property (@(posedge clk) disable iff (!rst_n) weight_apply_commit_valid |-> record_valid);

  // The apply unit keeps a free shadow bank until the commit takes it
  a_bank_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    apply_weight_commit_ready && !weight_apply_commit_valid |=> apply_weight_commit_ready);

  // ===========================================================================
  // Coverage
  // ===========================================================================

  c_inv_stall :
  cover property (@(posedge clk) disable iff (!rst_n) inv_weight_valid && !weight_inv_ready);
  c_commit_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
    weight_apply_commit_valid && !apply_weight_commit_ready);
  c_release :
  cover property (@(posedge clk) disable iff (!rst_n) weight_hbuf_release);

endmodule

bind ils_mmse_weight ils_mmse_weight_checker u_weight_checker (
  .clk                      (clk),
  .rst_n                    (rst_n),
  .inv_weight_valid         (inv_weight_valid),
  .weight_inv_ready         (weight_inv_ready),
  .inv_weight_row           (inv_weight_row),
  .inv_weight_last          (inv_weight_last),
  .inv_weight_set           (inv_weight_set),
  .weight_hbuf_re           (weight_hbuf_re),
  .weight_hbuf_slot         (weight_hbuf_slot),
  .weight_hbuf_release      (weight_hbuf_release),
  .weight_hbuf_release_slot (weight_hbuf_release_slot),
  .weight_apply_we          (weight_apply_we),
  .weight_apply_commit_valid(weight_apply_commit_valid),
  .apply_weight_commit_ready(apply_weight_commit_ready),
  .weight_apply_set         (weight_apply_set),
  .record_valid             (record_valid)
);
