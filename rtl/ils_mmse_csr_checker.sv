// =============================================================================
// ils_mmse_csr_checker.sv : MMSE register block assertions
// =============================================================================

module ils_mmse_csr_checker
  import ils_mmse_pkg::*;
#(
  parameter int unsigned COUNTERS = 8
) (
  input logic                                     clk,
  // The reset is sampled by the reset checks as well.
  /* verilator lint_off SYNCASYNCNET */
  input logic                                     rst_n,
  /* verilator lint_on SYNCASYNCNET */
  input logic    [  AXIL_ADDR_W-1:0]              s_axil_awaddr,
  input logic                                     s_axil_awvalid,
  input logic                                     s_axil_awready,
  input logic    [  AXIL_DATA_W-1:0]              s_axil_wdata,
  input logic    [AXIL_DATA_W/8-1:0]              s_axil_wstrb,
  input logic                                     s_axil_wvalid,
  input logic                                     s_axil_wready,
  input logic    [              1:0]              s_axil_bresp,
  input logic                                     s_axil_bvalid,
  input logic                                     s_axil_bready,
  input logic    [  AXIL_ADDR_W-1:0]              s_axil_araddr,
  input logic                                     s_axil_arvalid,
  input logic                                     s_axil_arready,
  input logic    [  AXIL_DATA_W-1:0]              s_axil_rdata,
  input logic    [              1:0]              s_axil_rresp,
  input logic                                     s_axil_rvalid,
  input logic                                     s_axil_rready,
  input logic                                     irq,
  input logic                                     chan_csr_set_start,
  input logic                                     apply_csr_set_done,
  input status_t                                  apply_csr_set_status,
  input logic                                     apply_csr_sample_old,
  input logic    [      ERROR_W-1:0]              error,
  input logic    [      ERROR_W-1:0]              error_clear,
  input logic    [      ERROR_W-1:0]              irq_enable,
  input logic                                     busy,
  input logic                                     counter_clear,
  input logic    [     COUNTERS-1:0][COUNT_W-1:0] counters
);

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

  // ===========================================================================
  // Reset
  // ===========================================================================

  // The reset checks start at the second clock. A synchronized reset that
  // is already low at power-up gives the flops behind it no edge, so the
  // simulator resets them only at the first clock.
  a_reset_quiet :
  assert property (@(posedge clk)
    ##1 !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready
               && !s_axil_bvalid && !s_axil_rvalid && !irq)
  else $error("ils_mmse_csr: ready, valid or irq high in reset");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
    {s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid, s_axil_rvalid, irq}
  ))
  else $error("ils_mmse_csr: ready, valid or irq unknown");

  // ===========================================================================
  // Host obligations
  // ===========================================================================

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
    s_axil_awaddr
  ))
  else $error("ils_mmse_csr: host dropped or changed AW before it was taken");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_wvalid && !s_axil_wready
    |=> s_axil_wvalid && $stable(
    s_axil_wdata
  ) && $stable(
    s_axil_wstrb
  ))
  else $error("ils_mmse_csr: host dropped or changed W before it was taken");

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
    s_axil_araddr
  ))
  else $error("ils_mmse_csr: host dropped or changed AR before it was taken");

  // ===========================================================================
  // Responses
  // ===========================================================================

  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
    s_axil_bresp
  ))
  else $error("ils_mmse_csr: write response dropped or changed before it was taken");

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && !s_axil_rready
    |=> s_axil_rvalid && $stable(
    s_axil_rdata
  ) && $stable(
    s_axil_rresp
  ))
  else $error("ils_mmse_csr: read response dropped or changed before it was taken");

  a_bresp_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid |-> s_axil_bresp inside {RESP_OKAY, RESP_SLVERR, RESP_DECERR})
  else $error("ils_mmse_csr: write response code %0d", s_axil_bresp);

  a_rresp_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid |-> s_axil_rresp inside {RESP_OKAY, RESP_DECERR})
  else $error("ils_mmse_csr: read response code %0d", s_axil_rresp);

  a_decerr_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && s_axil_rresp == RESP_DECERR |-> s_axil_rdata == '0)
  else $error("ils_mmse_csr: read of an unlisted offset returned data");

  // ===========================================================================
  // One response per request
  // ===========================================================================

  // Requests taken and not yet answered. A write is answered once both its
  // address and its data have been taken.
  localparam int unsigned OPEN_W = 4;

  logic [OPEN_W-1:0] aw_open_q;
  logic [OPEN_W-1:0] w_open_q;
  logic [OPEN_W-1:0] ar_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open_q <= '0;
      w_open_q  <= '0;
      ar_open_q <= '0;
    end else begin
      aw_open_q <= aw_open_q + OPEN_W'(aw_take) - OPEN_W'(b_take);
      w_open_q  <= w_open_q + OPEN_W'(w_take) - OPEN_W'(b_take);
      ar_open_q <= ar_open_q + OPEN_W'(ar_take) - OPEN_W'(r_take);
    end
  end

  a_b_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid |-> aw_open_q != '0 && w_open_q != '0)
  else $error("ils_mmse_csr: write response without a write");

  a_r_requested :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_open_q != '0)
  else $error("ils_mmse_csr: read response without a read");

  a_b_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
    aw_open_q != '0 && w_open_q != '0 && !s_axil_bvalid |=> s_axil_bvalid)
  else $error("ils_mmse_csr: write taken and not answered");

  a_r_answered :
  assert property (@(posedge clk) disable iff (!rst_n) ar_take |=> s_axil_rvalid)
  else $error("ils_mmse_csr: read taken and not answered");

  // ===========================================================================
  // Response codes in request order
  // ===========================================================================

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned INDEX_W = $clog2(QUEUE_DEPTH);

  // Offsets of the register map, by word
  function automatic logic listed(logic [AXIL_ADDR_W-3:0] word);
    logic [AXIL_ADDR_W-1:0] offset;
    offset = {word, 2'b00};
    return offset inside {REG_ID, REG_CONTROL, REG_STATUS, REG_ERROR, REG_IRQ_ENABLE}
        || (offset >= REG_CYCLES && offset <= REG_STALL_OUTPUT);
  endfunction

  // bits that read as zero
  function automatic logic [AXIL_DATA_W-1:0] unused_bits(logic [AXIL_ADDR_W-3:0] word);
    logic [AXIL_ADDR_W-1:0] offset;
    offset = {word, 2'b00};
    case (offset)
      REG_CONTROL:               return ~AXIL_DATA_W'(32'h1);
      REG_STATUS:                return ~AXIL_DATA_W'(32'h3);
      REG_ERROR, REG_IRQ_ENABLE: return ~AXIL_DATA_W'((1 << ERROR_W) - 1);
      default:                   return listed(word) ? '0 : '1;
    endcase
  endfunction

  // Address and data of the writes taken, oldest first, popped by the B
  // handshake
  logic [QUEUE_DEPTH-1:0] aw_listed_q;
  logic [QUEUE_DEPTH-1:0] aw_listed_next;
  logic [QUEUE_DEPTH-1:0] w_whole_q;
  logic [QUEUE_DEPTH-1:0] w_whole_next;
  logic [    INDEX_W-1:0] aw_index;
  logic [    INDEX_W-1:0] w_index;
  logic [            1:0] write_resp;
  logic [            1:0] read_resp_q;
  logic [AXIL_DATA_W-1:0] read_zero_q;
  logic                   read_id_q;

  always_comb begin
    aw_listed_next = aw_listed_q;
    w_whole_next   = w_whole_q;
    aw_index       = INDEX_W'(aw_open_q);
    w_index        = INDEX_W'(w_open_q);
    if (b_take) begin
      aw_listed_next = aw_listed_q >> 1;
      w_whole_next   = w_whole_q >> 1;
      aw_index       = INDEX_W'(aw_open_q - 1'b1);
      w_index        = INDEX_W'(w_open_q - 1'b1);
    end
    if (aw_take) begin
      aw_listed_next[aw_index] = listed(s_axil_awaddr[AXIL_ADDR_W-1:2]);
    end
    if (w_take) begin
      w_whole_next[w_index] = s_axil_wstrb == '1;
    end
    if (!aw_listed_q[0]) begin
      write_resp = RESP_DECERR;
    end else if (!w_whole_q[0]) begin
      write_resp = RESP_SLVERR;
    end else begin
      write_resp = RESP_OKAY;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_listed_q <= '0;
      w_whole_q   <= '0;
      read_resp_q <= RESP_OKAY;
      read_zero_q <= '0;
      read_id_q   <= 1'b0;
    end else begin
      aw_listed_q <= aw_listed_next;
      w_whole_q   <= w_whole_next;
      if (ar_take) begin
        read_resp_q <= listed(s_axil_araddr[AXIL_ADDR_W-1:2]) ? RESP_OKAY : RESP_DECERR;
        read_zero_q <= unused_bits(s_axil_araddr[AXIL_ADDR_W-1:2]);
        read_id_q   <= {s_axil_araddr[AXIL_ADDR_W-1:2], 2'b00} == REG_ID;
      end
    end
  end

  a_bresp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> s_axil_bresp == write_resp)
  else $error("ils_mmse_csr: write response %0d, expected %0d", s_axil_bresp, write_resp);

  a_rresp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> s_axil_rresp == read_resp_q)
  else $error("ils_mmse_csr: read response %0d, expected %0d", s_axil_rresp, read_resp_q);

  a_rdata_unused :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid |-> (s_axil_rdata & read_zero_q) == '0)
  else $error("ils_mmse_csr: read data %08h has unused bits set", s_axil_rdata);

  a_rdata_id :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && read_id_q |-> s_axil_rdata == 32'h0100_1040)
  else $error("ils_mmse_csr: ID read as %08h", s_axil_rdata);

  a_open_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    aw_open_q <= 2 && w_open_q <= 2 && ar_open_q <= 1)
  else $error("ils_mmse_csr: more requests taken than the block can hold");

  // ===========================================================================
  // Errors and interrupt
  // ===========================================================================

  logic [ERROR_W-1:0] error_event;
  logic [ERROR_W-1:0] error_event_q;
  logic [ERROR_W-1:0] error_clear_q;
  logic [ERROR_W-1:0] error_q;

  always_comb begin
    error_event                   = '0;
    error_event[STATUS_W-1:0]     = apply_csr_set_done ? apply_csr_set_status : '0;
    error_event[ERROR_SAMPLE_OLD] = apply_csr_sample_old;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_event_q <= '0;
      error_clear_q <= '0;
      error_q       <= '0;
    end else begin
      error_event_q <= error_event;
      error_clear_q <= error_clear;
      error_q       <= error;
    end
  end

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(error & irq_enable))
  else $error("ils_mmse_csr: irq disagrees with ERROR and IRQ_ENABLE");

  a_error_kept :
  assert property (@(posedge clk) disable iff (!rst_n) (error_event_q & ~error) == '0)
  else $error("ils_mmse_csr: error event lost from ERROR");

  a_error_rise :
  assert property (@(posedge clk) disable iff (!rst_n) (error & ~error_q & ~error_event_q) == '0)
  else $error("ils_mmse_csr: ERROR bit set without an event");

  a_error_fall :
  assert property (@(posedge clk) disable iff (!rst_n) (error_q & ~error & ~error_clear_q) == '0)
  else $error("ils_mmse_csr: ERROR bit cleared without a write");

  // ===========================================================================
  // Sets in flight
  // ===========================================================================

  logic [COUNT_W-1:0] sets_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sets_open_q <= '0;
    end else begin
      sets_open_q <= sets_open_q + COUNT_W'(chan_csr_set_start) - COUNT_W'(apply_csr_set_done);
    end
  end

  a_busy_count :
  assert property (@(posedge clk) disable iff (!rst_n) busy == (sets_open_q != '0))
  else $error("ils_mmse_csr: BUSY %0d with %0d sets in flight", busy, sets_open_q);

  a_record_after_set :
  assert property (@(posedge clk) disable iff (!rst_n)
    apply_csr_set_done && !chan_csr_set_start |-> sets_open_q != '0)
  else $error("ils_mmse_csr: info record sent with no set in flight");

  // ===========================================================================
  // Counters
  // ===========================================================================

  a_counter_clear :
  assert property (@(posedge clk) disable iff (!rst_n) counter_clear |=> counters == '0)
  else $error("ils_mmse_csr: counter not zero after CLEAR");

  c_clear_meets_event :
  cover property (@(posedge clk) disable iff (!rst_n) counter_clear && apply_csr_set_done);

  c_error_clear_meets_event :
  cover property (@(posedge clk) disable iff (!rst_n) (error_clear & error_event) != '0);

endmodule

bind ils_mmse_csr ils_mmse_csr_checker u_csr_checker (
  .clk                 (clk),
  .rst_n               (rst_n),
  .s_axil_awaddr       (s_axil_awaddr),
  .s_axil_awvalid      (s_axil_awvalid),
  .s_axil_awready      (s_axil_awready),
  .s_axil_wdata        (s_axil_wdata),
  .s_axil_wstrb        (s_axil_wstrb),
  .s_axil_wvalid       (s_axil_wvalid),
  .s_axil_wready       (s_axil_wready),
  .s_axil_bresp        (s_axil_bresp),
  .s_axil_bvalid       (s_axil_bvalid),
  .s_axil_bready       (s_axil_bready),
  .s_axil_araddr       (s_axil_araddr),
  .s_axil_arvalid      (s_axil_arvalid),
  .s_axil_arready      (s_axil_arready),
  .s_axil_rdata        (s_axil_rdata),
  .s_axil_rresp        (s_axil_rresp),
  .s_axil_rvalid       (s_axil_rvalid),
  .s_axil_rready       (s_axil_rready),
  .irq                 (irq),
  .chan_csr_set_start  (chan_csr_set_start),
  .apply_csr_set_done  (apply_csr_set_done),
  .apply_csr_set_status(apply_csr_set_status),
  .apply_csr_sample_old(apply_csr_sample_old),
  .error               (error_q),
  .error_clear         (error_clear),
  .irq_enable          (irq_enable_q),
  .busy                (inflight_q != '0),
  .counter_clear       (host_clear),
  .counters            (count_q)
);
