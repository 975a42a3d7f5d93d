// =============================================================================
// ils_mmse_tb_checker.sv : Port rules of the MMSE block, bound to its top
// =============================================================================

module ils_mmse_tb_stream_rules #(
  parameter int unsigned PAYLOAD_W = 1,
  parameter string       NAME      = "stream"
) (
  input logic                 clk,
  input logic                 in_reset,
  input logic                 valid,
  input logic                 ready,
  input logic [PAYLOAD_W-1:0] payload
);

  // valid stays up with a stable payload until the transfer
  property p_hold;
    @(posedge clk) disable iff (in_reset) valid && !ready |=> valid && $stable(
      payload
    );
  endproperty

  a_hold :
  assert property (p_hold)
  else $error("%s: valid dropped or payload changed before the transfer", NAME);

endmodule

module ils_mmse_tb_port_checker (
  input logic         clk,
  input logic         rst_n,
  input logic [ 11:0] s_axil_awaddr,
  input logic         s_axil_awvalid,
  input logic         s_axil_awready,
  input logic [ 31:0] s_axil_wdata,
  input logic [  3:0] s_axil_wstrb,
  input logic         s_axil_wvalid,
  input logic         s_axil_wready,
  input logic [  1:0] s_axil_bresp,
  input logic         s_axil_bvalid,
  input logic         s_axil_bready,
  input logic [ 11:0] s_axil_araddr,
  input logic         s_axil_arvalid,
  input logic         s_axil_arready,
  input logic [ 31:0] s_axil_rdata,
  input logic [  1:0] s_axil_rresp,
  input logic         s_axil_rvalid,
  input logic         s_axil_rready,
  input logic [511:0] s_axis_chan_tdata,
  input logic         s_axis_chan_tvalid,
  input logic         s_axis_chan_tready,
  input logic         s_axis_chan_tlast,
  input logic [511:0] s_axis_in_tdata,
  input logic         s_axis_in_tvalid,
  input logic         s_axis_in_tready,
  input logic         s_axis_in_tlast,
  input logic [ 15:0] s_axis_in_tuser,
  input logic [511:0] m_axis_out_tdata,
  input logic         m_axis_out_tvalid,
  input logic         m_axis_out_tready,
  input logic         m_axis_out_tlast,
  input logic [511:0] m_axis_info_tdata,
  input logic         m_axis_info_tvalid,
  input logic         m_axis_info_tready,
  input logic         m_axis_info_tlast,
  input logic         irq
);

  // ===========================================================================
  // Reset window
  // ===========================================================================

  // The two synchronizer stages keep the block in reset for the two edges
  // after rst_n rises, so the outputs must stay low up to the third edge.
  logic [1:0] reset_history_q;
  logic       in_reset;
  logic       outputs_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_history_q <= '0;
    end else begin
      reset_history_q <= {reset_history_q[0], 1'b1};
    end
  end

  assign in_reset = !rst_n || !reset_history_q[1];

  // Flops that power up in their reset state see no reset edge, so they
  // only reset at the first clock edge. The checks on the outputs start
  // after it.
  logic powered_q = 1'b0;

  always_ff @(posedge clk) begin
    powered_q <= 1'b1;
  end

  assign outputs_active = s_axil_awready || s_axil_wready || s_axil_bvalid || s_axil_arready ||
      s_axil_rvalid || s_axis_chan_tready || s_axis_in_tready || m_axis_out_tvalid ||
      m_axis_info_tvalid || irq;

  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!powered_q) in_reset |-> !outputs_active)
  else $error("port: a ready, valid or irq output is high in reset");

  // the reset asserts without a clock edge, checked once the block has run
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    if (!in_reset) begin
      started_q <= 1'b1;
    end
  end

  always @(negedge rst_n) begin
    #(100ps);
    if (!rst_n && started_q === 1'b1) begin
      a_quiet_at_assert :
      assert (!outputs_active)
      else $error("port: outputs still active after the asynchronous reset");
    end
  end

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  ils_mmse_tb_stream_rules #(
    .PAYLOAD_W(513),
    .NAME     ("s_axis_chan")
  ) u_chan_rules (
    .clk     (clk),
    .in_reset(in_reset),
    .valid   (s_axis_chan_tvalid),
    .ready   (s_axis_chan_tready),
    .payload ({s_axis_chan_tlast, s_axis_chan_tdata})
  );

  ils_mmse_tb_stream_rules #(
    .PAYLOAD_W(529),
    .NAME     ("s_axis_in")
  ) u_in_rules (
    .clk     (clk),
    .in_reset(in_reset),
    .valid   (s_axis_in_tvalid),
    .ready   (s_axis_in_tready),
    .payload ({s_axis_in_tuser, s_axis_in_tlast, s_axis_in_tdata})
  );

  ils_mmse_tb_stream_rules #(
    .PAYLOAD_W(513),
    .NAME     ("m_axis_out")
  ) u_out_rules (
    .clk     (clk),
    .in_reset(in_reset),
    .valid   (m_axis_out_tvalid),
    .ready   (m_axis_out_tready),
    .payload ({m_axis_out_tlast, m_axis_out_tdata})
  );

  ils_mmse_tb_stream_rules #(
    .PAYLOAD_W(513),
    .NAME     ("m_axis_info")
  ) u_info_rules (
    .clk     (clk),
    .in_reset(in_reset),
    .valid   (m_axis_info_tvalid),
    .ready   (m_axis_info_tready),
    .payload ({m_axis_info_tlast, m_axis_info_tdata})
  );

  ils_mmse_tb_stream_rules #(
    .PAYLOAD_W(12),
    .NAME     ("s_axil_aw")
  ) u_aw_rules (
    .clk     (clk),
    .in_reset(in_reset),
    .valid   (s_axil_awvalid),
    .ready   (s_axil_awready),
    .payload (s_axil_awaddr)
  );

  ils_mmse_tb_stream_rules #(
    .PAYLOAD_W(36),
    .NAME     ("s_axil_w")
  ) u_w_rules (
    .clk     (clk),
    .in_reset(in_reset),
    .valid   (s_axil_wvalid),
    .ready   (s_axil_wready),
    .payload ({s_axil_wstrb, s_axil_wdata})
  );

  ils_mmse_tb_stream_rules #(
    .PAYLOAD_W(2),
    .NAME     ("s_axil_b")
  ) u_b_rules (
    .clk     (clk),
    .in_reset(in_reset),
    .valid   (s_axil_bvalid),
    .ready   (s_axil_bready),
    .payload (s_axil_bresp)
  );

  ils_mmse_tb_stream_rules #(
    .PAYLOAD_W(12),
    .NAME     ("s_axil_ar")
  ) u_ar_rules (
    .clk     (clk),
    .in_reset(in_reset),
    .valid   (s_axil_arvalid),
    .ready   (s_axil_arready),
    .payload (s_axil_araddr)
  );

  ils_mmse_tb_stream_rules #(
    .PAYLOAD_W(34),
    .NAME     ("s_axil_r")
  ) u_r_rules (
    .clk     (clk),
    .in_reset(in_reset),
    .valid   (s_axil_rvalid),
    .ready   (s_axil_rready),
    .payload ({s_axil_rresp, s_axil_rdata})
  );

  // ===========================================================================
  // AXI4-Lite responses and info records
  // ===========================================================================

  int unsigned addresses_q;
  int unsigned data_q;
  int unsigned reads_open_q;
  logic        info_second_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addresses_q   <= 0;
      data_q        <= 0;
      reads_open_q  <= 0;
      info_second_q <= 1'b0;
    end else if (!in_reset) begin
      addresses_q  <= addresses_q + 32'(s_axil_awvalid && s_axil_awready) -
          32'(s_axil_bvalid && s_axil_bready);
      data_q <= data_q + 32'(s_axil_wvalid && s_axil_wready) - 32'(s_axil_bvalid && s_axil_bready);
      reads_open_q <= reads_open_q + 32'(s_axil_arvalid && s_axil_arready) -
          32'(s_axil_rvalid && s_axil_rready);
      if (m_axis_info_tvalid && m_axis_info_tready) begin
        info_second_q <= !info_second_q;
      end
    end
  end

  a_b_after_request :
  assert property (@(posedge clk) disable iff (in_reset)
                   s_axil_bvalid |-> addresses_q != 0 && data_q != 0)
  else $error("s_axil_b: response before its address and data");

  a_r_after_request :
  assert property (@(posedge clk) disable iff (in_reset) s_axil_rvalid |-> reads_open_q != 0)
  else $error("s_axil_r: data before its address");

  // records are two beats with TLAST on the second only
  a_info_last :
  assert property (@(posedge clk) disable iff (in_reset)
                   m_axis_info_tvalid |-> m_axis_info_tlast == info_second_q)
  else $error("m_axis_info: TLAST not on the second beat of a record");

endmodule
