// =============================================================================
// ils_mmse_chan_tb.sv : Channel ingress and channel buffer unit testbench
// =============================================================================

module ils_mmse_chan_tb;

  import ils_mmse_pkg::*;

  localparam int unsigned BEATS = 64;
  localparam int unsigned STATUS_PRINTS = 20;

  // ===========================================================================
  // Expected sets
  // ===========================================================================

  class expected_set;
    set_t              record;
    logic [BEAT_W-1:0] rows   [BEATS];
  endclass

  typedef struct {
    logic [BEAT_W-1:0] data;
    logic              last;
  } beat_s;

  typedef enum {
    PARSE_DESC,
    PARSE_CHAN,
    PARSE_DROP
  } parse_e;

  // ===========================================================================
  // Signals
  // ===========================================================================

  logic              clk;
  logic              rst_n;
  logic              csr_chan_enable;
  logic [TIME_W-1:0] time_chan_now;
  logic [BEAT_W-1:0] s_axis_chan_tdata;
  logic              s_axis_chan_tvalid;
  logic              s_axis_chan_tready;
  logic              s_axis_chan_tlast;
  logic              hbuf_chan_free_valid;
  logic [SLOT_W-1:0] hbuf_chan_free_slot;
  logic              chan_hbuf_take;
  logic              chan_hbuf_we;
  logic [SLOT_W-1:0] chan_hbuf_slot;
  logic [ ROW_W-1:0] chan_hbuf_row;
  logic [BEAT_W-1:0] chan_hbuf_data;
  logic              gram_hbuf_re;
  logic [SLOT_W-1:0] gram_hbuf_slot;
  logic [ ROW_W-1:0] gram_hbuf_row;
  logic [BEAT_W-1:0] hbuf_gram_data;
  logic              weight_hbuf_re;
  logic [SLOT_W-1:0] weight_hbuf_slot;
  logic [ ROW_W-1:0] weight_hbuf_row;
  logic [BEAT_W-1:0] hbuf_weight_data;
  logic              weight_hbuf_release;
  logic [SLOT_W-1:0] weight_hbuf_release_slot;
  logic              chan_gram_valid;
  logic              gram_chan_ready;
  set_t              chan_gram_set;
  logic              chan_csr_set_start;

  // ===========================================================================
  // Design
  // ===========================================================================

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
    .USE_MACRO(1'b1)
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

  // The checker binds to the block top, so the testbench places it itself.
  ils_mmse_slot_checker u_slot_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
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

  // Reset falls after time zero, so that it is an edge whatever the initial
  // value, and before the first clock edge.
  initial begin
    clk = 1'b0;
    #2;
    forever #1 clk = ~clk;
  end

  // ===========================================================================
  // Results
  // ===========================================================================

  int unsigned passed;
  int unsigned failed;

  function automatic void fail(string message);
    failed++;
    if (failed <= STATUS_PRINTS) begin
      $display("FAIL %0t: %s", $time, message);
    end
  endfunction

  // ===========================================================================
  // Descriptor reference
  // ===========================================================================

  // Bit ranges of the descriptor fields, from the specification table
  function automatic logic [BEAT_W-1:0] field_mask();
    logic [BEAT_W-1:0] mask;
    mask         = '0;
    mask[15:0]   = '1;
    mask[31:16]  = '1;
    mask[36:32]  = '1;
    mask[40]     = 1'b1;
    mask[60:48]  = '1;
    mask[95:64]  = '1;
    mask[100:96] = '1;
    return mask;
  endfunction

  function automatic logic descriptor_illegal(logic [BEAT_W-1:0] beat);
    logic [ 4:0] k;
    logic [12:0] res;
    logic [31:0] s2;
    logic        s2_bad;
    k      = beat[36:32];
    res    = beat[60:48];
    s2     = beat[95:64];
    // NaN and infinity have an all-ones exponent, and -0 is legal
    s2_bad = (s2[30:23] >= 8'd187) || (s2[31] && s2[30:0] != '0);
    return k == 0 || k > 16 || res == 0 || res > 4096 || s2_bad || (beat & ~field_mask()) != '0;
  endfunction

  function automatic string record_text(set_t record);
    return $sformatf(
      "seq %h tag %h k %0d mode %0d res %0d s2 %h shift %0d status %b slot %0d time %h",
      record.desc.seq,
      record.desc.tag,
      record.desc.k,
      record.desc.mode,
      record.desc.re_count,
      record.desc.s2,
      record.desc.shift,
      record.status,
      record.slot,
      record.chan_time
    );
  endfunction

  function automatic desc_t descriptor_fields(logic [BEAT_W-1:0] beat);
    desc_t desc;
    desc.seq      = beat[15:0];
    desc.tag      = beat[31:16];
    desc.k        = beat[36:32];
    desc.mode     = mode_e'(beat[40]);
    desc.re_count = beat[60:48];
    desc.s2       = (beat[95:64] == 32'h8000_0000) ? 32'h0 : beat[95:64];
    desc.shift    = beat[100:96];
    return desc;
  endfunction

  // ===========================================================================
  // Packet generator
  // ===========================================================================

  typedef enum {
    DESC_LEGAL,
    DESC_K_ZERO,
    DESC_K_HIGH,
    DESC_RES_ZERO,
    DESC_RES_HIGH,
    DESC_S2_NAN,
    DESC_S2_INF,
    DESC_S2_NEG_INF,
    DESC_S2_NEGATIVE,
    DESC_S2_NEG_SUBNORMAL,
    DESC_S2_NEG_ZERO,
    DESC_S2_SUBNORMAL,
    DESC_S2_ZERO,
    DESC_RESERVED_BIT,
    DESC_BOUNDARY
  } desc_kind_e;

  localparam int unsigned DESC_KINDS = 15;

  logic [15:0] next_seq;

  function automatic logic [BEAT_W-1:0] random_beat();
    logic [BEAT_W-1:0] beat;
    for (int word = 0; word < BEAT_W / 32; word++) begin
      beat[32*word+:32] = $urandom;
    end
    return beat;
  endfunction

  function automatic logic [BEAT_W-1:0] make_descriptor(desc_kind_e kind);
    logic        [BEAT_W-1:0] beat;
    logic        [      31:0] s2;
    int unsigned              bit_index;
    beat         = '0;
    beat[15:0]   = next_seq;
    beat[31:16]  = 16'($urandom);
    beat[36:32]  = 5'(1 + $urandom_range(0, 15));
    beat[40]     = 1'($urandom);
    beat[60:48]  = 13'(1 + $urandom_range(0, 4095));
    beat[100:96] = 5'($urandom);
    s2           = {1'b0, 8'($urandom_range(0, 254)), 23'($urandom)};
    next_seq++;
    unique case (kind)
      DESC_K_ZERO:           beat[36:32] = 5'd0;
      DESC_K_HIGH:           beat[36:32] = 5'(17 + $urandom_range(0, 14));
      DESC_RES_ZERO:         beat[60:48] = 13'd0;
      DESC_RES_HIGH:         beat[60:48] = 13'(4097 + $urandom_range(0, 4094));
      DESC_S2_NAN:           s2 = {1'($urandom), 8'hFF, 23'(1 + $urandom_range(0, 32'h7F_FFFE))};
      DESC_S2_INF:           s2 = 32'h7F80_0000;
      DESC_S2_NEG_INF:       s2 = 32'hFF80_0000;
      DESC_S2_NEGATIVE:      s2 = {1'b1, 8'(1 + $urandom_range(0, 253)), 23'($urandom)};
      DESC_S2_NEG_SUBNORMAL: s2 = {1'b1, 8'h00, 23'(1 + $urandom_range(0, 32'h7F_FFFE))};
      DESC_S2_NEG_ZERO:      s2 = 32'h8000_0000;
      DESC_S2_SUBNORMAL:     s2 = {1'b0, 8'h00, 23'(1 + $urandom_range(0, 32'h7F_FFFE))};
      DESC_S2_ZERO:          s2 = 32'h0000_0000;
      DESC_RESERVED_BIT: begin
        do begin
          bit_index = $urandom_range(0, BEAT_W - 1);
        end while (field_mask() [bit_index]);
        beat[bit_index] = 1'b1;
      end
      DESC_BOUNDARY: begin
        beat[36:32] = $urandom_range(0, 1) != 0 ? 5'd16 : 5'd1;
        beat[60:48] = $urandom_range(0, 1) != 0 ? 13'd4096 : 13'd1;
        s2          = $urandom_range(0, 1) != 0 ? 32'h7F7F_FFFF : 32'h0000_0001;
      end
      default:               ;
    endcase
    beat[95:64] = s2;
    return beat;
  endfunction

  // Channel beats before TLAST: 64 for a good packet, fewer for an early one
  // and more for a long one, whose extra beats may look like descriptors.
  function automatic void make_packet(ref beat_s beats[$], input desc_kind_e kind,
                                      input int unsigned channel_beats);
    beat_s beat;
    beats.delete();
    beat.data = make_descriptor(kind);
    beat.last = channel_beats == 0;
    beats.push_back(beat);
    for (int unsigned index = 0; index < channel_beats; index++) begin
      if (index >= BEATS && $urandom_range(0, 3) == 0) begin
        beat.data = make_descriptor(DESC_LEGAL);
      end else begin
        beat.data = random_beat();
      end
      beat.last = index == channel_beats - 1;
      beats.push_back(beat);
    end
  endfunction

  function automatic int unsigned random_length();
    int unsigned choice;
    choice = $urandom_range(0, 99);
    if (choice < 70) return BEATS;
    if (choice < 75) return 0;
    if (choice < 78) return 1;
    if (choice < 81) return BEATS - 1;
    if (choice < 88) return $urandom_range(1, BEATS - 1);
    if (choice < 91) return BEATS + 1;
    if (choice < 98) return BEATS + $urandom_range(2, 12);
    return BEATS + $urandom_range(60, 140);
  endfunction

  function automatic desc_kind_e random_kind();
    if ($urandom_range(0, 3) != 0) return DESC_LEGAL;
    return desc_kind_e'($urandom_range(0, DESC_KINDS - 1));
  endfunction

  // ===========================================================================
  // Knobs
  // ===========================================================================

  int unsigned valid_percent;
  int unsigned gram_ready_percent;
  int unsigned gram_read_percent;
  int unsigned weight_read_percent;
  int unsigned weight_rows;
  int unsigned weight_hold_max;
  int unsigned enable_toggle_permille;
  bit          enable_hold;
  bit          enable_value;
  bit          stall_count_on;
  int unsigned stall_count;

  // ===========================================================================
  // Stream source
  // ===========================================================================

  beat_s       packet_queue           [$] [$];
  beat_s       source_beats           [$];
  int unsigned source_sent;

  // A reset restarts the source at a set boundary.
  function automatic void source_restart();
    if (source_sent != 0) begin
      source_beats.delete();
      source_sent = 0;
    end
  endfunction

  // In reset the next descriptor is offered, to meet the first cycle after it.
  function automatic void source_drive(bit accepted, bit offer);
    bit hold;
    bit present;
    if (accepted) begin
      void'(source_beats.pop_front());
      source_sent++;
    end
    if (source_beats.size() == 0 && packet_queue.size() != 0) begin
      source_beats = packet_queue.pop_front();
      source_sent  = 0;
    end
    // a raised TVALID stays up with its beat until the transfer
    hold    = s_axis_chan_tvalid && !accepted;
    present = offer || hold || $urandom_range(0, 99) < valid_percent;
    if (source_beats.size() != 0 && present) begin
      s_axis_chan_tvalid <= 1'b1;
      s_axis_chan_tdata  <= source_beats[0].data;
      s_axis_chan_tlast  <= source_beats[0].last;
    end else begin
      s_axis_chan_tvalid <= 1'b0;
      s_axis_chan_tdata  <= random_beat();
      s_axis_chan_tlast  <= 1'($urandom);
    end
  endfunction

  // ===========================================================================
  // Stream reference
  // ===========================================================================

  parse_e      parse_state;
  int unsigned parse_count;
  expected_set parse_set;
  expected_set expected_queue  [    $];
  logic        slot_held       [SLOTS];
  int unsigned sets_started;
  int unsigned count_early;
  int unsigned count_long;
  int unsigned count_illegal;
  int unsigned count_desc_last;

  function automatic void parse_beat(logic [BEAT_W-1:0] data, logic last);
    unique case (parse_state)
      PARSE_DESC: begin
        if (!csr_chan_enable) begin
          fail("descriptor accepted while ENABLE was clear");
        end
        if (!chan_hbuf_take || !chan_csr_set_start) begin
          fail("descriptor accepted without a slot take and a set start");
        end
        if (slot_held[hbuf_chan_free_slot]) begin
          fail($sformatf("descriptor took slot %0d, which is still held", hbuf_chan_free_slot));
        end
        slot_held[hbuf_chan_free_slot] = 1'b1;
        sets_started++;
        parse_set                            = new();
        parse_set.record                     = '0;
        parse_set.record.desc                = descriptor_fields(data);
        parse_set.record.status.desc_illegal = descriptor_illegal(data);
        parse_set.record.slot                = hbuf_chan_free_slot;
        for (int row = 0; row < BEATS; row++) begin
          parse_set.rows[row] = '0;
        end
        parse_count = 0;
        if (last) begin
          parse_set.record.status.chan_early = 1'b1;
          parse_set.record.chan_time         = time_chan_now;
          count_desc_last++;
          parse_finish();
        end else begin
          parse_state = PARSE_CHAN;
        end
      end
      PARSE_CHAN: begin
        parse_set.rows[parse_count] = data;
        parse_count++;
        if (last) begin
          parse_set.record.status.chan_early = parse_count < BEATS;
          parse_set.record.chan_time         = time_chan_now;
          parse_finish();
        end else if (parse_count == BEATS) begin
          parse_set.record.status.chan_long = 1'b1;
          parse_state                       = PARSE_DROP;
        end
      end
      PARSE_DROP: begin
        if (last) begin
          parse_set.record.chan_time = time_chan_now;
          parse_finish();
        end
      end
      default: ;
    endcase
  endfunction

  function automatic void parse_finish();
    count_early += int'(parse_set.record.status.chan_early);
    count_long += int'(parse_set.record.status.chan_long);
    count_illegal += int'(parse_set.record.status.desc_illegal);
    expected_queue.push_back(parse_set);
    parse_state = PARSE_DESC;
  endfunction

  // ===========================================================================
  // Gram model
  // ===========================================================================

  // Takes records in order, reads the 64 rows of the slot with gaps and
  // hands the set on to the weight model.
  expected_set gram_set;
  int unsigned gram_row;
  bit          gram_busy;
  expected_set gram_check_set;
  int unsigned gram_check_row;
  bit          gram_check;
  expected_set weight_queue   [$];

  function automatic void gram_step();
    if (gram_check) begin
      if (hbuf_gram_data !== gram_check_set.rows[gram_check_row]) begin
        fail($sformatf(
             "Gram read of slot %0d row %0d returned wrong data",
             gram_check_set.record.slot,
             gram_check_row
             ));
      end else begin
        passed++;
      end
    end
    gram_check = gram_hbuf_re;
    if (gram_hbuf_re) begin
      gram_check_set = gram_set;
      gram_check_row = int'(gram_hbuf_row);
      if (gram_hbuf_row == ROW_W'(BEATS - 1)) begin
        weight_queue.push_back(gram_set);
        gram_busy = 1'b0;
      end
    end

    if (chan_gram_valid && gram_chan_ready) begin
      if (expected_queue.size() == 0) begin
        fail("set record with no set expected");
      end else begin
        expected_set expected = expected_queue.pop_front();
        if (chan_gram_set !== expected.record) begin
          fail(
            $sformatf(
            "set record %s, expected %s", record_text(chan_gram_set), record_text(expected.record)
            ));
        end else begin
          passed++;
        end
        gram_set  = expected;
        gram_row  = 0;
        gram_busy = 1'b1;
      end
    end

    // the last row request and the next record may share a cycle
    if (gram_busy && gram_row < BEATS && $urandom_range(0, 99) < gram_read_percent) begin
      gram_hbuf_re   <= 1'b1;
      gram_hbuf_slot <= gram_set.record.slot;
      gram_hbuf_row  <= ROW_W'(gram_row);
      gram_row++;
    end else begin
      gram_hbuf_re   <= 1'b0;
      gram_hbuf_slot <= SLOT_W'($urandom);
      gram_hbuf_row  <= ROW_W'($urandom);
    end
    gram_chan_ready <= (!gram_busy || gram_row >= BEATS) && $urandom_range(
      0, 99
    ) < gram_ready_percent;
  endfunction

  // ===========================================================================
  // Weight model
  // ===========================================================================

  expected_set weight_set;
  int unsigned weight_reads;
  int unsigned weight_hold;
  bit          weight_busy;
  expected_set weight_check_set;
  int unsigned weight_check_row;
  bit          weight_check;

  function automatic void weight_step();
    if (weight_check) begin
      if (hbuf_weight_data !== weight_check_set.rows[weight_check_row]) begin
        fail($sformatf(
             "weight read of slot %0d row %0d returned wrong data",
             weight_check_set.record.slot,
             weight_check_row
             ));
      end else begin
        passed++;
      end
    end
    weight_check = weight_hbuf_re;
    if (weight_hbuf_re) begin
      weight_check_set = weight_set;
      weight_check_row = int'(weight_hbuf_row);
    end

    // the release was seen by the buffer at this edge
    if (weight_hbuf_release) begin
      slot_held[weight_hbuf_release_slot] = 1'b0;
    end

    weight_hbuf_re           <= 1'b0;
    weight_hbuf_slot         <= SLOT_W'($urandom);
    weight_hbuf_row          <= ROW_W'($urandom);
    weight_hbuf_release      <= 1'b0;
    weight_hbuf_release_slot <= SLOT_W'($urandom);
    if (!weight_busy && weight_queue.size() != 0) begin
      weight_set   = weight_queue.pop_front();
      weight_reads = 0;
      weight_hold  = $urandom_range(0, weight_hold_max);
      weight_busy  = 1'b1;
    end else if (weight_busy && weight_reads < weight_rows) begin
      if ($urandom_range(0, 99) < weight_read_percent) begin
        weight_hbuf_re   <= 1'b1;
        weight_hbuf_slot <= weight_set.record.slot;
        weight_hbuf_row  <= weight_reads == 0 ? ROW_W'(BEATS - 1) : ROW_W'($urandom);
        weight_reads++;
      end
    end else if (weight_busy && weight_hold != 0) begin
      weight_hold--;
    end else if (weight_busy) begin
      weight_hbuf_release      <= 1'b1;
      weight_hbuf_release_slot <= weight_set.record.slot;
      weight_busy = 1'b0;
    end
  endfunction

  // ===========================================================================
  // Cycle
  // ===========================================================================

  bit          first_cycle_check;
  logic        rst_n_before;
  int unsigned cycle;

  function automatic void model_flush();
    source_restart();
    parse_state = PARSE_DESC;
    expected_queue.delete();
    weight_queue.delete();
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_held[slot] = 1'b0;
    end
    gram_busy    = 1'b0;
    gram_check   = 1'b0;
    weight_busy  = 1'b0;
    weight_check = 1'b0;
  endfunction

  always @(posedge clk) begin
    cycle++;
    time_chan_now <= time_chan_now + 1'b1;
    if (enable_hold) begin
      csr_chan_enable <= enable_value;
    end else if ($urandom_range(0, 999) < enable_toggle_permille) begin
      csr_chan_enable <= !csr_chan_enable;
    end

    if (!rst_n) begin
      if (s_axis_chan_tready || chan_gram_valid || hbuf_chan_free_valid || chan_hbuf_take
          || chan_hbuf_we || chan_csr_set_start) begin
        fail("ready, valid, take, write or set start high in reset");
      end
      model_flush();
      gram_hbuf_re        <= 1'b0;
      gram_chan_ready     <= 1'b0;
      weight_hbuf_re      <= 1'b0;
      weight_hbuf_release <= 1'b0;
      source_drive(1'b0, 1'b1);
    end else begin
      logic accepted;
      accepted = s_axis_chan_tvalid && s_axis_chan_tready;

      // a descriptor waiting through reset goes in the first cycle after it
      if (!rst_n_before && first_cycle_check && s_axis_chan_tvalid && csr_chan_enable) begin
        if (!accepted) begin
          fail("descriptor not accepted in the first cycle after reset");
        end else begin
          passed++;
        end
      end

      if ((chan_hbuf_take || chan_csr_set_start) && !(accepted && parse_state == PARSE_DESC)) begin
        fail("slot take or set start without a descriptor");
      end
      if (stall_count_on && s_axis_chan_tvalid && !s_axis_chan_tready) begin
        stall_count++;
      end
      if (accepted) begin
        parse_beat(s_axis_chan_tdata, s_axis_chan_tlast);
      end
      gram_step();
      weight_step();
      source_drive(accepted, 1'b0);
    end
    rst_n_before = rst_n;
  end

  // ===========================================================================
  // Phases
  // ===========================================================================

  function automatic bit drained();
    bit held;
    held = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      held |= slot_held[slot];
    end
    return packet_queue.size() == 0 && source_beats.size() == 0 && parse_state == PARSE_DESC
        && expected_queue.size() == 0 && !gram_busy && weight_queue.size() == 0 && !weight_busy
        && !held && !chan_gram_valid;
  endfunction

  task automatic wait_drained(string phase, int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (!drained()) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf("%s did not drain in %0d cycles", phase, limit));
        model_flush();
        packet_queue.delete();
        break;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic queue_packet(desc_kind_e kind, int unsigned channel_beats);
    beat_s beats[$];
    make_packet(beats, kind, channel_beats);
    packet_queue.push_back(beats);
  endtask

  task automatic set_knobs(int unsigned valid, int unsigned ready, int unsigned read,
                           int unsigned hold);
    valid_percent       = valid;
    gram_ready_percent  = ready;
    gram_read_percent   = read;
    weight_read_percent = read;
    weight_hold_max     = hold;
  endtask

  task automatic reset_pulse(bit asynchronous, int unsigned cycles);
    if (asynchronous) begin
      @(negedge clk);
    end else begin
      @(posedge clk);
    end
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  initial begin
    rst_n                    = 1'b1;
    csr_chan_enable          = 1'b1;
    time_chan_now            = 32'hFFFF_FF00;
    s_axis_chan_tvalid       = 1'b0;
    s_axis_chan_tdata        = '0;
    s_axis_chan_tlast        = 1'b0;
    gram_chan_ready          = 1'b0;
    gram_hbuf_re             = 1'b0;
    gram_hbuf_slot           = '0;
    gram_hbuf_row            = '0;
    weight_hbuf_re           = 1'b0;
    weight_hbuf_slot         = '0;
    weight_hbuf_row          = '0;
    weight_hbuf_release      = 1'b0;
    weight_hbuf_release_slot = '0;
    next_seq                 = 16'($urandom);
    weight_rows              = 8;
    enable_hold              = 1'b1;
    enable_value             = 1'b1;
    enable_toggle_permille   = 0;
    stall_count_on           = 1'b0;
    set_knobs(100, 100, 100, 2);
    model_flush();
    #1 rst_n = 1'b0;

    // first cycle after reset
    first_cycle_check = 1'b1;
    queue_packet(DESC_LEGAL, BEATS);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    wait_drained("first cycle", 1000);
    first_cycle_check = 1'b0;

    // good packets at full rate
    stall_count       = 0;
    stall_count_on    = 1'b1;
    for (int index = 0; index < 40; index++) begin
      queue_packet(DESC_LEGAL, BEATS);
    end
    wait_drained("full rate", 40 * 200);
    stall_count_on = 1'b0;
    if (stall_count != 0) begin
      fail($sformatf("full-rate stream stalled %0d cycles", stall_count));
    end else begin
      passed++;
    end

    // every early and missing TLAST position
    set_knobs(70, 60, 80, 6);
    for (int unsigned beats = 0; beats <= BEATS + 3; beats++) begin
      queue_packet(random_kind(), beats);
    end
    queue_packet(DESC_LEGAL, BEATS + 100);
    wait_drained("framing", 68 * 300);

    // each descriptor check
    for (int kind = 0; kind < DESC_KINDS; kind++) begin
      for (int repeat_index = 0; repeat_index < 4; repeat_index++) begin
        queue_packet(desc_kind_e'(kind), repeat_index == 3 ? 0 : BEATS);
      end
    end
    wait_drained("descriptor", DESC_KINDS * 4 * 300);

    // a waiting Gram blocks no slot that is free
    set_knobs(100, 0, 100, 0);
    for (int index = 0; index < 6; index++) begin
      queue_packet(DESC_LEGAL, BEATS);
    end
    repeat (4 * (BEATS + 1) + 8) @(posedge clk);
    if (expected_queue.size() != SLOTS) begin
      fail($sformatf(
           "%0d records queued behind a waiting Gram, expected %0d", expected_queue.size(), SLOTS));
    end else if (parse_state != PARSE_DESC || packet_queue.size() != 1) begin
      fail("ingress took a descriptor with every slot allocated");
    end else begin
      passed++;
    end
    repeat (40) @(posedge clk);
    if (expected_queue.size() != SLOTS || parse_state != PARSE_DESC) begin
      fail("ingress moved with every slot allocated");
    end
    set_knobs(100, 100, 100, 0);
    wait_drained("waiting Gram", 6 * 400);

    // ENABLE cleared with a packet under way
    for (int trial = 0; trial < 6; trial++) begin
      int unsigned length;
      length = trial < 3 ? BEATS : (trial == 3 ? 5 : BEATS + 20);
      set_knobs(trial % 2 == 0 ? 100 : 60, 100, 100, 2);
      queue_packet(DESC_LEGAL, length);
      queue_packet(DESC_LEGAL, BEATS);
      if (trial == 5) begin
        wait (parse_state == PARSE_DROP);
      end else begin
        wait (parse_state != PARSE_DESC);
        if (length > 10) begin
          repeat ($urandom_range(1, 30)) @(posedge clk);
        end
      end
      enable_value = 1'b0;
      repeat (300) @(posedge clk);
      if (parse_state != PARSE_DESC || packet_queue.size() != 0
          || source_beats.size() != BEATS + 1) begin
        fail("packet under way did not finish, or a descriptor went in, with ENABLE clear");
      end else begin
        passed++;
      end
      enable_value = 1'b1;
      wait_drained("enable", 2000);
    end

    // random traffic with ENABLE toggling, backpressure and resets
    enable_hold            = 1'b0;
    enable_toggle_permille = 10;
    for (int round = 0; round < 12; round++) begin
      set_knobs($urandom_range(30, 100), $urandom_range(5, 100), $urandom_range(30, 100),
                $urandom_range(0, 200));
      weight_rows = $urandom_range(1, 64);
      for (int index = 0; index < 40; index++) begin
        queue_packet(random_kind(), random_length());
      end
      if (round % 3 == 2) begin
        // reset in the middle of a packet, with a descriptor then waiting
        wait (parse_state == PARSE_CHAN && parse_count > 10);
        enable_hold       = 1'b1;
        first_cycle_check = 1'b1;
        reset_pulse(round % 2 == 0, $urandom_range(1, 3));
        @(posedge clk);
        @(posedge clk);
        first_cycle_check = 1'b0;
        enable_hold       = 1'b0;
      end
      wait_drained("random", 40 * 4000);
      enable_hold  = 1'b1;
      enable_value = 1'b1;
      @(posedge clk);
      enable_hold = 1'b0;
    end
    enable_hold = 1'b1;

    // reset during a fill and during a drop
    set_knobs(100, 100, 100, 2);
    queue_packet(DESC_LEGAL, 3);
    queue_packet(DESC_LEGAL, BEATS);
    wait (parse_state == PARSE_CHAN);
    repeat (8) @(posedge clk);
    first_cycle_check = 1'b1;
    reset_pulse(1'b0, 2);
    @(posedge clk);
    @(posedge clk);
    first_cycle_check = 1'b0;
    wait_drained("reset in fill", 2000);
    queue_packet(DESC_LEGAL, BEATS + 30);
    queue_packet(DESC_LEGAL, BEATS);
    wait (parse_state == PARSE_DROP);
    repeat (5) @(posedge clk);
    first_cycle_check = 1'b1;
    reset_pulse(1'b1, 1);
    @(posedge clk);
    @(posedge clk);
    first_cycle_check = 1'b0;
    wait_drained("reset in drop", 2000);

    // coverage of the framing and descriptor cases
    if (count_early == 0 || count_long == 0 || count_illegal == 0 || count_desc_last == 0) begin
      fail($sformatf(
           "cases not reached: %0d early, %0d long, %0d illegal, %0d TLAST on descriptor",
           count_early,
           count_long,
           count_illegal,
           count_desc_last
           ));
    end
    $display("sets %0d, early %0d, long %0d, illegal %0d, TLAST on descriptor %0d, cycles %0d",
             sets_started, count_early, count_long, count_illegal, count_desc_last, cycle);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // overall limit
  initial begin
    #20_000_000;
    fail("testbench time limit");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
