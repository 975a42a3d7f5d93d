// =============================================================================
// ils_mmse_inv_file.sv : Inversion entry banks and operand network
// =============================================================================

module ils_mmse_inv_file
  import ils_mmse_pkg::*;
  import ils_mmse_inv_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // bank reads of the step, operands one cycle later
  input logic              seq_file_re_p1,
  input bank_read_t        seq_file_read_p1,
  input logic              seq_file_half,
  input logic       [31:0] seq_file_s2,

  // operand selects
  input  lane_sel_t [ LANES-1:0] seq_file_sel_p2,
  input  logic      [LANE_W-1:0] seq_file_sfu_lane_p2,
  input  logic                   seq_file_sfu_port_p2,
  output cf32_t     [ LANES-1:0] file_seq_a_p2,
  output cf32_t     [ LANES-1:0] file_seq_c_p2,
  output cf32_t     [ LANES-1:0] file_seq_acc_p2,
  output logic      [      31:0] file_seq_sfu_p2,

  // lane and special-function writes
  input logic  [ LANES-1:0]             lane_file_we_e7,
  input dst_e  [ LANES-1:0]             lane_file_dst_e7,
  input logic  [ LANES-1:0][BANK_W-1:0] lane_file_word_e7,
  input cf32_t [ LANES-1:0]             lane_file_data_e7,
  input logic                           sfu_file_we_s9,
  input logic                           sfu_file_dst_r_s9,
  input logic  [LANE_W-1:0]             sfu_file_lane_s9,
  input logic  [BANK_W-1:0]             sfu_file_word_s9,
  input logic  [      31:0]             sfu_file_data_s9,

  // beats of A into the receiving half
  input logic               abuf_file_we,
  input logic  [LANE_W-1:0] abuf_file_lane,
  input logic  [HALF_W-1:0] abuf_file_word,
  input cf32_t              abuf_file_data,

  // per-layer values and row scales
  input  logic [ORDER-1:0][31:0] layer_file_scale_q,
  output logic [ORDER-1:0][31:0] file_layer_mu,
  output logic [ORDER-1:0][31:0] file_layer_sd,
  output logic [ORDER-1:0][31:0] file_layer_vd,
  output logic [ORDER-1:0][31:0] file_layer_nk,
  output logic [ORDER-1:0][31:0] file_layer_th,
  output logic [ORDER-1:0][31:0] file_layer_sp
);

  localparam logic [31:0] SIGN = 32'h8000_0000;
  localparam int unsigned HALF_DEPTH = 32;

  // C words take the running half, the per-layer words name their own
  function automatic logic [BANK_W-1:0] cb_word(logic [BANK_W-1:0] word, logic half);
    if (word[HALF_W-1:0] < CB_SCALAR) begin
      return {half, word[HALF_W-1:0]};
    end
    return word;
  endfunction

  function automatic cf32_t constant(logic [SEL_W-1:0] sel);
    cf32_t value;
    value = '0;
    case (sel)
      SEL_NZERO:   value = '{re: SIGN, im: SIGN};
      SEL_ONE:     value.re = F32_ONE;
      SEL_NEG_ONE: value.re = F32_NEG_ONE;
      SEL_S2:      value.re = seq_file_s2;
      SEL_NEG_S2:  value.re = seq_file_s2 ^ SIGN;
      SEL_WEAK:    value.re = F32_WEAK;
      default:     value = '0;
    endcase
    return value;
  endfunction

  // ===========================================================================
  // Lane banks
  // ===========================================================================

  cf32_t [LANES-1:0][BANK_READS-1:0]             cb_data_p2;
  cf32_t [LANES-1:0][BANK_READS-1:0]             lx_data_p2;
  cf32_t [LANES-1:0][BANK_READS-1:0]             mn_data_p2;
  logic  [LANES-1:0][BANK_READS-1:0]             cb_re;
  logic  [LANES-1:0][BANK_READS-1:0][BANK_W-1:0] cb_raddr;
  logic  [LANES-1:0]                             cb_we;
  logic  [LANES-1:0][    BANK_W-1:0]             cb_waddr;
  cf32_t [LANES-1:0]                             cb_wdata;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic lane_we;
    logic sfu_we;
    logic lx_we;
    logic mn_we;

    assign lane_we = lane_file_we_e7[lane] && (lane_file_dst_e7[lane] == DST_CB);
    assign sfu_we  = sfu_file_we_s9 && !sfu_file_dst_r_s9 && (sfu_file_lane_s9 == LANE_W'(lane));
    assign lx_we   = lane_file_we_e7[lane] && (lane_file_dst_e7[lane] == DST_LX);
    assign mn_we   = lane_file_we_e7[lane] && (lane_file_dst_e7[lane] == DST_MN);

    // The schedule keeps lane and special-function writes apart, and a beat
    // of A is taken only in a cycle when neither writes this bank.
    always_comb begin
      cb_we[lane]    = 1'b1;
      cb_waddr[lane] = '0;
      cb_wdata[lane] = abuf_file_data;
      if (lane_we) begin
        cb_waddr[lane] = cb_word(lane_file_word_e7[lane], seq_file_half);
        cb_wdata[lane] = lane_file_data_e7[lane];
      end else if (sfu_we) begin
        cb_waddr[lane] = sfu_file_word_s9;
        cb_wdata[lane] = '{re: sfu_file_data_s9, im: F32_ZERO};
      end else if (abuf_file_we && (abuf_file_lane == LANE_W'(lane))) begin
        cb_waddr[lane] = {!seq_file_half, abuf_file_word};
      end else begin
        cb_we[lane] = 1'b0;
      end
    end

    assign cb_re[lane] = seq_file_read_p1.cb_re[lane] & {BANK_READS{seq_file_re_p1}};

    for (genvar port = 0; port < BANK_READS; port++) begin : g_port
      assign cb_raddr[lane][port] = cb_word(seq_file_read_p1.cb_word[lane][port], seq_file_half);
    end

    ils_ram_rf #(
      .DEPTH    (BANK_DEPTH),
      .WIDTH    ($bits(cf32_t)),
      .READS    (BANK_READS),
      .USE_MACRO(1'b1)
    ) u_cb (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (cb_we[lane]),
      .waddr(cb_waddr[lane]),
      .wdata(cb_wdata[lane]),
      .re   (cb_re[lane]),
      .raddr(cb_raddr[lane]),
      .rdata(cb_data_p2[lane])
    );

    ils_ram_rf #(
      .DEPTH    (HALF_DEPTH),
      .WIDTH    ($bits(cf32_t)),
      .READS    (BANK_READS),
      .USE_MACRO(1'b1)
    ) u_lx (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (lx_we),
      .waddr(lane_file_word_e7[lane][HALF_W-1:0]),
      .wdata(lane_file_data_e7[lane]),
      .re   (seq_file_read_p1.lx_re[lane] & {BANK_READS{seq_file_re_p1}}),
      .raddr(seq_file_read_p1.lx_word[lane]),
      .rdata(lx_data_p2[lane])
    );

    ils_ram_rf #(
      .DEPTH    (HALF_DEPTH),
      .WIDTH    ($bits(cf32_t)),
      .READS    (BANK_READS),
      .USE_MACRO(1'b1)
    ) u_mn (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (mn_we),
      .waddr(lane_file_word_e7[lane][HALF_W-1:0]),
      .wdata(lane_file_data_e7[lane]),
      .re   (seq_file_read_p1.mn_re[lane] & {BANK_READS{seq_file_re_p1}}),
      .raddr(seq_file_read_p1.mn_word[lane]),
      .rdata(mn_data_p2[lane])
    );
  end

  // ===========================================================================
  // r
  // ===========================================================================

  logic [BANK_READS-1:0][31:0] r_data_p2;

  ils_ram_rf #(
    .DEPTH    (ORDER),
    .WIDTH    (32),
    .READS    (BANK_READS),
    .USE_MACRO(1'b0)
  ) u_r (
    .clk  (clk),
    .rst_n(rst_n),
    .we   (sfu_file_we_s9 && sfu_file_dst_r_s9),
    .waddr(sfu_file_word_s9[R_W-1:0]),
    .wdata(sfu_file_data_s9),
    .re   (seq_file_read_p1.r_re & {BANK_READS{seq_file_re_p1}}),
    .raddr(seq_file_read_p1.r_word),
    .rdata(r_data_p2)
  );

  // ===========================================================================
  // Operand network
  // ===========================================================================

  // a reaches every L, X, M and N bank and the own entry bank, c every L, X,
  // M and N bank, r and the own row scales, and acc the own banks only.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_select
    lane_sel_t sel;

    assign sel = seq_file_sel_p2[lane];

    always_comb begin
      file_seq_a_p2[lane] = constant(sel.a);
      if (sel.a < SEL_MN) begin
        file_seq_a_p2[lane] = lx_data_p2[sel.a[3:1]][sel.a[0]];
      end else if (sel.a < SEL_CB) begin
        file_seq_a_p2[lane] = mn_data_p2[sel.a[3:1]][sel.a[0]];
      end else if (sel.a < SEL_R) begin
        file_seq_a_p2[lane] = cb_data_p2[lane][sel.a[0]];
      end
    end

    always_comb begin
      file_seq_c_p2[lane] = constant(sel.c);
      if (sel.c < SEL_MN) begin
        file_seq_c_p2[lane] = lx_data_p2[sel.c[3:1]][sel.c[0]];
      end else if (sel.c < SEL_CB) begin
        file_seq_c_p2[lane] = mn_data_p2[sel.c[3:1]][sel.c[0]];
      end else if ((sel.c >= SEL_R) && (sel.c < SEL_SCALE_LOW)) begin
        file_seq_c_p2[lane] = '{re: r_data_p2[sel.c[0]], im: F32_ZERO};
      end else if (sel.c == SEL_SCALE_LOW) begin
        file_seq_c_p2[lane] = '{re: layer_file_scale_q[lane], im: F32_ZERO};
      end else if (sel.c == SEL_SCALE_HIGH) begin
        file_seq_c_p2[lane] = '{re: layer_file_scale_q[ORDER-1-lane], im: F32_ZERO};
      end
    end

    always_comb begin
      file_seq_acc_p2[lane] = constant(sel.acc);
      if (sel.acc < SEL_MN) begin
        file_seq_acc_p2[lane] = lx_data_p2[lane][sel.acc[0]];
      end else if (sel.acc < SEL_CB) begin
        file_seq_acc_p2[lane] = mn_data_p2[lane][sel.acc[0]];
      end else if (sel.acc < SEL_R) begin
        file_seq_acc_p2[lane] = cb_data_p2[lane][sel.acc[0]];
      end
    end
  end

  assign file_seq_sfu_p2 = cb_data_p2[seq_file_sfu_lane_p2][seq_file_sfu_port_p2].re;

  // ===========================================================================
  // Per-layer values
  // ===========================================================================

  // Copies of the entries that the layer decisions read, written with them
  localparam int unsigned SHADOWS = 6;
  localparam int unsigned SHADOW_NAME[SHADOWS] = '{
    SCALAR_MU,
    SCALAR_SD,
    SCALAR_VD,
    SCALAR_NK,
    SCALAR_TH,
    SCALAR_SP
  };

  logic [31:0] shadow_q[SHADOWS][ORDER];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_shadow_lane
    for (genvar name = 0; name < SHADOWS; name++) begin : g_shadow_name
      localparam logic [HALF_W-1:0] WORD = CB_SCALAR + HALF_W'(SHADOW_NAME[name]);

      always_ff @(posedge clk) begin
        if (cb_we[lane] && (cb_waddr[lane][HALF_W-1:0] == WORD)) begin
          if (cb_waddr[lane][HALF_W]) begin
            shadow_q[name][ORDER-1-lane] <= cb_wdata[lane].re;
          end else begin
            shadow_q[name][lane] <= cb_wdata[lane].re;
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < ORDER; k++) begin
      file_layer_mu[k] = shadow_q[0][k];
      file_layer_sd[k] = shadow_q[1][k];
      file_layer_vd[k] = shadow_q[2][k];
      file_layer_nk[k] = shadow_q[3][k];
      file_layer_th[k] = shadow_q[4][k];
      file_layer_sp[k] = shadow_q[5][k];
    end
  end

endmodule
