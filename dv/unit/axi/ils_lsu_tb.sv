// =============================================================================
// ils_lsu_tb.sv : Load-store datapath testbench against a cycle model
// =============================================================================

module ils_lsu_tb
  import ils_pkg::*;
#(
  parameter int unsigned DMEM_WORDS = 1024
);

  localparam int unsigned ROW_W = $clog2(DMEM_WORDS / SUB_BANKS);
  localparam int unsigned CYCLES = 40000;

  logic clk = 1'b0;

  always #1.25 clk = ~clk;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                        rst_n;
  logic       [LANE_IDX_W-1:0] lane_index;
  logic                        lane_clear;
  dist_ls_t                    op_r;
  dist_lofs_t                  lofs_r;
  logic       [   VDATA_W-1:0] src_r;
  logic       [ SUB_BANKS-1:0] use_a;
  logic                        req_m;
  logic                        we_m;
  logic       [     ROW_W-1:0] row_m;
  logic       [SUB_BANK_W-1:0] sub_m;
  logic       [           1:0] mask_m;
  logic       [   VDATA_W-1:0] data_m;
  logic       [   VDATA_W-1:0] data_d;
  logic                        result_we_w;
  logic       [    VREG_W-1:0] result_addr_w;
  logic       [   VDATA_W-1:0] result_data_w;

  ils_lsu #(
    .DMEM_WORDS(DMEM_WORDS)
  ) u_lsu (
    .clk               (clk),
    .rst_n             (rst_n),
    .lane_index        (lane_index),
    .lane_lsu_clear    (lane_clear),
    .lane_lsu_op_r     (op_r),
    .lane_lsu_lofs_r   (lofs_r),
    .lane_lsu_src_r    (src_r),
    .lsu_arb_core_use_a(use_a),
    .lsu_dmem_req_m    (req_m),
    .lsu_dmem_we_m     (we_m),
    .lsu_dmem_row_m    (row_m),
    .lsu_dmem_sub_m    (sub_m),
    .lsu_dmem_mask_m   (mask_m),
    .lsu_dmem_data_m   (data_m),
    .dmem_lsu_data_d   (data_d),
    .lsu_lane_we_w     (result_we_w),
    .lsu_lane_waddr_w  (result_addr_w),
    .lsu_lane_wdata_w  (result_data_w)
  );

  ils_dmem #(
    .DMEM_WORDS(DMEM_WORDS),
    .USE_MACRO (1'b0)
  ) u_dmem (
    .clk               (clk),
    .rst_n             (rst_n),
    .lsu_dmem_req_m    (req_m),
    .lsu_dmem_we_m     (we_m),
    .lsu_dmem_row_m    (row_m),
    .lsu_dmem_sub_m    (sub_m),
    .lsu_dmem_mask_m   (mask_m),
    .lsu_dmem_data_m   (data_m),
    .dmem_lsu_data_d   (data_d),
    .arb_dmem_wr_row_m ('0),
    .arb_dmem_wr_sub_m ('0),
    .arb_dmem_wr_mask_m('0),
    .arb_dmem_wr_data_m('0),
    .arb_dmem_rd_row_m ('0),
    .arb_dmem_rd_sub_m ('0),
    .arb_dmem_rd_req_m (1'b0),
    .dmem_arb_rd_data_d()
  );

  // ===========================================================================
  // Cycle model
  // ===========================================================================

  // what the model expects in one cycle
  class expectation;
    bit                   use_valid;
    logic [SUB_BANKS-1:0] use_a;
    bit                   access;
    bit                   store;
    int                   word;
    logic [          1:0] mask;
    logic [         63:0] data;
    bit                   result;
    int                   result_addr;
    bit                   result_from_memory;
    bit                   low_only;
    bit                   high_half;
    logic [         63:0] result_data;
    logic [          1:0] result_known;
    bit                   lofs_write;
    logic [         15:0] lofs_value;
  endclass

  expectation             plan            [longint unsigned];
  logic            [63:0] memory          [DMEM_WORDS];
  bit              [ 1:0] known           [DMEM_WORDS];
  logic            [15:0] lofs;
  longint unsigned        cycle;
  int unsigned            error_count;
  int unsigned            tests_passed;
  int unsigned            tests_failed;
  longint unsigned        results_checked;

  function automatic expectation at(longint unsigned when);
    if (!plan.exists(when)) begin
      plan[when] = new();
    end
    return plan[when];
  endfunction

  function automatic void tb_error(string message);
    error_count++;
    if (error_count <= 30) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  // Issue one operation into the R stage of the cycle in progress
  function automatic void issue(longint unsigned r_cycle);
    int                pick = $urandom_range(99);
    ls_func_e          func;
    logic       [15:0] offset;
    logic       [15:0] addr;
    expectation        w_stage = at(r_cycle);

    op_r       = '0;
    lofs_r     = '0;
    src_r      = {$urandom, $urandom};
    op_r.valid = pick < 80;
    case ($urandom_range(
      6
    ))
      0:       func = LS_LD64;
      1:       func = LS_LD32;
      2:       func = LS_ST64;
      3:       func = LS_ST32;
      4:       func = LS_VMOV;
      5:       func = LS_SPLAT;
      default: func = ($urandom_range(3) == 0) ? LS_LOFSV : LS_LD64;
    endcase
    op_r.func     = func;
    op_r.dst      = VREG_W'($urandom);
    op_r.src      = VREG_W'($urandom);
    op_r.addr     = 16'($urandom);
    op_r.lofs_en  = $urandom_range(1);
    op_r.lofs_fwd = op_r.lofs_en && w_stage.lofs_write && ($urandom_range(1) == 1);
    op_r.splat    = {$urandom, $urandom};

    // one lane-offset write per bundle
    if (!(op_r.valid && (func == LS_LOFSV)) && ($urandom_range(9) == 0)) begin
      lofs_r.valid = 1'b1;
      lofs_r.value = 16'($urandom);
    end

    if (op_r.valid) begin
      expectation a_stage = at(r_cycle + 1);
      expectation m_stage = at(r_cycle + 2);
      expectation result = at(r_cycle + 4);
      offset = op_r.lofs_fwd ? w_stage.lofs_value : lofs;
      addr   = op_r.addr + (op_r.lofs_en ? offset : 16'h0);
      if (func inside {LS_LD64, LS_LD32, LS_ST64, LS_ST32}) begin
        a_stage.use_valid = 1'b1;
        a_stage.use_a     = SUB_BANKS'(1) << addr[2:1];
        m_stage.access    = 1'b1;
        m_stage.store     = func inside {LS_ST64, LS_ST32};
        m_stage.word      = int'(addr[ROW_W+2:1]);
        m_stage.mask      = (func inside {LS_LD64, LS_ST64}) ? 2'b11 : (addr[0] ? 2'b10 : 2'b01);
        m_stage.data      = (func == LS_ST32) ? {2{src_r[31:0]}} : src_r;
      end
      if (func inside {LS_LD64, LS_LD32, LS_VMOV, LS_SPLAT}) begin
        result.result             = 1'b1;
        result.result_addr        = op_r.dst;
        result.result_from_memory = func inside {LS_LD64, LS_LD32};
        result.low_only           = func == LS_LD32;
        result.high_half          = addr[0];
        result.result_data        = (func == LS_SPLAT) ? op_r.splat : src_r;
      end
      if (func == LS_LOFSV) begin
        result.lofs_write = 1'b1;
        result.lofs_value = src_r[15:0];
      end
    end
    if (lofs_r.valid) begin
      expectation result = at(r_cycle + 4);
      result.lofs_write = 1'b1;
      result.lofs_value = 16'(lofs_r.value * lane_index);
    end
  endfunction

  // ===========================================================================
  // Checks, sampled before the clock edge
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      automatic expectation now = at(cycle);

      if (use_a !== (now.use_valid ? now.use_a : '0)) begin
        tb_error($sformatf("sub-bank claim %b, expected %b", use_a, now.use_a));
      end

      if (req_m !== now.access) begin
        tb_error($sformatf("memory request %b, expected %b", req_m, now.access));
      end else if (now.access) begin
        if ((we_m !== now.store) || (int'({row_m, sub_m}) != now.word)
            || (mask_m !== now.mask)) begin
          tb_error($sformatf(
                   "access we %b word %0d mask %b, expected %b %0d %b",
                   we_m,
                   {
                     row_m, sub_m
                   },
                   mask_m,
                   now.store,
                   now.word,
                   now.mask
                   ));
        end
        if (now.store) begin
          for (int half = 0; half < 2; half++) begin
            if (now.mask[half]) begin
              if (data_m[32*half+:32] !== now.data[32*half+:32]) begin
                tb_error($sformatf(
                         "store half %0d data %h, expected %h",
                         half,
                         data_m[32*half+:32],
                         now.data[32*half+:32]
                         ));
              end
              memory[now.word][32*half+:32] = now.data[32*half+:32];
              known[now.word][half]         = 1'b1;
            end
          end
        end else begin
          // the load result is due four cycles after R, two after M
          automatic expectation result = at(cycle + 2);
          result.result_data  = memory[now.word];
          result.result_known = known[now.word];
        end
      end

      if (result_we_w !== now.result) begin
        tb_error($sformatf("result write %b, expected %b", result_we_w, now.result));
      end else if (now.result) begin
        automatic logic [63:0] expected = now.result_data;
        automatic logic [ 1:0] compare = 2'b11;
        if (now.result_from_memory) begin
          compare = now.result_known;
          if (now.low_only) begin
            expected = {32'h0, now.high_half ? now.result_data[63:32] : now.result_data[31:0]};
            compare  = {1'b1, now.high_half ? now.result_known[1] : now.result_known[0]};
          end
        end
        results_checked++;
        if (result_addr_w !== VREG_W'(now.result_addr)) begin
          tb_error($sformatf("result register %0d, expected %0d", result_addr_w, now.result_addr));
        end
        for (int half = 0; half < 2; half++) begin
          if (compare[half] && (result_data_w[32*half+:32] !== expected[32*half+:32])) begin
            tb_error($sformatf(
                     "result half %0d %h, expected %h",
                     half,
                     result_data_w[32*half+:32],
                     expected[32*half+:32]
                     ));
          end
        end
      end

      if (now.lofs_write) begin
        lofs = now.lofs_value;
      end
      if (lane_clear) begin
        lofs = '0;
      end
      plan.delete(cycle);
      cycle++;
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  task automatic run_lane(int unsigned index);
    int unsigned errors_before = error_count;
    string       name = $sformatf("lsu_lane_%0d", index);
    results_checked = 0;

    rst_n           = 1'b0;
    lane_clear      = 1'b0;
    op_r            = '0;
    lofs_r          = '0;
    lane_index      = LANE_IDX_W'(index);
    plan.delete();
    foreach (known[word]) begin
      known[word] = '0;
    end
    lofs  = '0;
    cycle = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned n = 0; n < CYCLES; n++) begin
      // inputs set at this negedge are sampled at the end of the cycle in progress
      issue(cycle);
      lane_clear = ($urandom_range(499) == 0) && !at(cycle).lofs_write;
      @(negedge clk);
    end
    op_r       = '0;
    lofs_r     = '0;
    lane_clear = 1'b0;
    repeat (8) @(negedge clk);

    if (results_checked == 0) begin
      tb_error("no result was compared");
    end
    if (error_count == errors_before) begin
      $display("PASS %s (%0d results)", name, results_checked);
      tests_passed++;
    end else begin
      $display("FAIL %s (%0d errors)", name, error_count - errors_before);
      tests_failed++;
    end
  endtask

  initial begin
    rst_n = 1'b1;
    #0.1;
    rst_n = 1'b0;
    @(negedge clk);
    run_lane(0);
    run_lane(5);
    run_lane(15);
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    $finish;
  end

endmodule
