// =============================================================================
// ils_mmse_csr.sv : MMSE AXI4-Lite registers, errors and counters
// =============================================================================

module ils_mmse_csr
  import ils_mmse_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // AXI4-Lite slave
  // Address bits [1:0] are ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [  AXIL_ADDR_W-1:0] s_axil_awaddr,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                     s_axil_awvalid,
  output logic                     s_axil_awready,
  // Write data above the widest field is never stored.
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [  AXIL_DATA_W-1:0] s_axil_wdata,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
  input  logic                     s_axil_wvalid,
  output logic                     s_axil_wready,
  output logic [              1:0] s_axil_bresp,
  output logic                     s_axil_bvalid,
  input  logic                     s_axil_bready,
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [  AXIL_ADDR_W-1:0] s_axil_araddr,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                     s_axil_arvalid,
  output logic                     s_axil_arready,
  output logic [  AXIL_DATA_W-1:0] s_axil_rdata,
  output logic [              1:0] s_axil_rresp,
  output logic                     s_axil_rvalid,
  input  logic                     s_axil_rready,

  // channel ingress
  output logic csr_chan_enable,
  input  logic chan_csr_set_start,

  // apply events
  input logic    apply_csr_busy,
  input logic    apply_csr_stall_weight,
  input logic    apply_csr_stall_input,
  input logic    apply_csr_stall_output,
  input logic    apply_csr_re_in,
  input logic    apply_csr_re_out,
  input logic    apply_csr_set_done,
  input status_t apply_csr_set_status,
  input logic    apply_csr_sample_old,

  output logic irq
);

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam int unsigned WORD_ADDR_W = AXIL_ADDR_W - 2;
  localparam int unsigned WRITE_W = ERROR_W;

  localparam int unsigned CONTROL_ENABLE = 0;
  localparam int unsigned CONTROL_CLEAR = 1;
  localparam int unsigned STATUS_BUSY = 0;
  localparam int unsigned STATUS_IRQ = 1;

  localparam int unsigned COUNTERS = 8;
  localparam int unsigned COUNTER_SEL_W = $clog2(COUNTERS);

  localparam int unsigned CNT_CYCLES = 0;
  localparam int unsigned CNT_SETS = 1;
  localparam int unsigned CNT_RES_IN = 2;
  localparam int unsigned CNT_RES_OUT = 3;
  localparam int unsigned CNT_APPLY_BUSY = 4;
  localparam int unsigned CNT_STALL_WEIGHT = 5;
  localparam int unsigned CNT_STALL_INPUT = 6;
  localparam int unsigned CNT_STALL_OUTPUT = 7;

  // Far above the number of sets the pipeline can hold.
  localparam int unsigned INFLIGHT_W = 8;

  localparam logic [WORD_ADDR_W-1:0] WORD_ID = REG_ID[AXIL_ADDR_W-1:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_CONTROL = REG_CONTROL[AXIL_ADDR_W-1:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_STATUS = REG_STATUS[AXIL_ADDR_W-1:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_ERROR = REG_ERROR[AXIL_ADDR_W-1:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_IRQ_ENABLE = REG_IRQ_ENABLE[AXIL_ADDR_W-1:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_COUNTERS = REG_CYCLES[AXIL_ADDR_W-1:2];

  typedef enum logic [2:0] {
    SEL_NONE       = 3'd0,
    SEL_ID         = 3'd1,
    SEL_CONTROL    = 3'd2,
    SEL_STATUS     = 3'd3,
    SEL_ERROR      = 3'd4,
    SEL_IRQ_ENABLE = 3'd5,
    SEL_COUNTER    = 3'd6
  } reg_e;

  typedef struct packed {
    reg_e                     kind;
    logic [COUNTER_SEL_W-1:0] counter;
  } reg_sel_t;

  // The counters fill an aligned block of eight words from CYCLES.
  function automatic reg_sel_t decode(logic [WORD_ADDR_W-1:0] word);
    reg_sel_t sel;
    sel.kind    = SEL_NONE;
    sel.counter = word[COUNTER_SEL_W-1:0];
    if (word[WORD_ADDR_W-1:COUNTER_SEL_W] == WORD_COUNTERS[WORD_ADDR_W-1:COUNTER_SEL_W]) begin
      sel.kind = SEL_COUNTER;
    end else begin
      case (word)
        WORD_ID:         sel.kind = SEL_ID;
        WORD_CONTROL:    sel.kind = SEL_CONTROL;
        WORD_STATUS:     sel.kind = SEL_STATUS;
        WORD_ERROR:      sel.kind = SEL_ERROR;
        WORD_IRQ_ENABLE: sel.kind = SEL_IRQ_ENABLE;
        default:         sel.kind = SEL_NONE;
      endcase
    end
    return sel;
  endfunction

  // ===========================================================================
  // Write channel
  // ===========================================================================

  // Address and data wait in their own holding registers, so either may come
  // first. Reset gates the ready outputs directly, because the first cycle
  // after reset must already accept a transfer.
  logic                   aw_held_q;
  reg_e                   aw_kind_q;
  logic                   w_held_q;
  logic     [WRITE_W-1:0] w_data_q;
  logic                   w_whole_q;
  logic                   aw_take;
  logic                   w_take;
  logic                   write_fire;
  logic                   write_apply;
  logic     [        1:0] write_resp;
  // The counter field serves reads only.
  /* verilator lint_off UNUSEDSIGNAL */
  reg_sel_t               write_sel;
  /* verilator lint_on UNUSEDSIGNAL */

  assign s_axil_awready = rst_n && !aw_held_q;
  assign s_axil_wready  = rst_n && !w_held_q;
  assign aw_take        = s_axil_awvalid && s_axil_awready;
  assign w_take         = s_axil_wvalid && s_axil_wready;
  assign write_sel      = decode(s_axil_awaddr[AXIL_ADDR_W-1:2]);

  // The write waits for the previous response to leave, so no input pin
  // reaches the register updates.
  assign write_fire     = aw_held_q && w_held_q && !s_axil_bvalid;
  assign write_apply    = write_fire && w_whole_q && aw_kind_q != SEL_NONE;

  always_comb begin
    if (aw_kind_q == SEL_NONE) begin
      write_resp = RESP_DECERR;
    end else if (!w_whole_q) begin
      write_resp = RESP_SLVERR;
    end else begin
      write_resp = RESP_OKAY;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
    end else if (aw_take) begin
      aw_held_q <= 1'b1;
    end else if (write_fire) begin
      aw_held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_held_q <= 1'b0;
    end else if (w_take) begin
      w_held_q <= 1'b1;
    end else if (write_fire) begin
      w_held_q <= 1'b0;
    end
  end

  // decoded at the handshake
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_kind_q <= SEL_NONE;
    end else if (aw_take) begin
      aw_kind_q <= write_sel.kind;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_data_q  <= '0;
      w_whole_q <= 1'b0;
    end else if (w_take) begin
      w_data_q  <= s_axil_wdata[WRITE_W-1:0];
      w_whole_q <= s_axil_wstrb == '1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= RESP_OKAY;
    end else if (write_fire) begin
      s_axil_bvalid <= 1'b1;
      s_axil_bresp  <= write_resp;
    end else if (s_axil_bready) begin
      s_axil_bvalid <= 1'b0;
    end
  end

  logic host_write_control;
  logic host_write_error;
  logic host_write_irq_enable;
  logic host_clear;

  assign host_write_control    = write_apply && aw_kind_q == SEL_CONTROL;
  assign host_write_error      = write_apply && aw_kind_q == SEL_ERROR;
  assign host_write_irq_enable = write_apply && aw_kind_q == SEL_IRQ_ENABLE;
  assign host_clear            = host_write_control && w_data_q[CONTROL_CLEAR];

  // ===========================================================================
  // Control
  // ===========================================================================

  logic enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else if (host_write_control) begin
      enable_q <= w_data_q[CONTROL_ENABLE];
    end
  end

  assign csr_chan_enable = enable_q;

  // sets in flight
  logic [INFLIGHT_W-1:0] inflight_q;
  logic                  inflight_update;

  assign inflight_update = chan_csr_set_start != apply_csr_set_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else if (inflight_update) begin
      inflight_q <= chan_csr_set_start ? inflight_q + 1'b1 : inflight_q - 1'b1;
    end
  end

  // ===========================================================================
  // Errors and interrupt
  // ===========================================================================

  // A new error wins over a clear of the same bit.
  logic [ERROR_W-1:0] error_q;
  logic [ERROR_W-1:0] error_d;
  logic [ERROR_W-1:0] error_event;
  logic [ERROR_W-1:0] error_clear;
  logic               error_update;
  logic [ERROR_W-1:0] irq_enable_q;
  logic [ERROR_W-1:0] irq_enable_d;

  always_comb begin
    error_event                   = '0;
    error_event[STATUS_W-1:0]     = apply_csr_set_done ? apply_csr_set_status : '0;
    error_event[ERROR_SAMPLE_OLD] = apply_csr_sample_old;

    error_clear                   = host_write_error ? w_data_q[ERROR_W-1:0] : '0;
    error_d                       = (error_q & ~error_clear) | error_event;
    error_update                  = host_write_error || error_event != '0;

    irq_enable_d                  = host_write_irq_enable ? w_data_q[ERROR_W-1:0] : irq_enable_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q <= '0;
    end else if (error_update) begin
      error_q <= error_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (host_write_irq_enable) begin
      irq_enable_q <= irq_enable_d;
    end
  end

  // registered from the next values, so irq always matches the registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |(error_d & irq_enable_d);
    end
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic [COUNTERS-1:0]              count_step;
  logic [COUNTERS-1:0][COUNT_W-1:0] count_q;

  always_comb begin
    count_step                   = '0;
    count_step[CNT_CYCLES]       = 1'b1;
    count_step[CNT_SETS]         = apply_csr_set_done;
    count_step[CNT_RES_IN]       = apply_csr_re_in;
    count_step[CNT_RES_OUT]      = apply_csr_re_out;
    count_step[CNT_APPLY_BUSY]   = apply_csr_busy;
    count_step[CNT_STALL_WEIGHT] = apply_csr_stall_weight;
    count_step[CNT_STALL_INPUT]  = apply_csr_stall_input;
    count_step[CNT_STALL_OUTPUT] = apply_csr_stall_output;
  end

  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_counter
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[counter] <= '0;
      end else if (host_clear) begin
        count_q[counter] <= '0;
      end else if (count_step[counter]) begin
        count_q[counter] <= count_q[counter] + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Read channel
  // ===========================================================================

  reg_sel_t                   read_sel;
  logic     [AXIL_DATA_W-1:0] read_data;
  logic                       ar_take;

  assign read_sel       = decode(s_axil_araddr[AXIL_ADDR_W-1:2]);
  assign s_axil_arready = rst_n && !s_axil_rvalid;
  assign ar_take        = s_axil_arvalid && s_axil_arready;

  always_comb begin
    read_data = '0;
    case (read_sel.kind)
      SEL_ID:         read_data = MMSE_ID;
      SEL_CONTROL:    read_data[CONTROL_ENABLE] = enable_q;
      SEL_STATUS: begin
        read_data[STATUS_BUSY] = inflight_q != '0;
        read_data[STATUS_IRQ]  = irq;
      end
      SEL_ERROR:      read_data[ERROR_W-1:0] = error_q;
      SEL_IRQ_ENABLE: read_data[ERROR_W-1:0] = irq_enable_q;
      SEL_COUNTER:    read_data = count_q[read_sel.counter];
      default:        read_data = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_rvalid <= 1'b0;
    end else if (ar_take) begin
      s_axil_rvalid <= 1'b1;
    end else if (s_axil_rready) begin
      s_axil_rvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_rresp <= RESP_OKAY;
      s_axil_rdata <= '0;
    end else if (ar_take) begin
      s_axil_rresp <= (read_sel.kind == SEL_NONE) ? RESP_DECERR : RESP_OKAY;
      s_axil_rdata <= read_data;
    end
  end

endmodule
