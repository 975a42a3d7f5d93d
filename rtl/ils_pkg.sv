// =============================================================================
// ils_pkg.sv : Ilsan-VDSP shared types, parameters and encodings
// =============================================================================

// Some constants serve only the testbenches and the register header.
/* verilator lint_off UNUSEDPARAM */
package ils_pkg;

  // ===========================================================================
  // Geometry
  // ===========================================================================

  localparam int unsigned BUNDLE_W = 128;
  localparam int unsigned SLOT_W = 32;
  localparam int unsigned PMEM_DEPTH = 2048;
  localparam int unsigned PC_W = 11;
  localparam int unsigned PMEM_BANKS = 8;
  localparam int unsigned PMEM_BANK_W = 3;
  localparam int unsigned PMEM_ROWS = 256;
  localparam int unsigned PMEM_ROW_W = 8;

  localparam int unsigned VREG_N = 32;
  localparam int unsigned VREG_W = 5;
  localparam int unsigned VDATA_W = 64;
  localparam int unsigned HALF_W = 32;
  localparam int unsigned ACC_N = 4;
  localparam int unsigned ACC_W = 2;
  localparam int unsigned SREG_N = 16;
  localparam int unsigned SREG_W = 4;
  localparam int unsigned SDATA_W = 32;
  localparam int unsigned AREG_N = 8;
  localparam int unsigned AREG_W = 3;
  localparam int unsigned ADDR_W = 16;
  localparam int unsigned LOOP_LEVELS = 3;
  localparam int unsigned LOOP_COUNT_W = 16;
  localparam int unsigned SEM_N = 4;
  localparam int unsigned SEM_IDX_W = 2;
  localparam int unsigned SEM_COUNT_W = 16;
  localparam int unsigned SUB_BANKS = 4;
  localparam int unsigned SUB_BANK_W = 2;
  localparam int unsigned LANE_IDX_W = 4;
  localparam int unsigned COUNTER_W = 64;

  // Host ports
  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXIL_ADDR_W = 12;
  localparam int unsigned AXIL_DATA_W = 32;

  localparam logic [AXI_ADDR_W-1:0] PMEM_BASE = 32'h0002_0000;
  localparam logic [AXI_ADDR_W-1:0] PMEM_LIMIT = 32'h0002_8000;

  // ===========================================================================
  // Latencies (issue to first dependent issue)
  // ===========================================================================
  // A result of latency L from a bundle issued in cycle t sits in its result
  // register during cycle t + L + DIST_STAGES and is written to the register
  // file at the end of that cycle.

  localparam int unsigned DIST_STAGES = 2;
  localparam int unsigned LAT_LS = 4;
  localparam int unsigned LAT_CMAC = 8;
  localparam int unsigned LAT_SFU = 10;
  localparam int unsigned LAT_PERM_XCHG = 4;
  localparam int unsigned LAT_PERM_RED = 14;
  localparam int unsigned LAT_MAX = 14;

  // Cycles from issue until a store of the bundle is in its sub-bank
  localparam int unsigned SEM_POST_DELAY = 5;

  // Starvation threshold of a waiting AXI4 beat
  localparam int unsigned ARB_WITHHOLD_WAIT = 8;

  // ===========================================================================
  // Scalar and control slot (bundle bits [31:0])
  // ===========================================================================

  typedef enum logic [4:0] {
    S_NOP   = 5'h00,
    S_ALU   = 5'h01,
    S_ADDI  = 5'h02,
    S_MOVI  = 5'h03,
    S_MOVHI = 5'h04,
    S_SETA  = 5'h05,
    S_LOOP  = 5'h06,
    S_SWAIT = 5'h07,
    S_SPOST = 5'h08,
    S_END   = 5'h09,
    S_LOFS  = 5'h0A
  } sop_e;

  typedef enum logic [3:0] {
    ALU_ADD  = 4'h0,
    ALU_SUB  = 4'h1,
    ALU_AND  = 4'h2,
    ALU_OR   = 4'h3,
    ALU_XOR  = 4'h4,
    ALU_SLL  = 4'h5,
    ALU_SRL  = 4'h6,
    ALU_SRA  = 4'h7,
    ALU_SLT  = 4'h8,
    ALU_SLTU = 4'h9,
    ALU_MIN  = 4'hA,
    ALU_MAX  = 4'hB
  } alu_func_e;

  typedef enum logic [1:0] {
    AFIELD_PTR   = 2'd0,
    AFIELD_STEP  = 2'd1,
    AFIELD_MBASE = 2'd2,
    AFIELD_MLEN  = 2'd3
  } afield_e;

  // S_ALU
  typedef struct packed {
    sop_e              op;    // [31:27]
    logic [SREG_W-1:0] rd;    // [26:23]
    logic [SREG_W-1:0] rs1;   // [22:19]
    logic [SREG_W-1:0] rs2;   // [18:15]
    logic [10:0]       zero;  // [14:4]
    alu_func_e         func;  // [3:0]
  } s_alu_t;

  // S_ADDI
  typedef struct packed {
    sop_e              op;
    logic [SREG_W-1:0] rd;
    logic [SREG_W-1:0] rs1;
    logic [3:0]        zero;  // [18:15]
    logic [14:0]       imm;   // signed
  } s_addi_t;

  // S_MOVI and S_MOVHI
  typedef struct packed {
    sop_e              op;
    logic [SREG_W-1:0] rd;
    logic [6:0]        zero;  // [22:16]
    logic [15:0]       imm;
  } s_movi_t;

  // S_SETA and S_LOFS (S_LOFS has ar and field zero)
  typedef struct packed {
    sop_e              op;
    logic [AREG_W-1:0] ar;         // [26:24]
    afield_e           field;      // [23:22]
    logic              from_sreg;  // [21]
    logic              zero;       // [20]
    logic [SREG_W-1:0] rs;         // [19:16]
    logic [15:0]       imm;        // [15:0], zero when from_sreg
  } s_seta_t;

  // S_LOOP
  typedef struct packed {
    sop_e              op;
    logic [PC_W-1:0]   end_pc;      // [26:16]
    logic              count_sreg;  // [15]
    logic [9:0]        count;       // [14:5], or {6'b0, rs} when count_sreg
    logic              ar_en;       // [4]
    logic [AREG_W-1:0] ar;          // [3:1]
    logic              zero;        // [0]
  } s_loop_t;

  // S_SWAIT and S_SPOST
  typedef struct packed {
    sop_e                 op;
    logic [SEM_IDX_W-1:0] sem;    // [26:25]
    logic [16:0]          zero;   // [24:8]
    logic [7:0]           count;  // [7:0]
  } s_sem_t;

  // ===========================================================================
  // Load-store slot (bundle bits [63:32])
  // ===========================================================================

  typedef enum logic [4:0] {
    L_NOP   = 5'h00,
    L_LD64  = 5'h01,
    L_LD32  = 5'h02,
    L_ST64  = 5'h03,
    L_ST32  = 5'h04,
    L_VMOV  = 5'h05,
    L_SPLAT = 5'h06,
    L_LOFSV = 5'h07
  } lop_e;

  typedef enum logic [1:0] {
    AMODE_OFFSET   = 2'd0,
    AMODE_POSTIMM  = 2'd1,
    AMODE_POSTSTEP = 2'd2
  } amode_e;

  // L_LD64, L_LD32, L_ST64, L_ST32
  typedef struct packed {
    lop_e              op;       // [31:27]
    logic [VREG_W-1:0] vreg;     // [26:22] destination or store source
    logic [AREG_W-1:0] ar;       // [21:19]
    amode_e            mode;     // [18:17]
    logic              lofs_en;  // [16]
    logic              zero;     // [15]
    logic [14:0]       imm;      // [14:0] signed
  } l_mem_t;

  // L_VMOV, L_LOFSV, L_SPLAT
  typedef struct packed {
    lop_e              op;     // [31:27]
    logic [VREG_W-1:0] vd;     // [26:22], zero for L_LOFSV
    logic [13:0]       zero;   // [21:8]
    logic [SREG_W-1:0] rs_hi;  // [7:4] L_SPLAT upper element
    logic [SREG_W-1:0] rs_lo;  // [3:0] L_SPLAT lower element
  } l_splat_t;

  typedef struct packed {
    lop_e              op;    // [31:27]
    logic [VREG_W-1:0] vd;    // [26:22]
    logic [16:0]       zero;  // [21:5]
    logic [VREG_W-1:0] vs;    // [4:0]
  } l_move_t;

  // ===========================================================================
  // Compute slots (bundle bits [95:64] and [127:96])
  // ===========================================================================

  typedef enum logic [4:0] {
    C_NOP   = 5'h00,
    C_MUL   = 5'h01,
    C_MAC   = 5'h02,
    C_ADD   = 5'h03,
    C_SUB   = 5'h04,
    C_MOV   = 5'h05,
    C_RCP   = 5'h08,
    C_RSQ   = 5'h09,
    C_Q2F32 = 5'h0A,
    C_Q2F16 = 5'h0B,
    C_F2Q   = 5'h0C,
    C_BCAST = 5'h10,
    C_BFLY  = 5'h11,
    C_RED   = 5'h12
  } cop_e;

  typedef struct packed {
    cop_e              op;       // [31:27]
    logic              fmt;      // [26] 0 binary32, 1 packed binary16
    logic              dst_acc;  // [25]
    logic [VREG_W-1:0] dst;      // [24:20]
    logic              a_acc;    // [19]
    logic [VREG_W-1:0] a;        // [18:14]
    logic [VREG_W-1:0] c;        // [13:9]
    logic              acc_en;   // [8]
    logic [ACC_W-1:0]  acc;      // [7:6]
    logic              conj_a;   // [5]
    logic              conj_c;   // [4]
    logic              neg;      // [3]
    logic [2:0]        sub;      // [2:0]
  } c_slot_t;

  // ===========================================================================
  // Bundle
  // ===========================================================================

  typedef struct packed {
    logic [SLOT_W-1:0] c1;  // [127:96]
    logic [SLOT_W-1:0] c0;  // [95:64]
    logic [SLOT_W-1:0] ls;  // [63:32]
    logic [SLOT_W-1:0] sc;  // [31:0]
  } bundle_t;

  // ===========================================================================
  // Flags, faults and run state
  // ===========================================================================

  typedef struct packed {
    logic nv;  // invalid
    logic dz;  // divide by zero
    logic of;  // overflow
    logic uf;  // underflow
    logic nx;  // inexact
  } flags_t;

  localparam int unsigned FLAG_W = $bits(flags_t);

  typedef enum logic [2:0] {
    FAULT_NONE       = 3'd0,
    FAULT_ILLEGAL    = 3'd1,
    FAULT_LOOP_DEPTH = 3'd2,
    FAULT_LOOP_NEST  = 3'd3,
    FAULT_FETCH_END  = 3'd4
  } fault_e;

  typedef enum logic [2:0] {
    RUN_IDLE    = 3'd0,
    RUN_RUNNING = 3'd1,
    RUN_HALTED  = 3'd2,
    RUN_DONE    = 3'd3,
    RUN_FAULTED = 3'd4
  } run_state_e;

  typedef enum logic [2:0] {
    STALL_NONE      = 3'd0,
    STALL_EMPTY     = 3'd1,
    STALL_OPERAND   = 3'd2,
    STALL_ORDER     = 3'd3,
    STALL_MEMORY    = 3'd4,
    STALL_SEMAPHORE = 3'd5
  } stall_e;

  // ===========================================================================
  // Fetch to decode
  // ===========================================================================

  // Loop-end pointer advance applied when the bundle issues
  typedef struct packed {
    logic              valid;
    logic [AREG_W-1:0] ar;
  } advance_t;

  typedef struct packed {
    logic [PC_W-1:0]            pc;
    bundle_t                    bundle;
    advance_t [LOOP_LEVELS-1:0] advance;          // index 0 innermost evaluated
    logic                       end_live;         // S_END here stops issue
    logic                       loop_count_wait;  // register-count S_LOOP
    fault_e                     fault;            // detected ahead of issue
  } fetch_entry_t;

  // Register-count loop setup answered by issue
  typedef struct packed {
    logic                    valid;
    logic [LOOP_COUNT_W-1:0] count;
    logic                    zero;   // count is zero
  } loop_count_t;

  // ===========================================================================
  // Issue to lanes (distribution bus)
  // ===========================================================================

  typedef enum logic [1:0] {
    FWD_RF = 2'd0,  // register file or accumulator file
    FWD_LS = 2'd1,  // load-store result register
    FWD_C0 = 2'd2,  // compute slot 0 result register
    FWD_C1 = 2'd3   // compute slot 1 result register
  } fwd_e;

  typedef enum logic [2:0] {
    LS_LD64  = 3'd0,
    LS_LD32  = 3'd1,
    LS_ST64  = 3'd2,
    LS_ST32  = 3'd3,
    LS_VMOV  = 3'd4,
    LS_SPLAT = 3'd5,
    LS_LOFSV = 3'd6
  } ls_func_e;

  typedef struct packed {
    logic               valid;
    ls_func_e           func;
    logic [VREG_W-1:0]  dst;       // loads, VMOV, SPLAT
    logic [VREG_W-1:0]  src;       // store data, VMOV and LOFSV source
    fwd_e               src_fwd;
    logic [ADDR_W-1:0]  addr;      // before lane offset, 32-bit units
    logic               lofs_en;
    logic               lofs_fwd;  // lane offset from the load-store result
    logic [VDATA_W-1:0] splat;
  } dist_ls_t;

  // Lane-offset setup from the scalar slot (offset = lane index * value)
  typedef struct packed {
    logic              valid;
    logic [ADDR_W-1:0] value;
  } dist_lofs_t;

  typedef enum logic [3:0] {
    CF_MUL   = 4'd0,
    CF_MAC   = 4'd1,
    CF_ADD   = 4'd2,
    CF_SUB   = 4'd3,
    CF_MOV   = 4'd4,
    CF_RCP   = 4'd5,
    CF_RSQ   = 4'd6,
    CF_Q2F32 = 4'd7,
    CF_Q2F16 = 4'd8,
    CF_F2Q   = 4'd9,
    CF_BCAST = 4'd10,
    CF_BFLY  = 4'd11,
    CF_RED   = 4'd12
  } cfunc_e;

  typedef struct packed {
    logic                  valid;
    cfunc_e                func;
    logic                  fmt;
    logic                  dst_acc;
    logic [VREG_W-1:0]     dst;
    logic                  a_acc;
    logic [VREG_W-1:0]     a;
    fwd_e                  a_fwd;    // FWD_RF, or the slot's own path for a_acc
    logic [VREG_W-1:0]     c;
    fwd_e                  c_fwd;
    logic                  acc_en;
    logic [ACC_W-1:0]      acc;
    logic                  acc_fwd;  // accumulator input from the slot's result
    logic                  conj_a;
    logic                  conj_c;
    logic                  neg;
    logic [LANE_IDX_W-1:0] sel;      // broadcast lane, butterfly k, element
  } dist_cop_t;

  typedef struct packed {
    dist_ls_t        ls;
    dist_lofs_t      lofs;
    dist_cop_t [1:0] cop;
  } dist_t;

  // ===========================================================================
  // Unit controls inside the lane
  // ===========================================================================

  typedef enum logic [2:0] {
    CMAC_MUL = 3'd0,
    CMAC_MAC = 3'd1,
    CMAC_ADD = 3'd2,
    CMAC_SUB = 3'd3,
    CMAC_MOV = 3'd4
  } cmac_func_e;

  typedef struct packed {
    cmac_func_e func;
    logic       fmt;
    logic       conj_a;
    logic       conj_c;
    logic       neg;
  } cmac_ctrl_t;

  typedef enum logic [2:0] {
    SFU_RCP   = 3'd0,
    SFU_RSQ   = 3'd1,
    SFU_Q2F32 = 3'd2,
    SFU_Q2F16 = 3'd3,
    SFU_F2Q   = 3'd4
  } sfu_func_e;

  typedef struct packed {
    sfu_func_e func;
    logic      fmt;
    logic      elem;  // Q15 element for SFU_Q2F32
  } sfu_ctrl_t;

  typedef enum logic [1:0] {
    PERM_BCAST = 2'd0,
    PERM_BFLY  = 2'd1,
    PERM_RED   = 2'd2
  } perm_func_e;

  typedef struct packed {
    logic                  valid;
    perm_func_e            func;
    logic                  fmt;
    logic [LANE_IDX_W-1:0] sel;    // broadcast lane or butterfly k
  } perm_ctrl_t;

  // ===========================================================================
  // Issue to host interface
  // ===========================================================================

  typedef struct packed {
    logic                 valid;
    logic [SEM_IDX_W-1:0] sem;
    logic [7:0]           count;
  } sem_update_t;

  // ===========================================================================
  // Reset
  // ===========================================================================

  // one synchronized reset copy per unit instance inside a lane
  typedef struct packed {
    logic       lsu;
    logic       dmem;
    logic       sfu;
    logic [1:0] cmac;
  } lane_rst_t;

  // ===========================================================================
  // Floating-point constants
  // ===========================================================================

  localparam logic [31:0] F32_QNAN = 32'h7FC0_0000;
  localparam logic [15:0] F16_QNAN = 16'h7E00;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic int unsigned cfunc_latency(cfunc_e func);
    case (func)
      CF_RCP, CF_RSQ, CF_Q2F32, CF_Q2F16, CF_F2Q: return LAT_SFU;
      CF_BCAST, CF_BFLY:                          return LAT_PERM_XCHG;
      CF_RED:                                     return LAT_PERM_RED;
      default:                                    return LAT_CMAC;
    endcase
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
