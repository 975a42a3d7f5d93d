// =============================================================================
// ils_mmse_inv_file.sv : Inversion operand entries
// =============================================================================

module ils_mmse_inv_file
  import ils_mmse_pkg::*;
  import ils_mmse_inv_pkg::*;
#(
  parameter int unsigned PORTS = 1
) (
  input logic clk,

  // set start, C from the received upper triangle of A
  input logic                      seq_file_load,
  input cf32_t [UPPER_ENTRIES-1:0] abuf_file_entry,
  input logic  [             31:0] seq_file_s2,

  // lane and special-function writes
  input logic  [ LANES-1:0]             lane_file_we,
  input logic  [ LANES-1:0][ADDR_W-1:0] lane_file_addr,
  input cf32_t [ LANES-1:0]             lane_file_data,
  input logic                           sfu_file_we,
  input logic  [ADDR_W-1:0]             sfu_file_addr,
  input logic  [      31:0]             sfu_file_data,

  // reads
  input  logic  [PORTS-1:0][ADDR_W-1:0] seq_file_addr,
  output cf32_t [PORTS-1:0]             file_seq_data,

  // per-layer entries and scales
  input  logic [ORDER-1:0][31:0] layer_file_scale,
  output logic [ORDER-1:0][31:0] file_layer_mu,
  output logic [ORDER-1:0][31:0] file_layer_sd,
  output logic [ORDER-1:0][31:0] file_layer_vd,
  output logic [ORDER-1:0][31:0] file_layer_nk,
  output logic [ORDER-1:0][31:0] file_layer_th,
  output logic [ORDER-1:0][31:0] file_layer_sp
);

  localparam logic [31:0] SIGN = 32'h8000_0000;
  localparam int unsigned LANE_W = $clog2(LANES);

  // ===========================================================================
  // Ownership
  // ===========================================================================

  // Lane p owns rows p and 15 - p of C, L, M and N, columns p and 15 - p of X
  // and the per-layer entries of layers p and 15 - p. It writes only these,
  // and its acc port reads only these.
  function automatic int unsigned row_lane(int unsigned row);
    return (row < LANES) ? row : ORDER - 1 - row;
  endfunction

  function automatic logic [LANES-1:0][COMPLEX_ENTRIES-1:0] complex_owner();
    logic [LANES-1:0][COMPLEX_ENTRIES-1:0] own;
    own = '0;
    for (int unsigned i = 0; i < ORDER; i++) begin
      for (int unsigned j = 0; j <= i; j++) begin
        own[row_lane(i)][BASE_C+i*(i+1)/2+j] = 1'b1;
        own[row_lane(i)][BASE_X+i*(i+1)/2+j] = 1'b1;
        if (j < i) begin
          own[row_lane(i)][BASE_L+i*(i-1)/2+j] = 1'b1;
          own[row_lane(i)][BASE_M+i*(i-1)/2+j] = 1'b1;
          own[row_lane(i)][BASE_N+i*(i-1)/2+j] = 1'b1;
        end
      end
    end
    return own;
  endfunction

  function automatic logic [COMPLEX_ENTRIES-1:0][LANE_W-1:0] complex_lane();
    logic [          LANES-1:0][COMPLEX_ENTRIES-1:0] own;
    logic [COMPLEX_ENTRIES-1:0][         LANE_W-1:0] lane_of;
    own     = complex_owner();
    lane_of = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned entry = 0; entry < COMPLEX_ENTRIES; entry++) begin
        if (own[lane][entry]) begin
          lane_of[entry] = LANE_W'(lane);
        end
      end
    end
    return lane_of;
  endfunction

  function automatic logic [LANES-1:0][SCALAR_ENTRIES-1:0] scalar_owner();
    logic [LANES-1:0][SCALAR_ENTRIES-1:0] own;
    own = '0;
    for (int unsigned entry = 0; entry < SCALAR_ENTRIES; entry++) begin
      own[row_lane(entry%ORDER)][entry] = 1'b1;
    end
    return own;
  endfunction

  function automatic logic [COMPLEX_ENTRIES-1:0] region(int unsigned first, int unsigned last);
    logic [COMPLEX_ENTRIES-1:0] mask;
    for (int unsigned entry = 0; entry < COMPLEX_ENTRIES; entry++) begin
      mask[entry] = (entry >= first) && (entry < last);
    end
    return mask;
  endfunction

  localparam logic [LANES-1:0][COMPLEX_ENTRIES-1:0] OWN_COMPLEX = complex_owner();
  localparam logic [LANES-1:0][SCALAR_ENTRIES-1:0] OWN_SCALAR = scalar_owner();
  localparam logic [COMPLEX_ENTRIES-1:0][LANE_W-1:0] COMPLEX_LANE = complex_lane();
  localparam logic [COMPLEX_ENTRIES-1:0] OWNED = region(BASE_C, BASE_R);
  localparam logic [COMPLEX_ENTRIES-1:0] REGION_C_L = region(BASE_C, BASE_M);
  localparam logic [COMPLEX_ENTRIES-1:0] REGION_M = region(BASE_M, BASE_N);
  localparam logic [COMPLEX_ENTRIES-1:0] REGION_N = region(BASE_N, BASE_X);
  localparam logic [COMPLEX_ENTRIES-1:0] REGION_X = region(BASE_X, BASE_R);

  // ===========================================================================
  // Entries
  // ===========================================================================

  cf32_t                     complex_q  [COMPLEX_ENTRIES];
  logic  [             31:0] scalar_q   [ SCALAR_ENTRIES];

  // Beat n of A holds A_ji for j <= i, which is c_ij = conj(A_ji) below the
  // diagonal and c_jj = A_jj on it.
  cf32_t [UPPER_ENTRIES-1:0] load_entry;

  for (genvar j = 0; j < ORDER; j++) begin : g_load_row
    for (genvar i = j; i < ORDER; i++) begin : g_load_column
      localparam int BEAT = j * ORDER - j * (j - 1) / 2 + i - j;
      localparam int ENTRY = i * (i + 1) / 2 + j;

      assign load_entry[ENTRY].re = abuf_file_entry[BEAT].re;
      assign load_entry[ENTRY].im = abuf_file_entry[BEAT].im ^ ((i != j) ? SIGN : 32'h0);
    end
  end

  always_ff @(posedge clk) begin
    if (seq_file_load) begin
      for (int unsigned entry = 0; entry < UPPER_ENTRIES; entry++) begin
        complex_q[BASE_C+entry] <= load_entry[entry];
      end
    end
    for (int unsigned entry = 0; entry < COMPLEX_ENTRIES; entry++) begin
      if (OWNED[entry] && lane_file_we[COMPLEX_LANE[entry]]
          && (32'(lane_file_addr[COMPLEX_LANE[entry]]) == entry)) begin
        complex_q[entry] <= lane_file_data[COMPLEX_LANE[entry]];
      end
      if ((entry >= BASE_R) && sfu_file_we && (32'(sfu_file_addr) == entry)) begin
        complex_q[entry] <= '{re: sfu_file_data, im: 32'h0};
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < SCALAR_ENTRIES; entry++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (OWN_SCALAR[lane][entry] && lane_file_we[lane]
            && (32'(lane_file_addr[lane]) == BASE_SCALAR + entry)) begin
          scalar_q[entry] <= lane_file_data[lane].re;
        end
      end
      if (sfu_file_we && (32'(sfu_file_addr) == BASE_SCALAR + entry)) begin
        scalar_q[entry] <= sfu_file_data;
      end
    end
  end

  // ===========================================================================
  // Reads
  // ===========================================================================

  function automatic cf32_t read_constant(logic [ADDR_W-1:0] addr);
    cf32_t value;
    value = '0;
    case (addr)
      CONST_NZERO:   value = '{re: SIGN, im: SIGN};
      CONST_ONE:     value.re = F32_ONE;
      CONST_NEG_ONE: value.re = F32_NEG_ONE;
      CONST_S2:      value.re = seq_file_s2;
      CONST_NEG_S2:  value.re = seq_file_s2 ^ SIGN;
      CONST_WEAK:    value.re = F32_WEAK;
      default:       value = '0;
    endcase
    return value;
  endfunction

  // The a and acc ports are AND-OR trees over the entries they reach. The
  // masks are constants, so the entries outside them drop out in synthesis.
  function automatic cf32_t read_owned(logic [ADDR_W-1:0] addr,
                                       logic [COMPLEX_ENTRIES-1:0] reach_complex,
                                       logic [SCALAR_ENTRIES-1:0] reach_scalar);
    cf32_t value;
    value = read_constant(addr);
    for (int unsigned entry = 0; entry < COMPLEX_ENTRIES; entry++) begin
      if (reach_complex[entry] && (32'(addr) == entry)) begin
        value = value | complex_q[entry];
      end
    end
    for (int unsigned entry = 0; entry < SCALAR_ENTRIES; entry++) begin
      if (reach_scalar[entry] && (32'(addr) == BASE_SCALAR + entry)) begin
        value.re = value.re | scalar_q[entry];
      end
    end
    return value;
  endfunction

  // the c port reaches L, M, N and r, and the special-function operand C and
  // the per-layer entries
  function automatic cf32_t read_entry(logic [ADDR_W-1:0] addr, read_e port);
    int unsigned index;
    logic        column_hit;
    cf32_t       value;

    index = 32'(addr);
    column_hit = ((index >= BASE_L) && (index < BASE_X))
               || ((index >= BASE_R) && (index < COMPLEX_ENTRIES));
    value = '0;
    if (port == READ_COLUMN) begin
      if (column_hit) begin
        value = complex_q[addr];
      end else if ((index >= BASE_SCALE) && (index < BASE_SCALE + ORDER)) begin
        value.re = layer_file_scale[addr[3:0]];
      end else begin
        value = read_constant(addr);
      end
    end else if (index < BASE_L) begin
      value = complex_q[addr];
    end else if ((index >= BASE_SCALAR) && (index < STORED_ENTRIES)) begin
      value.re = scalar_q[index-BASE_SCALAR];
    end
    return value;
  endfunction

  // ports a, c and acc of each lane, then the special-function operand
  for (genvar lane = 0; lane < LANES; lane++) begin : g_read
    localparam logic [COMPLEX_ENTRIES-1:0] REACH_A = (OWN_COMPLEX[lane] & REGION_C_L) | REGION_M
                                                   | REGION_X;
    localparam logic [COMPLEX_ENTRIES-1:0] REACH_ACC = OWN_COMPLEX[lane] & ~REGION_N;

    always_comb begin
      file_seq_data[3*lane] = read_owned(seq_file_addr[3*lane], REACH_A, OWN_SCALAR[lane]);
    end

    always_comb begin
      file_seq_data[3*lane+1] = read_entry(seq_file_addr[3*lane+1], READ_COLUMN);
    end

    always_comb begin
      file_seq_data[3*lane+2] = read_owned(seq_file_addr[3*lane+2], REACH_ACC, OWN_SCALAR[lane]);
    end
  end

  always_comb begin
    file_seq_data[PORTS-1] = read_entry(seq_file_addr[PORTS-1], READ_PIVOT);
  end

  always_comb begin
    for (int unsigned k = 0; k < ORDER; k++) begin
      file_layer_mu[k] = scalar_q[SCALAR_MU-BASE_SCALAR+k];
      file_layer_sd[k] = scalar_q[SCALAR_SD-BASE_SCALAR+k];
      file_layer_vd[k] = scalar_q[SCALAR_VD-BASE_SCALAR+k];
      file_layer_nk[k] = scalar_q[SCALAR_NK-BASE_SCALAR+k];
      file_layer_th[k] = scalar_q[SCALAR_TH-BASE_SCALAR+k];
      file_layer_sp[k] = scalar_q[SCALAR_SP-BASE_SCALAR+k];
    end
  end

endmodule
