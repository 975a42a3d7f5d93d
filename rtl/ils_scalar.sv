// =============================================================================
// ils_scalar.sv : Scalar registers and scalar ALU
// =============================================================================

module ils_scalar
  import ils_pkg::*;
  import ils_issue_pkg::*;
(
  input  logic                         clk,
  input  logic                         rst_n,
  input  logic                         issue_scalar_clear_i,
  input  logic                         issue_scalar_fire_i,
  input  sc_alu_dec_t                  issue_scalar_op_i,
  input  logic        [    SREG_W-1:0] issue_scalar_splat_hi_i,
  input  logic        [    SREG_W-1:0] issue_scalar_splat_lo_i,
  input  logic        [    SREG_W-1:0] issue_scalar_lane_reg_i,
  output logic        [   VDATA_W-1:0] scalar_issue_splat_i,
  output logic        [LANE_IDX_W-1:0] scalar_issue_lane_i,
  output logic        [    ADDR_W-1:0] scalar_issue_value_i,
  output logic                         scalar_issue_count_zero_i
);

  localparam int unsigned SHIFT_W = 5;

  logic [ SREG_N-1:0][SDATA_W-1:0] sreg_q;
  logic [ SREG_N-1:0]              sreg_zero_q;

  // ===========================================================================
  // Read ports
  // ===========================================================================

  logic [SDATA_W-1:0]              operand_a;
  logic [SDATA_W-1:0]              operand_b;

  assign operand_a = sreg_q[issue_scalar_op_i.rs1];
  assign operand_b = sreg_q[issue_scalar_op_i.rs2];

  assign scalar_issue_splat_i = {sreg_q[issue_scalar_splat_hi_i], sreg_q[issue_scalar_splat_lo_i]};
  assign scalar_issue_lane_i = sreg_q[issue_scalar_lane_reg_i][LANE_IDX_W-1:0];
  assign scalar_issue_value_i = operand_b[ADDR_W-1:0];

  // The loop count test reads a flag kept with each register, so the zero
  // test of a register count is not on the address path of its bundle.
  assign scalar_issue_count_zero_i = sreg_zero_q[issue_scalar_op_i.rs2];

  // ===========================================================================
  // ALU
  // ===========================================================================

  logic [SDATA_W-1:0] alu_result;
  logic [SDATA_W-1:0] result;
  logic [SHIFT_W-1:0] shift;
  logic               less_signed;
  logic               less_unsigned;

  assign shift         = operand_b[SHIFT_W-1:0];
  assign less_signed   = $signed(operand_a) < $signed(operand_b);
  assign less_unsigned = operand_a < operand_b;

  always_comb begin
    case (issue_scalar_op_i.alu_func)
      ALU_ADD:  alu_result = operand_a + operand_b;
      ALU_SUB:  alu_result = operand_a - operand_b;
      ALU_AND:  alu_result = operand_a & operand_b;
      ALU_OR:   alu_result = operand_a | operand_b;
      ALU_XOR:  alu_result = operand_a ^ operand_b;
      ALU_SLL:  alu_result = operand_a << shift;
      ALU_SRL:  alu_result = operand_a >> shift;
      ALU_SRA:  alu_result = $unsigned($signed(operand_a) >>> shift);
      ALU_SLT:  alu_result = SDATA_W'(less_signed);
      ALU_SLTU: alu_result = SDATA_W'(less_unsigned);
      ALU_MIN:  alu_result = less_signed ? operand_a : operand_b;
      default:  alu_result = less_signed ? operand_b : operand_a;
    endcase
  end

  always_comb begin
    case (issue_scalar_op_i.func)
      SC_ALU:  result = alu_result;
      SC_ADDI: result = operand_a + issue_scalar_op_i.imm;
      SC_MOVI: result = issue_scalar_op_i.imm;
      default: result = {issue_scalar_op_i.imm[SDATA_W-1:16], operand_a[15:0]};
    endcase
  end

  // ===========================================================================
  // Register file
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sreg_q <= '0;
    end else if (issue_scalar_clear_i) begin
      sreg_q <= '0;
    end else if (issue_scalar_fire_i && issue_scalar_op_i.sreg_we) begin
      sreg_q[issue_scalar_op_i.rd] <= result;
    end
  end

  // loop count bits of each register are zero
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sreg_zero_q <= '1;
    end else if (issue_scalar_clear_i) begin
      sreg_zero_q <= '1;
    end else if (issue_scalar_fire_i && issue_scalar_op_i.sreg_we) begin
      sreg_zero_q[issue_scalar_op_i.rd] <= result[LOOP_COUNT_W-1:0] == '0;
    end
  end

endmodule
