// =============================================================================
// ils_mmse_tb_top.sv : Top-level testbench of the MMSE block
// =============================================================================

`timescale 1ns / 1ps

module ils_mmse_tb_top;

  import ils_mmse_tb_pkg::*;

  localparam realtime HALF_PERIOD = 1.25ns;

  logic   clk;
  logic   rst_n;
  logic   irq;
  longint cycles_q;
  longint cycle_limit;
  string  test_name;

  // ===========================================================================
  // Clock and interfaces
  // ===========================================================================

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  ils_mmse_reset_if u_reset_if (.clk(clk));

  assign rst_n = u_reset_if.rst_n;

  ils_axil_if u_axil_if (
    .clk  (clk),
    .rst_n(rst_n)
  );

  assign u_axil_if.irq = irq;

  ils_mmse_stream_if u_chan_if (
    .clk  (clk),
    .rst_n(rst_n)
  );

  ils_mmse_stream_if u_in_if (
    .clk  (clk),
    .rst_n(rst_n)
  );

  ils_mmse_stream_if u_out_if (
    .clk  (clk),
    .rst_n(rst_n)
  );

  ils_mmse_stream_if u_info_if (
    .clk  (clk),
    .rst_n(rst_n)
  );

  assign u_out_if.tuser  = '0;
  assign u_info_if.tuser = '0;

  // ===========================================================================
  // Block
  // ===========================================================================

  ils_mmse u_dut (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_axil_awaddr     (u_axil_if.awaddr),
    .s_axil_awvalid    (u_axil_if.awvalid),
    .s_axil_awready    (u_axil_if.awready),
    .s_axil_wdata      (u_axil_if.wdata),
    .s_axil_wstrb      (u_axil_if.wstrb),
    .s_axil_wvalid     (u_axil_if.wvalid),
    .s_axil_wready     (u_axil_if.wready),
    .s_axil_bresp      (u_axil_if.bresp),
    .s_axil_bvalid     (u_axil_if.bvalid),
    .s_axil_bready     (u_axil_if.bready),
    .s_axil_araddr     (u_axil_if.araddr),
    .s_axil_arvalid    (u_axil_if.arvalid),
    .s_axil_arready    (u_axil_if.arready),
    .s_axil_rdata      (u_axil_if.rdata),
    .s_axil_rresp      (u_axil_if.rresp),
    .s_axil_rvalid     (u_axil_if.rvalid),
    .s_axil_rready     (u_axil_if.rready),
    .s_axis_chan_tdata (u_chan_if.tdata),
    .s_axis_chan_tvalid(u_chan_if.tvalid),
    .s_axis_chan_tready(u_chan_if.tready),
    .s_axis_chan_tlast (u_chan_if.tlast),
    .s_axis_in_tdata   (u_in_if.tdata),
    .s_axis_in_tvalid  (u_in_if.tvalid),
    .s_axis_in_tready  (u_in_if.tready),
    .s_axis_in_tlast   (u_in_if.tlast),
    .s_axis_in_tuser   (u_in_if.tuser),
    .m_axis_out_tdata  (u_out_if.tdata),
    .m_axis_out_tvalid (u_out_if.tvalid),
    .m_axis_out_tready (u_out_if.tready),
    .m_axis_out_tlast  (u_out_if.tlast),
    .m_axis_info_tdata (u_info_if.tdata),
    .m_axis_info_tvalid(u_info_if.tvalid),
    .m_axis_info_tready(u_info_if.tready),
    .m_axis_info_tlast (u_info_if.tlast),
    .irq               (irq)
  );

  // ===========================================================================
  // Test plan covergroups
  // ===========================================================================

`ifdef ILS_MMSE_TB_COVERAGE
  ils_mmse_tb_coverage u_coverage (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awaddr (u_axil_if.awaddr),
    .s_axil_awvalid(u_axil_if.awvalid),
    .s_axil_awready(u_axil_if.awready),
    .s_axil_wstrb  (u_axil_if.wstrb),
    .s_axil_wvalid (u_axil_if.wvalid),
    .s_axil_wready (u_axil_if.wready),
    .s_axil_bresp  (u_axil_if.bresp),
    .s_axil_bvalid (u_axil_if.bvalid),
    .s_axil_bready (u_axil_if.bready),
    .s_axil_araddr (u_axil_if.araddr),
    .s_axil_arvalid(u_axil_if.arvalid),
    .s_axil_arready(u_axil_if.arready),
    .s_axil_rdata  (u_axil_if.rdata),
    .s_axil_rresp  (u_axil_if.rresp),
    .s_axil_rvalid (u_axil_if.rvalid),
    .s_axil_rready (u_axil_if.rready)
  );
