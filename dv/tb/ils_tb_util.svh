// =============================================================================
// ils_tb_util.svh : Testbench random source, log and memory map
// =============================================================================

// ---------------------------------------------------------------------------
// Random source
// ---------------------------------------------------------------------------

// SplitMix64, so that every stream is reproducible from the test seed alone
class ils_tb_rng;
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

  function int unsigned range(int unsigned low, int unsigned high);
    return low + below(high - low + 1);
  endfunction

  function bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction
endclass

// ---------------------------------------------------------------------------
// Log
// ---------------------------------------------------------------------------

class ils_tb_log;
  static int unsigned errors;
  static string       first_error;
  static int unsigned print_limit  = 25;

  static function void clear();
    errors      = 0;
    first_error = "";
  endfunction

  static function void error(string message);
    if (errors == 0) first_error = message;
    errors++;
    if (errors <= print_limit) $display("ERROR %0t: %s", $time, message);
    else if (errors == print_limit + 1) $display("ERROR: further errors not printed");
  endfunction

  static function void info(string message);
    $display("INFO  %0t: %s", $time, message);
  endfunction
endclass

// ---------------------------------------------------------------------------
// Data memory map
// ---------------------------------------------------------------------------

// byte address of lane word addr32 (32-bit units)
function automatic bit [31:0] dmem_byte_address(int unsigned lane, int unsigned addr32);
  int unsigned word;
  word = addr32 >> 1;
  return 32'(((word * TB_LANES + lane) * 8) + (addr32 & 1) * 4);
endfunction

function automatic int unsigned dmem_lane_of(bit [31:0] address);
  return int'((address >> 3) % TB_LANES);
endfunction

function automatic int unsigned dmem_addr32_of(bit [31:0] address);
  return int'(((address >> 3) / TB_LANES) * 2 + address[2]);
endfunction

// ---------------------------------------------------------------------------
// AXI4 beat addressing
// ---------------------------------------------------------------------------

localparam bit [1:0] AXI_BURST_FIXED = 2'd0;
localparam bit [1:0] AXI_BURST_INCR = 2'd1;
localparam bit [1:0] AXI_BURST_WRAP = 2'd2;

localparam bit [1:0] AXI_RESP_OKAY = 2'd0;
localparam bit [1:0] AXI_RESP_SLVERR = 2'd2;
localparam bit [1:0] AXI_RESP_DECERR = 2'd3;

function automatic bit [31:0] axi_beat_address(bit [31:0] address, bit [7:0] len, bit [2:0] size,
                                               bit [1:0] burst, int unsigned beat);
  bit [31:0] bytes;
  bit [31:0] aligned;
  bit [31:0] total;
  bit [31:0] lower;
  bit [31:0] result;
  bytes   = 32'd1 << size;
  aligned = (address / bytes) * bytes;
  case (burst)
    AXI_BURST_FIXED: result = address;
    AXI_BURST_WRAP: begin
      total  = bytes * (32'(len) + 1);
      lower  = (address / total) * total;
      result = aligned + bytes * beat;
      if (result >= lower + total) result -= total;
    end
    default:         result = (beat == 0) ? address : aligned + bytes * beat;
  endcase
  return result;
endfunction

// byte lanes that carry data in one beat
function automatic bit [TB_AXI_BYTES-1:0] axi_beat_lanes(
  bit [31:0] address, bit [7:0] len, bit [2:0] size, bit [1:0] burst, int unsigned beat);
  bit [            31:0] beat_address;
  bit [            31:0] bytes;
  bit [            31:0] aligned;
  bit [TB_AXI_BYTES-1:0] lanes;
  bytes        = 32'd1 << size;
  beat_address = axi_beat_address(address, len, size, burst, beat);
  aligned      = (beat_address / bytes) * bytes;
  lanes        = '0;
  for (bit [31:0] b = beat_address; b < aligned + bytes; b++) lanes[b%TB_AXI_BYTES] = 1'b1;
  return lanes;
endfunction
