// =============================================================================
// ils_mmse_slot_formal.sv : Slot ownership proof harness for ingress and buffer
// =============================================================================

// Gram, the inversion and the weight stage are free inputs here. They may
// take, pass on, read and release slots in any order and at any time, as
// long as each stage addresses only the slots of the sets it holds.
module ils_mmse_slot_formal
  import ils_mmse_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // channel stream and control
  input logic              csr_chan_enable,
  input logic [TIME_W-1:0] time_chan_now,
  input logic [BEAT_W-1:0] s_axis_chan_tdata,
  input logic              s_axis_chan_tvalid,
  input logic              s_axis_chan_tlast,

  // Gram, inversion and weight stage
  input logic              gram_chan_ready,
  input logic              gram_hbuf_re,
  input logic [SLOT_W-1:0] gram_hbuf_slot,
  input logic [ ROW_W-1:0] gram_hbuf_row,
  input logic              gram_inv_pass,
  input logic [SLOT_W-1:0] gram_inv_slot,
  input logic              inv_weight_pass,
  input logic [SLOT_W-1:0] inv_weight_slot,
  input logic              weight_hbuf_re,
  input logic [SLOT_W-1:0] weight_hbuf_slot,
  input logic [ ROW_W-1:0] weight_hbuf_row,
  input logic              weight_hbuf_release,
  input logic [SLOT_W-1:0] weight_hbuf_release_slot,

  // row followed for the write check
  input logic [ROW_W-1:0] pick_row
);

  localparam int unsigned TAKEN_W = $clog2(SLOTS + 1);

  typedef enum logic [2:0] {
    OWNER_NONE,
    OWNER_INGRESS,
    OWNER_GRAM,
    OWNER_INV,
    OWNER_WEIGHT
  } owner_e;

  // ===========================================================================
  // Design
  // ===========================================================================

  logic              s_axis_chan_tready;
  logic              hbuf_chan_free_valid;
  logic [SLOT_W-1:0] hbuf_chan_free_slot;
  logic              chan_hbuf_take;
  logic              chan_hbuf_we;
  logic [SLOT_W-1:0] chan_hbuf_slot;
  logic [ ROW_W-1:0] chan_hbuf_row;
  logic [BEAT_W-1:0] chan_hbuf_data;
  logic              chan_gram_valid;
  set_t              chan_gram_set;
  logic              chan_csr_set_start;
  logic [BEAT_W-1:0] hbuf_gram_data;
  logic [BEAT_W-1:0] hbuf_weight_data;

  ils_mmse_chan u_chan (
    .clk                 (clk),
    .rst_n               (rst_n),
    .csr_chan_enable     (csr_chan_enable),
    .time_chan_now       (time_chan_now),
    .s_axis_chan_tdata   (s_axis_chan_tdata),
    .s_axis_chan_tvalid  (s_axis_chan_tvalid),
    .s_axis_chan_tready  (s_axis_chan_tready),
    .s_axis_chan_tlast   (s_axis_chan_tlast),
    .hbuf_chan_free_valid(hbuf_chan_free_valid),
    .hbuf_chan_free_slot (hbuf_chan_free_slot),
    .chan_hbuf_take      (chan_hbuf_take),
    .chan_hbuf_we        (chan_hbuf_we),
    .chan_hbuf_slot      (chan_hbuf_slot),
    .chan_hbuf_row       (chan_hbuf_row),
    .chan_hbuf_data      (chan_hbuf_data),
    .chan_gram_valid     (chan_gram_valid),
    .gram_chan_ready     (gram_chan_ready),
    .chan_gram_set       (chan_gram_set),
    .chan_csr_set_start  (chan_csr_set_start)
  );

  ils_mmse_hbuf #(
    .USE_MACRO(1'b0)
  ) u_hbuf (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .hbuf_chan_free_valid    (hbuf_chan_free_valid),
    .hbuf_chan_free_slot     (hbuf_chan_free_slot),
    .chan_hbuf_take          (chan_hbuf_take),
    .chan_hbuf_we            (chan_hbuf_we),
    .chan_hbuf_slot          (chan_hbuf_slot),
    .chan_hbuf_row           (chan_hbuf_row),
    .chan_hbuf_data          (chan_hbuf_data),
    .gram_hbuf_re            (gram_hbuf_re),
    .gram_hbuf_slot          (gram_hbuf_slot),
    .gram_hbuf_row           (gram_hbuf_row),
    .hbuf_gram_data          (hbuf_gram_data),
    .weight_hbuf_re          (weight_hbuf_re),
    .weight_hbuf_slot        (weight_hbuf_slot),
    .weight_hbuf_row         (weight_hbuf_row),
    .hbuf_weight_data        (hbuf_weight_data),
    .weight_hbuf_release     (weight_hbuf_release),
    .weight_hbuf_release_slot(weight_hbuf_release_slot)
  );

  // ===========================================================================
  // Slot owners
  // ===========================================================================

  logic                             first_q = 1'b1;
  owner_e                           owner_q          [SLOTS];
  logic   [  SLOTS-1:0]             row_written_q;
  logic   [ SLOT_W-1:0]             current_slot_q;
  logic   [  SLOTS-1:0][SLOT_W-1:0] taken_q;
  logic   [  SLOTS-1:0][SLOT_W-1:0] taken_next;
  logic   [TAKEN_W-1:0]             taken_count_q;
  logic   [TAKEN_W-1:0]             taken_count_next;
  logic                             handover;
  logic                             hold_q;
  logic   [ SLOT_W-1:0]             hold_slot_q;
  logic   [  ROW_W-1:0]             pick_row_q;
  logic                             any_free;

  assign handover = chan_gram_valid && gram_chan_ready;

  always_comb begin
    any_free = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      any_free |= owner_q[slot] == OWNER_NONE;
    end
  end

  // slots taken and not yet handed to Gram, oldest first
  always_comb begin
    taken_next       = taken_q;
    taken_count_next = taken_count_q;
    if (handover) begin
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

  always_ff @(posedge clk) begin
    first_q    <= 1'b0;
    pick_row_q <= pick_row;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        owner_q[slot] <= OWNER_NONE;
      end
      row_written_q  <= '0;
      current_slot_q <= '0;
      taken_q        <= '0;
      taken_count_q  <= '0;
      hold_q         <= 1'b0;
      hold_slot_q    <= '0;
    end else begin
      if (handover) begin
        owner_q[chan_gram_set.slot] <= OWNER_GRAM;
      end
      if (gram_inv_pass) begin
        owner_q[gram_inv_slot] <= OWNER_INV;
      end
      if (inv_weight_pass) begin
        owner_q[inv_weight_slot] <= OWNER_WEIGHT;
      end
      if (weight_hbuf_release) begin
        owner_q[weight_hbuf_release_slot] <= OWNER_NONE;
      end
      if (chan_hbuf_take) begin
        owner_q[hbuf_chan_free_slot] <= OWNER_INGRESS;
        current_slot_q               <= hbuf_chan_free_slot;
      end

      for (int slot = 0; slot < SLOTS; slot++) begin
        if (chan_hbuf_take && hbuf_chan_free_slot == SLOT_W'(slot)) begin
          row_written_q[slot] <= 1'b0;
        end else if (chan_hbuf_we && chan_hbuf_slot == SLOT_W'(slot) && chan_hbuf_row == pick_row) begin
          row_written_q[slot] <= 1'b1;
        end
      end

      taken_q       <= taken_next;
      taken_count_q <= taken_count_next;
      hold_q        <= chan_gram_valid && !gram_chan_ready;
      hold_slot_q   <= chan_gram_set.slot;
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  // Reset in the first cycle, and again at any later cycle
  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
    if (!first_q) begin
      assume (pick_row == pick_row_q);
    end
  end

  // Each stage passes on, reads and releases only the slots of its own sets
  always_comb begin
    if (!rst_n) begin
      assume (!gram_inv_pass && !inv_weight_pass && !weight_hbuf_release);
      assume (!gram_hbuf_re && !weight_hbuf_re);
    end
    if (gram_inv_pass) begin
      assume (owner_q[gram_inv_slot] == OWNER_GRAM);
    end
    if (inv_weight_pass) begin
      assume (owner_q[inv_weight_slot] == OWNER_INV);
    end
    if (weight_hbuf_release) begin
      assume (owner_q[weight_hbuf_release_slot] == OWNER_WEIGHT);
    end
    if (gram_hbuf_re) begin
      assume (owner_q[gram_hbuf_slot] == OWNER_GRAM);
    end
    if (weight_hbuf_re) begin
      assume (owner_q[weight_hbuf_slot] == OWNER_WEIGHT);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  always_comb begin
    if (rst_n) begin
      // free list
      assert (!hbuf_chan_free_valid || owner_q[hbuf_chan_free_slot] == OWNER_NONE);
      assert (hbuf_chan_free_valid == any_free);
      assert (!chan_hbuf_take || hbuf_chan_free_valid);

      // ingress writes only the slot of the set it receives
      assert (!chan_hbuf_we || chan_hbuf_slot == current_slot_q);
      assert (!chan_hbuf_we || owner_q[chan_hbuf_slot] == OWNER_INGRESS);

      // each set record goes to Gram once, in order, with its own slot
      assert (!chan_gram_valid || taken_count_q != '0);
      assert (!handover || chan_gram_set.slot == taken_q[0]);
      assert (!handover || owner_q[chan_gram_set.slot] == OWNER_INGRESS);
      assert (!handover || row_written_q[chan_gram_set.slot]);
      assert (!hold_q || (chan_gram_valid && chan_gram_set.slot == hold_slot_q));
      assert (taken_count_q <= TAKEN_W'(SLOTS));
      assert (!chan_hbuf_take || taken_count_q < TAKEN_W'(SLOTS) || handover);
    end
  end

  // ===========================================================================
  // Helper invariants
  // ===========================================================================

  // These tie the harness state to the design state so that the proof
  // closes by induction. They are not properties of the specification.
  localparam logic [1:0] CHAN_DESC = 2'd0;
  localparam logic [1:0] CHAN_BEAT = 2'd1;
  localparam logic [1:0] CHAN_FILL = 2'd2;
  localparam logic [1:0] CHAN_DROP = 2'd3;

  logic [        1:0] chan_state;
  logic               chan_receiving;
  logic [TAKEN_W-1:0] queue_count;
  logic [ SLOT_W-1:0] lowest_free;

  assign chan_state     = u_chan.state_q;
  assign chan_receiving = chan_state != CHAN_DESC || u_chan.beat_final_q;
  assign queue_count    = u_chan.u_queue.count_q;

  always_comb begin
    lowest_free = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (owner_q[slot] == OWNER_NONE) begin
        lowest_free = SLOT_W'(slot);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // free list
      for (int slot = 0; slot < SLOTS; slot++) begin
        assert (u_hbuf.allocated_q[slot] == (owner_q[slot] != OWNER_NONE));
      end
      assert (u_hbuf.free_slot_q == lowest_free);

      // record queue
      assert (queue_count <= TAKEN_W'(SLOTS));
      assert (u_chan.u_queue.write_ptr_q == u_chan.u_queue.read_ptr_q + queue_count[SLOT_W-1:0]);
      assert (u_chan.u_queue.in_ready_q == (queue_count != TAKEN_W'(SLOTS)));
      assert (u_chan.u_queue.out_valid_q == (queue_count != '0));
      for (int entry = 0; entry < SLOTS; entry++) begin
        if (TAKEN_W'(entry) < queue_count) begin
          assert (u_chan.u_queue.entry_q[u_chan.u_queue.read_ptr_q + SLOT_W'(entry)].slot == taken_q[entry]);
        end
      end

      // set under way
      assert (!u_chan.beat_final_q || chan_state == CHAN_DESC);
      assert (taken_count_q == queue_count + TAKEN_W'(chan_receiving));
      assert (u_chan.set_q.slot == current_slot_q);
      if (chan_receiving) begin
        assert (taken_q[queue_count[SLOT_W-1:0]] == current_slot_q);
      end

      // slots with ingress
      for (int slot = 0; slot < SLOTS; slot++) begin
        logic listed;
        listed = 1'b0;
        for (int entry = 0; entry < SLOTS; entry++) begin
          listed |= TAKEN_W'(entry) < taken_count_q && taken_q[entry] == SLOT_W'(slot);
        end
        assert ((owner_q[slot] == OWNER_INGRESS) == listed);
      end
      for (int first = 0; first < SLOTS; first++) begin
        for (int second = first + 1; second < SLOTS; second++) begin
          if (TAKEN_W'(second) < taken_count_q) begin
            assert (taken_q[first] != taken_q[second]);
          end
        end
      end

      // row writes
      if (chan_state == CHAN_DESC || chan_state == CHAN_DROP) begin
        assert (u_chan.row_q == '0);
      end
      if (u_chan.beat_write_q) begin
        assert (u_chan.write_row_q == u_chan.row_q - 1'b1);
        assert (chan_receiving);
      end
      if ((chan_state == CHAN_BEAT || chan_state == CHAN_FILL) && u_chan.row_q == '0) begin
        assert (!u_chan.beat_write_q);
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (owner_q[slot] == OWNER_INGRESS) begin
          if (chan_receiving && current_slot_q == SLOT_W'(slot)) begin
            assert (row_written_q[slot] == (
                ((chan_state == CHAN_BEAT || chan_state == CHAN_FILL) ? pick_row < u_chan.row_q : 1'b1)
                && !(u_chan.beat_write_q && u_chan.write_row_q == pick_row)));
          end else begin
            assert (row_written_q[slot]);
          end
        end
      end
    end
  end

endmodule
