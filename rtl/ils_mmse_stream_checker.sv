// =============================================================================
// ils_mmse_stream_checker.sv : AXI4-Stream handshake rule assertions
// =============================================================================

module ils_mmse_stream_checker #(
  parameter string       NAME     = "stream",
  parameter int unsigned DATA_W   = 512,
  parameter int unsigned USER_W   = 0,
  parameter bit          OUTBOUND = 1'b1
) (
  input logic                                  clk,
  // The reset is sampled by the reset checks as well.
  /* verilator lint_off SYNCASYNCNET */
  input logic                                  rst_n,
  /* verilator lint_on SYNCASYNCNET */
  input logic [                    DATA_W-1:0] tdata,
  input logic                                  tvalid,
  input logic                                  tready,
  input logic                                  tlast,
  // tied off when USER_W is 0
  input logic [(USER_W == 0 ? 1 : USER_W)-1:0] tuser
);

  localparam int unsigned USER_PORT_W = (USER_W == 0) ? 1 : USER_W;

  logic [USER_PORT_W-1:0] user;
  logic                   transfer;

  assign user     = (USER_W == 0) ? '0 : tuser;
  assign transfer = tvalid && tready;

  // ===========================================================================
  // Reset
  // ===========================================================================

  // The block drives TVALID of its outputs and TREADY of its inputs. The
  // reset checks start at the second clock. A synchronized reset that
  // is already low at power-up gives the flops behind it no edge, so the
  // simulator resets them only at the first clock.
  if (OUTBOUND) begin : g_outbound
    a_reset_quiet :
    assert property (@(posedge clk) ##1 !rst_n |-> !tvalid)
    else $error("%s: TVALID high in reset", NAME);
  end else begin : g_inbound
    a_reset_quiet :
    assert property (@(posedge clk) ##1 !rst_n |-> !tready)
    else $error("%s: TREADY high in reset", NAME);
  end

  // ===========================================================================
  // Handshake
  // ===========================================================================

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tvalid))
  else $error("%s: TVALID unknown", NAME);

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tready))
  else $error("%s: TREADY unknown", NAME);

  a_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> !$isunknown({tdata, tlast, user}))
  else $error("%s: TDATA, TLAST or TUSER unknown while TVALID is high", NAME);

  a_valid_hold :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid)
  else $error("%s: TVALID dropped before the beat transferred", NAME);

  a_payload_hold :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(
    tdata
  ) && $stable(
    tlast
  ) && $stable(
    user
  ))
  else $error("%s: TDATA, TLAST or TUSER changed before the beat transferred", NAME);

  // ===========================================================================
  // Coverage
  // ===========================================================================

  c_wait :
  cover property (@(posedge clk) disable iff (!rst_n) tvalid && !tready);

  c_last :
  cover property (@(posedge clk) disable iff (!rst_n) transfer && tlast);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) transfer ##1 transfer);

endmodule
