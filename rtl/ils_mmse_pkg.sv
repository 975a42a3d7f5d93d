// =============================================================================
// ils_mmse_pkg.sv : MMSE detector and precoder types and constants
// =============================================================================

// Software-visible constants are listed whether or not the RTL reads them
/* verilator lint_off UNUSEDPARAM */
package ils_mmse_pkg;

  // ===========================================================================
  // Block sizes
  // ===========================================================================

  localparam int unsigned ANTENNAS = 64;
  localparam int unsigned LAYERS = 16;
  localparam int unsigned TILES = 4;
  localparam int unsigned TILE_SIZE = 16;
  localparam int unsigned BEAT_W = 512;
  localparam int unsigned SLOTS = 4;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned ROW_W = 6;
  localparam int unsigned UPPER = 136;
  localparam int unsigned UPPER_W = 8;
  localparam int unsigned RE_MAX = 4096;

  // ===========================================================================
  // Field widths
  // ===========================================================================

  localparam int unsigned SEQ_W = 16;
  localparam int unsigned TAG_W = 16;
  localparam int unsigned K_W = 5;
  localparam int unsigned RE_W = 13;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned EXP_W = 8;
  localparam int unsigned STATUS_W = 9;
  localparam int unsigned ERROR_W = 10;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned TIME_W = 32;

  // exact sums: Gram and detection apply sums are 38 bits plus sign
  localparam int unsigned GRAM_W = 39;
  localparam int unsigned APPLY_SUM_W = 39;
  localparam int unsigned QROW_W = 25;
  localparam int unsigned WSUM_W = 46;

  localparam int unsigned AXIL_ADDR_W = 12;
  localparam int unsigned AXIL_DATA_W = 32;

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam logic [15:0] MMSE_VERSION = 16'h0100;
  localparam logic [31:0] F32_ZERO = 32'h0000_0000;
  localparam logic [31:0] F32_NEG_ZERO = 32'h8000_0000;
  localparam logic [31:0] F32_ONE = 32'h3F80_0000;
  localparam logic [31:0] F32_NEG_ONE = 32'hBF80_0000;
  localparam logic [31:0] F32_WEAK = 32'h3B80_0000;

  localparam logic signed [EXP_W-1:0] EXP_MIN = -8'sd64;
  localparam logic signed [EXP_W-1:0] EXP_MAX = 8'sd63;
  localparam logic signed [EXP_W-1:0] EXP_PRECODE = -8'sd15;

  // ===========================================================================
  // Samples
  // ===========================================================================

  typedef struct packed {
    logic [15:0] im;
    logic [15:0] re;
  } cq15_t;

  typedef struct packed {
    logic [31:0] im;
    logic [31:0] re;
  } cf32_t;

  typedef cq15_t [TILE_SIZE-1:0] beat_t;
  typedef cf32_t [LAYERS-1:0] frow_t;

  // ===========================================================================
  // Apply operands
  // ===========================================================================

  // A complex product takes three real products when the weight carries
  // re + im and the sample re + im and im - re.
  localparam int unsigned OPERAND_SUM_W = 17;

  typedef struct packed {
    logic [OPERAND_SUM_W-1:0] re_plus_im;
    cq15_t                    value;
  } apply_weight_t;

  typedef struct packed {
    logic [OPERAND_SUM_W-1:0] re_plus_im;
    logic [OPERAND_SUM_W-1:0] im_minus_re;
    logic [15:0]              re;
  } apply_sample_t;

  typedef enum logic {
    MODE_DETECT  = 1'b0,
    MODE_PRECODE = 1'b1
  } mode_e;

  // ===========================================================================
  // Descriptor
  // ===========================================================================

  typedef struct packed {
    logic [SEQ_W-1:0]          seq;
    logic [TAG_W-1:0]          tag;
    mode_e                     mode;
    logic [K_W-1:0]            k;
    logic [RE_W-1:0]           re_count;
    logic [31:0]               s2;
    logic signed [SHIFT_W-1:0] shift;
  } desc_t;

  // descriptor beat bit positions
  localparam int unsigned DESC_SEQ_LSB = 0;
  localparam int unsigned DESC_TAG_LSB = 16;
  localparam int unsigned DESC_K_LSB = 32;
  localparam int unsigned DESC_MODE_BIT = 40;
  localparam int unsigned DESC_RE_LSB = 48;
  localparam int unsigned DESC_S2_LSB = 64;
  localparam int unsigned DESC_SHIFT_LSB = 96;

  // every bit that is not a descriptor field
  localparam logic [BEAT_W-1:0] DESC_RESERVED = ~{
    {(BEAT_W - 128) {1'b0}},
    32'h0000_001F,
    32'hFFFF_FFFF,
    32'h1FFF_011F,
    32'hFFFF_FFFF
  };

  // ===========================================================================
  // Set status
  // ===========================================================================

  typedef struct packed {
    logic saturated;
    logic layer_dropped;
    logic inv_failed;
    logic sample_missing;
    logic sample_long;
    logic sample_early;
    logic chan_long;
    logic chan_early;
    logic desc_illegal;
  } status_t;

  // ERROR register bits: the set status bits, then the older sample packet
  localparam int unsigned ERROR_SAMPLE_OLD = 9;

  // ===========================================================================
  // Set hand-overs
  // ===========================================================================

  // ingress to Gram to inversion
  typedef struct packed {
    desc_t             desc;
    status_t           status;
    logic [SLOT_W-1:0] slot;
    logic [TIME_W-1:0] chan_time;
  } set_t;

  // inversion to weight stage
  typedef struct packed {
    set_t                    set;
    logic [LAYERS-1:0]       dropped;
    logic [LAYERS-1:0][31:0] value;
  } inv_set_t;

  // weight stage to apply unit, with the bank
  typedef struct packed {
    inv_set_t                     inv;
    logic [LAYERS-1:0][EXP_W-1:0] exponent;
    logic [TIME_W-1:0]            latency;
  } weight_set_t;

  // ===========================================================================
  // Info record
  // ===========================================================================

  localparam int unsigned INFO_SEQ_LSB = 0;
  localparam int unsigned INFO_TAG_LSB = 16;
  localparam int unsigned INFO_K_LSB = 32;
  localparam int unsigned INFO_MODE_BIT = 40;
  localparam int unsigned INFO_RE_LSB = 48;
  localparam int unsigned INFO_STATUS_LSB = 64;
  localparam int unsigned INFO_SAT_LSB = 96;
  localparam int unsigned INFO_DROPPED_LSB = 128;
  localparam int unsigned INFO_LATENCY_LSB = 160;

  // ===========================================================================
  // Registers
  // ===========================================================================

  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_CONTROL = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERROR = 12'h00C;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] REG_CYCLES = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] REG_SETS = 12'h024;
  localparam logic [AXIL_ADDR_W-1:0] REG_RES_IN = 12'h028;
  localparam logic [AXIL_ADDR_W-1:0] REG_RES_OUT = 12'h02C;
  localparam logic [AXIL_ADDR_W-1:0] REG_APPLY_BUSY = 12'h030;
  localparam logic [AXIL_ADDR_W-1:0] REG_STALL_WEIGHT = 12'h034;
  localparam logic [AXIL_ADDR_W-1:0] REG_STALL_INPUT = 12'h038;
  localparam logic [AXIL_ADDR_W-1:0] REG_STALL_OUTPUT = 12'h03C;

  localparam logic [31:0] MMSE_ID = {MMSE_VERSION, 8'(LAYERS), 8'(ANTENNAS)};

  // AXI4 responses
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

endpackage
/* verilator lint_on UNUSEDPARAM */
