// =============================================================================
// ils_issue_pkg.sv : Decoded bundle types of decode and issue
// =============================================================================

package ils_issue_pkg;

  import ils_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // landing offsets 0 to LAT_MAX cycles after issue
  localparam int unsigned LAND_W = LAT_MAX + 1;
  // a result is written DIST_STAGES cycles after its landing offset
  localparam int unsigned BUSY_W = LAT_MAX + DIST_STAGES;
  // one ring unit for the load-store register and one per loop level
  localparam int unsigned RING_UNITS = LOOP_LEVELS + 1;
  // up to three loop-end advances and one step post-increment
  localparam int unsigned STEPS_W = 3;
  localparam int unsigned LS_IMM_W = 15;
  localparam int unsigned SEM_CNT_W = 8;

  // bit k set while the newest landing is k or more cycles away
  typedef logic [LAT_MAX-1:0] land_t;

  // ===========================================================================
  // Scalar and control slot
  // ===========================================================================

  typedef enum logic [1:0] {
    SC_ALU   = 2'd0,
    SC_ADDI  = 2'd1,
    SC_MOVI  = 2'd2,
    SC_MOVHI = 2'd3
  } sc_func_e;

  typedef struct packed {
    logic               sreg_we;
    sc_func_e           func;
    alu_func_e          alu_func;
    logic [SREG_W-1:0]  rd;
    logic [SREG_W-1:0]  rs1;       // MOVHI reads rd here
    logic [SREG_W-1:0]  rs2;       // also SETA, LOFS and LOOP count register
    logic [SDATA_W-1:0] imm;       // extended and placed
  } sc_alu_dec_t;

  typedef struct packed {
    sc_alu_dec_t          alu;
    logic                 seta;
    logic [AREG_W-1:0]    seta_ar;
    afield_e              seta_field;
    logic                 lofs;
    logic                 from_sreg;
    logic [ADDR_W-1:0]    value;       // SETA and LOFS immediate
    logic                 swait;
    logic                 spost;
    logic [SEM_IDX_W-1:0] sem;
    logic [SEM_CNT_W-1:0] sem_count;
  } sc_dec_t;

  // ===========================================================================
  // Load-store slot
  // ===========================================================================

  typedef struct packed {
    logic                valid;
    ls_func_e            func;
    logic [VREG_W-1:0]   dst;
    logic [VREG_W-1:0]   src;
    logic                src_read;
    logic                mem;
    logic                splat;
    logic [AREG_W-1:0]   ar;
    logic                offset;    // address is ring(P + imm)
    logic                lofs_en;
    logic [LS_IMM_W-1:0] imm;
    logic [SREG_W-1:0]   rs_hi;
    logic [SREG_W-1:0]   rs_lo;
  } ls_dec_t;

  // ===========================================================================
  // Compute slots
  // ===========================================================================

  typedef struct packed {
    logic              a_read;      // operand a from a vector register
    logic              a_acc_read;  // operand a from an accumulator
    logic [VREG_W-1:0] a;
    logic              c_read;
    logic [VREG_W-1:0] c;
    logic              acc_read;
    logic [ACC_W-1:0]  acc;
  } operand_dec_t;

  typedef struct packed {
    dist_cop_t    ctrl;      // forwarding selects still zero
    operand_dec_t operand;
    logic         sel_sreg;  // BCAST lane from scalar c[3:0]
  } cop_dec_t;

  // ===========================================================================
  // Address generation
  // ===========================================================================

  typedef struct packed {
    logic [AREG_W-1:0]  ar;
    logic [STEPS_W-1:0] steps;    // step multiple added to the pointer
    logic               imm_add;  // load-store immediate added
    logic [AREG_N-1:0]  write;    // pointer written, one-hot
  } ring_dec_t;

  typedef struct packed {
    logic [ADDR_W-1:0] ptr;
    logic [ADDR_W-1:0] step;
    logic [ADDR_W-1:0] mbase;
    logic [ADDR_W-1:0] mlen;
  } areg_t;

  // ===========================================================================
  // Hazards
  // ===========================================================================

  typedef struct packed {
    logic [VREG_N-1:0]     vreg_read;
    logic [VREG_N-1:0]     vreg_write_ls;
    logic [VREG_N-1:0]     vreg_write_c0;
    logic [VREG_N-1:0]     vreg_write_c1;
    logic [1:0][ACC_N-1:0] acc_read;
    logic [1:0][ACC_N-1:0] acc_write;
    logic                  lofs_read;
    logic                  lofs_write;
    logic                  c1_result;
    logic [LAND_W-1:0]     c1_land;        // one-hot at the latency
    land_t                 c1_pending;     // thermometer one cycle after issue
    logic [BUSY_W-1:0]     busy_span;
  } hazard_dec_t;

  // ===========================================================================
  // Decoded bundle
  // ===========================================================================

  typedef struct packed {
    logic [PC_W-1:0]            pc;
    logic                       fetched;          // read from program memory
    fault_e                     fault;
    logic                       end_live;
    logic                       loop_count_wait;
    sc_dec_t                    sc;
    ls_dec_t                    ls;
    cop_dec_t [1:0]             cop;
    ring_dec_t [RING_UNITS-1:0] ring;
    ring_dec_t [RING_UNITS-1:0] ring_counted;     // without the loop-end advances
    hazard_dec_t                hazard;
    logic                       mem;
    logic [1:0]                 cops;
  } issue_bundle_t;

  // thermometer of a write with this latency in the cycle after its issue
  function automatic land_t land_pending(int unsigned latency);
    land_t pending;
    for (int unsigned offset = 0; offset < LAT_MAX; offset++) begin
      pending[offset] = offset < latency;
    end
    return pending;
  endfunction

  // cycles 1 to count after issue set
  function automatic logic [BUSY_W-1:0] busy_mask(int unsigned count);
    logic [BUSY_W-1:0] mask;
    for (int unsigned offset = 0; offset < BUSY_W; offset++) begin
      mask[offset] = offset < count;
    end
    return mask;
  endfunction

endpackage
