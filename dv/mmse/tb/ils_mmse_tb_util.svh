// =============================================================================
// ils_mmse_tb_util.svh : Random source, log and number helpers
// =============================================================================

// ---------------------------------------------------------------------------
// Random source
// ---------------------------------------------------------------------------

// SplitMix64, so that every stream is reproducible from the test seed alone
class ils_mmse_tb_rng;
  bit [63:0] state;

  function new(bit [63:0] seed);
    state = seed ^ 64'h6A09_E667_F3BC_C909;
  endfunction

  function bit [63:0] next64();
    bit [63:0] z;
    state = state + 64'h9E37_79B9_7F4A_7C15;
    z     = state;
    z     = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z     = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function bit [31:0] next32();
    return next64() >> 32;
  endfunction

  // uniform in [0, bound)
  function int unsigned below(int unsigned bound);
    if (bound == 0) return 0;
    return int'(next64() % bound);
  endfunction

  function int range(int low, int high);
    int unsigned span;
    span = high - low + 1;
    return low + int'(below(span));
  endfunction

  function bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  // uniform in [0, 1)
  function real uniform();
    return real'(next64() >> 11) / 9007199254740992.0;
  endfunction

  // logarithmically uniform in [low, high]
  function real log_uniform(real low, real high);
    return low * $exp(uniform() * $ln(high / low));
  endfunction

  function bit [511:0] beat();
    bit [511:0] value;
    for (int unsigned word = 0; word < 8; word++) value[word*64+:64] = next64();
    return value;
  endfunction
endclass

// ---------------------------------------------------------------------------
// Log
// ---------------------------------------------------------------------------

// Data mismatches and other errors have separate print limits, so a run of
// wrong beats does not hide a register or protocol error.
class ils_mmse_tb_log;
  static int unsigned errors;
  static int unsigned data_errors;
  static string       first_error;
  static int unsigned print_limit      = 30;
  static int unsigned data_print_limit = 12;

  static function void clear();
    errors      = 0;
    data_errors = 0;
    first_error = "";
  endfunction

  static function void error(string message, bit data = 1'b0);
    int unsigned count;
    int unsigned limit;
    if (errors == 0) first_error = message;
    errors++;
    if (data) data_errors++;
    count = data ? data_errors : errors - data_errors;
    limit = data ? data_print_limit : print_limit;
    if (count <= limit) $display("ERROR %0t: %s", $time, message);
    else if (count == limit + 1)
      $display("ERROR: further %s errors not printed", pick(data, "data", "other"));
  endfunction

  static function void info(string message);
    $display("INFO  %0t: %s", $time, message);
  endfunction
endclass

// ---------------------------------------------------------------------------
// Numbers
// ---------------------------------------------------------------------------

// binary32 of a real, rounded to nearest even, subnormals and overflow kept
function automatic bit [31:0] f32_from_real(real value);
  bit [63:0] bits;
  bit        sign;
  int        exponent;
  bit [52:0] mantissa;
  int        shift;
  bit [63:0] kept;
  bit [63:0] rest;
  bit [63:0] half;
  bits     = $realtobits(value);
  sign     = bits[63];
  exponent = int'(bits[62:52]);
  if (exponent == 2047) return bits[51:0] != 0 ? 32'h7FC0_0000 : {sign, 8'hFF, 23'd0};
  if (exponent == 0) return {sign, 31'd0};
  mantissa = {1'b1, bits[51:0]};
  exponent = exponent - 1023 + 127;

  // drop 29 bits for a normal result, more below the normal range
  shift    = exponent >= 1 ? 29 : 29 + 1 - exponent;
  if (shift > 60) return {sign, 31'd0};
  kept = 64'(mantissa) >> shift;
  rest = 64'(mantissa) & ((64'd1 << shift) - 1);
  half = 64'd1 << (shift - 1);
  if (rest > half || (rest == half && kept[0])) kept++;
  if (exponent < 1) return {sign, 31'(kept)};

  // carry into the next binade
  if (kept[24]) begin
    kept >>= 1;
    exponent++;
  end
  if (exponent >= 255) return {sign, 8'hFF, 23'd0};
  return {sign, 8'(exponent), kept[22:0]};
endfunction

function automatic real real_from_f32(bit [31:0] bits);
  int  exponent;
  real magnitude;
  exponent = int'(bits[30:23]);
  if (exponent == 255) return bits[22:0] != 0 ? 0.0 / 0.0 : (bits[31] ? -1.0 : 1.0) / 0.0;
  if (exponent == 0) magnitude = real'(bits[22:0]) * (2.0 ** -149);
  else magnitude = real'({1'b1, bits[22:0]}) * (2.0 ** (exponent - 150));
  return bits[31] ? -magnitude : magnitude;
endfunction

function automatic bit [15:0] q15_round(real value);
  real rounded;
  rounded = value >= 0.0 ? $floor(value + 0.5) : -$floor(-value + 0.5);
  if (rounded > 32767.0) return 16'h7FFF;
  if (rounded < -32768.0) return 16'h8000;
  return 16'($rtoi(rounded));
endfunction

// The simulator pads the shorter literal of a ternary, so text choices go
// through this function.
function automatic string pick(bit condition, string when_true, string when_false);
  if (condition) return when_true;
  return when_false;
endfunction

function automatic real real_abs(real value);
  return value < 0.0 ? -value : value;
endfunction

function automatic real q15_value(bit [15:0] bits);
  return real'($signed(bits));
endfunction
