// =============================================================================
// ils_csr_checker.sv : AXI4-Lite handshake and register block assertions
// =============================================================================

module ils_csr_checker
  import ils_pkg::*;
(
  input logic                                             clk,
  input logic                                             rst_n,
  input logic        [  AXIL_ADDR_W-1:0]                  s_axil_awaddr,
  input logic                                             s_axil_awvalid,
  input logic                                             s_axil_awready,
  input logic        [  AXIL_DATA_W-1:0]                  s_axil_wdata,
  input logic        [AXIL_DATA_W/8-1:0]                  s_axil_wstrb,
  input logic                                             s_axil_wvalid,
  input logic                                             s_axil_wready,
  input logic        [              1:0]                  s_axil_bresp,
  input logic                                             s_axil_bvalid,
  input logic                                             s_axil_bready,
  input logic        [  AXIL_ADDR_W-1:0]                  s_axil_araddr,
  input logic                                             s_axil_arvalid,
  input logic                                             s_axil_arready,
  input logic        [  AXIL_DATA_W-1:0]                  s_axil_rdata,
  input logic        [              1:0]                  s_axil_rresp,
  input logic                                             s_axil_rvalid,
  input logic                                             s_axil_rready,
  input logic                                             irq,
  input logic        [              1:0]                  irq_status,
  input logic        [              1:0]                  irq_enable,
  input logic        [              4:0]                  command,
  input logic                                             csr_debug_start,
  input logic                                             csr_debug_resume,
  input logic                                             csr_debug_step,
  input logic                                             csr_debug_abort,
  input run_state_e                                       debug_csr_state,
  input logic                                             debug_csr_done,
  input logic                                             debug_csr_fault,
  input logic                                             write_fire,
  input logic                                             sem_saturate,
  input logic                                             sem_error,
  input sem_update_t                                      issue_csr_sem_take,
  input sem_update_t                                      issue_csr_sem_post,
  input logic        [        SEM_N-1:0][SEM_COUNT_W-1:0] csr_issue_sem_count
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // ===========================================================================
  // Reset
  // ===========================================================================

  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready
               && !s_axil_bvalid && !s_axil_rvalid)
  else $error("ils_csr: AXI4-Lite ready or valid high in reset");

  // ===========================================================================
  // Host obligations
  // ===========================================================================

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
    s_axil_awaddr
  ))
  else $error("ils_csr: host dropped or changed AW before it was accepted");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
    s_axil_wdata
  ))
  else $error("ils_csr: host dropped or changed W before it was accepted");

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
    s_axil_araddr
  ))
  else $error("ils_csr: host dropped or changed AR before it was accepted");

  // ===========================================================================
  // Responses
  // ===========================================================================

  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
    s_axil_bresp
  ))
  else $error("ils_csr: write response dropped or changed before it was taken");

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && !s_axil_rready
    |=> s_axil_rvalid && $stable(
    s_axil_rdata
  ) && $stable(
    s_axil_rresp
  ))
  else $error("ils_csr: read response dropped or changed before it was taken");

  a_b_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(s_axil_bvalid) |-> $past(write_fire))
  else $error("ils_csr: write response without a write");

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> !s_axil_arready)
  else $error("ils_csr: second read accepted while a response is pending");

  a_bresp_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid |-> s_axil_bresp == RESP_OKAY || s_axil_bresp == RESP_SLVERR)
  else $error("ils_csr: write response other than OKAY or SLVERR");

  a_rresp_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid |-> s_axil_rresp == RESP_OKAY || s_axil_rresp == RESP_SLVERR)
  else $error("ils_csr: read response other than OKAY or SLVERR");

  a_error_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && s_axil_rresp == RESP_SLVERR |-> s_axil_rdata == '0)
  else $error("ils_csr: read of an unlisted offset returned data");

  // ===========================================================================
  // Registers
  // ===========================================================================

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable))
  else $error("ils_csr: irq disagrees with IRQ_STATUS and IRQ_ENABLE");

  a_irq_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) debug_csr_done |=> irq_status[0])
  else $error("ils_csr: completion event lost from IRQ_STATUS");

  a_command_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(command))
  else $error("ils_csr: more than one run-control command in a cycle");

  a_sem_error :
  assert property (@(posedge clk) disable iff (!rst_n) sem_saturate |=> sem_error)
  else $error("ils_csr: semaphore saturation did not set the error bit");

  // ===========================================================================
  // Semaphore updates
  // ===========================================================================

  localparam logic [AXIL_ADDR_W-1:0] SEM_ADD_OFFSET = 12'h084;
  localparam logic [AXIL_ADDR_W-1:0] SEM_SUB_OFFSET = 12'h088;
  localparam logic [AXIL_ADDR_W-1:0] SEM_STRIDE = 12'h010;
  localparam int SEM_MAX = 32'h0000_FFFF;

  // The model looks one cycle back. A host write takes effect in the cycle
  // before BVALID rises, and no AW or W is accepted between the handshakes
  // of a write and that cycle, so the copies below still hold its request.
  logic        [  AXIL_ADDR_W-1:2]                  host_address_q;
  logic        [  SEM_COUNT_W-1:0]                  host_data_q;
  logic        [AXIL_DATA_W/8-1:0]                  host_strobe_q;
  logic                                             bvalid_q;
  logic        [        SEM_N-1:0][SEM_COUNT_W-1:0] sem_before_q;
  sem_update_t                                      take_q;
  sem_update_t                                      post_q;
  logic                                             sem_error_before_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_address_q <= '0;
      host_data_q    <= '0;
      host_strobe_q  <= '0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        host_address_q <= s_axil_awaddr[AXIL_ADDR_W-1:2];
      end
      if (s_axil_wvalid && s_axil_wready) begin
        host_data_q   <= s_axil_wdata[SEM_COUNT_W-1:0];
        host_strobe_q <= s_axil_wstrb;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bvalid_q           <= 1'b0;
      sem_before_q       <= '0;
      take_q             <= '0;
      post_q             <= '0;
      sem_error_before_q <= 1'b0;
    end else begin
      bvalid_q           <= s_axil_bvalid;
      sem_before_q       <= csr_issue_sem_count;
      take_q             <= issue_csr_sem_take;
      post_q             <= issue_csr_sem_post;
      sem_error_before_q <= sem_error;
    end
  end

  logic             host_write_done;
  logic [SEM_N-1:0] sem_saturated;

  // Address bits [1:0] are ignored, and a partial strobe changes nothing.
  assign host_write_done = s_axil_bvalid && !bvalid_q && host_strobe_q == '1;

  for (genvar sem = 0; sem < SEM_N; sem++) begin : g_sem
    localparam logic [AXIL_ADDR_W-1:0] ADD_ADDRESS = SEM_ADD_OFFSET + SEM_STRIDE * sem;
    localparam logic [AXIL_ADDR_W-1:0] SUB_ADDRESS = SEM_SUB_OFFSET + SEM_STRIDE * sem;

    logic                   host_add;
    logic                   host_sub;
    logic                   core_take;
    logic                   core_post;
    logic                   meet;
    int                     exact;
    logic [SEM_COUNT_W-1:0] expected;

    assign host_add  = host_write_done && host_address_q == ADD_ADDRESS[AXIL_ADDR_W-1:2];
    assign host_sub  = host_write_done && host_address_q == SUB_ADDRESS[AXIL_ADDR_W-1:2];
    assign core_take = take_q.valid && 32'(take_q.sem) == sem;
    assign core_post = post_q.valid && 32'(post_q.sem) == sem;
    assign meet      = (host_add || host_sub) && (core_take || core_post);

    // exact sum of the cycle
    always_comb begin
      exact = int'(sem_before_q[sem]);
      if (host_add) begin
        exact = exact + int'(host_data_q);
      end
      if (host_sub) begin
        exact = exact - int'(host_data_q);
      end
      if (core_post) begin
        exact = exact + int'(post_q.count);
      end
      if (core_take) begin
        exact = exact - int'(take_q.count);
      end
    end

    assign sem_saturated[sem] = exact < 0 || exact > SEM_MAX;
    assign expected           = (exact < 0) ? '0 : (exact > SEM_MAX) ? '1 : SEM_COUNT_W'(exact);

    a_sem_next :
    assert property (@(posedge clk) disable iff (!rst_n) csr_issue_sem_count[sem] == expected)
    else
      $error(
        "ils_csr: semaphore %0d holds %0h, expected %0h from the exact sum %0d",
        sem,
        csr_issue_sem_count[sem],
        expected,
        exact
      );

    c_sem_meet :
    cover property (@(posedge clk) disable iff (!rst_n) meet);

    c_sem_meet_above :
    cover property (@(posedge clk) disable iff (!rst_n) meet && exact > SEM_MAX);

    c_sem_meet_below :
    cover property (@(posedge clk) disable iff (!rst_n) meet && exact < 0);
  end

  a_sem_saturate_error :
  assert property (@(posedge clk) disable iff (!rst_n) |sem_saturated |-> sem_error)
  else $error("ils_csr: semaphore saturation did not set the error bit");

  a_sem_error_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    sem_error && !sem_error_before_q |-> |sem_saturated)
  else $error("ils_csr: semaphore error bit set without a saturation");

  // ===========================================================================
  // Run state
  // ===========================================================================

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    debug_csr_state inside {RUN_IDLE, RUN_RUNNING, RUN_HALTED, RUN_DONE, RUN_FAULTED})
  else $error("ils_csr: run state %0d out of range", debug_csr_state);

  a_enter_running :
  assert property (@(posedge clk) disable iff (!rst_n) debug_csr_state == RUN_RUNNING && $past(
    debug_csr_state
  ) != RUN_RUNNING |-> $past(
    csr_debug_start || csr_debug_resume || csr_debug_step
  ))
  else $error("ils_csr: RUNNING entered without a command");

  a_leave_halted :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
    debug_csr_state
  ) == RUN_HALTED && debug_csr_state == RUN_IDLE |-> $past(
    csr_debug_abort
  ))
  else $error("ils_csr: HALTED left for IDLE without ABORT");

  a_idle_entry :
  assert property (@(posedge clk) disable iff (!rst_n) debug_csr_state == RUN_IDLE && $past(
    debug_csr_state
  ) != RUN_IDLE |-> $past(
    debug_csr_state
  ) == RUN_HALTED)
  else $error("ils_csr: IDLE entered from a state other than HALTED");

  a_stop_from_running :
  assert property (@(posedge clk) disable iff (!rst_n)
    debug_csr_state inside {RUN_HALTED, RUN_DONE, RUN_FAULTED} && $changed(
    debug_csr_state
  ) |-> $past(
    debug_csr_state
  ) == RUN_RUNNING)
  else $error("ils_csr: stop state entered from a state other than RUNNING");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    debug_csr_done == (debug_csr_state == RUN_DONE && $past(
    debug_csr_state
  ) != RUN_DONE))
  else $error("ils_csr: done event does not match entry to DONE");

  a_fault_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    debug_csr_fault == (debug_csr_state == RUN_FAULTED && $past(
    debug_csr_state
  ) != RUN_FAULTED))
  else $error("ils_csr: fault event does not match entry to FAULTED");

