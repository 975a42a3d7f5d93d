// =============================================================================
// ils_cmac_checker.sv : Bound assertions for the complex MAC unit
// =============================================================================

module ils_cmac_checker
  import ils_pkg::*;
(
  input logic                     clk,
  input logic                     rst_n,
  input logic                     lane_cmac_valid_r,
  // The modifier bits do not change what is checked here
  /* verilator lint_off UNUSEDSIGNAL */
  input cmac_ctrl_t               lane_cmac_ctrl_r,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic       [VDATA_W-1:0] lane_cmac_a_r,
  input logic                     cmac_lane_valid_w,
  input logic       [VDATA_W-1:0] cmac_lane_result_w,
  input flags_t                   cmac_lane_flags_w
);

  localparam int unsigned LATENCY = LAT_CMAC;

  function automatic logic single_nan(logic [30:0] value);
    return (&value[30:23]) & (|value[22:0]);
  endfunction

  function automatic logic half_nan(logic [14:0] value);
    return (&value[14:10]) & (|value[9:0]);
  endfunction

  // ===========================================================================
  // Issue history
  // ===========================================================================

  // Shadow of each issued operation, cleared by reset like the unit itself
  logic [LATENCY-1:0]              valid_history;
  logic [LATENCY-1:0]              move_history;
  logic [LATENCY-1:0]              fmt_history;
  logic [LATENCY-1:0][VDATA_W-1:0] a_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_history <= '0;
      move_history  <= '0;
      fmt_history   <= '0;
    end else begin
      valid_history <= {valid_history[LATENCY-2:0], lane_cmac_valid_r};
      move_history <= {
        move_history[LATENCY-2:0], lane_cmac_valid_r && lane_cmac_ctrl_r.func == CMAC_MOV
      };
      fmt_history <= {fmt_history[LATENCY-2:0], lane_cmac_ctrl_r.fmt};
    end
  end

  always_ff @(posedge clk) begin
    a_history <= {a_history[LATENCY-2:0], lane_cmac_a_r};
  end

  logic               issued_valid;
  logic               issued_move;
  logic               issued_fmt;
  logic [VDATA_W-1:0] issued_a;
  logic               canonical_nan;

  assign issued_valid = valid_history[LATENCY-1];
  assign issued_move  = move_history[LATENCY-1];
  assign issued_fmt   = fmt_history[LATENCY-1];
  assign issued_a     = a_history[LATENCY-1];

  always_comb begin
    if (issued_fmt) begin
      canonical_nan = 1'b1;
      for (int part = 0; part < VDATA_W / 16; part++) begin
        if (half_nan(
            cmac_lane_result_w[part*16+:15]
          ) && cmac_lane_result_w[part*16+:16] != F16_QNAN) begin
          canonical_nan = 1'b0;
        end
      end
    end else begin
      canonical_nan = 1'b1;
      for (int part = 0; part < VDATA_W / 32; part++) begin
        if (single_nan(
            cmac_lane_result_w[part*32+:31]
          ) && cmac_lane_result_w[part*32+:32] != F32_QNAN) begin
          canonical_nan = 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Reset
  // ===========================================================================

  // The property samples reset as data, which is not a synchronous reset.
  // The check starts at the second clock. At the top level the reset comes
  // from the synchronizer, whose output can be low from power-up, and then
  // the simulator resets the unit's flops only at the first clock.
  /* verilator lint_off SYNCASYNCNET */
  a_reset_idle :
  assert property (@(posedge clk) ##1 !rst_n |-> !cmac_lane_valid_w)
  else $error("cmac valid asserted during reset");
  /* verilator lint_on SYNCASYNCNET */

  // ===========================================================================
  // Latency and control
  // ===========================================================================

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(cmac_lane_valid_w))
  else $error("cmac valid is unknown");

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) cmac_lane_valid_w == issued_valid)
  else $error("cmac valid does not follow the issue %0d cycles earlier", LATENCY);

  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) cmac_lane_valid_w |-> !$isunknown(
    {cmac_lane_result_w, cmac_lane_flags_w}
  ))
  else $error("cmac result or flags unknown");

  // ===========================================================================
  // Results
  // ===========================================================================

  a_move_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cmac_lane_valid_w && issued_move)
      |-> (cmac_lane_result_w == issued_a && cmac_lane_flags_w == '0))
  else $error("cmac move changed its operand or raised flags");

  a_canonical_nan :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cmac_lane_valid_w && !issued_move) |-> canonical_nan)
  else $error("cmac returned a NaN that is not canonical");

  a_no_divide :
  assert property (@(posedge clk) disable iff (!rst_n) cmac_lane_valid_w |-> !cmac_lane_flags_w.dz)
  else $error("cmac raised divide by zero");

  a_underflow_inexact :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cmac_lane_valid_w && cmac_lane_flags_w.uf) |-> cmac_lane_flags_w.nx)
  else $error("cmac raised underflow without inexact");

  a_overflow_inexact :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cmac_lane_valid_w && cmac_lane_flags_w.of) |-> cmac_lane_flags_w.nx)
  else $error("cmac raised overflow without inexact");

  // ===========================================================================
  // Coverage
  // ===========================================================================

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) cmac_lane_valid_w && $past(
    cmac_lane_valid_w
  ));
  c_move :
  cover property (@(posedge clk) disable iff (!rst_n) cmac_lane_valid_w && issued_move);
  c_half_overflow :
  cover property (@(posedge clk) disable iff (!rst_n)
    cmac_lane_valid_w && issued_fmt && cmac_lane_flags_w.of);
  c_single_underflow :
  cover property (@(posedge clk) disable iff (!rst_n)
    cmac_lane_valid_w && !issued_fmt && cmac_lane_flags_w.uf);
  c_invalid :
  cover property (@(posedge clk) disable iff (!rst_n) cmac_lane_valid_w && cmac_lane_flags_w.nv);

endmodule

bind ils_cmac ils_cmac_checker u_cmac_checker (
  .clk               (clk),
  .rst_n             (rst_n),
  .lane_cmac_valid_r (lane_cmac_valid_r),
  .lane_cmac_ctrl_r  (lane_cmac_ctrl_r),
  .lane_cmac_a_r     (lane_cmac_a_r),
  .cmac_lane_valid_w (cmac_lane_valid_w),
  .cmac_lane_result_w(cmac_lane_result_w),
  .cmac_lane_flags_w (cmac_lane_flags_w)
);
