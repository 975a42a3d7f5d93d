// =============================================================================
// ils_agu.sv : Address registers and address generation
// =============================================================================

module ils_agu
  import ils_pkg::*;
  import ils_issue_pkg::*;
(
  input  logic                       clk,
  input  logic                       rst_n,
  input  logic                       issue_agu_clear_i,
  input  logic                       issue_agu_fire_i,
  input  ring_dec_t [RING_UNITS-1:0] issue_agu_ring_i,
  input  logic      [  LS_IMM_W-1:0] issue_agu_imm_i,
  input  logic                       issue_agu_offset_i,
  input  logic                       issue_agu_seta_i,
  input  logic      [    AREG_W-1:0] issue_agu_seta_ar_i,
  input  afield_e                    issue_agu_seta_field_i,
  input  logic      [    ADDR_W-1:0] issue_agu_seta_value_i,
  output logic      [    ADDR_W-1:0] agu_issue_addr_i
);

  // pointer plus four steps and an immediate, less base and length
  localparam int unsigned RING_W = ADDR_W + 4;
  localparam logic signed [RING_W-1:0] RING_ZERO = '0;

  areg_t [    AREG_N-1:0]             areg_q;

  // ===========================================================================
  // Ring units
  // ===========================================================================

  // The sum and both wrapped sums are needed modulo 2^16 only. The two
  // comparisons are separate wide sums of the same operands, so the select
  // waits on one carry chain rather than three.
  logic  [RING_UNITS-1:0][ADDR_W-1:0] ring_result;

  always_comb begin
    for (int unsigned unit = 0; unit < RING_UNITS; unit++) begin
      areg_t                    operand;
      logic signed [RING_W-1:0] step;
      logic signed [RING_W-1:0] increment;
      logic signed [RING_W-1:0] pointer;
      logic signed [RING_W-1:0] base;
      logic signed [RING_W-1:0] length;
      logic signed [RING_W-1:0] below_base;
      logic signed [RING_W-1:0] past_end;
      logic        [ADDR_W-1:0] sum;
      logic        [ADDR_W-1:0] wrap_down;
      logic        [ADDR_W-1:0] wrap_up;

      operand = areg_q[issue_agu_ring_i[unit].ar];
      step = RING_W'($signed(operand.step));
      pointer = $signed(RING_W'(operand.ptr));
      base = $signed(RING_W'(operand.mbase));
      length = $signed(RING_W'(operand.mlen));
      increment = (issue_agu_ring_i[unit].steps[0] ? step : RING_ZERO)
                + (issue_agu_ring_i[unit].steps[1] ? step <<< 1 : RING_ZERO)
                + (issue_agu_ring_i[unit].steps[2] ? step <<< 2 : RING_ZERO)
                + (issue_agu_ring_i[unit].imm_add ? RING_W'($signed(issue_agu_imm_i)) : RING_ZERO);

      below_base = pointer + increment - base;
      past_end = pointer + increment - base - length;
      sum = operand.ptr + increment[ADDR_W-1:0];
      wrap_down = operand.ptr + increment[ADDR_W-1:0] - operand.mlen;
      wrap_up = operand.ptr + increment[ADDR_W-1:0] + operand.mlen;

      if (operand.mlen == '0) begin
        ring_result[unit] = sum;
      end else if (past_end >= 0) begin
        ring_result[unit] = wrap_down;
      end else if (below_base < 0) begin
        ring_result[unit] = wrap_up;
      end else begin
        ring_result[unit] = sum;
      end
    end
  end

  // unit 0 serves the load-store slot
  assign agu_issue_addr_i = issue_agu_offset_i ? ring_result[0]
                                               : areg_q[issue_agu_ring_i[0].ar].ptr;

  // ===========================================================================
  // Registers
  // ===========================================================================

  areg_t [AREG_N-1:0] areg_d;
  logic  [AREG_N-1:0] areg_we;

  always_comb begin
    for (int unsigned areg = 0; areg < AREG_N; areg++) begin
      areg_d[areg]  = areg_q[areg];
      areg_we[areg] = 1'b0;

      for (int unit = int'(RING_UNITS) - 1; unit >= 0; unit--) begin
        if (issue_agu_ring_i[unit].write[areg]) begin
          areg_d[areg].ptr = ring_result[unit];
          areg_we[areg]    = 1'b1;
        end
      end

      if (issue_agu_seta_i && (32'(issue_agu_seta_ar_i) == areg)) begin
        areg_we[areg] = 1'b1;
        case (issue_agu_seta_field_i)
          AFIELD_PTR:   areg_d[areg].ptr = issue_agu_seta_value_i;
          AFIELD_STEP:  areg_d[areg].step = issue_agu_seta_value_i;
          AFIELD_MBASE: areg_d[areg].mbase = issue_agu_seta_value_i;
          default:      areg_d[areg].mlen = issue_agu_seta_value_i;
        endcase
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      areg_q <= '0;
    end else if (issue_agu_clear_i) begin
      areg_q <= '0;
    end else begin
      for (int unsigned areg = 0; areg < AREG_N; areg++) begin
        if (issue_agu_fire_i && areg_we[areg]) begin
          areg_q[areg] <= areg_d[areg];
        end
      end
    end
  end

endmodule
