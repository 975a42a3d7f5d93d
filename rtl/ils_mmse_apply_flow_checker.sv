// =============================================================================
// ils_mmse_apply_flow_checker.sv : Apply bank reads and beat accounting
// =============================================================================

// The accounting follows well-framed sets only. It stops, until the next
// reset, at the first sample packet whose TUSER, length or TLAST disagrees
// with its set and at an RES out of range.

// Reset is sampled as data by the properties
/* verilator lint_off SYNCASYNCNET */
module ils_mmse_apply_flow_checker
  import ils_mmse_pkg::*;
#(
  parameter int unsigned OUT_DEPTH  = 12,
  parameter int unsigned INFO_DEPTH = 2
) (
  input logic clk,
  input logic rst_n,

  input logic               weight_apply_commit_valid,
  input logic               apply_weight_commit_ready,
  input mode_e              set_mode,
  input logic  [  RE_W-1:0] set_res,
  input logic  [ SEQ_W-1:0] set_seq,
  input logic               s_axis_in_tvalid,
  input logic               s_axis_in_tready,
  input logic               s_axis_in_tlast,
  input logic  [ SEQ_W-1:0] s_axis_in_tuser,
  input logic               m_axis_out_tvalid,
  input logic               m_axis_out_tready,
  input logic               m_axis_out_tlast,
  // only the SEQ and RES fields of the header are read
  /* verilator lint_off UNUSEDSIGNAL */
  input logic  [BEAT_W-1:0] m_axis_info_tdata,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic               m_axis_info_tvalid,
  input logic               m_axis_info_tready,

  input logic       bank_active,
  input logic [1:0] bank_loaded,
  input logic       weight_read,
  input logic [1:0] weight_read_tile
);

  localparam int unsigned SET_W = 4;
  localparam int unsigned SETS = 2 ** SET_W;
  localparam int unsigned BEAT_COUNT_W = RE_W + 2;

  // ===========================================================================
  // Set spans
  // ===========================================================================

  // Sample beats of sets not yet committed wait in the two-entry sample
  // slice, and the two banks hold the committed sets not yet closed.
  localparam int unsigned SLICE_DEPTH = 2;
  localparam int unsigned BANKS = 2;

  // A closed set with output beats still to send holds a record credit and
  // at least one output credit, and the output credits cover the array.
  localparam int unsigned SENDING_MAX = (INFO_DEPTH < OUT_DEPTH) ? INFO_DEPTH : OUT_DEPTH;

  localparam logic [SET_W-1:0] PACKETS_PAST_COMMIT = SET_W'(SLICE_DEPTH);
  localparam logic [SET_W-1:0] COMMITS_PAST_PACKET = SET_W'(BANKS);
  localparam logic [SET_W-1:0] PACKETS_PAST_OUT = SET_W'(SENDING_MAX + SLICE_DEPTH);

  if (BANKS + SENDING_MAX + SLICE_DEPTH >= SETS) begin : g_span_check
    $error("ils_mmse_apply_flow_checker: set spans exceed the %0d-entry tables", SETS);
  end

  typedef struct packed {
    mode_e            mode;
    logic [RE_W-1:0]  res;
    logic [SEQ_W-1:0] seq;
    logic             bank;
  } set_record_t;

  typedef struct packed {
    logic [SEQ_W-1:0]        seq;
    logic [BEAT_COUNT_W-1:0] beats;
    logic                    done;
  } packet_record_t;

  function automatic logic [BEAT_COUNT_W-1:0] last_in_beat(mode_e mode, logic [RE_W-1:0] res);
    if (mode == MODE_DETECT) begin
      return BEAT_COUNT_W'(4 * res - 1);
    end
    return BEAT_COUNT_W'(res - 1);
  endfunction

  function automatic logic [BEAT_COUNT_W-1:0] last_out_beat(mode_e mode, logic [RE_W-1:0] res);
    if (mode == MODE_DETECT) begin
      return BEAT_COUNT_W'(res - 1);
    end
    return BEAT_COUNT_W'(4 * res - 1);
  endfunction

  // input beats that output beat number beat of a set needs
  function automatic logic [BEAT_COUNT_W-1:0] beats_needed(mode_e mode,
                                                           logic [BEAT_COUNT_W-1:0] beat);
    if (mode == MODE_DETECT) begin
      return {beat[BEAT_COUNT_W-3:0], 2'b00} + BEAT_COUNT_W'(4);
    end
    return (beat >> 2) + 1'b1;
  endfunction

  // ===========================================================================
  // Sets and packets
  // ===========================================================================

  set_record_t                       set_q            [SETS];
  packet_record_t                    packet_q         [SETS];
  logic           [       SET_W-1:0] commit_set_q;
  logic           [       SET_W-1:0] packet_set_q;
  logic           [BEAT_COUNT_W-1:0] packet_beat_q;
  logic                              framed_q;
  logic                              commit_fire;
  logic                              in_fire;
  set_record_t                       commit_set;
  logic                              packet_committed;
  logic                              packet_known;
  mode_e                             packet_mode;
  logic           [        RE_W-1:0] packet_res;
  logic           [       SEQ_W-1:0] packet_seq;
  logic           [       SET_W-1:0] commit_behind;
  logic                              commit_started;
  packet_record_t                    commit_packet;
  logic           [BEAT_COUNT_W-1:0] commit_beats;
  logic                              framing_error;

  assign commit_fire      = weight_apply_commit_valid && apply_weight_commit_ready;
  assign in_fire          = s_axis_in_tvalid && s_axis_in_tready;
  assign commit_set.mode  = set_mode;
  assign commit_set.res   = set_res;
  assign commit_set.seq   = set_seq;
  assign commit_set.bank  = !bank_active;

  // A beat is checked against its set at once where the set is committed,
  // and otherwise when the commit comes.
  assign packet_committed = SET_W'(commit_set_q - packet_set_q - 1'b1) < COMMITS_PAST_PACKET;
  assign packet_known     = packet_committed || (commit_fire && commit_set_q == packet_set_q);
  assign packet_mode      = packet_committed ? set_q[packet_set_q].mode : set_mode;
  assign packet_res       = packet_committed ? set_q[packet_set_q].res : set_res;
  assign packet_seq       = packet_committed ? set_q[packet_set_q].seq : set_seq;
  assign commit_behind    = packet_set_q - commit_set_q;
  assign commit_started   = commit_behind != '0 || packet_beat_q != '0;
  assign commit_packet    = packet_q[commit_set_q];
  assign commit_beats     = last_in_beat(set_mode, set_res) + 1'b1;

  always_comb begin
    framing_error = 1'b0;
    if (commit_fire) begin
      if (set_res == '0 || set_res > RE_W'(RE_MAX)) begin
        framing_error = 1'b1;
      end
      if (commit_started && commit_behind <= PACKETS_PAST_COMMIT) begin
        if (commit_packet.seq != set_seq || commit_packet.beats > commit_beats
            || (commit_packet.done && commit_packet.beats != commit_beats)
            || (!commit_packet.done && commit_packet.beats == commit_beats)) begin
          framing_error = 1'b1;
        end
      end
    end
    if (in_fire && packet_known) begin
      if (packet_beat_q == '0 && s_axis_in_tuser != packet_seq) begin
        framing_error = 1'b1;
      end
      if (s_axis_in_tlast != (packet_beat_q == last_in_beat(packet_mode, packet_res))) begin
        framing_error = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_set_q  <= '0;
      packet_set_q  <= '0;
      packet_beat_q <= '0;
      framed_q      <= 1'b1;
    end else begin
      if (commit_fire) begin
        commit_set_q <= commit_set_q + 1'b1;
      end
      if (in_fire) begin
        packet_beat_q <= s_axis_in_tlast ? '0 : packet_beat_q + 1'b1;
        if (s_axis_in_tlast) begin
          packet_set_q <= packet_set_q + 1'b1;
        end
      end
      if (framing_error) begin
        framed_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (commit_fire) begin
      set_q[commit_set_q] <= commit_set;
    end
    if (in_fire) begin
      if (packet_beat_q == '0) begin
        packet_q[packet_set_q].seq <= s_axis_in_tuser;
      end
      packet_q[packet_set_q].beats <= packet_beat_q + 1'b1;
      packet_q[packet_set_q].done  <= s_axis_in_tlast;
    end
  end

  // Sample packets of a well-framed stream stay within the slice ahead of the
  // commits, and the commits within the banks ahead of the packets.
  a_commit_span :
  assert property (@(posedge clk) disable iff (!rst_n || !framed_q)
    commit_behind <= PACKETS_PAST_COMMIT || commit_behind >= SET_W'(SETS - COMMITS_PAST_PACKET))
  else $error("ils_mmse_apply: sample packets and commits further apart than slice and banks hold");

  c_packets_past_commit :
  cover property (@(posedge clk) disable iff (!rst_n || !framed_q)
    commit_behind == PACKETS_PAST_COMMIT);

  c_commits_past_packet :
  cover property (@(posedge clk) disable iff (!rst_n || !framed_q)
    commit_behind == SET_W'(SETS - COMMITS_PAST_PACKET));

  // ===========================================================================
  // Weight reads
  // ===========================================================================

  logic [       SET_W-1:0] read_set_q;
  logic [BEAT_COUNT_W-1:0] read_count_q;
  logic [        RE_W-1:0] read_res;
  logic                    read_bank;
  logic                    read_last;
  logic                    active_loaded;

  assign read_res      = set_q[read_set_q].res;
  assign read_bank     = set_q[read_set_q].bank;
  assign read_last     = read_count_q == BEAT_COUNT_W'(4 * read_res - 1);
  assign active_loaded = bank_loaded[bank_active];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_set_q   <= '0;
      read_count_q <= '0;
    end else if (weight_read) begin
      read_count_q <= read_last ? '0 : read_count_q + 1'b1;
      if (read_last) begin
        read_set_q <= read_set_q + 1'b1;
      end
    end
  end

  a_commit_free :
  assert property (@(posedge clk) disable iff (!rst_n) commit_fire |-> !bank_loaded[!bank_active])
  else $error("ils_mmse_apply: set committed into a bank that holds one");

  a_read_committed :
  assert property (@(posedge clk) disable iff (!rst_n || !framed_q)
    weight_read |-> read_set_q != commit_set_q)
  else $error("ils_mmse_apply: weight read for a set not yet committed");

  a_read_bank :
  assert property (@(posedge clk) disable iff (!rst_n || !framed_q)
    weight_read |-> bank_active == read_bank && active_loaded)
  else $error("ils_mmse_apply: weight read from a bank other than its set's");

  a_read_tile :
  assert property (@(posedge clk) disable iff (!rst_n || !framed_q)
    weight_read |-> weight_read_tile == read_count_q[1:0])
  else $error("ils_mmse_apply: tiles read out of order");

  a_swap_after_read :
  assert property (@(posedge clk) disable iff (!rst_n || !framed_q) bank_active != $past(
    bank_active
  ) |-> $past(
    !active_loaded || (weight_read && read_last)
  ))
  else $error("ils_mmse_apply: banks swapped before the last weight read of the set");

  // ===========================================================================
  // Output beats and records
  // ===========================================================================

  logic  [       SET_W-1:0] out_set_q;
  logic  [BEAT_COUNT_W-1:0] out_beat_q;
  logic  [       SET_W-1:0] info_set_q;
  logic                     info_second_q;
  mode_e                    out_mode;
  logic  [        RE_W-1:0] out_res;
  logic  [       SEQ_W-1:0] info_seq;
  logic  [        RE_W-1:0] info_res;
  logic                     out_fire;
  logic                     info_fire;
  logic                     out_last;
  logic  [BEAT_COUNT_W-1:0] out_inputs;
  logic  [BEAT_COUNT_W-1:0] out_needed;
  logic  [       SET_W-1:0] out_behind;

  assign out_mode   = set_q[out_set_q].mode;
  assign out_res    = set_q[out_set_q].res;
  assign info_seq   = set_q[info_set_q].seq;
  assign info_res   = set_q[info_set_q].res;
  assign out_fire   = m_axis_out_tvalid && m_axis_out_tready;
  assign info_fire  = m_axis_info_tvalid && m_axis_info_tready;
  assign out_last   = out_beat_q == last_out_beat(out_mode, out_res);
  assign out_needed = beats_needed(out_mode, out_beat_q);
  assign out_behind = packet_set_q - out_set_q;

  // input beats taken so far from the packet of the set being sent
  always_comb begin
    out_inputs = '0;
    if (out_behind == '0) begin
      out_inputs = packet_beat_q;
    end else if (out_behind <= PACKETS_PAST_OUT) begin
      out_inputs = packet_q[out_set_q].beats;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_set_q     <= '0;
      out_beat_q    <= '0;
      info_set_q    <= '0;
      info_second_q <= 1'b0;
    end else begin
      if (out_fire) begin
        out_beat_q <= out_last ? '0 : out_beat_q + 1'b1;
        if (out_last) begin
          out_set_q <= out_set_q + 1'b1;
        end
      end
      if (info_fire) begin
        info_second_q <= !info_second_q;
        if (info_second_q) begin
          info_set_q <= info_set_q + 1'b1;
        end
      end
    end
  end

  a_out_span :
  assert property (@(posedge clk) disable iff (!rst_n || !framed_q) out_behind <= PACKETS_PAST_OUT)
  else $error("ils_mmse_apply: sample packets further ahead of the output than the unit holds");

  c_packets_past_out :
  cover property (@(posedge clk) disable iff (!rst_n || !framed_q) out_behind == PACKETS_PAST_OUT);

  // Detection needs four input beats per output beat, precoding one per four
  a_out_input :
  assert property (@(posedge clk) disable iff (!rst_n || !framed_q)
    out_fire |-> out_set_q != commit_set_q && out_inputs >= out_needed)
  else $error("ils_mmse_apply: output beat before the input beats that give it");

  a_out_last :
  assert property (@(posedge clk) disable iff (!rst_n || !framed_q)
    m_axis_out_tvalid |-> m_axis_out_tlast == out_last)
  else $error("ils_mmse_apply: output TLAST off the set's last beat");

  a_info_after :
  assert property (@(posedge clk) disable iff (!rst_n || !framed_q)
    m_axis_info_tvalid |-> out_set_q != info_set_q)
  else $error("ils_mmse_apply: info record before its set's last output beat");

  a_info_fields :
  assert property (@(posedge clk) disable iff (!rst_n || !framed_q)
    m_axis_info_tvalid && !info_second_q
    |-> m_axis_info_tdata[INFO_SEQ_LSB+:SEQ_W] == info_seq
    && m_axis_info_tdata[INFO_RE_LSB+:RE_W] == info_res)
  else $error("ils_mmse_apply: info record for the wrong set or RE count");

endmodule
/* verilator lint_on SYNCASYNCNET */

bind ils_mmse_apply ils_mmse_apply_flow_checker #(
  .OUT_DEPTH (OUT_DEPTH),
  .INFO_DEPTH(INFO_DEPTH)
) u_apply_flow_checker (
  .clk                      (clk),
  .rst_n                    (rst_n),
  .weight_apply_commit_valid(weight_apply_commit_valid),
  .apply_weight_commit_ready(apply_weight_commit_ready),
  .set_mode                 (weight_apply_set.inv.set.desc.mode),
  .set_res                  (weight_apply_set.inv.set.desc.re_count),
  .set_seq                  (weight_apply_set.inv.set.desc.seq),
  .s_axis_in_tvalid         (s_axis_in_tvalid),
  .s_axis_in_tready         (s_axis_in_tready),
  .s_axis_in_tlast          (s_axis_in_tlast),
  .s_axis_in_tuser          (s_axis_in_tuser),
  .m_axis_out_tvalid        (m_axis_out_tvalid),
  .m_axis_out_tready        (m_axis_out_tready),
  .m_axis_out_tlast         (m_axis_out_tlast),
  .m_axis_info_tdata        (m_axis_info_tdata),
  .m_axis_info_tvalid       (m_axis_info_tvalid),
  .m_axis_info_tready       (m_axis_info_tready),
  .bank_active              (bank_active),
  .bank_loaded              (bank_loaded),
  .weight_read              (issue_array_pass_p0),
  .weight_read_tile         (issue_bank_tile)
);
