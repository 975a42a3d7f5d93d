// =============================================================================
// ils_mmse_stream_binds.sv : Stream checkers bound to the MMSE ports
// =============================================================================

// The rules hold against the reset copy of the unit that drives the port,
// which gates that unit's ready and valid outputs.

bind ils_mmse ils_mmse_stream_checker #(
  .NAME    ("ils_mmse s_axis_chan"),
  .DATA_W  (ils_mmse_pkg::BEAT_W),
  .USER_W  (0),
  .OUTBOUND(1'b0)
) u_chan_stream_checker (
  .clk   (clk),
  .rst_n (sync_unit_rst_n[RESET_CHAN]),
  .tdata (s_axis_chan_tdata),
  .tvalid(s_axis_chan_tvalid),
  .tready(s_axis_chan_tready),
  .tlast (s_axis_chan_tlast),
  .tuser (1'b0)
);

bind ils_mmse ils_mmse_stream_checker #(
  .NAME    ("ils_mmse s_axis_in"),
  .DATA_W  (ils_mmse_pkg::BEAT_W),
  .USER_W  (ils_mmse_pkg::SEQ_W),
  .OUTBOUND(1'b0)
) u_in_stream_checker (
  .clk   (clk),
  .rst_n (sync_unit_rst_n[RESET_APPLY]),
  .tdata (s_axis_in_tdata),
  .tvalid(s_axis_in_tvalid),
  .tready(s_axis_in_tready),
  .tlast (s_axis_in_tlast),
  .tuser (s_axis_in_tuser)
);

bind ils_mmse ils_mmse_stream_checker #(
  .NAME    ("ils_mmse m_axis_out"),
  .DATA_W  (ils_mmse_pkg::BEAT_W),
  .USER_W  (0),
  .OUTBOUND(1'b1)
) u_out_stream_checker (
  .clk   (clk),
  .rst_n (sync_unit_rst_n[RESET_APPLY]),
  .tdata (m_axis_out_tdata),
  .tvalid(m_axis_out_tvalid),
  .tready(m_axis_out_tready),
  .tlast (m_axis_out_tlast),
  .tuser (1'b0)
);

bind ils_mmse ils_mmse_stream_checker #(
  .NAME    ("ils_mmse m_axis_info"),
  .DATA_W  (ils_mmse_pkg::BEAT_W),
  .USER_W  (0),
  .OUTBOUND(1'b1)
) u_info_stream_checker (
  .clk   (clk),
  .rst_n (sync_unit_rst_n[RESET_APPLY]),
  .tdata (m_axis_info_tdata),
  .tvalid(m_axis_info_tvalid),
  .tready(m_axis_info_tready),
  .tlast (m_axis_info_tlast),
  .tuser (1'b0)
);