endmodule

bind ils_csr ils_csr_checker u_csr_checker (
  .clk(clk),
  .rst_n(rst_n),
  .s_axil_awaddr(s_axil_awaddr),
  .s_axil_awvalid(s_axil_awvalid),
  .s_axil_awready(s_axil_awready),
  .s_axil_wdata(s_axil_wdata),
  .s_axil_wstrb(s_axil_wstrb),
  .s_axil_wvalid(s_axil_wvalid),
  .s_axil_wready(s_axil_wready),
  .s_axil_bresp(s_axil_bresp),
  .s_axil_bvalid(s_axil_bvalid),
  .s_axil_bready(s_axil_bready),
  .s_axil_araddr(s_axil_araddr),
  .s_axil_arvalid(s_axil_arvalid),
  .s_axil_arready(s_axil_arready),
  .s_axil_rdata(s_axil_rdata),
  .s_axil_rresp(s_axil_rresp),
  .s_axil_rvalid(s_axil_rvalid),
  .s_axil_rready(s_axil_rready),
  .irq(irq),
  .irq_status(irq_status_q),
  .irq_enable(irq_enable_q),
  .command({csr_debug_abort, csr_debug_step, csr_debug_resume, csr_debug_halt, csr_debug_start}),
  .csr_debug_start(csr_debug_start),
  .csr_debug_resume(csr_debug_resume),
  .csr_debug_step(csr_debug_step),
  .csr_debug_abort(csr_debug_abort),
  .debug_csr_state(debug_csr_state),
  .debug_csr_done(debug_csr_done),
  .debug_csr_fault(debug_csr_fault),
  .write_fire(write_fire),
  .sem_saturate(|sem_saturate),
  .sem_error(sem_error_q),
  .issue_csr_sem_take(issue_csr_sem_take),
  .issue_csr_sem_post(issue_csr_sem_post),
  .csr_issue_sem_count(csr_issue_sem_count)
);
