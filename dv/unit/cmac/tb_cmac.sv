// =============================================================================
// tb_cmac.sv : Complex MAC unit testbench top
// =============================================================================

module tb_cmac;

  import ils_pkg::*;
  import cmac_tb_pkg::*;

  logic clk;

  cmac_if cmac_vif (.clk(clk));

  ils_cmac u_dut (
    .clk               (clk),
    .rst_n             (cmac_vif.rst_n),
    .lane_cmac_valid_r (cmac_vif.valid),
    .lane_cmac_ctrl_r  (cmac_vif.ctrl),
    .lane_cmac_a_r     (cmac_vif.a),
    .lane_cmac_c_r     (cmac_vif.c),
    .lane_cmac_acc_r   (cmac_vif.acc),
    .cmac_lane_valid_w (cmac_vif.result_valid),
    .cmac_lane_result_w(cmac_vif.result),
    .cmac_lane_flags_w (cmac_vif.flags)
  );

  // clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // test
  initial begin
    cmac_env env;
    string   path;
    int      seed;

    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "no +vectors=<file> given");
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end

    env = new(cmac_vif, seed);
    env.run(path);
    env.report();
    $finish;
  end

endmodule
