// =============================================================================
// ils_mmse_gram_checker.sv : Bound assertions for the Gram unit
// =============================================================================

module ils_mmse_gram_checker
  import ils_mmse_pkg::*;
#(
  parameter int unsigned FIFO_DEPTH = 16,
  parameter int unsigned CREDIT_W   = 5
) (
  input logic                 clk,
  input logic                 rst_n,
  input logic                 chan_gram_valid,
  input logic                 gram_chan_ready,
  input set_t                 chan_gram_set,
  input logic                 gram_hbuf_re,
  input logic  [  SLOT_W-1:0] gram_hbuf_slot,
  input logic                 gram_inv_valid,
  input logic                 inv_gram_ready,
  input cf32_t                gram_inv_entry,
  input logic                 gram_inv_last,
  input set_t                 gram_inv_set,
  input logic                 land,
  input logic                 hold_full_q,
  input logic                 valid_c8,
  input logic                 fifo_in_ready,
  input logic  [CREDIT_W-1:0] pending_q
);

  localparam int unsigned READS = ANTENNAS * ((UPPER + LAYERS - 1) / LAYERS);
  localparam int unsigned READ_COUNT_W = $clog2(READS + 1);

  logic accept;
  logic send;

  assign accept = chan_gram_valid && gram_chan_ready;
  assign send   = gram_inv_valid && inv_gram_ready;

  // ===========================================================================
  // Reset
  // ===========================================================================

  // The reset is sampled as data from the second clock on, because the flops
  // only see an asserted reset that is low from power-up at the first clock.
  /* verilator lint_off SYNCASYNCNET */
  a_reset_idle :
  assert property (@(posedge clk)
    ##1 !rst_n |-> !gram_chan_ready && !gram_inv_valid && !gram_hbuf_re)
  else $error("gram: ready, valid or read request high in reset");
  /* verilator lint_on SYNCASYNCNET */

  // ===========================================================================
  // Hand-overs
  // ===========================================================================

  a_ingress_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    chan_gram_valid && !gram_chan_ready |=> chan_gram_valid && $stable(
    chan_gram_set
  ))
  else $error("gram: ingress set withdrawn or changed before it was taken");

  a_entry_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    gram_inv_valid && !inv_gram_ready |=> gram_inv_valid && $stable(
    gram_inv_entry
  ) && $stable(
    gram_inv_last
  ) && $stable(
    gram_inv_set
  ))
  else $error("gram: entry withdrawn or changed before it was taken");

  // ===========================================================================
  // Entry framing
  // ===========================================================================

  logic [UPPER_W-1:0] beat_q;
  set_t               first_set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (send) begin
      beat_q <= gram_inv_last ? '0 : beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (send && beat_q == '0) begin
      first_set_q <= gram_inv_set;
    end
  end

  a_last_position :
  assert property (@(posedge clk) disable iff (!rst_n)
    gram_inv_valid |-> gram_inv_last == (beat_q == UPPER_W'(UPPER - 1)))
  else $error("gram: last flag not on entry 136");

  a_set_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    gram_inv_valid && beat_q != '0 |-> gram_inv_set == first_set_q)
  else $error("gram: set record changed inside a set");

  // ===========================================================================
  // Slot reads
  // ===========================================================================

  // Every set reads exactly 576 rows of its own slot. The last read may share
  // its cycle with the acceptance of the next set.
  logic [      SLOT_W-1:0] slot_q;
  logic [READ_COUNT_W-1:0] reads_q;
  logic                    taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= 1'b0;
      reads_q <= '0;
    end else begin
      if (accept) begin
        taken_q <= 1'b1;
        reads_q <= '0;
      end else if (gram_hbuf_re) begin
        reads_q <= reads_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      slot_q <= chan_gram_set.slot;
    end
  end

  a_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    gram_hbuf_re |-> taken_q && gram_hbuf_slot == slot_q && reads_q < READ_COUNT_W'(READS))
  else $error("gram: read outside the slot of the current set");

  a_read_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept && taken_q |-> reads_q + READ_COUNT_W'(gram_hbuf_re) == READ_COUNT_W'(READS))
  else $error("gram: set taken before the previous one was read");

  // ===========================================================================
  // Internal invariants
  // ===========================================================================

  a_land_free :
  assert property (@(posedge clk) disable iff (!rst_n) land |-> !hold_full_q)
  else $error("gram: group landed on a full holding bank");

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) valid_c8 |-> fifo_in_ready)
  else $error("gram: entry reached a full output queue");

  a_credit_limit :
  assert property (@(posedge clk) disable iff (!rst_n) pending_q <= CREDIT_W'(FIFO_DEPTH))
  else $error("gram: more entries in flight than queue places");

endmodule

bind ils_mmse_gram ils_mmse_gram_checker #(
  .FIFO_DEPTH(FIFO_DEPTH),
  .CREDIT_W  (CREDIT_W)
) u_gram_checker (
  .clk            (clk),
  .rst_n          (rst_n),
  .chan_gram_valid(chan_gram_valid),
  .gram_chan_ready(gram_chan_ready),
  .chan_gram_set  (chan_gram_set),
  .gram_hbuf_re   (gram_hbuf_re),
  .gram_hbuf_slot (gram_hbuf_slot),
  .gram_inv_valid (gram_inv_valid),
  .inv_gram_ready (inv_gram_ready),
  .gram_inv_entry (gram_inv_entry),
  .gram_inv_last  (gram_inv_last),
  .gram_inv_set   (gram_inv_set),
  .land           (land),
  .hold_full_q    (hold_full_q),
  .valid_c8       (valid_c8),
  .fifo_in_ready  (fifo_in_ready),
  .pending_q      (pending_q)
);
