// =============================================================================
// ils_sfu_checker.sv : Special-function unit protocol and result assertions
// =============================================================================

module ils_sfu_checker
  import ils_pkg::*;
(
  input logic                    clk,
  input logic                    rst_n,
  input logic                    lane_sfu_valid_r,
  input sfu_ctrl_t               lane_sfu_ctrl_r,
  input logic      [VDATA_W-1:0] lane_sfu_a_r,
  input logic                    sfu_lane_valid_w,
  input logic      [VDATA_W-1:0] sfu_lane_result_w,
  input flags_t                  sfu_lane_flags_w
);

  typedef struct packed {
    logic      valid;
    sfu_ctrl_t ctrl;
  } issue_t;

  // ===========================================================================
  // Issue history
  // ===========================================================================

  issue_t issue_q [LAT_SFU];
  issue_t issue_w;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < LAT_SFU; stage++) begin
        issue_q[stage] <= '0;
      end
    end else begin
      issue_q[0] <= '{valid: lane_sfu_valid_r, ctrl: lane_sfu_ctrl_r};
      for (int stage = 1; stage < LAT_SFU; stage++) begin
        issue_q[stage] <= issue_q[stage-1];
      end
    end
  end

  assign issue_w = issue_q[LAT_SFU-1];

  logic newton_w;
  logic single_w;
  logic half_w;

  logic range_flags_w;

  assign newton_w      = sfu_lane_valid_w && issue_w.ctrl.func inside {SFU_RCP, SFU_RSQ};
  assign single_w      = newton_w && !issue_w.ctrl.fmt;
  assign half_w        = newton_w && issue_w.ctrl.fmt;
  assign range_flags_w = sfu_lane_flags_w.dz || sfu_lane_flags_w.of || sfu_lane_flags_w.uf;

  // ===========================================================================
  // Handshake and latency
  // ===========================================================================

  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) sfu_lane_valid_w == issue_w.valid)
  else $error("sfu: result valid does not follow issue by LAT_SFU cycles");

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
    sfu_lane_valid_w
  ) && !$isunknown(
    lane_sfu_valid_r
  ))
  else $error("sfu: unknown valid");

  a_issue_known :
  assert property (@(posedge clk) disable iff (!rst_n) lane_sfu_valid_r |-> !$isunknown(
    lane_sfu_ctrl_r
  ) && !$isunknown(
    lane_sfu_a_r
  ))
  else $error("sfu: unknown control or operand at issue");

  a_issue_func :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane_sfu_valid_r
    |-> lane_sfu_ctrl_r.func inside {SFU_RCP, SFU_RSQ, SFU_Q2F32, SFU_Q2F16, SFU_F2Q})
  else $error("sfu: undefined function issued");

  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) sfu_lane_valid_w |-> !$isunknown(
    sfu_lane_result_w
  ) && !$isunknown(
    sfu_lane_flags_w
  ))
  else $error("sfu: unknown result or flags");

  // ===========================================================================
  // Result invariants
  // ===========================================================================

  a_underflow_inexact :
  assert property (@(posedge clk) disable iff (!rst_n)
    sfu_lane_valid_w && sfu_lane_flags_w.uf |-> sfu_lane_flags_w.nx)
  else $error("sfu: underflow without inexact");

  a_overflow_inexact :
  assert property (@(posedge clk) disable iff (!rst_n)
    sfu_lane_valid_w && sfu_lane_flags_w.of |-> sfu_lane_flags_w.nx)
  else $error("sfu: overflow without inexact");

  a_rsq_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    sfu_lane_valid_w && issue_w.ctrl.func == SFU_RSQ
    |-> !sfu_lane_flags_w.of && !sfu_lane_flags_w.uf)
  else $error("sfu: reciprocal square root out of range");

  a_imag_zero_single :
  assert property (@(posedge clk) disable iff (!rst_n) single_w |-> sfu_lane_result_w[63:32] == '0)
  else $error("sfu: nonzero imaginary part");

  a_imag_zero_half :
  assert property (@(posedge clk) disable iff (!rst_n)
    half_w |-> sfu_lane_result_w[63:48] == '0 && sfu_lane_result_w[31:16] == '0)
  else $error("sfu: nonzero imaginary part");

  a_nan_single :
  assert property (@(posedge clk) disable iff (!rst_n)
    single_w && &sfu_lane_result_w[30:23] && sfu_lane_result_w[22:0] != '0
    |-> sfu_lane_result_w[31:0] == F32_QNAN)
  else $error("sfu: binary32 NaN not canonical");

  a_nan_half :
  assert property (@(posedge clk) disable iff (!rst_n)
    half_w && &sfu_lane_result_w[14:10] && sfu_lane_result_w[9:0] != '0
    |-> sfu_lane_result_w[15:0] == F16_QNAN)
  else $error("sfu: binary16 NaN not canonical");

  a_q2f32_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    sfu_lane_valid_w && issue_w.ctrl.func == SFU_Q2F32 |-> sfu_lane_flags_w == '0)
  else $error("sfu: flags on an exact conversion");

  a_q2f16_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    sfu_lane_valid_w && issue_w.ctrl.func == SFU_Q2F16
    |-> !sfu_lane_flags_w.nv && !range_flags_w)
  else $error("sfu: Q2F16 flag other than inexact");

  a_f2q_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    sfu_lane_valid_w && issue_w.ctrl.func == SFU_F2Q
    |-> !range_flags_w)
  else $error("sfu: F2Q flag other than invalid or inexact");

  a_f2q_upper_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    sfu_lane_valid_w && issue_w.ctrl.func == SFU_F2Q && !issue_w.ctrl.fmt
    |-> sfu_lane_result_w[63:32] == '0)
  else $error("sfu: F2Q upper word not zero");

endmodule

bind ils_sfu ils_sfu_checker u_checker (
  .clk              (clk),
  .rst_n            (rst_n),
  .lane_sfu_valid_r (lane_sfu_valid_r),
  .lane_sfu_ctrl_r  (lane_sfu_ctrl_r),
  .lane_sfu_a_r     (lane_sfu_a_r),
  .sfu_lane_valid_w (sfu_lane_valid_w),
  .sfu_lane_result_w(sfu_lane_result_w),
  .sfu_lane_flags_w (sfu_lane_flags_w)
);
