// =============================================================================
// ils_mmse_csr_formal.sv : Response proof harness for the MMSE register port
// =============================================================================

// Every input is free. The master need not hold VALID or its payload, and
// BREADY and RREADY may stay low for any time.
module ils_mmse_csr_formal
  import ils_mmse_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic [  AXIL_ADDR_W-1:0] s_axil_awaddr,
  input logic                     s_axil_awvalid,
  input logic [  AXIL_DATA_W-1:0] s_axil_wdata,
  input logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
  input logic                     s_axil_wvalid,
  input logic                     s_axil_bready,
  input logic [  AXIL_ADDR_W-1:0] s_axil_araddr,
  input logic                     s_axil_arvalid,
  input logic                     s_axil_rready,

  input logic    chan_csr_set_start,
  input logic    apply_csr_busy,
  input logic    apply_csr_stall_weight,
  input logic    apply_csr_stall_input,
  input logic    apply_csr_stall_output,
  input logic    apply_csr_re_in,
  input logic    apply_csr_re_out,
  input logic    apply_csr_set_done,
  input status_t apply_csr_set_status,
  input logic    apply_csr_sample_old
);

  // Requests held by the harness per channel. The block holds at most two
  // writes (one answered and waiting for BREADY, one behind it) and one read.
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned PENDING_W = 2;

  // A complete write waits at most this many cycles with B free
  localparam int unsigned WRITE_WAIT_MAX = 1;
  localparam int unsigned WAIT_W = 2;

  // ===========================================================================
  // Design
  // ===========================================================================

  logic                   s_axil_awready;
  logic                   s_axil_wready;
  logic [            1:0] s_axil_bresp;
  logic                   s_axil_bvalid;
  logic                   s_axil_arready;
  logic [AXIL_DATA_W-1:0] s_axil_rdata;
  logic [            1:0] s_axil_rresp;
  logic                   s_axil_rvalid;
  logic                   csr_chan_enable;
  logic                   irq;

  ils_mmse_csr u_csr (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .s_axil_awaddr         (s_axil_awaddr),
    .s_axil_awvalid        (s_axil_awvalid),
    .s_axil_awready        (s_axil_awready),
    .s_axil_wdata          (s_axil_wdata),
    .s_axil_wstrb          (s_axil_wstrb),
    .s_axil_wvalid         (s_axil_wvalid),
    .s_axil_wready         (s_axil_wready),
    .s_axil_bresp          (s_axil_bresp),
    .s_axil_bvalid         (s_axil_bvalid),
    .s_axil_bready         (s_axil_bready),
    .s_axil_araddr         (s_axil_araddr),
    .s_axil_arvalid        (s_axil_arvalid),
    .s_axil_arready        (s_axil_arready),
    .s_axil_rdata          (s_axil_rdata),
    .s_axil_rresp          (s_axil_rresp),
    .s_axil_rvalid         (s_axil_rvalid),
    .s_axil_rready         (s_axil_rready),
    .csr_chan_enable       (csr_chan_enable),
    .chan_csr_set_start    (chan_csr_set_start),
    .apply_csr_busy        (apply_csr_busy),
    .apply_csr_stall_weight(apply_csr_stall_weight),
    .apply_csr_stall_input (apply_csr_stall_input),
    .apply_csr_stall_output(apply_csr_stall_output),
    .apply_csr_re_in       (apply_csr_re_in),
    .apply_csr_re_out      (apply_csr_re_out),
    .apply_csr_set_done    (apply_csr_set_done),
    .apply_csr_set_status  (apply_csr_set_status),
    .apply_csr_sample_old  (apply_csr_sample_old),
    .irq                   (irq)
  );

  // ===========================================================================
  // Register map reference
  // ===========================================================================

  // Offsets listed in the register map, address bits [1:0] ignored
  function automatic logic listed(logic [AXIL_ADDR_W-1:0] address);
    logic [AXIL_ADDR_W-1:0] offset;
    offset = {address[AXIL_ADDR_W-1:2], 2'b00};
    return offset inside {REG_ID, REG_CONTROL, REG_STATUS, REG_ERROR, REG_IRQ_ENABLE}
        || (offset >= REG_CYCLES && offset <= REG_STALL_OUTPUT);
  endfunction

  // Bits that read as zero
  function automatic logic [AXIL_DATA_W-1:0] unused_bits(logic [AXIL_ADDR_W-1:0] address);
    logic [AXIL_ADDR_W-1:0] offset;
    offset = {address[AXIL_ADDR_W-1:2], 2'b00};
    unique case (offset)
      REG_CONTROL:    return ~AXIL_DATA_W'(32'h1);
      REG_STATUS:     return ~AXIL_DATA_W'(32'h3);
      REG_ERROR:      return ~AXIL_DATA_W'((1 << ERROR_W) - 1);
      REG_IRQ_ENABLE: return ~AXIL_DATA_W'((1 << ERROR_W) - 1);
      default:        return listed(address) ? '0 : '1;
    endcase
  endfunction

  // ===========================================================================
  // Requests taken and responses owed
  // ===========================================================================

  typedef struct packed {
    logic                   is_id;
    logic [1:0]             resp;
    logic [AXIL_DATA_W-1:0] zero_mask;
  } read_expect_t;

  logic aw_take;
  logic w_take;
  logic b_take;
  logic ar_take;
  logic r_take;

  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take  = s_axil_wvalid && s_axil_wready;
  assign b_take  = s_axil_bvalid && s_axil_bready;
  assign ar_take = s_axil_arvalid && s_axil_arready;
  assign r_take  = s_axil_rvalid && s_axil_rready;

  logic                           first_q = 1'b1;
  logic         [QUEUE_DEPTH-1:0] aw_listed_q;
  logic         [QUEUE_DEPTH-1:0] w_whole_q;
  logic         [  PENDING_W-1:0] aw_pending_q;
  logic         [  PENDING_W-1:0] w_pending_q;
  logic         [  PENDING_W-1:0] ar_pending_q;
  read_expect_t                   read_expect_q;
  logic         [     WAIT_W-1:0] write_wait_q;
  logic                           b_hold_q;
  logic         [            1:0] b_hold_resp_q;
  logic                           r_hold_q;
  logic         [            1:0] r_hold_resp_q;
  logic         [AXIL_DATA_W-1:0] r_hold_data_q;
  logic         [QUEUE_DEPTH-1:0] aw_listed_next;
  logic         [QUEUE_DEPTH-1:0] w_whole_next;
  logic         [  PENDING_W-1:0] aw_pending_next;
  logic         [  PENDING_W-1:0] w_pending_next;
  logic                           write_owed;
  logic         [            1:0] write_resp;

  // oldest write owed and its response
  assign write_owed = aw_pending_q != '0 && w_pending_q != '0;

  always_comb begin
    if (!aw_listed_q[0]) begin
      write_resp = RESP_DECERR;
    end else if (!w_whole_q[0]) begin
      write_resp = RESP_SLVERR;
    end else begin
      write_resp = RESP_OKAY;
    end
  end

  // Address and data queues, oldest at entry 0, popped by the B handshake
  always_comb begin
    aw_listed_next  = aw_listed_q;
    w_whole_next    = w_whole_q;
    aw_pending_next = aw_pending_q;
    w_pending_next  = w_pending_q;
    if (b_take) begin
      aw_listed_next  = aw_listed_q >> 1;
      w_whole_next    = w_whole_q >> 1;
      aw_pending_next = aw_pending_q - 1'b1;
      w_pending_next  = w_pending_q - 1'b1;
    end
    if (aw_take && aw_pending_next < PENDING_W'(QUEUE_DEPTH)) begin
      aw_listed_next[aw_pending_next[0]] = listed(s_axil_awaddr);
      aw_pending_next                    = aw_pending_next + 1'b1;
    end
    if (w_take && w_pending_next < PENDING_W'(QUEUE_DEPTH)) begin
      w_whole_next[w_pending_next[0]] = s_axil_wstrb == '1;
      w_pending_next                  = w_pending_next + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_listed_q   <= '0;
      w_whole_q     <= '0;
      aw_pending_q  <= '0;
      w_pending_q   <= '0;
      ar_pending_q  <= '0;
      read_expect_q <= '0;
      write_wait_q  <= '0;
      b_hold_q      <= 1'b0;
      b_hold_resp_q <= '0;
      r_hold_q      <= 1'b0;
      r_hold_resp_q <= '0;
      r_hold_data_q <= '0;
    end else begin
      aw_listed_q  <= aw_listed_next;
      w_whole_q    <= w_whole_next;
      aw_pending_q <= aw_pending_next;
      w_pending_q  <= w_pending_next;
      ar_pending_q <= ar_pending_q + PENDING_W'(ar_take) - PENDING_W'(r_take);
      if (ar_take) begin
        read_expect_q.is_id     <= {s_axil_araddr[AXIL_ADDR_W-1:2], 2'b00} == REG_ID;
        read_expect_q.resp      <= listed(s_axil_araddr) ? RESP_OKAY : RESP_DECERR;
        read_expect_q.zero_mask <= unused_bits(s_axil_araddr);
      end
      write_wait_q  <= (write_owed && !s_axil_bvalid) ? write_wait_q + 1'b1 : '0;
      b_hold_q      <= s_axil_bvalid && !s_axil_bready;
      b_hold_resp_q <= s_axil_bresp;
      r_hold_q      <= s_axil_rvalid && !s_axil_rready;
      r_hold_resp_q <= s_axil_rresp;
      r_hold_data_q <= s_axil_rdata;
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  // Reset in the first cycle, and again at any later cycle
  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  always_comb begin
    if (rst_n) begin
      // no more requests taken than the block can hold
      assert (aw_pending_q <= PENDING_W'(QUEUE_DEPTH));
      assert (w_pending_q <= PENDING_W'(QUEUE_DEPTH));
      assert (ar_pending_q <= PENDING_W'(1));
      assert (!aw_take || aw_pending_q < PENDING_W'(QUEUE_DEPTH) || b_take);
      assert (!w_take || w_pending_q < PENDING_W'(QUEUE_DEPTH) || b_take);
      assert (!ar_take || ar_pending_q == '0 || r_take);

      // a response only for a request owed, in order, with its code
      assert (!s_axil_bvalid || write_owed);
      assert (!s_axil_bvalid || s_axil_bresp == write_resp);
      assert (!s_axil_rvalid || ar_pending_q != '0);
      assert (!s_axil_rvalid || s_axil_rresp == read_expect_q.resp);
      assert (!s_axil_rvalid || (s_axil_rdata & read_expect_q.zero_mask) == '0);
      assert (!s_axil_rvalid || !read_expect_q.is_id || s_axil_rdata == 32'h0100_1040);

      // response held until taken
      assert (!b_hold_q || (s_axil_bvalid && s_axil_bresp == b_hold_resp_q));
      assert (!r_hold_q || (s_axil_rvalid && s_axil_rresp == r_hold_resp_q && s_axil_rdata == r_hold_data_q));

      // bounded response
      assert (!write_owed || s_axil_bvalid || write_wait_q < WAIT_W'(WRITE_WAIT_MAX));
      assert (ar_pending_q == '0 || s_axil_rvalid);
    end
  end

endmodule
