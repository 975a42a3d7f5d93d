// =============================================================================
// ils_mmse_tb_set.svh : Weight sets and their stimulus
// =============================================================================

// status bits of the info record and the ERROR register
localparam bit [9:0] ST_DESC_ILLEGAL = 10'h001;
localparam bit [9:0] ST_CHAN_EARLY = 10'h002;
localparam bit [9:0] ST_CHAN_LONG = 10'h004;
localparam bit [9:0] ST_SAMPLE_EARLY = 10'h008;
localparam bit [9:0] ST_SAMPLE_LONG = 10'h010;
localparam bit [9:0] ST_SAMPLE_MISSING = 10'h020;
localparam bit [9:0] ST_INV_FAILED = 10'h040;
localparam bit [9:0] ST_LAYER_DROPPED = 10'h080;
localparam bit [9:0] ST_SATURATED = 10'h100;
localparam bit [9:0] ST_SAMPLE_OLD = 10'h200;

typedef bit [31:0] cword_t;

// largest legal S2, just below 2^60
localparam bit [31:0] S2_LEGAL_MAX = 32'h5D7F_FFFF;

// ---------------------------------------------------------------------------
// Set
// ---------------------------------------------------------------------------

class ils_mmse_tb_set;
  int                  index;
  string               label;

  // descriptor fields, raw so that illegal values can be sent
  bit          [ 15:0] seq;
  bit          [ 15:0] tag;
  bit          [  4:0] k_field;
  bit                  mode;
  bit          [ 12:0] res_field;
  bit          [ 31:0] s2;
  bit          [  4:0] shift_field;
  bit          [511:0] reserved_set;

  cword_t              h                   [64] [16];
  bit          [511:0] sample_data         [ $];

  // framing of the channel packet: TLAST on beat chan_last_beat (64 is the
  // normal packet), or after chan_extra more beats, or on no beat
  int                  chan_last_beat                 = 64;
  int                  chan_extra                     = 0;
  bit                  chan_no_last                   = 1'b0;

  // framing of the sample packet: sample_beats beats with TLAST on the last
  // one, then sample_extra beats with TLAST on the final one
  bit                  send_samples                   = 1'b1;
  int                  sample_beats                   = -1;
  int                  sample_extra                   = 0;
  bit                  sample_no_last                 = 1'b0;
  bit          [ 15:0] sample_user;
  bit                  user_override                  = 1'b0;
  int                  pause_beat                     = -1;
  int unsigned         pause_cycles                   = 0;

  // a set swallowed by a missing channel TLAST never exists in the block
  bit                  exists                         = 1'b1;
  bit          [  9:0] status_must                    = '0;
  bit          [  9:0] status_must_not                = '0;
  int                  dropped_must                   = -1;

  // observed
  longint              chan_first_cycle               = -1;
  longint              chan_end_cycle                 = -1;
  longint              sample_first_cycle             = -1;
  longint              sample_last_re_cycle           = -1;
  longint              sample_end_cycle               = -1;
  longint              record_cycle                   = -1;
  bit                  recorded                       = 1'b0;
  bit          [  8:0] status_seen;
  bit          [ 12:0] res_seen;
  bit          [ 31:0] saturated_seen;
  bit          [ 15:0] dropped_seen;
  bit          [ 31:0] latency_seen;

  function int unsigned layers();
    return k_field == 0 ? 0 : (k_field > 16 ? 16 : k_field);
  endfunction

  function int unsigned res_count();
    return (res_field == 0 || res_field > 4096) ? 4096 : res_field;
  endfunction

  function int unsigned beats_per_re();
    return mode ? 1 : 4;
  endfunction

  function bit [511:0] descriptor();
    bit [511:0] beat;
    beat         = reserved_set;
    beat[15:0]   = seq;
    beat[31:16]  = tag;
    beat[36:32]  = k_field;
    beat[40]     = mode;
    beat[60:48]  = res_field;
    beat[95:64]  = s2;
    beat[100:96] = shift_field;
    return beat;
  endfunction

  function bit [511:0] channel_row(int unsigned antenna);
    bit [511:0] beat;
    for (int unsigned layer = 0; layer < 16; layer++) beat[layer*32+:32] = h[antenna][layer];
    return beat;
  endfunction

  function ils_mmse_tb_packet channel_packet(ils_mmse_tb_rng rng);
    ils_mmse_tb_packet packet;
    int                beats;
    packet           = new();
    packet.set_index = index;
    packet.label     = $sformatf("channel of set %0d", index);
    beats            = chan_last_beat < 64 ? chan_last_beat + 1 : 65;
    for (int beat = 0; beat < beats; beat++) begin
      bit is_last;
      is_last = !chan_no_last && chan_extra == 0 && beat == beats - 1;
      packet.add(beat == 0 ? descriptor() : channel_row(beat - 1), is_last);
    end
    for (int extra = 0; extra < chan_extra; extra++)
    packet.add(rng.beat(), !chan_no_last && extra == chan_extra - 1);
    return packet;
  endfunction

  // beats past the generated ones repeat them
  function bit [511:0] sample_beat(int unsigned beat);
    return sample_data[beat%sample_data.size()];
  endfunction

  function int unsigned sample_packet_beats();
    return sample_beats >= 0 ? sample_beats : sample_data.size();
  endfunction

  function ils_mmse_tb_packet sample_packet(ils_mmse_tb_rng rng);
    ils_mmse_tb_packet packet;
    int unsigned       beats;
    packet              = new();
    packet.set_index    = index;
    packet.user         = user_override ? sample_user : seq;
    packet.label        = $sformatf("samples of set %0d", index);
    packet.pause_beat   = pause_beat;
    packet.pause_cycles = pause_cycles;
    beats               = sample_packet_beats();
    for (int unsigned beat = 0; beat < beats; beat++)
    packet.add(sample_beat(beat), !sample_no_last && sample_extra == 0 && beat == beats - 1);
    for (int extra = 0; extra < sample_extra; extra++)
    packet.add(rng.beat(), !sample_no_last && extra == sample_extra - 1);
    return packet;
  endfunction

  function string describe();
    return $sformatf(
      "set %0d seq %0d %s K %0d RES %0d S2 0x%08x SHIFT %0d%s",
      index,
      seq,
      pick(
        mode, "precoding", "detection"
      ),
      k_field,
      res_field,
      s2,
      $signed(
        shift_field
      ),
      pick(
        label == "", "", {" (", label, ")"}
      )
    );
  endfunction