`endif

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  always @(posedge clk) begin
    cycles_q <= cycles_q + 1;
    if (cycles_q == cycle_limit) begin
      $display("FAIL %s: watchdog after %0d cycles", test_name, cycle_limit);
      $finish;
    end
  end

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin
    bit             [63:0] seed;
    ils_mmse_tb_env        env;
    cycles_q         = 0;

    // a falling reset edge before the first clock, as at power-on
    u_reset_if.rst_n = 1'b1;
    #(HALF_PERIOD / 4);
    u_reset_if.rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", cycle_limit)) cycle_limit = 3_000_000;
    env = new(u_chan_if, u_in_if, u_out_if, u_info_if, u_axil_if, u_reset_if, seed);
    run_test(test_name, seed, env);
    $finish;
  end

endmodule

// =============================================================================
// Port checker bind
// =============================================================================

bind ils_mmse ils_mmse_tb_port_checker u_tb_port_checker (
  .clk               (clk),
  .rst_n             (rst_n),
  .s_axil_awaddr     (s_axil_awaddr),
  .s_axil_awvalid    (s_axil_awvalid),
  .s_axil_awready    (s_axil_awready),
  .s_axil_wdata      (s_axil_wdata),
  .s_axil_wstrb      (s_axil_wstrb),
  .s_axil_wvalid     (s_axil_wvalid),
  .s_axil_wready     (s_axil_wready),
  .s_axil_bresp      (s_axil_bresp),
  .s_axil_bvalid     (s_axil_bvalid),
  .s_axil_bready     (s_axil_bready),
  .s_axil_araddr     (s_axil_araddr),
  .s_axil_arvalid    (s_axil_arvalid),
  .s_axil_arready    (s_axil_arready),
  .s_axil_rdata      (s_axil_rdata),
  .s_axil_rresp      (s_axil_rresp),
  .s_axil_rvalid     (s_axil_rvalid),
  .s_axil_rready     (s_axil_rready),
  .s_axis_chan_tdata (s_axis_chan_tdata),
  .s_axis_chan_tvalid(s_axis_chan_tvalid),
  .s_axis_chan_tready(s_axis_chan_tready),
  .s_axis_chan_tlast (s_axis_chan_tlast),
  .s_axis_in_tdata   (s_axis_in_tdata),
  .s_axis_in_tvalid  (s_axis_in_tvalid),
  .s_axis_in_tready  (s_axis_in_tready),
  .s_axis_in_tlast   (s_axis_in_tlast),
  .s_axis_in_tuser   (s_axis_in_tuser),
  .m_axis_out_tdata  (m_axis_out_tdata),
  .m_axis_out_tvalid (m_axis_out_tvalid),
  .m_axis_out_tready (m_axis_out_tready),
  .m_axis_out_tlast  (m_axis_out_tlast),
  .m_axis_info_tdata (m_axis_info_tdata),
  .m_axis_info_tvalid(m_axis_info_tvalid),
  .m_axis_info_tready(m_axis_info_tready),
  .m_axis_info_tlast (m_axis_info_tlast),
  .irq               (irq)
);
