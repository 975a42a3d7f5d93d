// =============================================================================
// ils_mmse_slot_checker.sv : Channel buffer slot ownership assertions
// =============================================================================

module ils_mmse_slot_checker
  import ils_mmse_pkg::*;
(
  input logic              clk,
  input logic              rst_n,
  input logic              s_axis_chan_tready,
  input logic              hbuf_chan_free_valid,
  input logic [SLOT_W-1:0] hbuf_chan_free_slot,
  input logic              chan_hbuf_take,
  input logic              chan_hbuf_we,
  input logic [SLOT_W-1:0] chan_hbuf_slot,
  input logic [ ROW_W-1:0] chan_hbuf_row,
  input logic              gram_hbuf_re,
  input logic [SLOT_W-1:0] gram_hbuf_slot,
  input logic              weight_hbuf_re,
  input logic [SLOT_W-1:0] weight_hbuf_slot,
  input logic              weight_hbuf_release,
  input logic [SLOT_W-1:0] weight_hbuf_release_slot,
  input logic              chan_gram_valid,
  input logic              gram_chan_ready,
  input set_t              chan_gram_set,
  input logic              chan_queue_push,
  input logic              chan_queue_ready
);

  localparam int unsigned ALLOCATED_W = $clog2(SLOTS + 1) + 1;
  localparam int unsigned TAKEN_W = $clog2(SLOTS + 1);

  // ===========================================================================
  // Slot owners
  // ===========================================================================

  // A slot is with ingress from its take until its record passes to Gram,
  // then with Gram, the inversion and the weight stage until its release.
  typedef enum logic [1:0] {
    OWNER_NONE,
    OWNER_INGRESS,
    OWNER_PIPELINE
  } owner_e;

  owner_e                   owner_q     [SLOTS];
  logic   [     SLOT_W-1:0] take_slot_q;
  logic   [ALLOCATED_W-1:0] allocated_q;
  logic                     handover;

  assign handover = chan_gram_valid && gram_chan_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        owner_q[slot] <= OWNER_NONE;
      end
      take_slot_q <= '0;
      allocated_q <= '0;
    end else begin
      if (handover) begin
        owner_q[chan_gram_set.slot] <= OWNER_PIPELINE;
      end
      if (weight_hbuf_release) begin
        owner_q[weight_hbuf_release_slot] <= OWNER_NONE;
      end
      if (chan_hbuf_take) begin
        owner_q[hbuf_chan_free_slot] <= OWNER_INGRESS;
        take_slot_q                  <= hbuf_chan_free_slot;
      end
      allocated_q <= allocated_q + ALLOCATED_W'(chan_hbuf_take) - ALLOCATED_W'(weight_hbuf_release);
    end
  end

  // slots taken and not yet passed to Gram, oldest first
  logic [  SLOTS-1:0][SLOT_W-1:0] taken_q;
  logic [  SLOTS-1:0][SLOT_W-1:0] taken_next;
  logic [TAKEN_W-1:0]             taken_count_q;
  logic [TAKEN_W-1:0]             taken_count_next;

  always_comb begin
    taken_next       = taken_q;
    taken_count_next = taken_count_q;
    if (handover && taken_count_q != '0) begin
      for (int entry = 0; entry < SLOTS - 1; entry++) begin
        taken_next[entry] = taken_q[entry+1];
      end
      taken_count_next = taken_count_q - 1'b1;
    end
    if (chan_hbuf_take && taken_count_next < TAKEN_W'(SLOTS)) begin
      taken_next[taken_count_next[SLOT_W-1:0]] = hbuf_chan_free_slot;
      taken_count_next                         = taken_count_next + 1'b1;
    end
  end

  // rows written since each slot was taken
  logic [SLOTS-1:0][ANTENNAS-1:0] rows_written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q        <= '0;
      taken_count_q  <= '0;
      rows_written_q <= '0;
    end else begin
      taken_q       <= taken_next;
      taken_count_q <= taken_count_next;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (chan_hbuf_take && hbuf_chan_free_slot == SLOT_W'(slot)) begin
          rows_written_q[slot] <= '0;
        end else if (chan_hbuf_we && chan_hbuf_slot == SLOT_W'(slot)) begin
          rows_written_q[slot][chan_hbuf_row] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Reset
  // ===========================================================================

  // The reset checks start at the second clock. A synchronized reset that
  // is already low at power-up gives the flops behind it no edge, so the
  // simulator resets them only at the first clock.
  a_reset_quiet :
  assert property (@(posedge clk)
    ##1 !rst_n |-> !s_axis_chan_tready && !chan_gram_valid && !hbuf_chan_free_valid && !chan_hbuf_take)
  else $error("ils_mmse_hbuf: slot offer, take or record valid in reset");

  // ===========================================================================
  // Free list
  // ===========================================================================

  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) chan_hbuf_take |-> hbuf_chan_free_valid)
  else $error("ils_mmse_hbuf: slot taken with no slot offered");

  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    chan_hbuf_take |-> owner_q[hbuf_chan_free_slot] == OWNER_NONE)
  else $error("ils_mmse_hbuf: slot %0d taken while allocated", hbuf_chan_free_slot);

  a_offer_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    hbuf_chan_free_valid |-> owner_q[hbuf_chan_free_slot] == OWNER_NONE)
  else $error("ils_mmse_hbuf: allocated slot %0d offered", hbuf_chan_free_slot);

  a_offer_any :
  assert property (@(posedge clk) disable iff (!rst_n)
    hbuf_chan_free_valid == (allocated_q < ALLOCATED_W'(SLOTS)))
  else $error("ils_mmse_hbuf: free offer disagrees with %0d slots allocated", allocated_q);

  a_slot_count :
  assert property (@(posedge clk) disable iff (!rst_n) allocated_q <= ALLOCATED_W'(SLOTS))
  else $error("ils_mmse_hbuf: %0d slots allocated", allocated_q);

  a_release_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    weight_hbuf_release |-> owner_q[weight_hbuf_release_slot] == OWNER_PIPELINE)
  else
    $error(
      "ils_mmse_hbuf: slot %0d released by a stage that does not own it", weight_hbuf_release_slot
    );

  // ===========================================================================
  // Slot access
  // ===========================================================================

  a_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    chan_hbuf_we |-> chan_hbuf_slot == take_slot_q && owner_q[chan_hbuf_slot] == OWNER_INGRESS
                     && !(handover && chan_gram_set.slot == chan_hbuf_slot))
  else $error("ils_mmse_chan: write to slot %0d, which ingress did not take last", chan_hbuf_slot);

  a_gram_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    gram_hbuf_re |-> owner_q[gram_hbuf_slot] == OWNER_PIPELINE)
  else $error("ils_mmse_gram: read of slot %0d, which is free or with ingress", gram_hbuf_slot);

  a_weight_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    weight_hbuf_re |-> owner_q[weight_hbuf_slot] == OWNER_PIPELINE)
  else $error("ils_mmse_weight: read of slot %0d, which is free or with ingress", weight_hbuf_slot);

  a_readers_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    gram_hbuf_re && weight_hbuf_re |-> gram_hbuf_slot != weight_hbuf_slot)
  else $error("ils_mmse_hbuf: Gram and weight stage read slot %0d in one cycle", gram_hbuf_slot);

  // ===========================================================================
  // Set records
  // ===========================================================================

  a_handover_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    handover |-> owner_q[chan_gram_set.slot] == OWNER_INGRESS)
  else $error("ils_mmse_chan: record of slot %0d passed to Gram twice", chan_gram_set.slot);

  a_record_taken :
  assert property (@(posedge clk) disable iff (!rst_n) chan_gram_valid |-> taken_count_q != '0)
  else $error("ils_mmse_chan: set record offered to Gram with no slot taken for it");

  a_handover_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    handover |-> chan_gram_set.slot == taken_q[0])
  else
    $error(
      "ils_mmse_chan: record of slot %0d passed to Gram, slot %0d was taken first",
      chan_gram_set.slot,
      taken_q[0]
    );

  a_handover_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    handover |-> rows_written_q[chan_gram_set.slot] == '1)
  else
    $error(
      "ils_mmse_chan: record of slot %0d passed to Gram before every row was written",
      chan_gram_set.slot
    );

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) chan_queue_push |-> chan_queue_ready)
  else $error("ils_mmse_chan: set record pushed into a full queue");

  a_record_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    chan_gram_valid && !gram_chan_ready |=> chan_gram_valid && $stable(
    chan_gram_set
  ))
  else $error("ils_mmse_chan: set record dropped or changed before Gram took it");

