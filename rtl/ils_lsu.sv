// =============================================================================
// ils_lsu.sv : Lane load-store datapath and lane offset
// =============================================================================

module ils_lsu
  import ils_pkg::*;
#(
  parameter  int unsigned DMEM_WORDS = 1024,
  localparam int unsigned ROW_W      = $clog2(DMEM_WORDS / SUB_BANKS)
) (
  input logic                  clk,
  input logic                  rst_n,
  input logic [LANE_IDX_W-1:0] lane_index,
  input logic                  lane_lsu_clear,

  // operand read stage (the lane reads the source register itself)
  /* verilator lint_off UNUSEDSIGNAL */
  input dist_ls_t                 lane_lsu_op_r,
  /* verilator lint_on UNUSEDSIGNAL */
  input dist_lofs_t               lane_lsu_lofs_r,
  input logic       [VDATA_W-1:0] lane_lsu_src_r,

  // sub-bank claim for the arbiter
  output logic [SUB_BANKS-1:0] lsu_arb_core_use_a,

  // data memory
  output logic                  lsu_dmem_req_m,
  output logic                  lsu_dmem_we_m,
  output logic [     ROW_W-1:0] lsu_dmem_row_m,
  output logic [SUB_BANK_W-1:0] lsu_dmem_sub_m,
  output logic [           1:0] lsu_dmem_mask_m,
  output logic [   VDATA_W-1:0] lsu_dmem_data_m,
  input  logic [   VDATA_W-1:0] dmem_lsu_data_d,

  // result register
  output logic               lsu_lane_we_w,
  output logic [ VREG_W-1:0] lsu_lane_waddr_w,
  output logic [VDATA_W-1:0] lsu_lane_wdata_w
);

  localparam int unsigned ROW_LSB = 1 + SUB_BANK_W;

  typedef struct packed {
    ls_func_e           func;
    logic [VREG_W-1:0]  dst;
    logic [ADDR_W-1:0]  addr;
    logic [VDATA_W-1:0] value;
  } stage_a_t;

  typedef struct packed {
    ls_func_e          func;
    logic [VREG_W-1:0] dst;
    logic              high_half;
  } stage_m_t;

  typedef struct packed {
    ls_func_e           func;
    logic [VREG_W-1:0]  dst;
    logic               high_half;
    logic [VDATA_W-1:0] value;
  } stage_d_t;

  function automatic logic is_memory(ls_func_e func);
    return (func == LS_LD64) || (func == LS_LD32) || (func == LS_ST64) || (func == LS_ST32);
  endfunction

  function automatic logic is_store(ls_func_e func);
    return (func == LS_ST64) || (func == LS_ST32);
  endfunction

  logic     [   ADDR_W-1:0] lofs_q;
  logic                     lofs_we_w;
  logic     [   ADDR_W-1:0] lofs_wdata_w;

  // ===========================================================================
  // R stage: lane address
  // ===========================================================================

  logic     [   ADDR_W-1:0] offset_r;
  logic     [   ADDR_W-1:0] addr_r;
  logic                     memory_r;
  logic     [SUB_BANKS-1:0] use_r;
  stage_a_t                 stage_r;

  always_comb begin
    offset_r      = lane_lsu_op_r.lofs_fwd ? lofs_wdata_w : lofs_q;
    addr_r        = lane_lsu_op_r.addr + (lane_lsu_op_r.lofs_en ? offset_r : '0);
    memory_r      = lane_lsu_op_r.valid && is_memory(lane_lsu_op_r.func);
    use_r         = memory_r ? SUB_BANKS'(1) << addr_r[1+:SUB_BANK_W] : '0;

    stage_r.func  = lane_lsu_op_r.func;
    stage_r.dst   = lane_lsu_op_r.dst;
    stage_r.addr  = addr_r;
    stage_r.value = (lane_lsu_op_r.func == LS_SPLAT) ? lane_lsu_op_r.splat : lane_lsu_src_r;
  end

  // ===========================================================================
  // A stage: registered address
  // ===========================================================================

  logic                     valid_a;
  stage_a_t                 stage_a;
  logic     [SUB_BANKS-1:0] use_a;
  logic                     lofs_valid_a;
  logic     [   ADDR_W-1:0] lofs_value_a;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_a      <= 1'b0;
      use_a        <= '0;
      lofs_valid_a <= 1'b0;
    end else begin
      valid_a      <= lane_lsu_op_r.valid;
      use_a        <= use_r;
      lofs_valid_a <= lane_lsu_lofs_r.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (lane_lsu_op_r.valid) begin
      stage_a <= stage_r;
    end
    if (lane_lsu_lofs_r.valid) begin
      lofs_value_a <= lane_lsu_lofs_r.value;
    end
  end

  assign lsu_arb_core_use_a = use_a;

  // ===========================================================================
  // M stage: sub-bank access
  // ===========================================================================

  logic                      memory_a;
  logic     [           1:0] mask_a;
  logic     [   VDATA_W-1:0] data_a;
  logic     [    ADDR_W-1:0] lofs_product_a;
  stage_m_t                  stage_m;
  logic                      valid_m;
  logic                      lofs_valid_m;
  logic     [    ADDR_W-1:0] lofs_product_m;
  logic                      req_m;
  logic                      we_m;
  logic     [     ROW_W-1:0] row_m;
  logic     [SUB_BANK_W-1:0] sub_m;
  logic     [           1:0] mask_m;
  logic     [   VDATA_W-1:0] data_m;

  always_comb begin
    memory_a = valid_a && is_memory(stage_a.func);

    if ((stage_a.func == LS_LD64) || (stage_a.func == LS_ST64)) begin
      mask_a = 2'b11;
    end else begin
      mask_a = stage_a.addr[0] ? 2'b10 : 2'b01;
    end

    // A 32-bit store drives its word on both halves and the mask picks one
    data_a         = (stage_a.func == LS_ST32) ? {2{stage_a.value[HALF_W-1:0]}} : stage_a.value;

    lofs_product_a = ADDR_W'(lofs_value_a * lane_index);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_m      <= 1'b0;
      lofs_valid_m <= 1'b0;
      req_m        <= 1'b0;
      we_m         <= 1'b0;
      mask_m       <= '0;
    end else begin
      valid_m      <= valid_a;
      lofs_valid_m <= lofs_valid_a;
      req_m        <= memory_a;
      we_m         <= memory_a && is_store(stage_a.func);
      mask_m       <= memory_a ? mask_a : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_a) begin
      stage_m.func      <= stage_a.func;
      stage_m.dst       <= stage_a.dst;
      stage_m.high_half <= stage_a.addr[0];
      row_m             <= stage_a.addr[ROW_LSB+:ROW_W];
      sub_m             <= stage_a.addr[1+:SUB_BANK_W];
      data_m            <= data_a;
    end
    if (lofs_valid_a) begin
      lofs_product_m <= lofs_product_a;
    end
  end

  assign lsu_dmem_req_m  = req_m;
  assign lsu_dmem_we_m   = we_m;
  assign lsu_dmem_row_m  = row_m;
  assign lsu_dmem_sub_m  = sub_m;
  assign lsu_dmem_mask_m = mask_m;
  assign lsu_dmem_data_m = data_m;

  // ===========================================================================
  // D stage: read data
  // ===========================================================================

  logic                  valid_d;
  stage_d_t              stage_d;
  logic                  lofs_valid_d;
  logic     [ADDR_W-1:0] lofs_product_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d      <= 1'b0;
      lofs_valid_d <= 1'b0;
    end else begin
      valid_d      <= valid_m;
      lofs_valid_d <= lofs_valid_m;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_m) begin
      stage_d.func      <= stage_m.func;
      stage_d.dst       <= stage_m.dst;
      stage_d.high_half <= stage_m.high_half;
      stage_d.value     <= data_m;
    end
    if (lofs_valid_m) begin
      lofs_product_d <= lofs_product_m;
    end
  end

  // ===========================================================================
  // W stage: result and lane offset
  // ===========================================================================

  logic               result_we_d;
  logic [VDATA_W-1:0] result_d;
  logic               lofsv_d;
  logic               we_w;
  logic [ VREG_W-1:0] waddr_w;
  logic [VDATA_W-1:0] wdata_w;

  always_comb begin
    result_we_d = valid_d && (stage_d.func inside {LS_LD64, LS_LD32, LS_VMOV, LS_SPLAT});
    lofsv_d     = valid_d && (stage_d.func == LS_LOFSV);

    case (stage_d.func)
      LS_LD64: result_d = dmem_lsu_data_d;
      LS_LD32: begin
        result_d = {
          {HALF_W{1'b0}},
          stage_d.high_half ? dmem_lsu_data_d[VDATA_W-1:HALF_W] : dmem_lsu_data_d[HALF_W-1:0]
        };
      end
      default: result_d = stage_d.value;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      we_w      <= 1'b0;
      lofs_we_w <= 1'b0;
    end else begin
      we_w      <= result_we_d;
      lofs_we_w <= lofsv_d || lofs_valid_d;
    end
  end

  // An illegal bundle that sets the lane offset from both slots keeps the LOFSV value
  always_ff @(posedge clk) begin
    if (result_we_d) begin
      waddr_w <= stage_d.dst;
      wdata_w <= result_d;
    end
    if (lofsv_d) begin
      lofs_wdata_w <= stage_d.value[ADDR_W-1:0];
    end else if (lofs_valid_d) begin
      lofs_wdata_w <= lofs_product_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lofs_q <= '0;
    end else if (lane_lsu_clear) begin
      lofs_q <= '0;
    end else if (lofs_we_w) begin
      lofs_q <= lofs_wdata_w;
    end
  end

  assign lsu_lane_we_w    = we_w;
  assign lsu_lane_waddr_w = waddr_w;
  assign lsu_lane_wdata_w = wdata_w;

endmodule
