// =============================================================================
// ils_vrf.sv : Per-lane vector register file with forwarding
// =============================================================================

module ils_vrf
  import ils_pkg::*;
#(
  parameter int unsigned READ_PORTS  = 5,
  parameter int unsigned WRITE_PORTS = 3
) (
  input  logic                                clk,
  input  logic [ READ_PORTS-1:0][ VREG_W-1:0] lane_vrf_raddr_r,
  input  fwd_e [ READ_PORTS-1:0]              lane_vrf_rfwd_r,
  output logic [ READ_PORTS-1:0][VDATA_W-1:0] vrf_lane_rdata_r,
  input  logic [WRITE_PORTS-1:0]              lane_vrf_we_w,
  input  logic [WRITE_PORTS-1:0][ VREG_W-1:0] lane_vrf_waddr_w,
  input  logic [WRITE_PORTS-1:0][VDATA_W-1:0] lane_vrf_wdata_w
);

  // write ports by forwarding path
  localparam int unsigned WP_LS = 0;
  localparam int unsigned WP_C0 = 1;
  localparam int unsigned WP_C1 = 2;

  if (WRITE_PORTS != 3) begin : g_ports_check
    $error("ils_vrf: the forwarding paths need exactly three write ports");
  end

  logic [VREG_N-1:0][VDATA_W-1:0] regs;

  // ===========================================================================
  // Write
  // ===========================================================================

  // Ports never write one register in the same cycle, so the data select is
  // a plain AND-OR.
  for (genvar index = 0; index < VREG_N; index++) begin : g_reg
    logic [WRITE_PORTS-1:0] write_hit;
    logic [    VDATA_W-1:0] write_data;

    always_comb begin
      write_data = '0;
      for (int port = 0; port < WRITE_PORTS; port++) begin
        write_hit[port] = lane_vrf_we_w[port] && lane_vrf_waddr_w[port] == VREG_W'(index);
        write_data      = write_data | ({VDATA_W{write_hit[port]}} & lane_vrf_wdata_w[port]);
      end
    end

    always_ff @(posedge clk) begin
      if (|write_hit) begin
        regs[index] <= write_data;
      end
    end
  end

  // ===========================================================================
  // Read and forward
  // ===========================================================================

  always_comb begin
    for (int port = 0; port < READ_PORTS; port++) begin
      case (lane_vrf_rfwd_r[port])
        FWD_LS:  vrf_lane_rdata_r[port] = lane_vrf_wdata_w[WP_LS];
        FWD_C0:  vrf_lane_rdata_r[port] = lane_vrf_wdata_w[WP_C0];
        FWD_C1:  vrf_lane_rdata_r[port] = lane_vrf_wdata_w[WP_C1];
        default: vrf_lane_rdata_r[port] = regs[lane_vrf_raddr_r[port]];
      endcase
    end
  end

endmodule
