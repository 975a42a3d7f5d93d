// =============================================================================
// ils_mmse_inv_pkg.sv : Inversion unit banks and micro-ops
// =============================================================================

package ils_mmse_inv_pkg;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned LANES = 8;
  localparam int unsigned LANE_W = 3;
  localparam int unsigned STEP_W = 10;
  localparam int unsigned ORDER = 16;
  localparam int unsigned BANK_READS = 2;
  localparam int unsigned BANK_DEPTH = 64;
  localparam int unsigned BANK_W = 6;
  localparam int unsigned HALF_W = 5;
  localparam int unsigned R_W = 4;
  localparam int unsigned SEL_W = 6;
  localparam int unsigned DST_KIND_W = 3;

  // ===========================================================================
  // Bank words
  // ===========================================================================

  // Entry bank: C in words 0 to 16 of the half that bit 5 selects, and the
  // per-layer entries of layers p and 15 - p from word 17 of each half
  localparam logic [HALF_W-1:0] CB_SCALAR = 5'd17;

  // per-layer entries, by their word less CB_SCALAR
  localparam int unsigned SCALAR_MU = 1;
  localparam int unsigned SCALAR_VD = 3;
  localparam int unsigned SCALAR_SD = 4;
  localparam int unsigned SCALAR_NK = 12;
  localparam int unsigned SCALAR_TH = 13;
  localparam int unsigned SCALAR_SP = 14;

  // ===========================================================================
  // Operand selects
  // ===========================================================================

  // L and X banks from 0, M and N banks from 16, two ports per bank, and +0
  // in both parts from 40 up
  localparam logic [SEL_W-1:0] SEL_MN = 6'd16;
  localparam logic [SEL_W-1:0] SEL_CB = 6'd32;
  localparam logic [SEL_W-1:0] SEL_R = 6'd34;
  localparam logic [SEL_W-1:0] SEL_SCALE_LOW = 6'd36;
  localparam logic [SEL_W-1:0] SEL_SCALE_HIGH = 6'd37;
  localparam logic [SEL_W-1:0] SEL_NZERO = 6'd41;
  localparam logic [SEL_W-1:0] SEL_ONE = 6'd42;
  localparam logic [SEL_W-1:0] SEL_NEG_ONE = 6'd43;
  localparam logic [SEL_W-1:0] SEL_S2 = 6'd44;
  localparam logic [SEL_W-1:0] SEL_NEG_S2 = 6'd45;
  localparam logic [SEL_W-1:0] SEL_WEAK = 6'd46;

  typedef enum logic [DST_KIND_W-1:0] {
    DST_NONE = 3'd0,
    DST_CB   = 3'd1,
    DST_LX   = 3'd2,
    DST_MN   = 3'd3,
    DST_B    = 3'd4
  } dst_e;

  // ===========================================================================
  // Micro-ops
  // ===========================================================================

  typedef enum logic {
    OP_CMAC = 1'b0,
    OP_FMA  = 1'b1
  } lane_op_e;

  typedef struct packed {
    logic [SEL_W-1:0] a;
    logic [SEL_W-1:0] c;
    logic [SEL_W-1:0] acc;
  } lane_sel_t;

  // CMAC is acc + a c, FMA scales both parts of a by c.re and adds acc. A norm
  // step takes c from the a read.
  typedef struct packed {
    lane_op_e          op;
    logic              a_neg;
    logic              a_conj;
    logic              c_conj;
    logic              c_from_a;
    logic              acc_neg;
    logic              acc_forward;
    dst_e              dst;
    logic [BANK_W-1:0] dst_word;
    logic [LANE_W-1:0] dst_column;
    logic              diag;
    logic              check;
  } lane_ctl_t;

  typedef struct packed {
    logic      valid;
    lane_sel_t sel;
    lane_ctl_t ctl;
  } lane_uop_t;

  typedef struct packed {
    logic              rsqrt;
    logic              pivot;
    logic [LANE_W-1:0] src_lane;
    logic              src_port;
    logic              dst_r;
    logic [LANE_W-1:0] dst_lane;
    logic [BANK_W-1:0] dst_word;
  } sfu_op_t;

  typedef struct packed {
    logic    valid;
    sfu_op_t op;
  } sfu_uop_t;

  // bank words read in a step, and the ports that read
  typedef struct packed {
    logic [BANK_READS-1:0]                        r_re;
    logic [LANES-1:0][BANK_READS-1:0]             mn_re;
    logic [LANES-1:0][BANK_READS-1:0]             lx_re;
    logic [LANES-1:0][BANK_READS-1:0]             cb_re;
    logic [BANK_READS-1:0][R_W-1:0]               r_word;
    logic [LANES-1:0][BANK_READS-1:0][HALF_W-1:0] mn_word;
    logic [LANES-1:0][BANK_READS-1:0][HALF_W-1:0] lx_word;
    logic [LANES-1:0][BANK_READS-1:0][BANK_W-1:0] cb_word;
  } bank_read_t;

  typedef struct packed {
    logic                  last;
    sfu_uop_t              sfu;
    bank_read_t            read;
    lane_uop_t [LANES-1:0] lane;
  } step_t;

  // destination carried down the lane
  typedef struct packed {
    dst_e              dst;
    logic [BANK_W-1:0] word;
    logic [LANE_W-1:0] column;
    logic              diag;
    logic              check;
  } lane_tag_t;

  localparam int unsigned TAG_BITS = $bits(lane_tag_t);

endpackage
