// =============================================================================
// ils_mmse_apply_formal.sv : Apply unit bank and beat proof harness
// =============================================================================

// The weight stage, the sample source and both output sinks are free inputs
// of this module. The environment below sends well-framed sets only.
module ils_mmse_apply_formal
  import ils_mmse_pkg::*;
#(
  parameter  int unsigned ARRAY_ROWS   = 1,
  parameter  int unsigned RES_LIMIT    = 3,
  parameter  int unsigned GROUP        = 1,
  localparam int unsigned RES_LIMIT_W  = $clog2(RES_LIMIT + 1),
  localparam int unsigned BEAT_COUNT_W = $clog2(4 * RES_LIMIT)
) (
  input logic clk,
  input logic rst_n,

  // weight stage
  input logic                    weight_apply_we,
  input logic                    weight_apply_commit_valid,
  input mode_e                   commit_mode,
  input logic  [RES_LIMIT_W-1:0] commit_res,

  // sample source, with the set of a packet that no commit has named yet
  input logic                    s_axis_in_tvalid,
  input mode_e                   packet_mode,
  input logic  [RES_LIMIT_W-1:0] packet_res,

  // sinks
  input logic m_axis_out_tready,
  input logic m_axis_info_tready
);

  // property groups: 1 banks, 2 beats, 3 covers only
  localparam bit CHECK_BANKS = GROUP == 1;
  localparam bit CHECK_BEATS = GROUP == 2;

  localparam int unsigned SET_W = 4;
  localparam int unsigned SETS = 2 ** SET_W;
  localparam int unsigned OWED_W = 6;

  // Sets between the oldest record not yet sent and the newest set known
  localparam int unsigned SETS_OPEN_MAX = 10;

  // Output beats owed at most: the slice, the array and the output FIFO
  localparam int unsigned OWED_MAX = 40;

  typedef struct packed {
    mode_e                  mode;
    logic [RES_LIMIT_W-1:0] res;
  } set_param_t;

  // ===========================================================================
  // Design
  // ===========================================================================

  logic                     apply_weight_commit_ready;
  weight_set_t              weight_apply_set;
  logic                     s_axis_in_tready;
  logic                     s_axis_in_tlast;
  logic        [ SEQ_W-1:0] s_axis_in_tuser;
  logic        [BEAT_W-1:0] m_axis_out_tdata;
  logic                     m_axis_out_tvalid;
  logic                     m_axis_out_tlast;
  logic        [BEAT_W-1:0] m_axis_info_tdata;
  logic                     m_axis_info_tvalid;
  logic                     m_axis_info_tlast;
  logic                     apply_csr_busy;
  logic                     apply_csr_stall_weight;
  logic                     apply_csr_stall_input;
  logic                     apply_csr_stall_output;
  logic                     apply_csr_re_in;
  logic                     apply_csr_re_out;
  logic                     apply_csr_set_done;
  status_t                  apply_csr_set_status;
  logic                     apply_csr_sample_old;

  // Weights and samples reach only the array rows, which the proof cuts, so
  // both are tied to zero.
  ils_mmse_apply #(
    .ARRAY_ROWS(ARRAY_ROWS)
  ) u_apply (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .weight_apply_we          (weight_apply_we),
    .weight_apply_tile        (2'd0),
    .weight_apply_index       (4'd0),
    .weight_apply_column      (1'b0),
    .weight_apply_data        ('0),
    .weight_apply_commit_valid(weight_apply_commit_valid),
    .apply_weight_commit_ready(apply_weight_commit_ready),
    .weight_apply_set         (weight_apply_set),
    .s_axis_in_tdata          ('0),
    .s_axis_in_tvalid         (s_axis_in_tvalid),
    .s_axis_in_tready         (s_axis_in_tready),
    .s_axis_in_tlast          (s_axis_in_tlast),
    .s_axis_in_tuser          (s_axis_in_tuser),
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
    .apply_csr_re_in          (apply_csr_re_in),
    .apply_csr_re_out         (apply_csr_re_out),
    .apply_csr_set_done       (apply_csr_set_done),
    .apply_csr_set_status     (apply_csr_set_status),
    .apply_csr_sample_old     (apply_csr_sample_old)
  );

  // bank state and weight reads
  logic       bank_active;
  logic [1:0] bank_loaded;
  logic       weight_read;
  logic [1:0] weight_read_tile;

  assign bank_active      = u_apply.bank_active;
  assign bank_loaded      = u_apply.bank_loaded;
  assign weight_read      = u_apply.issue_array_pass_p0;
  assign weight_read_tile = u_apply.issue_bank_tile;

  // ===========================================================================
  // Harness state
  // ===========================================================================

  logic                          first_q = 1'b1;
  set_param_t                    param_q        [SETS];
  logic                          bank_of_q      [SETS];
  logic       [       SET_W-1:0] known_q;
  logic       [       SET_W-1:0] commit_set_q;
  logic       [       SET_W-1:0] packet_set_q;
  logic       [       SET_W-1:0] read_set_q;
  logic       [       SET_W-1:0] out_set_q;
  logic       [       SET_W-1:0] info_set_q;
  logic       [BEAT_COUNT_W-1:0] packet_beat_q;
  logic       [BEAT_COUNT_W-1:0] read_count_q;
  logic       [BEAT_COUNT_W-1:0] out_beat_q;
  logic                          info_second_q;
  logic       [      OWED_W-1:0] owed_q;
  logic                          in_hold_q;
  logic                          out_hold_q;
  logic                          out_last_q;
  logic                          info_hold_q;
  logic                          info_last_q;
  logic                          active_q;
  logic                          swap_allowed_q;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  // ===========================================================================
  // Set parameters
  // ===========================================================================

  // A set's mode and RE count are fixed by its commit or by the first beat
  // of its sample packet, whichever comes first, and the other must match.
  logic       commit_fire;
  logic       commit_new;
  logic       packet_new;
  logic       packet_start;
  set_param_t commit_param;
  set_param_t packet_param;
  set_param_t packet_set;
  set_param_t read_set;
  set_param_t out_set;
  set_param_t info_set;

  assign commit_fire       = weight_apply_commit_valid && apply_weight_commit_ready;
  assign commit_new        = commit_set_q == known_q;
  assign packet_new        = packet_set_q == known_q;
  assign packet_start      = s_axis_in_tvalid && packet_beat_q == '0;
  assign commit_param.mode = commit_mode;
  assign commit_param.res  = commit_res;
  assign packet_param.mode = packet_mode;
  assign packet_param.res  = packet_res;
  assign packet_set        = packet_new ? packet_param : param_q[packet_set_q];
  assign read_set          = param_q[read_set_q];
  assign out_set           = param_q[out_set_q];
  assign info_set          = param_q[info_set_q];

  function automatic logic [BEAT_COUNT_W-1:0] last_in_beat(set_param_t set);
    if (set.mode == MODE_DETECT) begin
      return BEAT_COUNT_W'({set.res, 2'b00}) - 1'b1;
    end
    return BEAT_COUNT_W'(set.res) - 1'b1;
  endfunction

  function automatic logic [BEAT_COUNT_W-1:0] last_out_beat(set_param_t set);
    if (set.mode == MODE_DETECT) begin
      return BEAT_COUNT_W'(set.res) - 1'b1;
    end
    return BEAT_COUNT_W'({set.res, 2'b00}) - 1'b1;
  endfunction

  // every set reads each of its four tiles once per RE
  function automatic logic [BEAT_COUNT_W-1:0] last_read(set_param_t set);
    return BEAT_COUNT_W'({set.res, 2'b00}) - 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < SETS; i++) begin
        param_q[i].mode <= MODE_DETECT;
        param_q[i].res  <= RES_LIMIT_W'(1);
      end
    end else if (commit_fire && commit_new) begin
      param_q[commit_set_q] <= commit_param;
    end else if (packet_start && packet_new) begin
      param_q[packet_set_q] <= packet_param;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_fire) begin
      bank_of_q[commit_set_q] <= !bank_active;
    end
  end

  // ===========================================================================
  // Set record and sample beats
  // ===========================================================================

  always_comb begin
    weight_apply_set                       = '0;
    weight_apply_set.inv.set.desc.seq      = SEQ_W'(commit_set_q);
    weight_apply_set.inv.set.desc.mode     = commit_mode;
    weight_apply_set.inv.set.desc.re_count = RE_W'(commit_res);
    weight_apply_set.inv.set.desc.k        = K_W'(LAYERS);
  end

  assign s_axis_in_tuser = SEQ_W'(packet_set_q);
  assign s_axis_in_tlast = packet_beat_q == last_in_beat(packet_set);

  // ===========================================================================
  // Stream counts
  // ===========================================================================

  logic              in_fire;
  logic              out_fire;
  logic              info_fire;
  logic              read_last;
  logic              out_last;
  logic [OWED_W-1:0] owed_add;

  assign in_fire   = s_axis_in_tvalid && s_axis_in_tready;
  assign out_fire  = m_axis_out_tvalid && m_axis_out_tready;
  assign info_fire = m_axis_info_tvalid && m_axis_info_tready;
  assign read_last = read_count_q == last_read(read_set);
  assign out_last  = out_beat_q == last_out_beat(out_set);

  // Detection owes one output beat per fourth input beat, precoding four per
  // input beat.
  always_comb begin
    owed_add = '0;
    if (in_fire) begin
      if (packet_set.mode == MODE_PRECODE) begin
        owed_add = OWED_W'(4);
      end else if (packet_beat_q[1:0] == 2'd3) begin
        owed_add = OWED_W'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_q        <= '0;
      commit_set_q   <= '0;
      packet_set_q   <= '0;
      read_set_q     <= '0;
      out_set_q      <= '0;
      info_set_q     <= '0;
      packet_beat_q  <= '0;
      read_count_q   <= '0;
      out_beat_q     <= '0;
      info_second_q  <= 1'b0;
      owed_q         <= '0;
      in_hold_q      <= 1'b0;
      out_hold_q     <= 1'b0;
      out_last_q     <= 1'b0;
      info_hold_q    <= 1'b0;
      info_last_q    <= 1'b0;
      active_q       <= 1'b0;
      swap_allowed_q <= 1'b0;
    end else begin
      if ((commit_fire && commit_new) || (packet_start && packet_new)) begin
        known_q <= known_q + 1'b1;
      end
      if (commit_fire) begin
        commit_set_q <= commit_set_q + 1'b1;
      end

      if (in_fire) begin
        packet_beat_q <= s_axis_in_tlast ? '0 : packet_beat_q + 1'b1;
        if (s_axis_in_tlast) begin
          packet_set_q <= packet_set_q + 1'b1;
        end
      end

      if (weight_read) begin
        read_count_q <= read_last ? '0 : read_count_q + 1'b1;
        if (read_last) begin
          read_set_q <= read_set_q + 1'b1;
        end
      end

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

      owed_q         <= owed_q + owed_add - OWED_W'(out_fire);
      in_hold_q      <= s_axis_in_tvalid && !s_axis_in_tready;
      out_hold_q     <= m_axis_out_tvalid && !m_axis_out_tready;
      out_last_q     <= m_axis_out_tlast;
      info_hold_q    <= m_axis_info_tvalid && !m_axis_info_tready;
      info_last_q    <= m_axis_info_tlast;
      active_q       <= bank_active;
      swap_allowed_q <= !bank_loaded[bank_active] || (weight_read && read_last);
    end
  end

  // ===========================================================================
  // Assumptions
  // ===========================================================================

  // Reset in the first cycle, and at any later cycle the environment likes
  always_comb begin
    if (first_q) begin
      m_reset_first : assume (!rst_n);
    end
  end

  // The weight stage writes only while the shadow bank is free and never in
  // the cycle of its commit.
  always_comb begin
    m_write_ready : assume (!weight_apply_we || apply_weight_commit_ready);
    m_write_not_commit : assume (!(weight_apply_we && weight_apply_commit_valid));
  end

  // Well-framed sets of 1 to RES_LIMIT REs, numbered consecutively
  always_comb begin
    m_commit_res : assume (commit_res != '0 && commit_res <= RES_LIMIT_W'(RES_LIMIT));
    m_packet_res : assume (packet_res != '0 && packet_res <= RES_LIMIT_W'(RES_LIMIT));
    if (commit_fire && !commit_new) begin
      m_commit_known : assume (commit_param == param_q[commit_set_q]);
    end
    if (commit_fire && commit_new && packet_start && packet_new) begin
      m_commit_packet : assume (commit_param == packet_param);
    end
  end

  // A sample beat, once offered, stays until taken
  always_comb begin
    if (rst_n && in_hold_q) begin
      m_in_hold : assume (s_axis_in_tvalid);
    end
  end

  // ===========================================================================
  // Weight banks
  // ===========================================================================

  always_comb begin
    if (rst_n && CHECK_BANKS) begin
      // a committed bank is never written
      a_write_free : assert (!weight_apply_we || !bank_loaded[!bank_active]);
      a_commit_free : assert (!commit_fire || !bank_loaded[!bank_active]);

      // a swap lands on a committed bank after the last read of the set
      a_swap_loaded : assert (bank_active == active_q || bank_loaded[bank_active]);
      a_swap_time : assert (bank_active == active_q || swap_allowed_q);

      // every weight read comes from its own set's bank, tiles in order
      a_read_committed : assert (!weight_read || read_set_q != commit_set_q);
      a_read_bank : assert (!weight_read || bank_active == bank_of_q[read_set_q]);
      a_read_loaded : assert (!weight_read || bank_loaded[bank_active]);
      a_read_tile : assert (!weight_read || weight_read_tile == read_count_q[1:0]);
    end
  end

  // ===========================================================================
  // Beat conservation
  // ===========================================================================

  logic [       SET_W-1:0] sets_open;
  logic [       SET_W-1:0] sets_unsent;
  logic [BEAT_COUNT_W-1:0] out_inputs;
  logic [BEAT_COUNT_W-1:0] out_needed;

  // input beats taken so far from the packet of the set being sent, and the
  // number that the next output beat needs
  always_comb begin
    out_inputs = '0;
    if (out_set_q == packet_set_q) begin
      out_inputs = packet_beat_q;
    end else if (SET_W'(packet_set_q - out_set_q) <= sets_open) begin
      out_inputs = last_in_beat(out_set) + 1'b1;
    end
    if (out_set.mode == MODE_DETECT) begin
      out_needed = {out_beat_q[BEAT_COUNT_W-3:0], 2'b00} + BEAT_COUNT_W'(4);
    end else begin
      out_needed = (out_beat_q >> 2) + 1'b1;
    end
  end

  assign sets_open   = known_q - info_set_q;
  assign sets_unsent = out_set_q - info_set_q;

  always_comb begin
    if (rst_n && CHECK_BEATS) begin
      // output beats follow the input beats that give them
      a_out_input : assert (!out_fire || (out_set_q != commit_set_q && out_inputs >= out_needed));
      a_out_owed : assert (!out_fire || owed_q != '0);
      a_owed_max : assert (owed_q <= OWED_W'(OWED_MAX));

      // TLAST on exactly the set's last output beat
      a_out_index : assert (out_beat_q <= last_out_beat(out_set));
      a_out_last : assert (!m_axis_out_tvalid || m_axis_out_tlast == out_last);

      // a record follows its set's last output beat, in set order
      a_info_after : assert (!m_axis_info_tvalid || sets_unsent != '0);
      a_info_seq :
      assert (!m_axis_info_tvalid || info_second_q
                           || m_axis_info_tdata[INFO_SEQ_LSB+:SEQ_W] == SEQ_W'(info_set_q));
      a_info_res :
      assert (!m_axis_info_tvalid || info_second_q
                           || m_axis_info_tdata[INFO_RE_LSB+:RE_W] == RE_W'(info_set.res));
      a_info_last : assert (!m_axis_info_tvalid || m_axis_info_tlast == info_second_q);
      a_sets_open : assert (sets_open <= SET_W'(SETS_OPEN_MAX));
      a_sets_unsent : assert (sets_unsent <= sets_open);

      // offered beats stay until taken
      a_out_hold : assert (!out_hold_q || (m_axis_out_tvalid && m_axis_out_tlast == out_last_q));
      a_info_hold :
      assert (!info_hold_q || (m_axis_info_tvalid && m_axis_info_tlast == info_last_q));
    end
  end

  // ===========================================================================
  // Induction helpers
  // ===========================================================================

  // These tie the harness counts to the unit's own state so that the bank
  // proof closes by induction. They are proved along with the properties.
  typedef struct packed {
    logic [SET_W-1:0]        set;
    logic [BEAT_COUNT_W-1:0] beat;
  } position_t;

  function automatic position_t next_position(position_t at);
    position_t next;
    next = at;
    if (at.beat == last_in_beat(param_q[at.set])) begin
      next.set  = at.set + 1'b1;
      next.beat = '0;
    end else begin
      next.beat = at.beat + 1'b1;
    end
    return next;
  endfunction

  function automatic logic position_last(position_t at);
    return at.beat == last_in_beat(param_q[at.set]);
  endfunction

  logic      [SET_W-1:0] sets_held;
  logic      [SET_W-1:0] sets_ahead;
  position_t             read_position;
  position_t             tail_position;
  position_t             port_position;
  position_t             packet_position;
  logic                  head_valid;
  logic                  tail_valid;
  logic      [SEQ_W-1:0] head_seq;
  logic      [SEQ_W-1:0] tail_seq;
  logic                  head_last;
  logic                  tail_last;
  logic                  active_loaded;
  logic                  shadow_loaded;
  mode_e                 active_mode;
  mode_e                 shadow_mode;
  logic      [SEQ_W-1:0] active_seq;
  logic      [SEQ_W-1:0] shadow_seq;
  logic      [ RE_W-2:0] active_re_last;
  logic      [ RE_W-2:0] shadow_re_last;

  assign sets_held            = commit_set_q - read_set_q;
  assign sets_ahead           = known_q - read_set_q;
  assign read_position.set    = read_set_q;
  assign read_position.beat   = read_set.mode == MODE_DETECT ? read_count_q : read_count_q >> 2;
  assign tail_position        = next_position(read_position);
  assign packet_position.set  = packet_set_q;
  assign packet_position.beat = packet_beat_q;

  assign head_valid           = u_apply.u_in_skid.head_valid_q;
  assign tail_valid           = u_apply.u_in_skid.tail_valid_q;
  assign head_seq             = u_apply.u_in_skid.head_q.seq;
  assign tail_seq             = u_apply.u_in_skid.tail_q.seq;
  assign head_last            = u_apply.u_in_skid.head_q.last;
  assign tail_last            = u_apply.u_in_skid.tail_q.last;
  assign active_loaded        = bank_loaded[bank_active];
  assign shadow_loaded        = bank_loaded[!bank_active];
  assign active_mode          = u_apply.u_bank.set_q[bank_active].inv.set.desc.mode;
  assign shadow_mode          = u_apply.u_bank.set_q[!bank_active].inv.set.desc.mode;
  assign active_seq           = u_apply.u_bank.set_q[bank_active].inv.set.desc.seq;
  assign shadow_seq           = u_apply.u_bank.set_q[!bank_active].inv.set.desc.seq;
  assign active_re_last       = u_apply.u_bank.re_last_q[bank_active];
  assign shadow_re_last       = u_apply.u_bank.re_last_q[!bank_active];

  always_comb begin
    port_position = read_position;
    if (head_valid) begin
      port_position = tail_position;
    end
    if (head_valid && tail_valid) begin
      port_position = next_position(tail_position);
    end
  end

  for (genvar i = 0; i < SETS; i++) begin : g_param
    always_comb begin
      if (rst_n && CHECK_BANKS) begin
        h_param_res : assert (param_q[i].res != '0 && param_q[i].res <= RES_LIMIT_W'(RES_LIMIT));
      end
    end
  end

  always_comb begin
    if (rst_n && CHECK_BANKS) begin
      // sets known, committed, read and sent
      h_sets_held : assert (sets_held <= SET_W'(2));
      h_sets_ahead : assert (sets_ahead <= SET_W'(3) && sets_held <= sets_ahead);
      h_packet_known : assert (SET_W'(packet_set_q - read_set_q) <= sets_ahead);
      h_packet_started : assert (packet_beat_q == '0 || packet_set_q != known_q);
      h_known_by :
      assert (known_q == commit_set_q || known_q == packet_set_q
                           || known_q == SET_W'(packet_set_q + 1'b1));
      h_packet_beat : assert (packet_set_q == known_q || packet_beat_q <= last_in_beat(packet_set));
      h_read_count : assert (read_count_q <= last_read(read_set));
      h_read_idle : assert (sets_held != '0 || read_count_q == '0);

      // banks hold the sets between the read and the commit counts
      h_active_loaded : assert (active_loaded == (sets_held != '0));
      h_shadow_loaded : assert (shadow_loaded == (sets_held == SET_W'(2)));
      h_commit_ready : assert (!(apply_weight_commit_ready && shadow_loaded));
      if (sets_held != '0) begin
        h_active_bank : assert (bank_active == bank_of_q[read_set_q]);
        h_active_mode : assert (active_mode == read_set.mode);
        h_active_seq : assert (active_seq == SEQ_W'(read_set_q));
        h_active_re_last : assert (active_re_last == (RE_W - 1)'(read_set.res - 1'b1));
      end
      if (sets_held == SET_W'(2)) begin
        h_shadow_bank : assert (!bank_active == bank_of_q[SET_W'(read_set_q+1'b1)]);
        h_shadow_mode : assert (shadow_mode == param_q[SET_W'(read_set_q+1'b1)].mode);
        h_shadow_seq : assert (shadow_seq == SEQ_W'(SET_W'(read_set_q + 1'b1)));
        h_shadow_re_last :
        assert (shadow_re_last == (RE_W - 1)'(param_q[SET_W'(read_set_q+1'b1)].res - 1'b1));
      end

      // issue progress follows the reads of the set
      h_issue_tile : assert (u_apply.u_issue.tile_q == read_count_q[1:0]);
      h_issue_re : assert (u_apply.u_issue.re_count_q == (RE_W - 1)'(read_count_q >> 2));
      h_issue_drop : assert (!u_apply.u_issue.drop_q && !u_apply.u_issue.drop_long_q);

      // the slice holds the oldest beats not yet taken, in order
      h_skid_order : assert (head_valid || !tail_valid);
      h_skid_ready : assert (!(s_axis_in_tready && tail_valid));
      h_skid_port : assert (packet_position == port_position);
      if (head_valid) begin
        h_head_seq : assert (head_seq == SEQ_W'(read_set_q));
        h_head_last : assert (head_last == position_last(read_position));
      end
      if (tail_valid) begin
        h_tail_seq : assert (tail_seq == SEQ_W'(tail_position.set));
        h_tail_last : assert (tail_last == position_last(tail_position));
      end
    end
  end

  // ===========================================================================
  // Covers
  // ===========================================================================

  logic precode_handover_q;
  logic read_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      precode_handover_q <= 1'b0;
      read_last_q        <= 1'b0;
    end else begin
      precode_handover_q <= weight_read && read_last && read_set.mode == MODE_PRECODE && shadow_loaded;
      read_last_q <= weight_read && read_last;
    end
  end

  logic [4:0] out_count;
  logic [1:0] records;

  assign out_count = 5'(u_apply.u_out_fifo.count_q);
  assign records   = 2'(u_apply.u_info.u_record_fifo.count_q);

  always_comb begin
    if (rst_n) begin
      c_precode_swap : cover (bank_active != active_q && precode_handover_q);
      c_back_to_back : cover (weight_read && read_count_q == '0 && read_last_q);
      c_mode_change :
      cover (info_fire && info_second_q && info_set.mode == MODE_DETECT
                             && param_q[SET_W'(info_set_q-1'b1)].mode == MODE_PRECODE);
      c_slice_ahead : cover (tail_valid && !active_loaded);
      c_out_full : cover (out_count == 5'd12);
      c_records_full : cover (records == 2'd2 && out_hold_q && info_hold_q);
    end
  end

endmodule
