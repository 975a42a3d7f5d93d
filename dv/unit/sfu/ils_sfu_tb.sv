// =============================================================================
// ils_sfu_tb.sv : Special-function unit testbench top
// =============================================================================

module ils_sfu_tb;

  import ils_pkg::*;
  import ils_sfu_tb_pkg::*;

  logic clk = 1'b0;

  always #1ns clk = ~clk;

  ils_sfu_tb_if bus (.clk(clk));

  ils_sfu u_dut (
    .clk              (clk),
    .rst_n            (bus.rst_n),
    .lane_sfu_valid_r (bus.valid),
    .lane_sfu_ctrl_r  (bus.ctrl),
    .lane_sfu_a_r     (bus.a),
    .sfu_lane_valid_w (bus.out_valid),
    .sfu_lane_result_w(bus.result),
    .sfu_lane_flags_w (bus.flags)
  );

  initial begin
    sfu_env      env;
    string       listing;
    int unsigned idle_percent;
    if (!$value$plusargs("vectors=%s", listing)) begin
      $fatal(1, "missing +vectors=<listing>");
    end
    if (!$value$plusargs("idle=%d", idle_percent)) begin
      idle_percent = 10;
    end
    env = new(bus, listing, idle_percent);
    env.run();
    $finish;
  end

endmodule
