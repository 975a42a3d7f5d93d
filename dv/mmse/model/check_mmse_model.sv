// =============================================================================
// check_mmse_model.sv : MMSE reference model self-check
// =============================================================================

module check_mmse_model;

  import ils_mmse_model_pkg::*;

  localparam int REPORT_LIMIT = 20;

  int unsigned        passed;
  int unsigned        failed;
  int                 stage_fd;
  int                 set_fd;
  bit          [15:0] next_seq;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= REPORT_LIMIT) $display("FAIL %s", what);
    end
  endfunction

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================

  function automatic beat_bits_t descriptor(bit [15:0] seq, bit mode, int k, int res, bit [31:0] s2,
                                            int shift);
    beat_bits_t desc = '0;
    desc[15:0]   = seq;
    desc[31:16]  = 16'(seq * 7 + 3);
    desc[36:32]  = 5'(k);
    desc[40]     = mode;
    desc[60:48]  = 13'(res);
    desc[95:64]  = s2;
    desc[100:96] = 5'(shift);
    return desc;
  endfunction

  function automatic void send_set(ils_mmse_model model, beat_bits_t desc, beat_bits_t h[64]);
    model.chan_beat(desc, 1'b0);
    for (int m = 0; m < 64; m++) model.chan_beat(h[m], m == 63);
  endfunction

  // two info beats, or zeros when none is due
  function automatic bit take_info(ils_mmse_model model, output beat_bits_t header,
                                   output beat_bits_t values);
    bit last;
    header = '0;
    values = '0;
    if (!model.next_info(header, last)) return 1'b0;
    void'(model.next_info(values, last));
    return last;
  endfunction

  function automatic int count_out(ils_mmse_model model, output bit last_seen);
    beat_bits_t data;
    bit         last;
    int         count = 0;
    last_seen = 1'b0;
    while (model.next_out(
      data, last
    )) begin
      count++;
      last_seen = last;
    end
    return count;
  endfunction

  // ===========================================================================
  // Random cases from the case file
  // ===========================================================================

  task automatic run_cases(string path);
    int                   fd;
    int                   code;
    string                word;
    int                   mode;
    int                   k;
    bit            [31:0] s2;
    int                   shift;
    int                   res;
    int                   cases = 0;
    ils_mmse_model        model = new();

    fd = $fopen(path, "r");
    if (fd == 0) begin
      check(1'b0, $sformatf("cannot open case file %s", path));
      return;
    end
    model.set_dump(set_fd);
    while (!$feof(
      fd
    )) begin
      beat_bits_t         h             [64];
      beat_bits_t         samples       [ $];
      cf_t                a             [16] [16];
      cf_t                b             [16] [16];
      bit          [31:0] value         [16];
      bit          [15:0] dropped;
      bit                 inv_failed;
      bit                 layer_dropped;
      cq_t                bank          [ 4] [16] [16];
      bit          [ 7:0] exponent      [16];
      beat_bits_t         desc;
      beat_bits_t         header;
      beat_bits_t         values;
      int unsigned        sat_total;
      int                 per_re;

      code = $fscanf(fd, " case %d %d %h %d %d", mode, k, s2, shift, res);
      if (code != 5) break;
      code = $fscanf(fd, " %s", word);
      for (int m = 0; m < 64; m++) begin
        for (int j = 0; j < 16; j++) code = $fscanf(fd, " %h", h[m][32*j+:32]);
      end
      per_re = (mode != 0) ? 1 : 4;
      for (int re = 0; re < res; re++) begin
        code = $fscanf(fd, " %s", word);
        for (int beat = 0; beat < per_re; beat++) begin
          beat_bits_t data = '0;
          for (int i = 0; i < 16; i++) code = $fscanf(fd, " %h", data[32*i+:32]);
          samples.push_back(data);
        end
      end

      // stage functions
      gram(h, 5'(k), s2, a);
      invert(a, s2, mode[0], 5'(k), 1'b0, b, value, dropped, inv_failed, layer_dropped);
      weights(b, h, mode[0], bank, exponent);
      $fwrite(stage_fd, "case %0d %0d %0d %08h %0d %0d %04h %0d\n", cases, mode, k, s2, shift, res,
              dropped, inv_failed);
      $fwrite(stage_fd, "h");
      for (int m = 0; m < 64; m++) begin
        for (int j = 0; j < 16; j++) $fwrite(stage_fd, " %08h", h[m][32*j+:32]);
      end
      $fwrite(stage_fd, "\na");
      for (int i = 0; i < 16; i++) begin
        for (int j = i; j < 16; j++) $fwrite(stage_fd, " %016h", a[i][j]);
      end
      $fwrite(stage_fd, "\nb");
      for (int i = 0; i < 16; i++) begin
        for (int j = 0; j < 16; j++) $fwrite(stage_fd, " %016h", b[i][j]);
      end
      $fwrite(stage_fd, "\nv");
      for (int i = 0; i < 16; i++) $fwrite(stage_fd, " %08h", value[i]);
      $fwrite(stage_fd, "\nw");
      for (int t = 0; t < 4; t++) begin
        for (int r = 0; r < 16; r++) begin
          for (int c = 0; c < 16; c++) $fwrite(stage_fd, " %08h", bank[t][r][c]);
        end
      end
      $fwrite(stage_fd, "\ne");
      for (int i = 0; i < 16; i++) $fwrite(stage_fd, " %0d", int'($signed(exponent[i])));
      $fwrite(stage_fd, "\n");

      // the same set through the block model
      desc = descriptor(next_seq, mode[0], k, res, s2, shift);
      send_set(model, desc, h);
      sat_total = 0;
      for (int re = 0; re < res; re++) begin
        beat_bits_t  in_beats  [4];
        beat_bits_t  out_beats [4];
        int unsigned saturated;
        for (int beat = 0; beat < 4; beat++) in_beats[beat] = '0;
        for (int beat = 0; beat < per_re; beat++) begin
          in_beats[beat] = samples[re*per_re+beat];
          model.sample_beat(in_beats[beat], re == res - 1 && beat == per_re - 1, next_seq);
        end
        apply_re(bank, exponent, mode[0], 5'(shift), in_beats, out_beats, saturated);
        sat_total += saturated;
        $fwrite(stage_fd, "r");
        for (int beat = 0; beat < per_re; beat++) begin
          for (int i = 0; i < 16; i++) $fwrite(stage_fd, " %08h", in_beats[beat][32*i+:32]);
        end
        $fwrite(stage_fd, " o");
        for (int beat = 0; beat < 5 - per_re; beat++) begin
          for (int i = 0; i < 16; i++) $fwrite(stage_fd, " %08h", out_beats[beat][32*i+:32]);
        end
        $fwrite(stage_fd, "\n");
        for (int beat = 0; beat < 5 - per_re; beat++) begin
          beat_bits_t data;
          bit         last;
          bit         due = model.next_out(data, last);
          check(
            due && data == out_beats[beat] && last == (re == res - 1 && beat == 4 - per_re),
            $sformatf(
            "case %0d RE %0d beat %0d: block model output differs from apply_re", cases, re, beat));
        end
      end
      check(take_info(model, header, values), $sformatf("case %0d: no info record", cases));
      check(
        header[60:48] == 13'(res) && header[143:128] == dropped &&
            header[127:96] == sat_total && header[72:64] ==
            {sat_total != 0, layer_dropped, inv_failed, 6'b0},
        $sformatf("case %0d: info header %h", cases, header[191:0]));
      for (int i = 0; i < 16; i++) begin
        check(values[32*i+:32] == value[i], $sformatf("case %0d: info value %0d", cases, i));
      end
      next_seq++;
      cases++;
    end
    $fclose(fd);
    check(cases > 0, "no case read");
    $display("random cases: %0d", cases);
  endtask

  // ===========================================================================
  // Exact cases
  // ===========================================================================

  // detection or precoding of one RE through the stage functions
  function automatic void chain(beat_bits_t h[64], int k, bit [31:0] s2, bit mode, int shift,
                                beat_bits_t in_beats[4], output beat_bits_t out_beats[4],
                                output int unsigned saturated, output bit [31:0] value[16],
                                output cf_t a[16][16], output bit [15:0] dropped,
                                output bit inv_failed, output bit [7:0] exponent[16]);
    cf_t b             [16][16];
    cq_t bank          [ 4][16] [16];
    bit  layer_dropped;
    gram(h, 5'(k), s2, a);
    invert(a, s2, mode, 5'(k), 1'b0, b, value, dropped, inv_failed, layer_dropped);
    weights(b, h, mode, bank, exponent);
    apply_re(bank, exponent, mode, 5'(shift), in_beats, out_beats, saturated);
  endfunction

  function automatic cq_t cq(int re, int im);
    return {16'(im), 16'(re)};
  endfunction

  // ties away from zero
  function automatic int rnd_div(longint num, longint den);
    longint mag = num < 0 ? -num : num;
    longint q = (2 * mag + den) / (2 * den);
    return int'(num < 0 ? -q : q);
  endfunction

  task automatic exact_identity(int k, bit [31:0] s2, bit [31:0] sinr, string name);
    beat_bits_t         h          [64];
    beat_bits_t         in_beats   [ 4];
    beat_bits_t         out_beats  [ 4];
    bit          [31:0] value      [16];
    bit          [ 7:0] exponent   [16];
    cf_t                a          [16] [16];
    bit          [15:0] dropped;
    bit                 inv_failed;
    int unsigned        saturated;

    // h = 2^14 on the diagonal
    for (int m = 0; m < 64; m++) h[m] = '0;
    for (int j = 0; j < 16; j++) h[j][32*j+:32] = cq(16384, 0);
    for (int b = 0; b < 4; b++) begin
      for (int i = 0; i < 16; i++) in_beats[b][32*i+:32] = cq(1000 * i - 7000 + b, 123 - 45 * i);
    end

    // detection, SHIFT -1 gives y back for every used layer
    chain(h, k, s2, 1'b0, -1, in_beats, out_beats, saturated, value, a, dropped, inv_failed,
          exponent);
    check(!inv_failed && dropped == 0 && saturated == 0, {name, " detection status"});
    for (int i = 0; i < 16; i++) begin
      cq_t expected = (i < k) ? in_beats[0][32*i+:32] : '0;
      check(out_beats[0][32*i+:32] == expected, $sformatf(
            "%s detection layer %0d: %h, expected %h", name, i, out_beats[0][32*i+:32], expected));
      check(value[i] == ((i < k) ? sinr : 32'h0), $sformatf("%s SINR %0d: %h", name, i, value[i]));
      if (i < k) check(exponent[i] == -8'sd13, $sformatf("%s exponent %0d", name, i));
    end

    // precoding, the unit weight is held as 0x7FFF
    in_beats[0] = '0;
    for (int i = 0; i < 16; i++) in_beats[0][32*i+:32] = cq(2001 * i - 15000, 999 - 77 * i);
    chain(h, k, s2, 1'b1, 0, in_beats, out_beats, saturated, value, a, dropped, inv_failed,
          exponent);
    check(!inv_failed && dropped == 0 && saturated == 0, {name, " precoding status"});
    for (int m = 0; m < 64; m++) begin
      cq_t expected = '0;
      if (m < k) begin
        expected = cq(
          rnd_div(
            32767 * q_re(in_beats[0][32*m+:32]), 32768
          ),
          rnd_div(
            32767 * q_im(in_beats[0][32*m+:32]), 32768)
        );
      end
      check(out_beats[m/16][32*(m%16)+:32] == expected, $sformatf(
            "%s precoding antenna %0d: %h, expected %h",
            name,
            m,
            out_beats[m/16][32*(m%16)+:32],
            expected
            ));
    end
    for (int i = 0; i < k; i++) begin
      check(value[i] == ((s2 == 0) ? 32'h4680_0000 : 32'h4700_0000), $sformatf(
            "%s precoding value %0d: %h", name, i, value[i]));
    end
  endtask

  task automatic exact_cases();
    beat_bits_t         h          [64];
    beat_bits_t         in_beats   [ 4];
    beat_bits_t         out_beats  [ 4];
    bit          [31:0] value      [16];
    bit          [ 7:0] exponent   [16];
    cf_t                a          [16] [16];
    bit          [15:0] dropped;
    bit                 inv_failed;
    int unsigned        saturated;
    longint             sum_re;
    longint             sum_im;

    // identity channel, S2 = 2^28: mu = 1/2, SINR 1
    exact_identity(16, 32'h4D80_0000, 32'h3F80_0000, "identity K=16");
    exact_identity(5, 32'h4D80_0000, 32'h3F80_0000, "identity K=5");

    // zero forcing: SINR +infinity
    exact_identity(16, 32'h0000_0000, 32'h7F80_0000, "identity S2=0");

    // K = 1, h = 2^12 at every antenna, S2 = 2^30
    for (int m = 0; m < 64; m++) h[m] = {{15{32'h0BAD_0BAD}}, cq(4096, 0)};
    for (int b = 0; b < 4; b++) begin
      for (int i = 0; i < 16; i++) in_beats[b][32*i+:32] = cq(300 * i - 2000 + 17 * b, 50 * b - i);
    end
    chain(h, 1, 32'h4E80_0000, 1'b0, 0, in_beats, out_beats, saturated, value, a, dropped,
          inv_failed, exponent);
    sum_re = 0;
    sum_im = 0;
    for (int m = 0; m < 64; m++) begin
      sum_re += q_re(in_beats[m/16][32*(m%16)+:32]);
      sum_im += q_im(in_beats[m/16][32*(m%16)+:32]);
    end
    check(a[0][0] == {32'h0, 32'h4F00_0000} && a[1][1] == {32'h0, FP_ONE} && a[0][1] == 0,
          $sformatf("K=1 Gram %h %h", a[0][0], a[1][1]));
    check(out_beats[0] == {480'b0, cq(rnd_div(sum_re, 8), rnd_div(sum_im, 8))}, $sformatf(
          "K=1 detection %h", out_beats[0][63:0]));
    check(value[0] == 32'h3F80_0000 && exponent[0] == -8'sd17 && saturated == 0, $sformatf(
          "K=1 SINR %h exponent %0d", value[0], int'($signed(exponent[0]))));
    in_beats[0] = {{15{32'h7FFF_8000}}, cq(-1235, 4004)};
    chain(h, 1, 32'h4E80_0000, 1'b1, 0, in_beats, out_beats, saturated, value, a, dropped,
          inv_failed, exponent);
    for (int m = 0; m < 64; m++) begin
      check(out_beats[m/16][32*(m%16)+:32] == cq(rnd_div(-1235, 8), rnd_div(4004, 8)), $sformatf(
            "K=1 precoding antenna %0d: %h", m, out_beats[m/16][32*(m%16)+:32]));
    end
    check(value[0] == 32'h4780_0000, $sformatf("K=1 precoding value %h", value[0]));

    // every coefficient 0x80008000: the Gram sums reach 2^37
    for (int m = 0; m < 64; m++) h[m] = {16{32'h8000_8000}};
    for (int b = 0; b < 4; b++) in_beats[b] = {16{32'h8000_8000}};
    chain(h, 16, 32'h5200_0000, 1'b0, 0, in_beats, out_beats, saturated, value, a, dropped,
          inv_failed, exponent);
    for (int i = 0; i < 16; i++) begin
      for (int j = i; j < 16; j++) begin
        check(a[i][j] == ((i == j) ? {32'h0, 32'h5280_0000} : {32'h0, 32'h5200_0000}), $sformatf(
              "0x80008000 Gram (%0d,%0d): %h", i, j, a[i][j]));
      end
    end
    check(!inv_failed, "0x80008000 K=16 inversion");
    chain(h, 1, 32'h5200_0000, 1'b0, 0, in_beats, out_beats, saturated, value, a, dropped,
          inv_failed, exponent);
    check(out_beats[0] == {480'b0, cq(32767, 0)} && saturated == 1 && value[0] == FP_ONE, $sformatf(
          "0x80008000 K=1 detection %h saturated %0d", out_beats[0][63:0], saturated));
    chain(h, 1, 32'h5200_0000, 1'b0, -1, in_beats, out_beats, saturated, value, a, dropped,
          inv_failed, exponent);
    check(out_beats[0] == {480'b0, cq(16384, 0)} && saturated == 0, $sformatf(
          "0x80008000 K=1 SHIFT -1 %h", out_beats[0][63:0]));
    check(exponent[0] == -8'sd21, "0x80008000 K=1 exponent");

    // zero channel: every pivot is S2, the weights are zero
    for (int m = 0; m < 64; m++) h[m] = '0;
    chain(h, 16, 32'h3F80_0000, 1'b0, 0, in_beats, out_beats, saturated, value, a, dropped,
          inv_failed, exponent);
    check(!inv_failed && dropped == 16'hFFFF && out_beats[0] == 0, $sformatf(
          "zero channel: failed %0b dropped %h", inv_failed, dropped));

    // zero channel and S2 = 0: first pivot fails
    chain(h, 4, 32'h0, 1'b1, 0, in_beats, out_beats, saturated, value, a, dropped, inv_failed,
          exponent);
    check(inv_failed && dropped == 0 && out_beats[0] == 0 && value[0] == 0, $sformatf(
          "singular: failed %0b dropped %h", inv_failed, dropped));
  endtask

  // ===========================================================================
  // Stream cases through the block model
  // ===========================================================================

  task automatic stream_cases();
    ils_mmse_model model = new();
    beat_bits_t    h             [64];
    beat_bits_t    header;
    beat_bits_t    values;
    beat_bits_t    sample;
    bit            last_seen;
    int            count;

    for (int m = 0; m < 64; m++) begin
      for (int j = 0; j < 16; j++)
      h[m][32*j+:32] =
        cq(((m * 37 + j * 11) % 200) * 50 - 5000, ((m * 13 + j * 29) % 200) * 40 - 4000);
    end
    sample = {16{cq(1000, -2000)}};

    // normal detection set of 2 REs
    send_set(model, descriptor(16'd10, 1'b0, 4, 2, 32'h4E80_0000, 0), h);
    for (int b = 0; b < 8; b++) model.sample_beat(sample, b == 7, 16'd10);
    count = count_out(model, last_seen);
    check(count == 2 && last_seen && take_info(model, header, values
          ) && header[60:48] == 2 && header[69:64] == 0, "normal set");

    // SAMPLE_EARLY inside an RE: one RE, no TLAST on the output
    send_set(model, descriptor(16'd11, 1'b0, 4, 3, 32'h4E80_0000, 0), h);
    for (int b = 0; b < 6; b++) model.sample_beat(sample, b == 5, 16'd11);
    count = count_out(model, last_seen);
    check(count == 1 && !last_seen && take_info(model, header, values
          ) && header[60:48] == 1 && header[64+ST_SAMPLE_EARLY], "sample early inside an RE");

    // SAMPLE_LONG: record after the TLAST that ends the drop
    send_set(model, descriptor(16'd12, 1'b1, 2, 2, 32'h4E80_0000, 0), h);
    model.sample_beat(sample, 1'b0, 16'd12);
    model.sample_beat(sample, 1'b0, 16'd12);
    model.sample_beat(sample, 1'b0, 16'd12);
    check(!take_info(model, header, values), "sample long: record before the drop ends");
    model.sample_beat(sample, 1'b1, 16'd12);
    count = count_out(model, last_seen);
    check(count == 8 && last_seen && take_info(model, header, values
          ) && header[60:48] == 2 && header[64+ST_SAMPLE_LONG], "sample long");

    // older packet dropped, then the set's own packet
    send_set(model, descriptor(16'd13, 1'b1, 2, 1, 32'h4E80_0000, 0), h);
    model.sample_beat(sample, 1'b0, 16'd12);
    model.sample_beat(sample, 1'b1, 16'd12);
    check(model.error_bits() [ST_SAMPLE_OLD] && !take_info(model, header, values), "sample old");
    model.sample_beat(sample, 1'b1, 16'd13);
    check(take_info(model, header, values) && header[69:64] == 0, "set after an old packet");

    // newer packet: set 14 missing, packet goes to set 15
    send_set(model, descriptor(16'd14, 1'b1, 2, 1, 32'h4E80_0000, 0), h);
    send_set(model, descriptor(16'd15, 1'b1, 2, 1, 32'h4E80_0000, 0), h);
    model.sample_beat(sample, 1'b1, 16'd15);
    check(take_info(model, header, values
          ) && header[15:0] == 14 && header[60:48] == 0 && header[64+ST_SAMPLE_MISSING],
          "sample missing");
    check(take_info(model, header, values) && header[15:0] == 15 && header[60:48] == 1,
          "set after a missing one");
    void'(count_out(model, last_seen));

    // CHAN_EARLY on the descriptor: zero channel, every layer dropped
    model.chan_beat(descriptor(16'd16, 1'b0, 3, 1, 32'h3F80_0000, 0), 1'b1);
    for (int b = 0; b < 4; b++) model.sample_beat(sample, b == 3, 16'd16);
    count = count_out(model, last_seen);
    check(
      count == 1 && take_info(model, header, values
      ) && header[64+ST_CHAN_EARLY] && header[143:128] == 16'h0007 && header[64+ST_LAYER_DROPPED],
      "chan early");

    // CHAN_LONG: the next descriptor is dropped with the extra beats
    model.chan_beat(descriptor(16'd17, 1'b1, 3, 1, 32'h4E80_0000, 0), 1'b0);
    for (int m = 0; m < 64; m++) model.chan_beat(h[m], 1'b0);
    model.chan_beat(descriptor(16'd99, 1'b1, 3, 1, 32'h4E80_0000, 0), 1'b0);
    model.chan_beat(h[0], 1'b1);
    send_set(model, descriptor(16'd18, 1'b1, 3, 1, 32'h4E80_0000, 0), h);
    model.sample_beat(sample, 1'b1, 16'd17);
    model.sample_beat(sample, 1'b1, 16'd18);
    check(take_info(model, header, values) && header[15:0] == 17 && header[64+ST_CHAN_LONG],
          "chan long");
    check(take_info(model, header, values) && header[15:0] == 18 && header[69:64] == 0,
          "set after chan long");
    void'(count_out(model, last_seen));

    // illegal descriptor: zero outputs, RES taken as 4,096
    send_set(model, descriptor(16'd19, 1'b1, 17, 0, 32'h4E80_0000, 0), h);
    model.sample_beat(sample, 1'b1, 16'd19);
    count = count_out(model, last_seen);
    check(take_info(model, header, values
          ) && header[64+ST_DESC_ILLEGAL] && header[64+ST_SAMPLE_EARLY] &&
            !header[64+ST_INV_FAILED] && values == 0 && header[36:32] == 17,
          "illegal descriptor");
    check(model.sets_done() == 10 && model.res_in() == 11 && model.res_out() == 11, $sformatf(
          "counters %0d %0d", model.sets_done(), model.res_in()));
    check((model.error_bits() & ~10'h100) == 10'h2BF, $sformatf("error bits %h", model.error_bits()
          ));
    model.clear_errors(10'h201);
    check((model.error_bits() & ~10'h100) == 10'h0BE, "error clear");
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    string cases_path;
    string stage_path;
    string set_path;
    passed   = 0;
    failed   = 0;
    next_seq = 16'hFFF0;
    if (!$value$plusargs("cases=%s", cases_path)) cases_path = "cases.txt";
    if (!$value$plusargs("stage=%s", stage_path)) stage_path = "stage.txt";
    if (!$value$plusargs("sets=%s", set_path)) set_path = "sets.txt";
    stage_fd = $fopen(stage_path, "w");
    set_fd   = $fopen(set_path, "w");
    exact_cases();
    stream_cases();
    run_cases(cases_path);
    $fclose(stage_fd);
    $fclose(set_fd);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
