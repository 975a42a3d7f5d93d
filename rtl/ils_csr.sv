// =============================================================================
// ils_csr.sv : AXI4-Lite register block
// =============================================================================

module ils_csr
  import ils_pkg::*;
#(
  parameter int unsigned LANES      = 16,
  parameter int unsigned DMEM_WORDS = 1024,
  parameter int unsigned AXI_DATA_W = 512
) (
  input logic clk,
  input logic rst_n,

  // AXI4-Lite slave
  // Address bits [1:0] are ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [  AXIL_ADDR_W-1:0] s_axil_awaddr,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                     s_axil_awvalid,
  output logic                     s_axil_awready,
  input  logic [  AXIL_DATA_W-1:0] s_axil_wdata,
  input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
  input  logic                     s_axil_wvalid,
  output logic                     s_axil_wready,
  output logic [              1:0] s_axil_bresp,
  output logic                     s_axil_bvalid,
  input  logic                     s_axil_bready,
  // Read address bits [1:0] are ignored too.
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [  AXIL_ADDR_W-1:0] s_axil_araddr,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                     s_axil_arvalid,
  output logic                     s_axil_arready,
  output logic [  AXIL_DATA_W-1:0] s_axil_rdata,
  output logic [              1:0] s_axil_rresp,
  output logic                     s_axil_rvalid,
  input  logic                     s_axil_rready,
  output logic                     irq,

  // run control
  output logic                  csr_debug_start,
  output logic                  csr_debug_halt,
  output logic                  csr_debug_resume,
  output logic                  csr_debug_step,
  output logic                  csr_debug_abort,
  output logic       [PC_W-1:0] csr_debug_start_pc,
  output logic                  csr_debug_break_en,
  output logic       [PC_W-1:0] csr_debug_break_pc,
  input  run_state_e            debug_csr_state,
  input  logic                  debug_csr_done,
  input  logic                  debug_csr_fault,
  input  fault_e                debug_csr_fault_cause,
  input  logic       [  PC_W:0] debug_csr_fault_pc,
  input  logic                  debug_csr_clear,

  // issue
  input  logic        [ PC_W-1:0]                  issue_csr_pc,
  input  sem_update_t                              issue_csr_sem_take,
  input  sem_update_t                              issue_csr_sem_post,
  output logic        [SEM_N-1:0][SEM_COUNT_W-1:0] csr_issue_sem_count,
  input  logic                                     issue_csr_issued,
  input  stall_e                                   issue_csr_stall,
  input  logic        [      1:0]                  issue_csr_cops,

  // AXI4 data beats
  input logic axi_csr_read_beat,
  input logic axi_csr_write_beat,

  // lanes
  input flags_t [LANES-1:0] lane_csr_flags_w
);

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam logic [AXIL_DATA_W-1:0] ID_VALUE = 32'h494C_5356;

  localparam logic [AXIL_DATA_W-1:0] CONFIG_VALUE = {
    8'd0, 8'($clog2(AXI_DATA_W / 8)), 8'($clog2(DMEM_WORDS)), 8'(LANES)
  };

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  localparam int unsigned COUNTERS = 10;
  localparam int unsigned COUNTER_SEL_W = $clog2(COUNTERS);

  localparam int unsigned CNT_CYCLES = 0;
  localparam int unsigned CNT_BUNDLES = 1;
  localparam int unsigned CNT_STALL_FIRST = 2;
  localparam int unsigned CNT_COMPUTE_OPS = 7;
  localparam int unsigned CNT_READ_BEATS = 8;
  localparam int unsigned CNT_WRITE_BEATS = 9;
  localparam int unsigned COUNT_STEP_W = 2;

  localparam int unsigned CONTROL_START = 0;
  localparam int unsigned CONTROL_HALT = 1;
  localparam int unsigned CONTROL_RESUME = 2;
  localparam int unsigned CONTROL_STEP = 3;
  localparam int unsigned CONTROL_ABORT = 4;
  localparam int unsigned CONTROL_W = 5;

  localparam int unsigned STATUS_SEM_ERROR = 8;
  localparam int unsigned BREAK_ENABLE = 31;
  localparam int unsigned IRQ_DONE = 0;
  localparam int unsigned IRQ_FAULT = 1;
  localparam int unsigned IRQ_W = 2;

  typedef enum logic [4:0] {
    SEL_NONE       = 5'd0,
    SEL_ID         = 5'd1,
    SEL_CONFIG     = 5'd2,
    SEL_CONTROL    = 5'd3,
    SEL_START_PC   = 5'd4,
    SEL_STATUS     = 5'd5,
    SEL_FAULT      = 5'd6,
    SEL_PC         = 5'd7,
    SEL_BREAK      = 5'd8,
    SEL_IRQ_STATUS = 5'd9,
    SEL_IRQ_ENABLE = 5'd10,
    SEL_SNAPSHOT   = 5'd11,
    SEL_FLAGS      = 5'd12,
    SEL_SEM        = 5'd13,
    SEL_SEM_ADD    = 5'd14,
    SEL_SEM_SUB    = 5'd15,
    SEL_COUNTER    = 5'd16
  } reg_e;

  typedef struct packed {
    reg_e                     kind;
    logic [LANE_IDX_W-1:0]    lane;
    logic [SEM_IDX_W-1:0]     sem;
    logic [COUNTER_SEL_W-1:0] counter;
    logic                     high;
  } reg_sel_t;

  function automatic reg_sel_t decode(logic [AXIL_ADDR_W-1:2] addr);
    reg_sel_t sel;
    sel.kind    = SEL_NONE;
    sel.lane    = addr[5:2];
    sel.sem     = addr[5:4];
    sel.counter = addr[6:3];
    sel.high    = addr[2];
    case (addr[11:6])
      6'h00: begin
        case (addr[5:2])
          4'h0:    sel.kind = SEL_ID;
          4'h1:    sel.kind = SEL_CONFIG;
          4'h2:    sel.kind = SEL_CONTROL;
          4'h3:    sel.kind = SEL_START_PC;
          4'h4:    sel.kind = SEL_STATUS;
          4'h5:    sel.kind = SEL_FAULT;
          4'h6:    sel.kind = SEL_PC;
          4'h7:    sel.kind = SEL_BREAK;
          4'h8:    sel.kind = SEL_IRQ_STATUS;
          4'h9:    sel.kind = SEL_IRQ_ENABLE;
          4'hC:    sel.kind = SEL_SNAPSHOT;
          default: sel.kind = SEL_NONE;
        endcase
      end
      6'h01: begin
        if (32'(addr[5:2]) < LANES) begin
          sel.kind = SEL_FLAGS;
        end
      end
      6'h02: begin
        case (addr[3:2])
          2'd0:    sel.kind = SEL_SEM;
          2'd1:    sel.kind = SEL_SEM_ADD;
          2'd2:    sel.kind = SEL_SEM_SUB;
          default: sel.kind = SEL_NONE;
        endcase
      end
      6'h04, 6'h05: begin
        if (32'(addr[6:3]) < COUNTERS) begin
          sel.kind = SEL_COUNTER;
        end
      end
      default: begin
        sel.kind = SEL_NONE;
      end
    endcase
    return sel;
  endfunction

  // ===========================================================================
  // Write channel
  // ===========================================================================

  // Reset gates the ready outputs directly, because the first cycle after
  // the synchronized reset must already accept a transfer.
  logic                         aw_valid_q;
  logic     [  AXIL_ADDR_W-1:2] aw_addr_q;
  logic                         w_valid_q;
  logic     [  AXIL_DATA_W-1:0] w_data_q;
  logic     [AXIL_DATA_W/8-1:0] w_strb_q;
  logic                         write_fire;
  logic                         write_whole;
  logic                         write_apply;
  // The counter fields of the select serve reads only.
  /* verilator lint_off UNUSEDSIGNAL */
  reg_sel_t                     write_sel;
  /* verilator lint_on UNUSEDSIGNAL */

  assign s_axil_awready = rst_n && !aw_valid_q;
  assign s_axil_wready  = rst_n && !w_valid_q;
  assign write_fire     = aw_valid_q && w_valid_q && !s_axil_bvalid;
  assign write_whole    = w_strb_q == '1;
  assign write_apply    = write_fire && write_whole;
  assign write_sel      = decode(aw_addr_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q    <= 1'b0;
      w_valid_q     <= 1'b0;
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= RESP_OKAY;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_valid_q <= 1'b1;
      end else if (write_fire) begin
        aw_valid_q <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_valid_q <= 1'b1;
      end else if (write_fire) begin
        w_valid_q <= 1'b0;
      end
      if (write_fire) begin
        s_axil_bvalid <= 1'b1;
        s_axil_bresp  <= (write_sel.kind == SEL_NONE || !write_whole) ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axil_bready) begin
        s_axil_bvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_addr_q <= '0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_addr_q <= s_axil_awaddr[AXIL_ADDR_W-1:2];
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_data_q <= s_axil_wdata;
        w_strb_q <= s_axil_wstrb;
      end
    end
  end

  logic host_write_control;
  logic host_write_start_pc;
  logic host_write_status;
  logic host_write_break;
  logic host_write_irq_status;
  logic host_write_irq_enable;
  logic host_write_snapshot;
  logic host_write_flags;
  logic host_write_sem_add;
  logic host_write_sem_sub;

  assign host_write_control    = write_apply && write_sel.kind == SEL_CONTROL;
  assign host_write_start_pc   = write_apply && write_sel.kind == SEL_START_PC;
  assign host_write_status     = write_apply && write_sel.kind == SEL_STATUS;
  assign host_write_break      = write_apply && write_sel.kind == SEL_BREAK;
  assign host_write_irq_status = write_apply && write_sel.kind == SEL_IRQ_STATUS;
  assign host_write_irq_enable = write_apply && write_sel.kind == SEL_IRQ_ENABLE;
  assign host_write_snapshot   = write_apply && write_sel.kind == SEL_SNAPSHOT;
  assign host_write_flags      = write_apply && write_sel.kind == SEL_FLAGS;
  assign host_write_sem_add    = write_apply && write_sel.kind == SEL_SEM_ADD;
  assign host_write_sem_sub    = write_apply && write_sel.kind == SEL_SEM_SUB;

  // ===========================================================================
  // Run control
  // ===========================================================================

  logic [CONTROL_W-1:0] command_bits;
  logic                 command_single;
  logic [CONTROL_W-1:0] command;

  // A write with more than one command bit is dropped.
  assign command_bits   = w_data_q[CONTROL_W-1:0];
  assign command_single = command_bits != '0 && (command_bits & (command_bits - 1'b1)) == '0;
  assign command        = (host_write_control && command_single) ? command_bits : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_debug_start  <= 1'b0;
      csr_debug_halt   <= 1'b0;
      csr_debug_resume <= 1'b0;
      csr_debug_step   <= 1'b0;
      csr_debug_abort  <= 1'b0;
    end else begin
      csr_debug_start  <= command[CONTROL_START];
      csr_debug_halt   <= command[CONTROL_HALT];
      csr_debug_resume <= command[CONTROL_RESUME];
      csr_debug_step   <= command[CONTROL_STEP];
      csr_debug_abort  <= command[CONTROL_ABORT];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_debug_start_pc <= '0;
    end else if (host_write_start_pc) begin
      csr_debug_start_pc <= w_data_q[PC_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_debug_break_en <= 1'b0;
      csr_debug_break_pc <= '0;
    end else if (host_write_break) begin
      csr_debug_break_en <= w_data_q[BREAK_ENABLE];
      csr_debug_break_pc <= w_data_q[PC_W-1:0];
    end
  end

  // fault record
  fault_e          fault_cause_q;
  logic   [PC_W:0] fault_pc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_cause_q <= FAULT_NONE;
      fault_pc_q    <= '0;
    end else if (debug_csr_fault) begin
      fault_cause_q <= debug_csr_fault_cause;
      fault_pc_q    <= debug_csr_fault_pc;
    end else if (debug_csr_clear) begin
      fault_cause_q <= FAULT_NONE;
      fault_pc_q    <= '0;
    end
  end

  // ===========================================================================
  // Interrupt
  // ===========================================================================

  // A clear never hides an event of the same cycle.
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_status_d;
  logic [IRQ_W-1:0] irq_enable_q;
  logic [IRQ_W-1:0] irq_enable_d;
  logic [IRQ_W-1:0] irq_event;

  always_comb begin
    irq_event            = '0;
    irq_event[IRQ_DONE]  = debug_csr_done;
    irq_event[IRQ_FAULT] = debug_csr_fault;

    irq_status_d         = irq_status_q;
    if (host_write_irq_status) begin
      irq_status_d = irq_status_q & ~w_data_q[IRQ_W-1:0];
    end
    irq_status_d = irq_status_d | irq_event;

    irq_enable_d = host_write_irq_enable ? w_data_q[IRQ_W-1:0] : irq_enable_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq          <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq          <= |(irq_status_d & irq_enable_d);
    end
  end

  // ===========================================================================
  // Sticky flags
  // ===========================================================================

  flags_t [LANES-1:0] flags_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (host_write_flags && 32'(write_sel.lane) == lane) begin
          flags_q[lane] <= (flags_q[lane] & ~flags_t'(w_data_q[FLAG_W-1:0])) | lane_csr_flags_w[lane];
        end else begin
          flags_q[lane] <= flags_q[lane] | lane_csr_flags_w[lane];
        end
      end
    end
  end

  // ===========================================================================
  // Semaphores
  // ===========================================================================

  // The sum is wide enough for a host update and both core updates before
  // saturation.
  localparam int unsigned SEM_SUM_W = SEM_COUNT_W + 3;
  localparam int unsigned SEM_UPDATE_W = $bits(issue_csr_sem_post.count);

  logic [SEM_N-1:0][SEM_COUNT_W-1:0] sem_q;
  logic [SEM_N-1:0]                  sem_saturate;
  logic                              sem_error_q;

  for (genvar sem = 0; sem < SEM_N; sem++) begin : g_sem
    localparam bit [SEM_IDX_W-1:0] INDEX = SEM_IDX_W'(sem);

    logic                        host_add;
    logic                        host_sub;
    logic                        core_take;
    logic                        core_post;
    logic signed [SEM_SUM_W-1:0] sum;
    logic                        update;

    assign host_add  = host_write_sem_add && write_sel.sem == INDEX;
    assign host_sub  = host_write_sem_sub && write_sel.sem == INDEX;
    assign core_take = issue_csr_sem_take.valid && issue_csr_sem_take.sem == INDEX;
    assign core_post = issue_csr_sem_post.valid && issue_csr_sem_post.sem == INDEX;
    assign update    = host_add || host_sub || core_take || core_post;

    always_comb begin
      sum = $signed({3'b000, sem_q[sem]});
      if (core_post) begin
        sum = sum + $signed({{(SEM_SUM_W - SEM_UPDATE_W) {1'b0}}, issue_csr_sem_post.count});
      end
      if (core_take) begin
        sum = sum - $signed({{(SEM_SUM_W - SEM_UPDATE_W) {1'b0}}, issue_csr_sem_take.count});
      end
      if (host_add) begin
        sum = sum + $signed({3'b000, w_data_q[SEM_COUNT_W-1:0]});
      end
      if (host_sub) begin
        sum = sum - $signed({3'b000, w_data_q[SEM_COUNT_W-1:0]});
      end
    end

    assign sem_saturate[sem] = update && sum[SEM_SUM_W-1:SEM_COUNT_W] != '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sem_q[sem] <= '0;
      end else if (update) begin
        if (sum < 0) begin
          sem_q[sem] <= '0;
        end else if (sum[SEM_SUM_W-2:SEM_COUNT_W] != '0) begin
          sem_q[sem] <= '1;
        end else begin
          sem_q[sem] <= sum[SEM_COUNT_W-1:0];
        end
      end
    end
  end

  assign csr_issue_sem_count = sem_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sem_error_q <= 1'b0;
    end else if (|sem_saturate) begin
      sem_error_q <= 1'b1;
    end else if (host_write_status && w_data_q[STATUS_SEM_ERROR]) begin
      sem_error_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  // Events are registered once on their way in, so the counters sit apart
  // from the issue logic. The run state travels with them.
  logic         count_running_q;
  logic         count_issued_q;
  stall_e       count_stall_q;
  logic   [1:0] count_cops_q;
  logic         count_read_beat_q;
  logic         count_write_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_running_q    <= 1'b0;
      count_issued_q     <= 1'b0;
      count_stall_q      <= STALL_NONE;
      count_cops_q       <= '0;
      count_read_beat_q  <= 1'b0;
      count_write_beat_q <= 1'b0;
    end else begin
      count_running_q    <= debug_csr_state == RUN_RUNNING;
      count_issued_q     <= issue_csr_issued;
      count_stall_q      <= issue_csr_stall;
      count_cops_q       <= issue_csr_cops;
      count_read_beat_q  <= axi_csr_read_beat;
      count_write_beat_q <= axi_csr_write_beat;
    end
  end

  logic [COUNTERS-1:0][   COUNTER_W-1:0] counter_value;
  logic [COUNTERS-1:0][COUNT_STEP_W-1:0] counter_step;

  always_comb begin
    counter_step = '0;
    counter_step[CNT_CYCLES] = COUNT_STEP_W'(count_running_q);
    counter_step[CNT_BUNDLES] = COUNT_STEP_W'(count_running_q && count_issued_q);
    counter_step[CNT_STALL_FIRST] = COUNT_STEP_W'(count_running_q && count_stall_q == STALL_EMPTY);
    counter_step[CNT_STALL_FIRST+1] = COUNT_STEP_W'(count_running_q && count_stall_q == STALL_OPERAND);
    counter_step[CNT_STALL_FIRST+2] = COUNT_STEP_W'(count_running_q && count_stall_q == STALL_ORDER);
    counter_step[CNT_STALL_FIRST+3] = COUNT_STEP_W'(count_running_q && count_stall_q == STALL_MEMORY);
    counter_step[CNT_STALL_FIRST+4] = COUNT_STEP_W'(count_running_q
                                                    && count_stall_q == STALL_SEMAPHORE);
    counter_step[CNT_COMPUTE_OPS] = count_running_q ? count_cops_q : '0;
    counter_step[CNT_READ_BEATS] = COUNT_STEP_W'(count_running_q && count_read_beat_q);
    counter_step[CNT_WRITE_BEATS] = COUNT_STEP_W'(count_running_q && count_write_beat_q);
  end

  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_counter
    ils_csr_counter #(
      .INCREMENT_W(COUNT_STEP_W)
    ) u_counter (
      .clk                  (clk),
      .rst_n                (rst_n),
      .csr_counter_clear    (debug_csr_clear),
      .csr_counter_increment(counter_step[counter]),
      .csr_counter_snapshot (host_write_snapshot),
      .counter_csr_value    (counter_value[counter])
    );
  end

  // ===========================================================================
  // Read channel
  // ===========================================================================

  reg_sel_t                   read_sel;
  logic     [AXIL_DATA_W-1:0] read_data;

  assign read_sel       = decode(s_axil_araddr[AXIL_ADDR_W-1:2]);
  assign s_axil_arready = rst_n && !s_axil_rvalid;

  always_comb begin
    read_data = '0;
    case (read_sel.kind)
      SEL_ID:         read_data = ID_VALUE;
      SEL_CONFIG:     read_data = CONFIG_VALUE;
      SEL_START_PC:   read_data[PC_W-1:0] = csr_debug_start_pc;
      SEL_STATUS: begin
        read_data[2:0]              = debug_csr_state;
        read_data[STATUS_SEM_ERROR] = sem_error_q;
      end
      SEL_FAULT: begin
        read_data[2:0]   = fault_cause_q;
        read_data[27:16] = fault_pc_q;
      end
      SEL_PC:         read_data[PC_W-1:0] = issue_csr_pc;
      SEL_BREAK: begin
        read_data[PC_W-1:0]     = csr_debug_break_pc;
        read_data[BREAK_ENABLE] = csr_debug_break_en;
      end
      SEL_IRQ_STATUS: read_data[IRQ_W-1:0] = irq_status_q;
      SEL_IRQ_ENABLE: read_data[IRQ_W-1:0] = irq_enable_q;
      SEL_FLAGS: begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          if (32'(read_sel.lane) == lane) begin
            read_data[FLAG_W-1:0] = flags_q[lane];
          end
        end
      end
      SEL_SEM:        read_data[SEM_COUNT_W-1:0] = sem_q[read_sel.sem];
      SEL_COUNTER: begin
        read_data = read_sel.high
                  ? counter_value[read_sel.counter][COUNTER_W-1:AXIL_DATA_W]
                  : counter_value[read_sel.counter][AXIL_DATA_W-1:0];
      end
      // SEL_NONE and the write-only registers read zero
      default: begin
        read_data = '0;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_rvalid <= 1'b0;
      s_axil_rresp  <= RESP_OKAY;
      s_axil_rdata  <= '0;
    end else if (s_axil_arvalid && s_axil_arready) begin
      s_axil_rvalid <= 1'b1;
      s_axil_rresp  <= (read_sel.kind == SEL_NONE) ? RESP_SLVERR : RESP_OKAY;
      s_axil_rdata  <= read_data;
    end else if (s_axil_rready) begin
      s_axil_rvalid <= 1'b0;
    end
  end

endmodule
