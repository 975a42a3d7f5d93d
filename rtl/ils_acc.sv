// =============================================================================
// ils_acc.sv : Accumulator file of one compute slot
// =============================================================================

module ils_acc
  import ils_pkg::*;
(
  input  logic               clk,
  input  logic [  ACC_W-1:0] lane_acc_a_idx_r,
  input  logic               lane_acc_a_fwd_r,
  output logic [VDATA_W-1:0] acc_lane_a_data_r,
  input  logic [  ACC_W-1:0] lane_acc_m_idx_r,
  input  logic               lane_acc_m_fwd_r,
  output logic [VDATA_W-1:0] acc_lane_m_data_r,
  input  logic               lane_acc_we_w,
  input  logic [  ACC_W-1:0] lane_acc_idx_w,
  input  logic [VDATA_W-1:0] lane_acc_data_w
);

  logic [ACC_N-1:0][VDATA_W-1:0] accs;

  // ===========================================================================
  // Write
  // ===========================================================================

  for (genvar index = 0; index < ACC_N; index++) begin : g_acc
    always_ff @(posedge clk) begin
      if (lane_acc_we_w && lane_acc_idx_w == ACC_W'(index)) begin
        accs[index] <= lane_acc_data_w;
      end
    end
  end

  // ===========================================================================
  // Read and forward
  // ===========================================================================

  always_comb begin
    acc_lane_a_data_r = lane_acc_a_fwd_r ? lane_acc_data_w : accs[lane_acc_a_idx_r];
    acc_lane_m_data_r = lane_acc_m_fwd_r ? lane_acc_data_w : accs[lane_acc_m_idx_r];
  end

endmodule
