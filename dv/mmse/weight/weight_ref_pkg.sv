// =============================================================================
// weight_ref_pkg.sv : Reference weights of the MMSE weight stage
// =============================================================================

package weight_ref_pkg;

  localparam int ANTENNAS = 64;
  localparam int LAYERS = 16;
  localparam int TILES = 4;
  localparam int TILE_SIZE = 16;

  // Loop bounds are variables, so that the simulator keeps the loops rolled
  int loop_layers = LAYERS;
  int loop_parts = 2 * LAYERS;
  int loop_antennas = ANTENNAS;
  int loop_tiles = TILES;
  int loop_tile_size = TILE_SIZE;

  // ===========================================================================
  // Event counts
  // ===========================================================================

  int unsigned count_convert_tie;
  int unsigned count_weight_tie;
  int unsigned count_saturate_high;
  int unsigned count_saturate_low;
  int unsigned count_detect_round_to_limit;
  int unsigned count_precode_round_to_limit;
  int unsigned count_zero_row;
  int unsigned count_subnormal;
  int unsigned count_clamp_high;
  int unsigned count_clamp_low;

  // ===========================================================================
  // One set
  // ===========================================================================

  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */
  class weight_set;
    bit            precode;
    logic   [31:0] b           [  LAYERS] [2*LAYERS];
    logic   [15:0] h           [ANTENNAS] [2*LAYERS];
    int            row_exponent[  LAYERS];
    longint        q           [  LAYERS] [2*LAYERS];
    longint        w_re        [  LAYERS] [ANTENNAS];
    longint        w_im        [  LAYERS] [ANTENNAS];
    logic   [15:0] weight_re   [  LAYERS] [ANTENNAS];
    logic   [15:0] weight_im   [  LAYERS] [ANTENNAS];
    logic   [ 7:0] exponent    [  LAYERS];
  endclass
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on DECLFILENAME */

  // ===========================================================================
  // Integer helpers
  // ===========================================================================

  // v * 2^s rounded to the nearest integer, ties away from zero. A left
  // shift past 16 bits of a nonzero value comes back as 2^20, which
  // saturates all the same.
  function automatic longint round_scaled(longint v, int s, output bit tie);
    longint magnitude;
    longint whole;
    longint rest;
    longint result;
    tie       = 1'b0;
    magnitude = (v < 0) ? -v : v;
    if (magnitude == 0) begin
      return 0;
    end
    if (s >= 0) begin
      result = (s > 16) ? (64'sd1 <<< 20) : (magnitude <<< s);
    end else if (-s >= 62) begin
      result = 0;
    end else begin
      whole  = magnitude >>> (-s);
      rest   = magnitude - (whole <<< (-s));
      tie    = (2 * rest) == (64'sd1 <<< (-s));
      result = whole + (((2 * rest) >= (64'sd1 <<< (-s))) ? 1 : 0);
    end
    return (v < 0) ? -result : result;
  endfunction

  function automatic logic [15:0] saturate16(longint v);
    if (v > 32767) begin
      count_saturate_high++;
      return 16'h7FFF;
    end
    if (v < -32768) begin
      count_saturate_low++;
      return 16'h8000;
    end
    return 16'(v);
  endfunction

  function automatic int top_bit(longint v);
    int position;
    position = -1;
    for (int i = 0; i < 63; i++) begin
      if (v[i]) position = i;
    end
    return position;
  endfunction

  // ===========================================================================
  // Section 6.4 of the interface specification
  // ===========================================================================

  function automatic void compute(weight_set s);
    bit tie;

    // row conversion
    for (int k = 0; k < loop_layers; k++) begin
      int     e           [2*LAYERS];
      longint m           [2*LAYERS];
      bit     negative    [2*LAYERS];
      bit     any_nonzero;
      int     largest;
      any_nonzero = 1'b0;
      largest     = -100000;
      for (int c = 0; c < loop_parts; c++) begin
        logic [31:0] x;
        x           = s.b[k][c];
        negative[c] = x[31];
        if (x[30:23] == 0) begin
          m[c] = longint'(x[22:0]);
          e[c] = -126;
          if (x[22:0] != 0) count_subnormal++;
        end else begin
          m[c] = longint'(x[22:0]) + (64'sd1 <<< 23);
          e[c] = int'(x[30:23]) - 127;
        end
        if (m[c] != 0) begin
          any_nonzero = 1'b1;
          if (e[c] > largest) largest = e[c];
        end
      end
      if (!any_nonzero) begin
        count_zero_row++;
        s.row_exponent[k] = 0;
        for (int c = 0; c < loop_parts; c++) s.q[k][c] = 0;
      end else begin
        s.row_exponent[k] = largest;
        for (int c = 0; c < loop_parts; c++) begin
          longint magnitude;
          magnitude = round_scaled(m[c], e[c] - largest, tie);
          if (tie) count_convert_tie++;
          s.q[k][c] = negative[c] ? -magnitude : magnitude;
        end
      end
    end

    // exact products
    for (int k = 0; k < loop_layers; k++) begin
      for (int a = 0; a < loop_antennas; a++) begin
        longint re;
        longint im;
        re = 0;
        im = 0;
        for (int j = 0; j < loop_layers; j++) begin
          longint q_re;
          longint q_im;
          longint h_re;
          longint h_im;
          q_re = s.q[k][2*j];
          q_im = s.q[k][2*j+1];
          h_re = longint'($signed(s.h[a][2*j]));
          h_im = longint'($signed(s.h[a][2*j+1]));
          re += q_re * h_re + q_im * h_im;
          im += q_im * h_re - q_re * h_im;
        end
        s.w_re[k][a] = re;
        s.w_im[k][a] = im;
      end
    end

    // rounding
    for (int k = 0; k < loop_layers; k++) begin
      if (!s.precode) begin
        int peak;
        int exponent;
        peak = -1;
        for (int a = 0; a < loop_antennas; a++) begin
          longint re_abs;
          longint im_abs;
          re_abs = (s.w_re[k][a] < 0) ? -s.w_re[k][a] : s.w_re[k][a];
          im_abs = (s.w_im[k][a] < 0) ? -s.w_im[k][a] : s.w_im[k][a];
          if (top_bit(re_abs) > peak) peak = top_bit(re_abs);
          if (top_bit(im_abs) > peak) peak = top_bit(im_abs);
        end
        if (peak < 0) begin
          exponent = 0;
        end else begin
          exponent = peak + s.row_exponent[k] - 22;
        end
        if (exponent > 63) begin
          count_clamp_high++;
          exponent = 63;
        end
        if (exponent < -64) begin
          count_clamp_low++;
          exponent = -64;
        end
        s.exponent[k] = 8'(exponent);
        for (int a = 0; a < loop_antennas; a++) begin
          longint re;
          longint im;
          re = round_scaled(s.w_re[k][a], 14 - peak, tie);
          if (tie) count_weight_tie++;
          im = round_scaled(s.w_im[k][a], 14 - peak, tie);
          if (tie) count_weight_tie++;
          if (re == 32768 || im == 32768) count_detect_round_to_limit++;
          s.weight_re[k][a] = saturate16(re);
          s.weight_im[k][a] = saturate16(im);
        end
      end else begin
        s.exponent[k] = 8'hF1;
        for (int a = 0; a < loop_antennas; a++) begin
          longint re;
          longint im;
          re = round_scaled(s.w_re[k][a], s.row_exponent[k] - 8, tie);
          if (tie) count_weight_tie++;
          im = round_scaled(-s.w_im[k][a], s.row_exponent[k] - 8, tie);
          if (tie) count_weight_tie++;
          if (re == 65536 || re == -65536 || im == 65536 || im == -65536) begin
            count_precode_round_to_limit++;
          end
          s.weight_re[k][a] = saturate16(re);
          s.weight_im[k][a] = saturate16(im);
        end
      end
    end
  endfunction

endpackage
