// =============================================================================
// ils_cmac_elem.sv : Complex multiply-accumulate for one element
// =============================================================================

module ils_cmac_elem
  import ils_pkg::*;
#(
  parameter  logic        FMT   = 1'b0,
  localparam int unsigned WIDTH = FMT ? 16 : 32
) (
  input logic clk,
  input logic rst_n,

  // operands, first execute stage
  input logic                     cmac_elem_valid_e1,
  input cmac_func_e               cmac_elem_func_e1,
  input logic                     cmac_elem_conj_a_e1,
  input logic                     cmac_elem_conj_c_e1,
  input logic                     cmac_elem_neg_e1,
  input logic       [2*WIDTH-1:0] cmac_elem_a_e1,
  input logic       [2*WIDTH-1:0] cmac_elem_c_e1,
  input logic       [2*WIDTH-1:0] cmac_elem_acc_e1,

  // result, seventh execute stage
  output logic   [2*WIDTH-1:0] elem_cmac_result_e7,
  output flags_t               elem_cmac_flags_e7
);

  localparam logic [WIDTH-1:0] SIGN = {1'b1, (WIDTH - 1)'(0)};
  localparam logic [WIDTH-1:0] ONE = FMT ? WIDTH'(16'h3C00) : WIDTH'(32'h3F80_0000);

  // ===========================================================================
  // Operand modifiers
  // ===========================================================================

  logic [WIDTH-1:0] a_re_e1;
  logic [WIDTH-1:0] a_im_e1;
  logic [WIDTH-1:0] c_re_e1;
  logic [WIDTH-1:0] c_im_e1;
  logic             products_e1;

  always_comb begin
    a_re_e1 = cmac_elem_a_e1[WIDTH-1:0] ^ (cmac_elem_neg_e1 ? SIGN : '0);
    a_im_e1     = cmac_elem_a_e1[2*WIDTH-1:WIDTH]
                ^ ((cmac_elem_neg_e1 ^ cmac_elem_conj_a_e1) ? SIGN : '0);
    c_re_e1 = cmac_elem_c_e1[WIDTH-1:0];
    c_im_e1 = cmac_elem_c_e1[2*WIDTH-1:WIDTH] ^ (cmac_elem_conj_c_e1 ? SIGN : '0);
    products_e1 = (cmac_elem_func_e1 == CMAC_MUL) || (cmac_elem_func_e1 == CMAC_MAC);
  end

  // ===========================================================================
  // FMA operands
  // ===========================================================================

  // Add and subtract run x * 1.0 + y through the inner FMA, and the outer FMA
  // adds the product -0 * 1.0, which returns the inner result unchanged
  // (including a zero's sign) with no flags.
  logic [  WIDTH-1:0] inner_re_a_e1;
  logic [  WIDTH-1:0] inner_re_b_e1;
  logic [  WIDTH-1:0] inner_im_a_e1;
  logic [  WIDTH-1:0] inner_im_b_e1;
  logic [  WIDTH-1:0] outer_re_a_e1;
  logic [  WIDTH-1:0] outer_re_b_e1;
  logic [  WIDTH-1:0] outer_im_a_e1;
  logic [  WIDTH-1:0] outer_im_b_e1;
  logic [2*WIDTH-1:0] addend_e1;

  always_comb begin
    inner_re_a_e1 = products_e1 ? (a_im_e1 ^ SIGN) : a_re_e1;
    inner_re_b_e1 = products_e1 ? c_im_e1 : ONE;
    inner_im_a_e1 = a_im_e1;
    inner_im_b_e1 = products_e1 ? c_re_e1 : ONE;
    outer_re_a_e1 = products_e1 ? a_re_e1 : SIGN;
    outer_re_b_e1 = products_e1 ? c_re_e1 : ONE;
    outer_im_a_e1 = products_e1 ? a_re_e1 : SIGN;
    outer_im_b_e1 = products_e1 ? c_im_e1 : ONE;

    // A plain multiply adds -0, so that an exact zero keeps the product's sign
    case (cmac_elem_func_e1)
      CMAC_MAC: addend_e1 = cmac_elem_acc_e1;
      CMAC_ADD: addend_e1 = {c_im_e1, c_re_e1};
      CMAC_SUB: addend_e1 = {c_im_e1 ^ SIGN, c_re_e1 ^ SIGN};
      default:  addend_e1 = {SIGN, SIGN};
    endcase
  end

  // ===========================================================================
  // Valid pipeline
  // ===========================================================================

  logic valid_e2;
  logic valid_e3;
  logic valid_e4;
  logic valid_e5;
  logic valid_e6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_e2 <= 1'b0;
      valid_e3 <= 1'b0;
      valid_e4 <= 1'b0;
      valid_e5 <= 1'b0;
      valid_e6 <= 1'b0;
    end else begin
      valid_e2 <= cmac_elem_valid_e1;
      valid_e3 <= valid_e2;
      valid_e4 <= valid_e3;
      valid_e5 <= valid_e4;
      valid_e6 <= valid_e5;
    end
  end

  // ===========================================================================
  // Addend delay to the inner add stage
  // ===========================================================================

  logic [2*WIDTH-1:0] addend_e2;
  logic [2*WIDTH-1:0] addend_e3;

  always_ff @(posedge clk) begin
    if (cmac_elem_valid_e1) begin
      addend_e2 <= addend_e1;
    end
    if (valid_e2) begin
      addend_e3 <= addend_e2;
    end
  end

  // ===========================================================================
  // Inner FMAs
  // ===========================================================================

  logic   [WIDTH-1:0] inner_re_e5;
  logic   [WIDTH-1:0] inner_im_e5;
  flags_t             inner_re_flags_e5;
  flags_t             inner_im_flags_e5;

  ils_fma #(
    .FMT       (FMT),
    .PROD_DELAY(0)
  ) u_fma_inner_re (
    .clk                (clk),
    .rst_n              (rst_n),
    .cmac_fma_valid_mul1(cmac_elem_valid_e1),
    .cmac_fma_a_mul1    (inner_re_a_e1),
    .cmac_fma_b_mul1    (inner_re_b_e1),
    .cmac_fma_c_add     (addend_e3[WIDTH-1:0]),
    .fma_cmac_result_out(inner_re_e5),
    .fma_cmac_flags_out (inner_re_flags_e5)
  );

  ils_fma #(
    .FMT       (FMT),
    .PROD_DELAY(0)
  ) u_fma_inner_im (
    .clk                (clk),
    .rst_n              (rst_n),
    .cmac_fma_valid_mul1(cmac_elem_valid_e1),
    .cmac_fma_a_mul1    (inner_im_a_e1),
    .cmac_fma_b_mul1    (inner_im_b_e1),
    .cmac_fma_c_add     (addend_e3[2*WIDTH-1:WIDTH]),
    .fma_cmac_result_out(inner_im_e5),
    .fma_cmac_flags_out (inner_im_flags_e5)
  );

  // ===========================================================================
  // Outer FMAs, products formed beside the inner ones
  // ===========================================================================

  logic   [WIDTH-1:0] outer_re_e7;
  logic   [WIDTH-1:0] outer_im_e7;
  flags_t             outer_re_flags_e7;
  flags_t             outer_im_flags_e7;

  ils_fma #(
    .FMT       (FMT),
    .PROD_DELAY(2)
  ) u_fma_outer_re (
    .clk                (clk),
    .rst_n              (rst_n),
    .cmac_fma_valid_mul1(cmac_elem_valid_e1),
    .cmac_fma_a_mul1    (outer_re_a_e1),
    .cmac_fma_b_mul1    (outer_re_b_e1),
    .cmac_fma_c_add     (inner_re_e5),
    .fma_cmac_result_out(outer_re_e7),
    .fma_cmac_flags_out (outer_re_flags_e7)
  );

  ils_fma #(
    .FMT       (FMT),
    .PROD_DELAY(2)
  ) u_fma_outer_im (
    .clk                (clk),
    .rst_n              (rst_n),
    .cmac_fma_valid_mul1(cmac_elem_valid_e1),
    .cmac_fma_a_mul1    (outer_im_a_e1),
    .cmac_fma_b_mul1    (outer_im_b_e1),
    .cmac_fma_c_add     (inner_im_e5),
    .fma_cmac_result_out(outer_im_e7),
    .fma_cmac_flags_out (outer_im_flags_e7)
  );

  // ===========================================================================
  // Flags
  // ===========================================================================

  flags_t inner_flags_e6;
  flags_t inner_flags_e7;

  always_ff @(posedge clk) begin
    if (valid_e5) begin
      inner_flags_e6 <= inner_re_flags_e5 | inner_im_flags_e5;
    end
    if (valid_e6) begin
      inner_flags_e7 <= inner_flags_e6;
    end
  end

  assign elem_cmac_result_e7 = {outer_im_e7, outer_re_e7};
  assign elem_cmac_flags_e7  = inner_flags_e7 | outer_re_flags_e7 | outer_im_flags_e7;

endmodule
