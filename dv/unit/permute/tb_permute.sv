// =============================================================================
// tb_permute.sv : Permute unit testbench top
// =============================================================================

module tb_permute;

  import ils_pkg::*;
  import perm_tb_pkg::*;

  parameter int unsigned LANES = 16;

  logic clk;

  initial begin
    clk = 1'b0;
    forever begin
      #5 clk = ~clk;
    end
  end

  perm_if #(.LANES(LANES)) bus (.clk(clk));

  ils_permute #(
    .LANES(LANES)
  ) dut (
    .clk                (clk),
    .rst_n              (bus.rst_n),
    .issue_perm_cop_x   (bus.issue_perm_cop_x),
    .lane_perm_operand_r(bus.lane_perm_operand_r),
    .perm_lane_valid_w  (bus.perm_lane_valid_w),
    .perm_lane_result_w (bus.perm_lane_result_w),
    .perm_lane_flags_w  (bus.perm_lane_flags_w)
  );

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin
    perm_driver #(LANES) driver;
    string               path;

    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "missing +vectors=FILE");
    end
    driver = new(bus, path);
    driver.run();
    $display("%0d passed, %0d failed", driver.scoreboard.passed, driver.scoreboard.failed);
    $finish;
  end

endmodule
