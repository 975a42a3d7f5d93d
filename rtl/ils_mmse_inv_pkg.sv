// =============================================================================
// ils_mmse_inv_pkg.sv : Inversion unit entries and micro-ops
// =============================================================================

package ils_mmse_inv_pkg;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned LANES = 8;
  localparam int unsigned ADDR_W = 10;
  localparam int unsigned STEP_W = 10;
  localparam int unsigned ORDER = 16;
  localparam int unsigned UPPER_ENTRIES = 136;
  localparam int unsigned B_ENTRIES = 256;

  // ===========================================================================
  // Entry map
  // ===========================================================================

  // complex entries C, L, M, N and X, then r
  localparam int unsigned BASE_C = 0;
  localparam int unsigned BASE_L = 136;
  localparam int unsigned BASE_M = 256;
  localparam int unsigned BASE_N = 376;
  localparam int unsigned BASE_X = 496;
  localparam int unsigned BASE_R = 632;
  localparam int unsigned COMPLEX_ENTRIES = 648;

  // real per-layer entries, 16 each
  localparam int unsigned BASE_SCALAR = 648;
  localparam int unsigned SCALAR_ENTRIES = 240;
  localparam int unsigned STORED_ENTRIES = COMPLEX_ENTRIES + SCALAR_ENTRIES;

  localparam int unsigned SCALAR_MU = BASE_SCALAR + 1 * ORDER;
  localparam int unsigned SCALAR_VD = BASE_SCALAR + 3 * ORDER;
  localparam int unsigned SCALAR_SD = BASE_SCALAR + 4 * ORDER;
  localparam int unsigned SCALAR_NK = BASE_SCALAR + 12 * ORDER;
  localparam int unsigned SCALAR_TH = BASE_SCALAR + 13 * ORDER;
  localparam int unsigned SCALAR_SP = BASE_SCALAR + 14 * ORDER;

  // read-only operands, +0 in both parts at 888
  localparam logic [ADDR_W-1:0] CONST_NZERO = 10'd889;
  localparam logic [ADDR_W-1:0] CONST_ONE = 10'd890;
  localparam logic [ADDR_W-1:0] CONST_NEG_ONE = 10'd891;
  localparam logic [ADDR_W-1:0] CONST_S2 = 10'd892;
  localparam logic [ADDR_W-1:0] CONST_NEG_S2 = 10'd893;
  localparam logic [ADDR_W-1:0] CONST_WEAK = 10'd894;
  localparam int unsigned BASE_SCALE = 896;

  // ===========================================================================
  // Micro-ops
  // ===========================================================================

  typedef enum logic {
    OP_CMAC = 1'b0,
    OP_FMA  = 1'b1
  } lane_op_e;

  // CMAC is acc + a c, FMA scales both parts of a by c.re and adds acc. A norm
  // step takes c from the a read.
  typedef struct packed {
    logic              valid;
    lane_op_e          op;
    logic [ADDR_W-1:0] a_addr;
    logic              a_neg;
    logic              a_conj;
    logic [ADDR_W-1:0] c_addr;
    logic              c_conj;
    logic              c_from_a;
    logic [ADDR_W-1:0] acc_addr;
    logic              acc_neg;
    logic              acc_forward;
    logic              dst_b;
    logic [ADDR_W-1:0] dst_addr;
    logic              diag;
    logic              check;
  } lane_uop_t;

  typedef struct packed {
    logic              valid;
    logic              rsqrt;
    logic              pivot;
    logic [ADDR_W-1:0] src_addr;
    logic [ADDR_W-1:0] dst_addr;
  } sfu_uop_t;

  // entries the c and special-function ports can reach
  typedef enum logic {
    READ_COLUMN = 1'b0,
    READ_PIVOT  = 1'b1
  } read_e;

  typedef struct packed {
    logic                  last;
    sfu_uop_t              sfu;
    lane_uop_t [LANES-1:0] lane;
  } step_t;

endpackage
