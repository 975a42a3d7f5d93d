// =============================================================================
// ils_vrf_checker.sv : Vector register file write-port assertions
// =============================================================================

module ils_vrf_checker
  import ils_pkg::*;
#(
  parameter int unsigned WRITE_PORTS = 3
) (
  input logic                               clk,
  input logic                               rst_n,
  input logic [WRITE_PORTS-1:0]             lane_vrf_we_w,
  input logic [WRITE_PORTS-1:0][VREG_W-1:0] lane_vrf_waddr_w
);

  // ===========================================================================
  // One writer per register and cycle
  // ===========================================================================

  for (genvar first = 0; first < WRITE_PORTS; first++) begin : g_first
    for (genvar second = first + 1; second < WRITE_PORTS; second++) begin : g_second
      a_single_writer :
      assert property (@(posedge clk) disable iff (!rst_n)
        !(lane_vrf_we_w[first] && lane_vrf_we_w[second]
          && lane_vrf_waddr_w[first] == lane_vrf_waddr_w[second]))
      else
        $error(
          "ils_vrf: ports %0d and %0d both write v%0d", first, second, lane_vrf_waddr_w[first]
        );
    end
  end

endmodule

// The lane provides the reset, which the register file itself does not have.
bind ils_lane ils_vrf_checker #(
  .WRITE_PORTS(WRITE_PORTS)
) u_vrf_checker (
  .clk             (clk),
  .rst_n           (rst_n),
  .lane_vrf_we_w   (lane_vrf_we_w),
  .lane_vrf_waddr_w(lane_vrf_waddr_w)
);
