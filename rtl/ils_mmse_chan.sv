// =============================================================================
// ils_mmse_chan.sv : Channel stream ingress and descriptor check
// =============================================================================

module ils_mmse_chan
  import ils_mmse_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic              csr_chan_enable,
  input logic [TIME_W-1:0] time_chan_now,

  // descriptor and channel beats
  input  logic [BEAT_W-1:0] s_axis_chan_tdata,
  input  logic              s_axis_chan_tvalid,
  output logic              s_axis_chan_tready,
  input  logic              s_axis_chan_tlast,

  // channel buffer
  input  logic              hbuf_chan_free_valid,
  input  logic [SLOT_W-1:0] hbuf_chan_free_slot,
  output logic              chan_hbuf_take,
  output logic              chan_hbuf_we,
  output logic [SLOT_W-1:0] chan_hbuf_slot,
  output logic [ ROW_W-1:0] chan_hbuf_row,
  output logic [BEAT_W-1:0] chan_hbuf_data,

  // set records
  output logic chan_gram_valid,
  input  logic gram_chan_ready,
  output set_t chan_gram_set,

  output logic chan_csr_set_start
);

  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(ANTENNAS - 1);
  localparam logic [K_W-1:0] K_MAX = K_W'(LAYERS);
  localparam logic [RE_W-1:0] RE_LIMIT = RE_W'(RE_MAX);
  // biased exponent of 2^60, the first illegal S2
  localparam logic [7:0] S2_EXP_LIMIT = 8'd187;

  typedef enum logic [1:0] {
    STATE_DESC,
    STATE_BEAT,
    STATE_FILL,
    STATE_DROP
  } state_e;

  // ===========================================================================
  // Stream acceptance
  // ===========================================================================

  state_e             state_q;
  state_e             state_next;
  logic   [ROW_W-1:0] row_q;
  logic               tready;
  logic               accept;
  logic               accept_desc;
  logic               accept_beat;
  logic               accept_drop;
  logic               fill;
  logic               row_last;
  logic               packet_end;
  logic               packet_early;
  logic               packet_long;
  logic               packet_final;
  logic               row_write;

  // Ready is a function of flops only. A descriptor waits for ENABLE and a
  // free slot, and a fill stalls the stream while zero rows are written.
  always_comb begin
    tready = 1'b0;
    unique case (state_q)
      STATE_DESC: tready = csr_chan_enable && hbuf_chan_free_valid;
      STATE_BEAT: tready = 1'b1;
      STATE_FILL: tready = 1'b0;
      STATE_DROP: tready = 1'b1;
      default:    tready = 1'b0;
    endcase
    tready = tready && rst_n;
  end

  assign accept = s_axis_chan_tvalid && tready;
  assign accept_desc = accept && state_q == STATE_DESC;
  assign accept_beat = accept && state_q == STATE_BEAT;
  assign accept_drop = accept && state_q == STATE_DROP;
  assign fill = state_q == STATE_FILL;
  assign row_last = row_q == LAST_ROW;

  // packet framing
  assign packet_end = (accept_desc || accept_beat || accept_drop) && s_axis_chan_tlast;
  assign packet_early = accept_beat && s_axis_chan_tlast && !row_last;
  assign packet_long = accept_beat && row_last && !s_axis_chan_tlast;
  assign packet_final = (accept_beat && row_last && s_axis_chan_tlast)
                     || (fill && row_last)
                     || (accept_drop && s_axis_chan_tlast);
  assign row_write = accept_beat || fill;

  always_comb begin
    state_next = state_q;
    unique case (state_q)
      STATE_DESC: begin
        if (accept_desc) begin
          state_next = s_axis_chan_tlast ? STATE_FILL : STATE_BEAT;
        end
      end
      STATE_BEAT: begin
        if (accept_beat) begin
          if (s_axis_chan_tlast) begin
            state_next = row_last ? STATE_DESC : STATE_FILL;
          end else if (row_last) begin
            state_next = STATE_DROP;
          end
        end
      end
      STATE_FILL: begin
        if (row_last) begin
          state_next = STATE_DESC;
        end
      end
      STATE_DROP: begin
        if (accept_drop && s_axis_chan_tlast) begin
          state_next = STATE_DESC;
        end
      end
      default: state_next = STATE_DESC;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= STATE_DESC;
      row_q   <= '0;
    end else begin
      state_q <= state_next;
      if (accept_desc) begin
        row_q <= '0;
      end else if (row_write) begin
        row_q <= row_q + 1'b1;
      end
    end
  end

  assign s_axis_chan_tready = tready;
  assign chan_hbuf_take     = accept_desc;
  assign chan_csr_set_start = accept_desc;

  // ===========================================================================
  // Row write stage
  // ===========================================================================

  logic              beat_write_q;
  logic              beat_final_q;
  logic              beat_desc_q;
  logic [ ROW_W-1:0] write_row_q;
  logic [BEAT_W-1:0] beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_write_q <= 1'b0;
      beat_final_q <= 1'b0;
      beat_desc_q  <= 1'b0;
    end else begin
      beat_write_q <= row_write;
      beat_final_q <= packet_final;
      beat_desc_q  <= accept_desc;
    end
  end

  always_ff @(posedge clk) begin
    if (row_write) begin
      write_row_q <= row_q;
    end
    if (accept_desc || row_write) begin
      beat_q <= fill ? '0 : s_axis_chan_tdata;
    end
  end

  assign chan_hbuf_we   = beat_write_q;
  assign chan_hbuf_row  = write_row_q;
  assign chan_hbuf_data = beat_q;

  // ===========================================================================
  // Descriptor check
  // ===========================================================================

  desc_t desc_beat;
  logic  k_illegal;
  logic  re_illegal;
  logic  s2_illegal;
  logic  reserved_set;

  always_comb begin
    desc_beat.seq      = beat_q[DESC_SEQ_LSB+:SEQ_W];
    desc_beat.tag      = beat_q[DESC_TAG_LSB+:TAG_W];
    desc_beat.mode     = mode_e'(beat_q[DESC_MODE_BIT]);
    desc_beat.k        = beat_q[DESC_K_LSB+:K_W];
    desc_beat.re_count = beat_q[DESC_RE_LSB+:RE_W];
    desc_beat.s2       = beat_q[DESC_S2_LSB+:32];
    if (desc_beat.s2 == F32_NEG_ZERO) begin
      desc_beat.s2 = F32_ZERO;
    end
    desc_beat.shift = beat_q[DESC_SHIFT_LSB+:SHIFT_W];
  end

  // S2 of -0 is taken as +0
  assign k_illegal = desc_beat.k == '0 || desc_beat.k > K_MAX;
  assign re_illegal = desc_beat.re_count == '0 || desc_beat.re_count > RE_LIMIT;
  assign s2_illegal   = desc_beat.s2[30:23] >= S2_EXP_LIMIT || (desc_beat.s2[31] && |desc_beat.s2[30:0]);
  assign reserved_set = |(beat_q & DESC_RESERVED);

  // ===========================================================================
  // Set record
  // ===========================================================================

  // The fields of a new set load at the end of the cycle that pushes the set
  // before at the earliest, so every record is pushed whole.
  set_t set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_q <= '0;
    end else begin
      if (accept_desc) begin
        set_q.slot <= hbuf_chan_free_slot;
      end
      if (beat_desc_q) begin
        set_q.desc                <= desc_beat;
        set_q.status.desc_illegal <= k_illegal || re_illegal || s2_illegal || reserved_set;
      end
      if (accept_desc) begin
        set_q.status.chan_early <= s_axis_chan_tlast;
      end else if (packet_early) begin
        set_q.status.chan_early <= 1'b1;
      end
      if (accept_desc) begin
        set_q.status.chan_long <= 1'b0;
      end else if (packet_long) begin
        set_q.status.chan_long <= 1'b1;
      end
      if (packet_end) begin
        set_q.chan_time <= time_chan_now;
      end
    end
  end

  assign chan_hbuf_slot = set_q.slot;

  // ===========================================================================
  // Record queue
  // ===========================================================================

  // Every queued record holds a slot, and so does the set being pushed, so a
  // queue of SLOTS records never refuses a push. Ready is left to the checker.
  logic queue_push;
  /* verilator lint_off UNUSEDSIGNAL */
  logic queue_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign queue_push = beat_final_q;

  ils_fifo #(
    .entry_t(set_t),
    .DEPTH  (SLOTS)
  ) u_queue (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (queue_push),
    .in_data  (set_q),
    .in_ready (queue_in_ready),
    .out_valid(chan_gram_valid),
    .out_data (chan_gram_set),
    .out_ready(gram_chan_ready)
  );

endmodule