endmodule

bind ils_mmse ils_mmse_slot_checker u_slot_checker (
  .clk                     (clk),
  .rst_n                   (sync_unit_rst_n[RESET_CHAN]),
  .s_axis_chan_tready      (s_axis_chan_tready),
  .hbuf_chan_free_valid    (hbuf_chan_free_valid),
  .hbuf_chan_free_slot     (hbuf_chan_free_slot),
  .chan_hbuf_take          (chan_hbuf_take),
  .chan_hbuf_we            (chan_hbuf_we),
  .chan_hbuf_slot          (chan_hbuf_slot),
  .chan_hbuf_row           (chan_hbuf_row),
  .gram_hbuf_re            (gram_hbuf_re),
  .gram_hbuf_slot          (gram_hbuf_slot),
  .weight_hbuf_re          (weight_hbuf_re),
  .weight_hbuf_slot        (weight_hbuf_slot),
  .weight_hbuf_release     (weight_hbuf_release),
  .weight_hbuf_release_slot(weight_hbuf_release_slot),
  .chan_gram_valid         (chan_gram_valid),
  .gram_chan_ready         (gram_chan_ready),
  .chan_gram_set           (chan_gram_set),
  .chan_queue_push         (u_chan.queue_push),
  .chan_queue_ready        (u_chan.queue_in_ready)
);
