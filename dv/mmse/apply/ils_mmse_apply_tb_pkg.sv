// =============================================================================
// ils_mmse_apply_tb_pkg.sv : Apply unit reference model and scenarios
// =============================================================================

package ils_mmse_apply_tb_pkg;
  import ils_mmse_pkg::*;

  // ===========================================================================
  // Set flavors
  // ===========================================================================

  typedef enum int {
    FLAVOR_RANDOM,
    FLAVOR_TIES,
    FLAVOR_SATURATE,
    FLAVOR_SHIFT_LOW,
    FLAVOR_SHIFT_HIGH
  } flavor_e;

  typedef enum int {
    FRAME_NORMAL,
    FRAME_EARLY,
    FRAME_LONG,
    FRAME_MISSING
  } frame_e;

  // ===========================================================================
  // Beats
  // ===========================================================================

  function automatic int sample_re(logic [BEAT_W-1:0] beat, int i);
    return int'($signed(beat[32*i+:16]));
  endfunction

  function automatic int sample_im(logic [BEAT_W-1:0] beat, int i);
    return int'($signed(beat[32*i+16+:16]));
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'($urandom_range(32'(high - low)));
  endfunction

  function automatic logic [15:0] random_q15(flavor_e flavor);
    case (flavor)
      FLAVOR_TIES:     return 16'(random_range(-3, 3));
      FLAVOR_SATURATE: return ($urandom_range(1) != 0) ? 16'h7FFF : 16'h8000;
      default: begin
        case ($urandom_range(
          15
        ))
          0:       return 16'h8000;
          1:       return 16'h7FFF;
          2:       return 16'h0000;
          default: return 16'($urandom);
        endcase
      end
    endcase
  endfunction

  function automatic logic [BEAT_W-1:0] random_beat(flavor_e flavor);
    logic [BEAT_W-1:0] beat;
    for (int i = 0; i < TILE_SIZE; i++) begin
      beat[32*i+:16]    = random_q15(flavor);
      beat[32*i+16+:16] = random_q15(flavor);
    end
    return beat;
  endfunction

  // rounding ties and saturations met by the reference, both signs
  longint tie_positive = 0;
  longint tie_negative = 0;
  longint saturate_high = 0;
  longint saturate_low = 0;

  // sat16(rnd(sum 2^shift)) with ties away from zero, on the magnitude
  function automatic int round_output(longint sum, int shift, ref longint saturated);
    longint magnitude;
    longint value;
    longint rest;
    int     right;

    if (sum == 0) begin
      return 0;
    end
    if (shift >= 0) begin
      value = (shift >= 25) ? ((sum > 0) ? 64'sd1 <<< 40 : -(64'sd1 <<< 40)) : sum <<< shift;
    end else begin
      right     = -shift;
      magnitude = (sum < 0) ? -sum : sum;
      if (right >= 62) begin
        value = 0;
      end else begin
        value = magnitude >>> right;
        rest  = magnitude - (value <<< right);
        if (rest >= (64'sd1 <<< (right - 1))) begin
          value = value + 1;
        end
        if (rest == (64'sd1 <<< (right - 1))) begin
          if (sum < 0) tie_negative++;
          else tie_positive++;
        end
        if (sum < 0) begin
          value = -value;
        end
      end
    end
    if (value > 32767) begin
      saturate_high++;
      saturated++;
      return 32767;
    end
    if (value < -32768) begin
      saturate_low++;
      saturated++;
      return -32768;
    end
    return int'(value);
  endfunction

  // ===========================================================================
  // Weight set
  // ===========================================================================

  class tb_set;
    weight_set_t record;
    bit          by_column;
    int          re_total;
    int          weight_re [TILES][TILE_SIZE][TILE_SIZE];
    int          weight_im [TILES][TILE_SIZE][TILE_SIZE];

    function new(logic [SEQ_W-1:0] set_seq, mode_e mode, int res, flavor_e flavor);
      desc_t desc;
      int    target;

      desc.seq      = set_seq;
      desc.tag      = 16'($urandom);
      desc.mode     = mode;
      desc.k        = 5'($urandom_range(1, 16));
      desc.re_count = 13'(res);
      desc.s2       = $urandom;
      case (flavor)
        FLAVOR_SHIFT_LOW: desc.shift = -5'sd16;
        FLAVOR_SHIFT_HIGH: desc.shift = 5'sd15;
        FLAVOR_TIES:
        desc.shift = (mode == MODE_PRECODE) ? 5'(random_range(13, 15)) : 5'(random_range(-2, 2));
        default: desc.shift = 5'($urandom);
      endcase

      record                              = '0;
      record.inv.set.desc                 = desc;
      record.inv.set.status               = '0;
      record.inv.set.status.desc_illegal  = ($urandom_range(7) == 0);
      record.inv.set.status.chan_early    = ($urandom_range(7) == 0);
      record.inv.set.status.chan_long     = ($urandom_range(7) == 0);
      record.inv.set.status.inv_failed    = ($urandom_range(7) == 0);
      record.inv.set.status.layer_dropped = ($urandom_range(3) == 0);
      record.inv.set.slot                 = 2'($urandom);
      record.inv.set.chan_time            = $urandom;
      record.inv.dropped                  = 16'($urandom);
      for (int k = 0; k < LAYERS; k++) begin
        record.inv.value[k] = $urandom;
      end
      record.latency = $urandom;

      // Row exponents that keep most random sums inside the output range
      for (int k = 0; k < LAYERS; k++) begin
        case (flavor)
          FLAVOR_RANDOM:   target = random_range(-21, -16) - int'(desc.shift);
          FLAVOR_TIES:     target = random_range(-2, 1) - int'(desc.shift);
          FLAVOR_SATURATE: target = random_range(-40, 10);
          FLAVOR_SHIFT_LOW, FLAVOR_SHIFT_HIGH: begin
            case ($urandom_range(
              2
            ))
              0:       target = -64;
              1:       target = 63;
              default: target = random_range(-21, -16) - int'(desc.shift);
            endcase
          end
          default:         target = 0;
        endcase
        if (target < -64) target = -64;
        if (target > 63) target = 63;
        record.exponent[k] = 8'(target);
      end

      // the weight stage writes rows in detection and columns in precoding,
      // and either layout is used here for both modes
      by_column = ($urandom_range(1) != 0);
      for (int t = 0; t < TILES; t++) begin
        for (int r = 0; r < TILE_SIZE; r++) begin
          for (int c = 0; c < TILE_SIZE; c++) begin
            weight_re[t][r][c] = int'($signed(random_q15(flavor)));
            weight_im[t][r][c] = int'($signed(random_q15(flavor)));
          end
        end
      end
      re_total = (res == 0 || res > RE_MAX) ? RE_MAX : res;
    endfunction

    function automatic logic [BEAT_W-1:0] write_beat(int tile, int index, bit column);
      logic [BEAT_W-1:0] beat;
      for (int i = 0; i < TILE_SIZE; i++) begin
        if (column) begin
          beat[32*i+:16]    = 16'(weight_re[tile][i][index]);
          beat[32*i+16+:16] = 16'(weight_im[tile][i][index]);
        end else begin
          beat[32*i+:16]    = 16'(weight_re[tile][index][i]);
          beat[32*i+16+:16] = 16'(weight_im[tile][index][i]);
        end
      end
      return beat;
    endfunction

    function automatic bit detect();
      return record.inv.set.desc.mode == MODE_DETECT;
    endfunction

    function automatic int beats_per_re();
      return detect() ? TILES : 1;
    endfunction

    // one output beat of tile pass results: rows r of tile t (precoding) or
    // the four tiles summed (detection)
    function automatic logic [BEAT_W-1:0] output_beat(logic [BEAT_W-1:0] beats[$], int first,
                                                      int tile, ref longint saturated);
      logic   [BEAT_W-1:0] result;
      longint              sum_re;
      longint              sum_im;
      int                  shift;
      for (int r = 0; r < TILE_SIZE; r++) begin
        sum_re = 0;
        sum_im = 0;
        if (detect()) begin
          for (int t = 0; t < TILES; t++) begin
            for (int c = 0; c < TILE_SIZE; c++) begin
              sum_re += longint'(weight_re[t][r][c]) * sample_re(
                beats[first+t], c
              ) - longint'(weight_im[t][r][c]) * sample_im(
                beats[first+t], c
              );
              sum_im += longint'(weight_re[t][r][c]) * sample_im(
                beats[first+t], c
              ) + longint'(weight_im[t][r][c]) * sample_re(
                beats[first+t], c
              );
            end
          end
          shift = int'($signed(record.exponent[r])) + int'(record.inv.set.desc.shift);
        end else begin
          for (int k = 0; k < TILE_SIZE; k++) begin
            sum_re += longint'(weight_re[tile][r][k]) * sample_re(
              beats[first], k
            ) - longint'(weight_im[tile][r][k]) * sample_im(
              beats[first], k
            );
            sum_im += longint'(weight_re[tile][r][k]) * sample_im(
              beats[first], k
            ) + longint'(weight_im[tile][r][k]) * sample_re(
              beats[first], k
            );
          end
          shift = -15 + int'(record.inv.set.desc.shift);
        end
        result[32*r+:16]    = 16'(round_output(sum_re, shift, saturated));
        result[32*r+16+:16] = 16'(round_output(sum_im, shift, saturated));
      end
      return result;
    endfunction
  endclass

  // ===========================================================================
  // Sample packet
  // ===========================================================================

  class tb_packet;
    logic [ SEQ_W-1:0] seq;
    logic [BEAT_W-1:0] beats[$];

    function new(logic [SEQ_W-1:0] packet_seq, int length, flavor_e flavor);
      seq = packet_seq;
      for (int i = 0; i < length; i++) begin
        beats.push_back(random_beat(flavor));
      end
    endfunction
  endclass

  // ===========================================================================
  // Expected streams
  // ===========================================================================

  typedef struct {
    logic [BEAT_W-1:0] data;
    logic              last;
  } out_beat_t;

  typedef struct {
    logic [BEAT_W-1:0] header;
    logic [BEAT_W-1:0] values;
    status_t           status;
    int                out_before;
    int                in_before;
  } info_t;

  typedef struct {
    longint passes;
    longint re_in;
    longint re_out;
    longint sets;
    longint old;
  } events_t;

  function automatic info_t make_info(tb_set set, int res, status_t sample_status,
                                      longint saturated, int out_before, int in_before);
    info_t   info;
    status_t status;
    status                                 = set.record.inv.set.status;
    status.sample_early                    = sample_status.sample_early;
    status.sample_long                     = sample_status.sample_long;
    status.sample_missing                  = sample_status.sample_missing;
    status.saturated                       = saturated != 0;
    info.header                            = '0;
    info.header[INFO_SEQ_LSB+:SEQ_W]       = set.record.inv.set.desc.seq;
    info.header[INFO_TAG_LSB+:TAG_W]       = set.record.inv.set.desc.tag;
    info.header[INFO_K_LSB+:K_W]           = set.record.inv.set.desc.k;
    info.header[INFO_MODE_BIT]             = set.record.inv.set.desc.mode;
    info.header[INFO_RE_LSB+:RE_W]         = RE_W'(res);
    info.header[INFO_STATUS_LSB+:STATUS_W] = status;
    info.header[INFO_SAT_LSB+:32]          = 32'(saturated);
    info.header[INFO_DROPPED_LSB+:LAYERS]  = set.record.inv.dropped;
    info.header[INFO_LATENCY_LSB+:TIME_W]  = set.record.latency;
    info.values                            = set.record.inv.value;
    info.status                            = status;
    info.out_before                        = out_before;
    info.in_before                         = in_before;
    return info;
  endfunction

  // Pairs packets with sets by sequence number and runs each set's REs
  function automatic void reference(tb_set sets[$], tb_packet packets[$], ref out_beat_t outs[$],
                                    ref info_t infos[$], ref events_t events);
    int       set_index;
    int       packet_index;
    int       in_count;
    tb_set    set;
    tb_packet packet;
    int       distance;
    int       total;
    int       length;
    int       taken;
    int       res;
    longint   saturated;
    status_t  sample_status;

    set_index    = 0;
    packet_index = 0;
    in_count     = 0;
    events       = '{default: 0};
    while (packet_index < packets.size()) begin
      packet = packets[packet_index];
      if (set_index >= sets.size()) begin
        $fatal(1, "scenario: packet %0d has no set", packet_index);
      end
      set           = sets[set_index];
      distance      = int'($signed(16'(packet.seq - set.record.inv.set.desc.seq)));
      sample_status = '0;
      saturated     = 0;
      if (distance < 0) begin
        events.old++;
        in_count += packet.beats.size();
        packet_index++;
        continue;
      end
      if (distance > 0) begin
        sample_status.sample_missing = 1'b1;
        infos.push_back(make_info(set, 0, sample_status, 0, outs.size(), in_count));
        events.sets++;
        set_index++;
        continue;
      end

      total                      = set.re_total * set.beats_per_re();
      length                     = packet.beats.size();
      taken                      = (length < total) ? length : total;
      res                        = taken / set.beats_per_re();
      sample_status.sample_early = length < total;
      sample_status.sample_long  = length > total;
      for (int re = 0; re < res; re++) begin
        if (set.detect()) begin
          out_beat_t beat;
          beat.data = set.output_beat(packet.beats, TILES * re, 0, saturated);
          beat.last = (re == res - 1) && (taken % TILES == 0);
          outs.push_back(beat);
        end else begin
          for (int t = 0; t < TILES; t++) begin
            out_beat_t beat;
            beat.data = set.output_beat(packet.beats, re, t, saturated);
            beat.last = (re == res - 1) && (t == TILES - 1);
            outs.push_back(beat);
          end
        end
      end
      events.passes += set.detect() ? longint'(taken) : longint'(TILES * taken);
      events.re_in += longint'(res);
      events.re_out += longint'(res);
      events.sets++;
      in_count += length;
      infos.push_back(make_info(set, res, sample_status, saturated, outs.size(), in_count));
      set_index++;
      packet_index++;
    end
    if (set_index != sets.size()) begin
      $fatal(1, "scenario: %0d sets never closed", sets.size() - set_index);
    end
  endfunction

endpackage
