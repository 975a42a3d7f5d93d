// =============================================================================
// ils_mmse.sv : MMSE detector and precoder top level
// =============================================================================

module ils_mmse
  import ils_mmse_pkg::*;
#(
  parameter bit          HBUF_MACRO = 1'b1,
  parameter int unsigned APPLY_ROWS = 16
) (
  input logic clk,
  input logic rst_n,

  // AXI4-Lite registers
  input  logic [  AXIL_ADDR_W-1:0] s_axil_awaddr,
  input  logic                     s_axil_awvalid,
  output logic                     s_axil_awready,
  input  logic [  AXIL_DATA_W-1:0] s_axil_wdata,
  input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
  input  logic                     s_axil_wvalid,
  output logic                     s_axil_wready,
  output logic [              1:0] s_axil_bresp,
  output logic                     s_axil_bvalid,
  input  logic                     s_axil_bready,
  input  logic [  AXIL_ADDR_W-1:0] s_axil_araddr,
  input  logic                     s_axil_arvalid,
  output logic                     s_axil_arready,
  output logic [  AXIL_DATA_W-1:0] s_axil_rdata,
  output logic [              1:0] s_axil_rresp,
  output logic                     s_axil_rvalid,
  input  logic                     s_axil_rready,

  // descriptor and channel beats
  input  logic [BEAT_W-1:0] s_axis_chan_tdata,
  input  logic              s_axis_chan_tvalid,
  output logic              s_axis_chan_tready,
  input  logic              s_axis_chan_tlast,

  // sample beats
  input  logic [BEAT_W-1:0] s_axis_in_tdata,
  input  logic              s_axis_in_tvalid,
  output logic              s_axis_in_tready,
  input  logic              s_axis_in_tlast,
  input  logic [ SEQ_W-1:0] s_axis_in_tuser,

  // output beats
  output logic [BEAT_W-1:0] m_axis_out_tdata,
  output logic              m_axis_out_tvalid,
  input  logic              m_axis_out_tready,
  output logic              m_axis_out_tlast,

  // info records
  output logic [BEAT_W-1:0] m_axis_info_tdata,
  output logic              m_axis_info_tvalid,
  input  logic              m_axis_info_tready,
  output logic              m_axis_info_tlast,

  output logic irq
);

  // ===========================================================================
  // Reset and time base
  // ===========================================================================

  // reset copies, one per unit instance and one for the time base
  localparam int unsigned RESET_CHAN = 0;
  localparam int unsigned RESET_HBUF = 1;
  localparam int unsigned RESET_GRAM = 2;
  localparam int unsigned RESET_INV = 3;
  localparam int unsigned RESET_WEIGHT = 4;
  localparam int unsigned RESET_APPLY = 5;
  localparam int unsigned RESET_CSR = 6;
  localparam int unsigned RESET_TIME = 7;
  localparam int unsigned RESET_COPIES = 8;

  logic [RESET_COPIES-1:0] sync_unit_rst_n;
  logic [      TIME_W-1:0] time_now_q;

  ils_rst_sync #(
    .COPIES(RESET_COPIES)
  ) u_rst_sync (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_sync_n(sync_unit_rst_n)
  );

  // latency stamps only, never cleared by software
  always_ff @(posedge clk or negedge sync_unit_rst_n[RESET_TIME]) begin
    if (!sync_unit_rst_n[RESET_TIME]) begin
      time_now_q <= '0;
    end else begin
      time_now_q <= time_now_q + 1'b1;
    end
  end

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  // registers
  logic                     csr_chan_enable;
  logic                     chan_csr_set_start;

  // channel buffer slots
  logic                     hbuf_chan_free_valid;
  logic        [SLOT_W-1:0] hbuf_chan_free_slot;
  logic                     chan_hbuf_take;
  logic                     chan_hbuf_we;
  logic        [SLOT_W-1:0] chan_hbuf_slot;
  logic        [ ROW_W-1:0] chan_hbuf_row;
  logic        [BEAT_W-1:0] chan_hbuf_data;
  logic                     gram_hbuf_re;
  logic        [SLOT_W-1:0] gram_hbuf_slot;
  logic        [ ROW_W-1:0] gram_hbuf_row;
  logic        [BEAT_W-1:0] hbuf_gram_data;
  logic                     weight_hbuf_re;
  logic        [SLOT_W-1:0] weight_hbuf_slot;
  logic        [ ROW_W-1:0] weight_hbuf_row;
  logic        [BEAT_W-1:0] hbuf_weight_data;
  logic                     weight_hbuf_release;
  logic        [SLOT_W-1:0] weight_hbuf_release_slot;

  // set hand-overs
  logic                     chan_gram_valid;
  logic                     gram_chan_ready;
  set_t                     chan_gram_set;
  logic                     gram_inv_valid;
  logic                     inv_gram_ready;
  cf32_t                    gram_inv_entry;
  logic                     gram_inv_last;
  set_t                     gram_inv_set;
  logic                     inv_weight_valid;
  logic                     weight_inv_ready;
  frow_t                    inv_weight_row;
  logic                     inv_weight_last;
  inv_set_t                 inv_weight_set;

  // weight banks
  logic                     weight_apply_we;
  logic        [       1:0] weight_apply_tile;
  logic        [       3:0] weight_apply_index;
  logic                     weight_apply_column;
  beat_t                    weight_apply_data;
  logic                     weight_apply_commit_valid;
  logic                     apply_weight_commit_ready;
  weight_set_t              weight_apply_set;

  // apply events
  logic                     apply_csr_busy;
  logic                     apply_csr_stall_weight;
  logic                     apply_csr_stall_input;
  logic                     apply_csr_stall_output;
  logic                     apply_csr_re_in;
  logic                     apply_csr_re_out;
  logic                     apply_csr_set_done;
  status_t                  apply_csr_set_status;
  logic                     apply_csr_sample_old;

  // ===========================================================================
  // Channel ingress and buffer
  // ===========================================================================

  ils_mmse_chan u_chan (
    .clk                 (clk),
    .rst_n               (sync_unit_rst_n[RESET_CHAN]),
    .csr_chan_enable     (csr_chan_enable),
    .time_chan_now       (time_now_q),
    .s_axis_chan_tdata   (s_axis_chan_tdata),
    .s_axis_chan_tvalid  (s_axis_chan_tvalid),
    .s_axis_chan_tready  (s_axis_chan_tready),
    .s_axis_chan_tlast   (s_axis_chan_tlast),
    .hbuf_chan_free_valid(hbuf_chan_free_valid),
    .hbuf_chan_free_slot (hbuf_chan_free_slot),
    .chan_hbuf_take      (chan_hbuf_take),
    .chan_hbuf_we        (chan_hbuf_we),
    .chan_hbuf_slot      (chan_hbuf_slot),
    .chan_hbuf_row       (chan_hbuf_row),
    .chan_hbuf_data      (chan_hbuf_data),
    .chan_gram_valid     (chan_gram_valid),
    .gram_chan_ready     (gram_chan_ready),
    .chan_gram_set       (chan_gram_set),
    .chan_csr_set_start  (chan_csr_set_start)
  );

  ils_mmse_hbuf #(
    .USE_MACRO(HBUF_MACRO)
  ) u_hbuf (
    .clk                     (clk),
    .rst_n                   (sync_unit_rst_n[RESET_HBUF]),
    .hbuf_chan_free_valid    (hbuf_chan_free_valid),
    .hbuf_chan_free_slot     (hbuf_chan_free_slot),
    .chan_hbuf_take          (chan_hbuf_take),
    .chan_hbuf_we            (chan_hbuf_we),
    .chan_hbuf_slot          (chan_hbuf_slot),
    .chan_hbuf_row           (chan_hbuf_row),
    .chan_hbuf_data          (chan_hbuf_data),
    .gram_hbuf_re            (gram_hbuf_re),
    .gram_hbuf_slot          (gram_hbuf_slot),
    .gram_hbuf_row           (gram_hbuf_row),
    .hbuf_gram_data          (hbuf_gram_data),
    .weight_hbuf_re          (weight_hbuf_re),
    .weight_hbuf_slot        (weight_hbuf_slot),
    .weight_hbuf_row         (weight_hbuf_row),
    .hbuf_weight_data        (hbuf_weight_data),
    .weight_hbuf_release     (weight_hbuf_release),
    .weight_hbuf_release_slot(weight_hbuf_release_slot)
  );

  // ===========================================================================
  // Gram and inversion
  // ===========================================================================

  ils_mmse_gram u_gram (
    .clk            (clk),
    .rst_n          (sync_unit_rst_n[RESET_GRAM]),
    .chan_gram_valid(chan_gram_valid),
    .gram_chan_ready(gram_chan_ready),
    .chan_gram_set  (chan_gram_set),
    .gram_hbuf_re   (gram_hbuf_re),
    .gram_hbuf_slot (gram_hbuf_slot),
    .gram_hbuf_row  (gram_hbuf_row),
    .hbuf_gram_data (hbuf_gram_data),
    .gram_inv_valid (gram_inv_valid),
    .inv_gram_ready (inv_gram_ready),
    .gram_inv_entry (gram_inv_entry),
    .gram_inv_last  (gram_inv_last),
    .gram_inv_set   (gram_inv_set)
  );

  ils_mmse_inv u_inv (
    .clk             (clk),
    .rst_n           (sync_unit_rst_n[RESET_INV]),
    .gram_inv_valid  (gram_inv_valid),
    .inv_gram_ready  (inv_gram_ready),
    .gram_inv_entry  (gram_inv_entry),
    .gram_inv_last   (gram_inv_last),
    .gram_inv_set    (gram_inv_set),
    .inv_weight_valid(inv_weight_valid),
    .weight_inv_ready(weight_inv_ready),
    .inv_weight_row  (inv_weight_row),
    .inv_weight_last (inv_weight_last),
    .inv_weight_set  (inv_weight_set)
  );

  // ===========================================================================
  // Weights and apply
  // ===========================================================================

  ils_mmse_weight u_weight (
    .clk                      (clk),
    .rst_n                    (sync_unit_rst_n[RESET_WEIGHT]),
    .time_weight_now          (time_now_q),
    .inv_weight_valid         (inv_weight_valid),
    .weight_inv_ready         (weight_inv_ready),
    .inv_weight_row           (inv_weight_row),
    .inv_weight_last          (inv_weight_last),
    .inv_weight_set           (inv_weight_set),
    .weight_hbuf_re           (weight_hbuf_re),
    .weight_hbuf_slot         (weight_hbuf_slot),
    .weight_hbuf_row          (weight_hbuf_row),
    .hbuf_weight_data         (hbuf_weight_data),
    .weight_hbuf_release      (weight_hbuf_release),
    .weight_hbuf_release_slot (weight_hbuf_release_slot),
    .weight_apply_we          (weight_apply_we),
    .weight_apply_tile        (weight_apply_tile),
    .weight_apply_index       (weight_apply_index),
    .weight_apply_column      (weight_apply_column),
    .weight_apply_data        (weight_apply_data),
    .weight_apply_commit_valid(weight_apply_commit_valid),
    .apply_weight_commit_ready(apply_weight_commit_ready),
    .weight_apply_set         (weight_apply_set)
  );

  ils_mmse_apply #(
    .ARRAY_ROWS(APPLY_ROWS)
  ) u_apply (
    .clk                      (clk),
    .rst_n                    (sync_unit_rst_n[RESET_APPLY]),
    .weight_apply_we          (weight_apply_we),
    .weight_apply_tile        (weight_apply_tile),
    .weight_apply_index       (weight_apply_index),
    .weight_apply_column      (weight_apply_column),
    .weight_apply_data        (weight_apply_data),
    .weight_apply_commit_valid(weight_apply_commit_valid),
    .apply_weight_commit_ready(apply_weight_commit_ready),
    .weight_apply_set         (weight_apply_set),
    .s_axis_in_tdata          (s_axis_in_tdata),
    .s_axis_in_tvalid         (s_axis_in_tvalid),
    .s_axis_in_tready         (s_axis_in_tready),
    .s_axis_in_tlast          (s_axis_in_tlast),
    .s_axis_in_tuser          (s_axis_in_tuser),
    .m_axis_out_tdata         (m_axis_out_tdata),
    .m_axis_out_tvalid        (m_axis_out_tvalid),
    .m_axis_out_tready        (m_axis_out_tready),
    .m_axis_out_tlast         (m_axis_out_tlast),
    .m_axis_info_tdata        (m_axis_info_tdata),
    .m_axis_info_tvalid       (m_axis_info_tvalid),
    .m_axis_info_tready       (m_axis_info_tready),
    .m_axis_info_tlast        (m_axis_info_tlast),
    .apply_csr_busy           (apply_csr_busy),
    .apply_csr_stall_weight   (apply_csr_stall_weight),
    .apply_csr_stall_input    (apply_csr_stall_input),
    .apply_csr_stall_output   (apply_csr_stall_output),
    .apply_csr_re_in          (apply_csr_re_in),
    .apply_csr_re_out         (apply_csr_re_out),
    .apply_csr_set_done       (apply_csr_set_done),
    .apply_csr_set_status     (apply_csr_set_status),
    .apply_csr_sample_old     (apply_csr_sample_old)
  );

  // ===========================================================================
  // Registers
  // ===========================================================================

  ils_mmse_csr u_csr (
    .clk                   (clk),
    .rst_n                 (sync_unit_rst_n[RESET_CSR]),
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

endmodule