endclass

// ---------------------------------------------------------------------------
// Generator
// ---------------------------------------------------------------------------

typedef enum int {
  NOISE_ZERO,
  NOISE_SMALL,
  NOISE_MATCHED,
  NOISE_LARGE,
  NOISE_ANY
} noise_e;

class ils_mmse_tb_gen;
  ils_mmse_tb_rng        rng;
  bit             [15:0] next_seq;

  // channel shape
  real                   cond_max             = 100.0;
  int unsigned           amp_min              = 2000;
  int unsigned           amp_max              = 30000;
  int unsigned           garbage_percent      = 30;
  int unsigned           symbol_min           = 1000;
  int unsigned           symbol_max           = 4000;
  real                   precode_rms          = 3000.0;
  int unsigned           shift_jitter_percent = 20;

  function new(ils_mmse_tb_rng rng);
    this.rng = rng;
    next_seq = 16'(rng.next32());
  endfunction

  // A column scale between 1/sqrt(cond) and 1 on i.i.d. entries, so the
  // Gram matrix has a condition number near cond_max times that of the
  // i.i.d. part.
  function void random_channel(ils_mmse_tb_set set, real cond);
    real amplitude;
    real scale     [16];
    amplitude = real'(rng.range(amp_min, amp_max));
    for (int unsigned layer = 0; layer < 16; layer++)
    scale[layer] = layer == 0 || cond <= 1.0 ? 1.0 : 1.0 / $sqrt(rng.log_uniform(1.0, cond));
    for (int unsigned antenna = 0; antenna < 64; antenna++)
    for (int unsigned layer = 0; layer < 16; layer++) begin
      if (layer < set.layers()) begin
        real re;
        real im;
        re                    = (2.0 * rng.uniform() - 1.0) * amplitude * scale[layer];
        im                    = (2.0 * rng.uniform() - 1.0) * amplitude * scale[layer];
        set.h[antenna][layer] = {q15_round(im), q15_round(re)};
      end else begin
        set.h[antenna][layer] = rng.chance(garbage_percent) ? rng.next32() : 32'd0;
      end
    end
  endfunction

  function real mean_gram_diagonal(ils_mmse_tb_set set);
    real total;
    total = 0.0;
    for (int unsigned antenna = 0; antenna < 64; antenna++)
    for (int unsigned layer = 0; layer < set.layers(); layer++) begin
      real re;
      real im;
      re = q15_value(set.h[antenna][layer][15:0]);
      im = q15_value(set.h[antenna][layer][31:16]);
      total += re * re + im * im;
    end
    return set.layers() == 0 ? 1.0 : total / real'(set.layers());
  endfunction

  // S2 of 2^60 or more is illegal
  function bit [31:0] legal_s2(real value);
    bit [31:0] bits;
    bits = f32_from_real(value);
    return bits >= 32'h5D80_0000 ? S2_LEGAL_MAX : bits;
  endfunction

  function void pick_noise(ils_mmse_tb_set set, noise_e noise);
    real diagonal;
    diagonal = mean_gram_diagonal(set);
    if (noise == NOISE_ANY) noise = noise_e'(rng.below(4));
    case (noise)
      NOISE_ZERO:    set.s2 = rng.chance(20) ? 32'h8000_0000 : 32'h0;
      NOISE_SMALL:   set.s2 = legal_s2(diagonal * rng.log_uniform(1.0e-6, 1.0e-2));
      NOISE_MATCHED: set.s2 = legal_s2(diagonal * rng.log_uniform(1.0e-2, 2.0));
      default:       set.s2 = legal_s2(diagonal * rng.log_uniform(2.0, 1.0e4));
    endcase
  endfunction

  function int clamp_shift(int shift);
    return shift < -16 ? -16 : (shift > 15 ? 15 : shift);
  endfunction

  // Detection: y = H x 2^-SHIFT with H in Q15 fractions, so the output,
  // the unbiased estimate times 2^(15 + SHIFT), returns symbols of a few
  // thousand.
  function void detection_samples(ils_mmse_tb_set set, int unsigned res);
    real y_re      [$];
    real y_im      [$];
    real peak;
    real noise;
    int  shift;
    real amplitude;
    amplitude = real'(rng.range(symbol_min, symbol_max));
    noise     = rng.chance(50) ? 0.0 : real'(rng.range(1, 64));
    peak      = 1.0;
    for (int unsigned re = 0; re < res; re++) begin
      real x_re[16];
      real x_im[16];
      for (int unsigned layer = 0; layer < 16; layer++) begin
        x_re[layer] = (2.0 * rng.uniform() - 1.0) * amplitude;
        x_im[layer] = (2.0 * rng.uniform() - 1.0) * amplitude;
      end
      for (int unsigned antenna = 0; antenna < 64; antenna++) begin
        real sum_re;
        real sum_im;
        sum_re = 0.0;
        sum_im = 0.0;
        for (int unsigned layer = 0; layer < set.layers(); layer++) begin
          real h_re;
          real h_im;
          h_re = q15_value(set.h[antenna][layer][15:0]);
          h_im = q15_value(set.h[antenna][layer][31:16]);
          sum_re += h_re * x_re[layer] - h_im * x_im[layer];
          sum_im += h_re * x_im[layer] + h_im * x_re[layer];
        end
        if (real_abs(sum_re) > peak) peak = real_abs(sum_re);
        if (real_abs(sum_im) > peak) peak = real_abs(sum_im);
        y_re.push_back(sum_re);
        y_im.push_back(sum_im);
      end
    end

    // the coefficients count as Q15 fractions, so y carries 2^-15
    peak  = peak * (2.0 ** -15);
    shift = clamp_shift(int'($ceil($ln(peak / 24000.0) / $ln(2.0))));
    if (shift < -8) shift = -8;
    set.sample_data.delete();
    for (int unsigned re = 0; re < res; re++)
    for (int unsigned part = 0; part < 4; part++) begin
      bit [511:0] beat;
      for (int unsigned lane = 0; lane < 16; lane++) begin
        real re_part;
        real im_part;
        re_part = y_re[re*64+part*16+lane] * (2.0 ** (-15 - shift));
        im_part = y_im[re*64+part*16+lane] * (2.0 ** (-15 - shift));
        if (noise != 0.0) begin
          re_part += (2.0 * rng.uniform() - 1.0) * noise;
          im_part += (2.0 * rng.uniform() - 1.0) * noise;
        end
        beat[lane*32+:32] = {q15_round(im_part), q15_round(re_part)};
      end
      set.sample_data.push_back(beat);
    end
    if (rng.chance(shift_jitter_percent)) shift = clamp_shift(shift + rng.range(-2, 1));
    set.shift_field = 5'(shift);
  endfunction

  // Precoding: unit-norm weight columns give antenna values near
  // sqrt(K/64) times the symbols, scaled by 2^SHIFT.
  function void precoding_samples(ils_mmse_tb_set set, int unsigned res);
    real amplitude;
    real spread;
    int  shift;
    amplitude = real'(rng.range(2000, 12000));
    spread    = amplitude * $sqrt(real'(set.layers() == 0 ? 1 : set.layers()) / 192.0);
    shift     = clamp_shift(int'($floor($ln(precode_rms / spread) / $ln(2.0) + 0.5)));
    set.sample_data.delete();
    for (int unsigned re = 0; re < res; re++) begin
      bit [511:0] beat;
      for (int unsigned layer = 0; layer < 16; layer++) begin
        if (layer < set.layers())
          beat[layer*32+:32] = {
            q15_round((2.0 * rng.uniform() - 1.0) * amplitude),
            q15_round((2.0 * rng.uniform() - 1.0) * amplitude)
          };
        else beat[layer*32+:32] = rng.chance(garbage_percent) ? rng.next32() : 32'd0;
      end
      set.sample_data.push_back(beat);
    end
    if (rng.chance(shift_jitter_percent)) shift = clamp_shift(shift + rng.range(-1, 1));
    set.shift_field = 5'(shift);
  endfunction

  function void fill_samples(ils_mmse_tb_set set, int unsigned res);
    if (set.mode) precoding_samples(set, res);
    else detection_samples(set, res);
  endfunction

  // a legal set with a random channel, noise and samples
  function ils_mmse_tb_set make_set(int unsigned k, bit mode, int unsigned res,
                                    noise_e noise = NOISE_ANY, real cond = -1.0);
    ils_mmse_tb_set set;
    set              = new();
    set.seq          = next_seq++;
    set.tag          = 16'(rng.next32());
    set.k_field      = 5'(k);
    set.mode         = mode;
    set.res_field    = 13'(res);
    set.reserved_set = '0;
    random_channel(set, cond < 0.0 ? cond_max : cond);
    pick_noise(set, noise);
    fill_samples(set, res);
    return set;
  endfunction

  function ils_mmse_tb_set random_set(int unsigned res_max = 8);
    int unsigned res;
    res = rng.chance(80) ? rng.range(1, res_max) : rng.range(1, 4 * res_max);
    return make_set(rng.range(1, 16), rng.chance(50), res);
  endfunction

  // every antenna and layer with the same coefficient
  function void fill_channel(ils_mmse_tb_set set, cword_t value);
    for (int unsigned antenna = 0; antenna < 64; antenna++)
    for (int unsigned layer = 0; layer < 16; layer++) set.h[antenna][layer] = value;
  endfunction
endclass
