// =============================================================================
// ils_mmse_inv_layer.sv : Layer drop decisions, scales and values
// =============================================================================

module ils_mmse_inv_layer
  import ils_mmse_pkg::*;
  import ils_mmse_inv_pkg::*;
(
  input logic clk,
  input logic seq_layer_en,

  input mode_e           seq_layer_mode,
  input logic  [K_W-1:0] seq_layer_k,

  input logic [ORDER-1:0][31:0] file_layer_mu,
  input logic [ORDER-1:0][31:0] file_layer_sd,
  input logic [ORDER-1:0][31:0] file_layer_vd,
  input logic [ORDER-1:0][31:0] file_layer_nk,
  input logic [ORDER-1:0][31:0] file_layer_th,
  input logic [ORDER-1:0][31:0] file_layer_sp,

  // row scales, one cycle behind the entries
  output logic [ORDER-1:0][31:0] layer_file_scale_q,
  output logic [ORDER-1:0][31:0] layer_seq_value,
  output logic [ORDER-1:0]       layer_seq_dropped
);

  function automatic logic is_nan(logic [30:0] magnitude);
    return magnitude > 31'h7F80_0000;
  endfunction

  // ordered compare of two numbers that are not NaN, with -0 equal to +0
  function automatic logic less_equal(logic [31:0] left, logic [31:0] right);
    if ((left[30:0] == '0) && (right[30:0] == '0)) begin
      return 1'b1;
    end
    if (left[31] != right[31]) begin
      return left[31];
    end
    if (!left[31]) begin
      return left[30:0] <= right[30:0];
    end
    return left[30:0] >= right[30:0];
  endfunction

  // ===========================================================================
  // Decisions
  // ===========================================================================

  logic [ORDER-1:0]       active;
  logic [ORDER-1:0]       drop;
  logic [ORDER-1:0][31:0] scale;

  always_comb begin
    for (int unsigned k = 0; k < ORDER; k++) begin
      active[k] = 32'(k) < 32'(seq_layer_k);
      if (seq_layer_mode == MODE_PRECODE) begin
        drop[k] = is_nan(file_layer_nk[k][30:0]) ||
          (!is_nan(file_layer_th[k][30:0]) && less_equal(file_layer_nk[k], file_layer_th[k]));
      end else begin
        drop[k] = is_nan(file_layer_mu[k][30:0]) || less_equal(file_layer_mu[k], F32_WEAK);
      end
      if (!active[k] || drop[k]) begin
        scale[k]           = F32_ZERO;
        layer_seq_value[k] = F32_ZERO;
      end else if (seq_layer_mode == MODE_PRECODE) begin
        scale[k]           = file_layer_sp[k];
        layer_seq_value[k] = file_layer_sp[k];
      end else begin
        scale[k]           = file_layer_sd[k];
        layer_seq_value[k] = file_layer_vd[k];
      end
      layer_seq_dropped[k] = active[k] && drop[k];
    end
  end

  always_ff @(posedge clk) begin
    if (seq_layer_en) begin
      layer_file_scale_q <= scale;
    end
  end

endmodule
