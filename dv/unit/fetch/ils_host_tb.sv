// =============================================================================
// ils_host_tb.sv : Register block and run control testbench
// =============================================================================

module ils_host_tb;

  import ils_pkg::*;

  parameter int unsigned LANES = 16;
  parameter int unsigned DMEM_WORDS = 1024;
  parameter int unsigned AXI_DATA_W = 512;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // register offsets
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CONFIG = 12'h004;
  localparam logic [11:0] REG_CONTROL = 12'h008;
  localparam logic [11:0] REG_START_PC = 12'h00C;
  localparam logic [11:0] REG_STATUS = 12'h010;
  localparam logic [11:0] REG_FAULT = 12'h014;
  localparam logic [11:0] REG_PC = 12'h018;
  localparam logic [11:0] REG_BREAK = 12'h01C;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h020;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h024;
  localparam logic [11:0] REG_SNAPSHOT = 12'h030;
  localparam logic [11:0] REG_FLAGS = 12'h040;
  localparam logic [11:0] REG_SEM = 12'h080;
  localparam logic [11:0] REG_COUNTERS = 12'h100;

  localparam logic [31:0] CMD_START = 32'h01;
  localparam logic [31:0] CMD_HALT = 32'h02;
  localparam logic [31:0] CMD_RESUME = 32'h04;
  localparam logic [31:0] CMD_STEP = 32'h08;
  localparam logic [31:0] CMD_ABORT = 32'h10;

  localparam int unsigned COUNTERS = 10;
  localparam int unsigned CNT_CYCLES = 0;
  localparam int unsigned CNT_BUNDLES = 1;
  localparam int unsigned CNT_COMPUTE_OPS = 7;
  localparam int unsigned CNT_READ_BEATS = 8;
  localparam int unsigned CNT_WRITE_BEATS = 9;

  localparam int unsigned TIMEOUT = 2000;
  localparam int unsigned HALT_END_ROUNDS = 4;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic        [  AXIL_ADDR_W-1:0]                  s_axil_awaddr;
  logic                                             s_axil_awvalid;
  logic                                             s_axil_awready;
  logic        [  AXIL_DATA_W-1:0]                  s_axil_wdata;
  logic        [AXIL_DATA_W/8-1:0]                  s_axil_wstrb;
  logic                                             s_axil_wvalid;
  logic                                             s_axil_wready;
  logic        [              1:0]                  s_axil_bresp;
  logic                                             s_axil_bvalid;
  logic                                             s_axil_bready;
  logic        [  AXIL_ADDR_W-1:0]                  s_axil_araddr;
  logic                                             s_axil_arvalid;
  logic                                             s_axil_arready;
  logic        [  AXIL_DATA_W-1:0]                  s_axil_rdata;
  logic        [              1:0]                  s_axil_rresp;
  logic                                             s_axil_rvalid;
  logic                                             s_axil_rready;
  logic                                             irq;

  logic                                             csr_debug_start;
  logic                                             csr_debug_halt;
  logic                                             csr_debug_resume;
  logic                                             csr_debug_step;
  logic                                             csr_debug_abort;
  logic        [         PC_W-1:0]                  csr_debug_start_pc;
  logic                                             csr_debug_break_en;
  logic        [         PC_W-1:0]                  csr_debug_break_pc;
  run_state_e                                       debug_csr_state;
  logic                                             debug_csr_done;
  logic                                             debug_csr_fault;
  fault_e                                           debug_csr_fault_cause;
  logic        [           PC_W:0]                  debug_csr_fault_pc;
  logic                                             debug_csr_clear;
  logic                                             debug_host_pmem_en;
  logic                                             debug_fetch_start;
  logic        [         PC_W-1:0]                  debug_fetch_start_pc;
  logic                                             debug_fetch_flush;
  logic                                             debug_issue_enable;
  logic                                             debug_issue_flush;
  logic                                             debug_issue_start;

  logic                                             issue_debug_head_valid;
  logic        [         PC_W-1:0]                  issue_debug_head_pc;
  logic                                             issue_debug_head_fetched;
  logic                                             issue_debug_issued;
  logic                                             issue_debug_end;
  logic                                             issue_debug_fault;
  fault_e                                           issue_debug_fault_cause;
  logic        [         PC_W-1:0]                  issue_debug_fault_pc;
  logic                                             issue_debug_busy;
  sem_update_t                                      issue_csr_sem_take;
  sem_update_t                                      issue_csr_sem_post;
  logic        [        SEM_N-1:0][SEM_COUNT_W-1:0] csr_issue_sem_count;
  stall_e                                           issue_csr_stall;
  logic        [              1:0]                  issue_csr_cops;
  logic                                             axi_csr_read_beat;
  logic                                             axi_csr_write_beat;
  flags_t      [        LANES-1:0]                  lane_csr_flags_w;

  ils_csr #(
    .LANES     (LANES),
    .DMEM_WORDS(DMEM_WORDS),
    .AXI_DATA_W(AXI_DATA_W)
  ) u_csr (
    .clk                  (clk),
    .rst_n                (rst_n),
    .s_axil_awaddr        (s_axil_awaddr),
    .s_axil_awvalid       (s_axil_awvalid),
    .s_axil_awready       (s_axil_awready),
    .s_axil_wdata         (s_axil_wdata),
    .s_axil_wstrb         (s_axil_wstrb),
    .s_axil_wvalid        (s_axil_wvalid),
    .s_axil_wready        (s_axil_wready),
    .s_axil_bresp         (s_axil_bresp),
    .s_axil_bvalid        (s_axil_bvalid),
    .s_axil_bready        (s_axil_bready),
    .s_axil_araddr        (s_axil_araddr),
    .s_axil_arvalid       (s_axil_arvalid),
    .s_axil_arready       (s_axil_arready),
    .s_axil_rdata         (s_axil_rdata),
    .s_axil_rresp         (s_axil_rresp),
    .s_axil_rvalid        (s_axil_rvalid),
    .s_axil_rready        (s_axil_rready),
    .irq                  (irq),
    .csr_debug_start      (csr_debug_start),
    .csr_debug_halt       (csr_debug_halt),
    .csr_debug_resume     (csr_debug_resume),
    .csr_debug_step       (csr_debug_step),
    .csr_debug_abort      (csr_debug_abort),
    .csr_debug_start_pc   (csr_debug_start_pc),
    .csr_debug_break_en   (csr_debug_break_en),
    .csr_debug_break_pc   (csr_debug_break_pc),
    .debug_csr_state      (debug_csr_state),
    .debug_csr_done       (debug_csr_done),
    .debug_csr_fault      (debug_csr_fault),
    .debug_csr_fault_cause(debug_csr_fault_cause),
    .debug_csr_fault_pc   (debug_csr_fault_pc),
    .debug_csr_clear      (debug_csr_clear),
    .issue_csr_pc         (issue_debug_head_pc),
    .issue_csr_sem_take   (issue_csr_sem_take),
    .issue_csr_sem_post   (issue_csr_sem_post),
    .csr_issue_sem_count  (csr_issue_sem_count),
    .issue_csr_issued     (issue_debug_issued),
    .issue_csr_stall      (issue_csr_stall),
    .issue_csr_cops       (issue_csr_cops),
    .axi_csr_read_beat    (axi_csr_read_beat),
    .axi_csr_write_beat   (axi_csr_write_beat),
    .lane_csr_flags_w     (lane_csr_flags_w)
  );

  ils_debug u_debug (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .csr_debug_start         (csr_debug_start),
    .csr_debug_halt          (csr_debug_halt),
    .csr_debug_resume        (csr_debug_resume),
    .csr_debug_step          (csr_debug_step),
    .csr_debug_abort         (csr_debug_abort),
    .csr_debug_start_pc      (csr_debug_start_pc),
    .csr_debug_break_en      (csr_debug_break_en),
    .csr_debug_break_pc      (csr_debug_break_pc),
    .debug_csr_state         (debug_csr_state),
    .debug_csr_done          (debug_csr_done),
    .debug_csr_fault         (debug_csr_fault),
    .debug_csr_fault_cause   (debug_csr_fault_cause),
    .debug_csr_fault_pc      (debug_csr_fault_pc),
    .debug_csr_clear         (debug_csr_clear),
    .debug_host_pmem_en      (debug_host_pmem_en),
    .debug_fetch_start       (debug_fetch_start),
    .debug_fetch_start_pc    (debug_fetch_start_pc),
    .debug_fetch_flush       (debug_fetch_flush),
    .debug_issue_enable      (debug_issue_enable),
    .debug_issue_flush       (debug_issue_flush),
    .debug_issue_start       (debug_issue_start),
    .issue_debug_head_valid  (issue_debug_head_valid),
    .issue_debug_head_pc     (issue_debug_head_pc),
    .issue_debug_head_fetched(issue_debug_head_fetched),
    .issue_debug_issued      (issue_debug_issued),
    .issue_debug_end         (issue_debug_end),
    .issue_debug_fault       (issue_debug_fault),
    .issue_debug_fault_cause (issue_debug_fault_cause),
    .issue_debug_fault_pc    (issue_debug_fault_pc),
    .issue_debug_busy        (issue_debug_busy)
  );

  // ===========================================================================
  // Results
  // ===========================================================================

  int unsigned passed;
  int unsigned failed;
  string       failure;

  function automatic void check(bit condition, string text);
    if (!condition && failure == "") begin
      failure = text;
    end
  endfunction

  function automatic void report(string name);
    if (failure == "") begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s: %s", name, failure);
    end
    failure = "";
  endfunction

  // ===========================================================================
  // AXI4-Lite host
  // ===========================================================================

  int unsigned backpressure;

  task automatic axil_write(logic [11:0] addr, logic [31:0] data, output logic [1:0] resp,
                            input logic [3:0] strobe = 4'hF);
    int unsigned aw_delay;
    int unsigned w_delay;
    aw_delay = $urandom_range(2, 0);
    w_delay  = $urandom_range(2, 0);
    fork
      begin
        repeat (aw_delay) @(negedge clk);
        s_axil_awvalid = 1'b1;
        s_axil_awaddr  = addr;
        while (!s_axil_awready) @(negedge clk);
        @(negedge clk);
        s_axil_awvalid = 1'b0;
        s_axil_awaddr  = 12'($urandom);
      end
      begin
        repeat (w_delay) @(negedge clk);
        s_axil_wvalid = 1'b1;
        s_axil_wdata  = data;
        s_axil_wstrb  = strobe;
        while (!s_axil_wready) @(negedge clk);
        @(negedge clk);
        s_axil_wvalid = 1'b0;
        s_axil_wdata  = $urandom;
        s_axil_wstrb  = 4'($urandom);
      end
    join
    forever begin
      s_axil_bready = $urandom_range(99, 0) >= backpressure;
      if (s_axil_bvalid && s_axil_bready) begin
        break;
      end
      @(negedge clk);
    end
    resp = s_axil_bresp;
    @(negedge clk);
    s_axil_bready = 1'b0;
  endtask

  task automatic axil_read(logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp);
    repeat ($urandom_range(2, 0)) @(negedge clk);
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = addr;
    while (!s_axil_arready) @(negedge clk);
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    s_axil_araddr  = 12'($urandom);
    forever begin
      s_axil_rready = $urandom_range(99, 0) >= backpressure;
      if (s_axil_rvalid && s_axil_rready) begin
        break;
      end
      @(negedge clk);
    end
    data = s_axil_rdata;
    resp = s_axil_rresp;
    @(negedge clk);
    s_axil_rready = 1'b0;
  endtask

  task automatic write_ok(logic [11:0] addr, logic [31:0] data);
    logic [1:0] resp;
    axil_write(addr, data, resp);
    check(resp == RESP_OKAY, $sformatf("write to %03h answered %0d", addr, resp));
  endtask

  task automatic read_ok(logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axil_read(addr, data, resp);
    check(resp == RESP_OKAY, $sformatf("read of %03h answered %0d", addr, resp));
  endtask

  task automatic expect_read(logic [11:0] addr, logic [31:0] value, string what);
    logic [31:0] data;
    read_ok(addr, data);
    check(data == value, $sformatf("%s reads %08h, expected %08h", what, data, value));
  endtask

  task automatic read_counter(int unsigned counter, output logic [63:0] value);
    logic [31:0] low;
    logic [31:0] high;
    read_ok(REG_COUNTERS + 12'(8 * counter), low);
    read_ok(REG_COUNTERS + 12'(8 * counter + 4), high);
    value = {high, low};
  endtask

  // ===========================================================================
  // Issue stage stand-in
  // ===========================================================================

  typedef enum int unsigned {
    ITEM_PLAIN = 0,
    ITEM_END   = 1,
    ITEM_FAULT = 2
  } item_kind_e;

  typedef struct {
    logic [PC_W-1:0] pc;
    item_kind_e      kind;
    fault_e          cause;
    logic [1:0]      cops;
  } item_t;

  item_t              program_items      [       $];
  item_t              queue_items        [       $];
  bit                 stopped;
  int unsigned        busy_left;
  bit                 busy_hold;
  int unsigned        stall_percent;
  bit                 end_waits_for_halt;
  bit                 issue_hold;

  // observed by the stand-in, the reference for the counters
  logic        [63:0] seen_count         [COUNTERS];
  int unsigned        fetch_starts;
  int unsigned        fetch_flushes;
  int unsigned        issue_flushes;
  int unsigned        issued_pcs         [       $];

  function automatic item_t plain_item(int unsigned pc);
    item_t item;
    item.pc    = PC_W'(pc);
    item.kind  = ITEM_PLAIN;
    item.cause = FAULT_NONE;
    item.cops  = 2'($urandom_range(2, 0));
    return item;
  endfunction

  function automatic void make_program(int unsigned length, item_kind_e last_kind,
                                       fault_e cause = FAULT_NONE);
    program_items.delete();
    for (int unsigned index = 0; index < length; index++) begin
      program_items.push_back(plain_item(16 + index));
    end
    program_items[length-1].kind  = last_kind;
    program_items[length-1].cause = cause;
  endfunction

  // Head, issue and stall decisions are made after the head settles each
  // cycle, because the issue enable depends on the head combinationally.
  initial begin
    issue_debug_head_valid   = 1'b0;
    issue_debug_head_pc      = '0;
    issue_debug_head_fetched = 1'b1;
    issue_debug_issued       = 1'b0;
    issue_debug_end          = 1'b0;
    issue_debug_fault        = 1'b0;
    issue_debug_fault_cause  = FAULT_NONE;
    issue_debug_fault_pc     = '0;
    issue_debug_busy         = 1'b0;
    issue_csr_stall          = STALL_NONE;
    issue_csr_cops           = '0;
    axi_csr_read_beat        = 1'b0;
    axi_csr_write_beat       = 1'b0;
    stopped                  = 1'b0;
    busy_left                = 0;
    forever begin
      @(negedge clk);
      issue_debug_issued = 1'b0;
      issue_debug_end    = 1'b0;
      issue_debug_fault  = 1'b0;
      issue_csr_stall    = STALL_NONE;
      issue_csr_cops     = '0;
      axi_csr_read_beat  = 1'($urandom_range(1, 0));
      axi_csr_write_beat = 1'($urandom_range(1, 0));

      if (!rst_n) begin
        queue_items.delete();
        stopped   = 1'b0;
        busy_left = 0;
      end

      issue_debug_head_valid = queue_items.size() > 0 && !stopped;
      issue_debug_head_pc = (queue_items.size() > 0) ? queue_items[0].pc : '0;
      issue_debug_head_fetched = queue_items.size() == 0 || queue_items[0].kind != ITEM_FAULT
                              || queue_items[0].cause != FAULT_FETCH_END;
      issue_debug_busy = busy_left > 0 || busy_hold;
      #1;

      if (debug_issue_enable && !debug_issue_flush && !stopped) begin
        if (queue_items.size() == 0) begin
          issue_csr_stall = STALL_EMPTY;
        end else if (queue_items[0].kind == ITEM_FAULT) begin
          issue_debug_fault       = 1'b1;
          issue_debug_fault_cause = queue_items[0].cause;
          issue_debug_fault_pc    = queue_items[0].pc;
        end else begin
          // An END held for a HALT issues exactly in the HALT cycle.
          if (end_waits_for_halt && queue_items[0].kind == ITEM_END) begin
            issue_hold = !csr_debug_halt;
          end else begin
            issue_hold = $urandom_range(99, 0) < stall_percent;
          end
          if (issue_hold) begin
            issue_csr_stall = stall_e'($urandom_range(5, 2));
          end else begin
            issue_debug_issued = 1'b1;
            issue_debug_end    = queue_items[0].kind == ITEM_END;
            issue_csr_cops     = queue_items[0].cops;
          end
        end
      end

      if (debug_csr_clear) begin
        for (int unsigned counter = 0; counter < COUNTERS; counter++) begin
          seen_count[counter] = '0;
        end
      end
      if (debug_csr_state == RUN_RUNNING) begin
        seen_count[CNT_CYCLES]++;
        seen_count[CNT_BUNDLES] += 64'(issue_debug_issued);
        seen_count[CNT_COMPUTE_OPS] += 64'(issue_csr_cops);
        seen_count[CNT_READ_BEATS] += 64'(axi_csr_read_beat);
        seen_count[CNT_WRITE_BEATS] += 64'(axi_csr_write_beat);
        if (issue_csr_stall != STALL_NONE) begin
          seen_count[issue_csr_stall+1]++;
        end
      end
      fetch_starts += int'(debug_fetch_start);
      fetch_flushes += int'(debug_fetch_flush);
      issue_flushes += int'(debug_issue_flush);

      // state for the next cycle
      if (issue_debug_issued) begin
        issued_pcs.push_back(int'(queue_items[0].pc));
        busy_left = $urandom_range(6, 0);
        if (issue_debug_end) begin
          stopped = 1'b1;
        end
        void'(queue_items.pop_front());
      end else if (busy_left > 0) begin
        busy_left--;
      end
      if (issue_debug_fault) begin
        stopped = 1'b1;
      end
      if (debug_issue_flush) begin
        queue_items.delete();
        stopped = 1'b0;
      end
      if (debug_issue_start) begin
        check(debug_fetch_start_pc == csr_debug_start_pc, "fetch start pc differs from START_PC");
        queue_items = program_items;
        stopped     = 1'b0;
        issued_pcs.delete();
      end
    end
  end

  // ===========================================================================
  // Meeting cycles
  // ===========================================================================

  // Counted at the unit ports, with the cycle of a host write taken from the
  // write enable of the register block. The address and strobes come from
  // the last AW and W handshakes, because the bench issues one write at a
  // time.
  logic        [11:0] meet_address;
  logic        [ 3:0] meet_strobe;
  int unsigned        sem_meets;
  int unsigned        halt_end_meets;
  int unsigned        halted_cycles;

  function automatic bit host_updates(int unsigned sem);
    return meet_strobe == 4'hF && (meet_address == REG_SEM + 12'(16 * sem + 4)
                                || meet_address == REG_SEM + 12'(16 * sem + 8));
  endfunction

  function automatic bit core_updates(int unsigned sem);
    return (issue_csr_sem_take.valid && 32'(issue_csr_sem_take.sem) == sem)
        || (issue_csr_sem_post.valid && 32'(issue_csr_sem_post.sem) == sem);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meet_address   <= '0;
      meet_strobe    <= '0;
      sem_meets      <= 0;
      halt_end_meets <= 0;
      halted_cycles  <= 0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        meet_address <= s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        meet_strobe <= s_axil_wstrb;
      end
      for (int unsigned sem = 0; sem < SEM_N; sem++) begin
        if (u_csr.write_fire && host_updates(sem) && core_updates(sem)) begin
          sem_meets <= sem_meets + 1;
        end
      end
      if (csr_debug_halt && issue_debug_end && debug_issue_enable) begin
        halt_end_meets <= halt_end_meets + 1;
      end
      if (debug_csr_state == RUN_HALTED) begin
        halted_cycles <= halted_cycles + 1;
      end
    end
  end

  // ===========================================================================
  // Helpers
  // ===========================================================================

  task automatic wait_state(run_state_e state, string what);
    int unsigned waited;
    waited = 0;
    while (debug_csr_state != state && waited < TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    check(debug_csr_state == state, $sformatf(
          "%s: state %0d, expected %0d", what, debug_csr_state, state));
  endtask

  task automatic expect_status(run_state_e state);
    logic [31:0] data;
    read_ok(REG_STATUS, data);
    check(data[2:0] == 3'(state), $sformatf("STATUS reads state %0d, expected %0d", data[2:0], state
          ));
  endtask

  task automatic start_program(int unsigned start_pc);
    write_ok(REG_START_PC, 32'(start_pc));
    write_ok(REG_CONTROL, CMD_START);
  endtask

  task automatic clear_irq();
    write_ok(REG_IRQ_STATUS, 32'h3);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_first_cycle();
    // AW, W and AR are presented in the first cycle after reset.
    rst_n = 1'b0;
    @(negedge clk);
    s_axil_awvalid = 1'b1;
    s_axil_awaddr  = REG_START_PC;
    s_axil_wvalid  = 1'b1;
    s_axil_wdata   = 32'h0000_0123;
    s_axil_wstrb   = 4'hF;
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = REG_ID;
    @(negedge clk);
    check(!s_axil_awready && !s_axil_wready && !s_axil_arready, "ready while in reset");
    rst_n = 1'b1;
    #1;
    check(s_axil_awready && s_axil_wready && s_axil_arready,
          "transfer not accepted in the first cycle after reset");
    @(negedge clk);
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_bready  = 1'b1;
    s_axil_rready  = 1'b1;
    while (!(s_axil_bvalid || s_axil_rvalid)) @(negedge clk);
    repeat (3) @(negedge clk);
    s_axil_bready = 1'b0;
    s_axil_rready = 1'b0;
    expect_read(REG_START_PC, 32'h123, "START_PC");
    report("first_cycle_after_reset");
  endtask

  task automatic test_identity();
    expect_read(REG_ID, 32'h494C_5356, "ID");
    expect_read(REG_CONFIG, {8'd0, 8'($clog2(AXI_DATA_W / 8)), 8'($clog2(DMEM_WORDS)), 8'(LANES)},
                "CONFIG");
    report("identity");
  endtask

  task automatic test_read_write();
    logic [31:0] value;
    for (int unsigned trial = 0; trial < 20; trial++) begin
      value = $urandom;
      write_ok(REG_START_PC, value);
      expect_read(REG_START_PC, value & 32'h7FF, "START_PC");
      value = $urandom;
      write_ok(REG_BREAK, value);
      expect_read(REG_BREAK, value & 32'h8000_07FF, "BREAK");
      value = $urandom;
      write_ok(REG_IRQ_ENABLE, value);
      expect_read(REG_IRQ_ENABLE, value & 32'h3, "IRQ_ENABLE");
    end
    write_ok(REG_BREAK, 32'h0);
    write_ok(REG_IRQ_ENABLE, 32'h0);

    // read-only registers ignore writes
    write_ok(REG_ID, 32'hFFFF_FFFF);
    expect_read(REG_ID, 32'h494C_5356, "ID after a write");
    write_ok(REG_FAULT, 32'hFFFF_FFFF);
    expect_read(REG_FAULT, 32'h0, "FAULT after a write");

    // write-only registers read zero
    expect_read(REG_CONTROL, 32'h0, "CONTROL");
    expect_read(REG_SNAPSHOT, 32'h0, "SNAPSHOT");
    expect_read(REG_SEM + 12'h4, 32'h0, "SEM_ADD");
    expect_read(REG_SEM + 12'h8, 32'h0, "SEM_SUB");
    report("read_write");
  endtask

  // A partial strobe answers SLVERR and leaves every register as it was.
  task automatic test_strobes();
    logic [ 3:0] strobes[$];
    logic [ 1:0] resp;
    logic [31:0] data;
    strobes = '{4'h0, 4'h1, 4'h7, 4'hE, 4'h8, 4'h5};
    write_ok(REG_START_PC, 32'h155);
    write_ok(REG_BREAK, 32'h8000_0123);
    write_ok(REG_IRQ_ENABLE, 32'h1);
    foreach (strobes[index]) begin
      axil_write(REG_START_PC, 32'h2AA, resp, strobes[index]);
      check(resp == RESP_SLVERR, $sformatf("START_PC strobe %b answered %0d", strobes[index], resp
            ));
      axil_write(REG_BREAK, 32'h0000_0456, resp, strobes[index]);
      check(resp == RESP_SLVERR, $sformatf("BREAK strobe %b answered %0d", strobes[index], resp));
      axil_write(REG_IRQ_ENABLE, 32'h2, resp, strobes[index]);
      check(resp == RESP_SLVERR, $sformatf("IRQ_ENABLE strobe %b answered %0d", strobes[index], resp
            ));
      axil_write(REG_SEM + 12'h4, 32'h1, resp, strobes[index]);
      check(resp == RESP_SLVERR, $sformatf("SEM_ADD strobe %b answered %0d", strobes[index], resp));
      axil_write(REG_CONTROL, CMD_START, resp, strobes[index]);
      check(resp == RESP_SLVERR, $sformatf("CONTROL strobe %b answered %0d", strobes[index], resp));
      axil_write(REG_ID, 32'h0, resp, strobes[index]);
      check(resp == RESP_SLVERR, $sformatf("ID strobe %b answered %0d", strobes[index], resp));
    end
    expect_read(REG_START_PC, 32'h155, "START_PC after partial writes");
    expect_read(REG_BREAK, 32'h8000_0123, "BREAK after partial writes");
    expect_read(REG_IRQ_ENABLE, 32'h1, "IRQ_ENABLE after partial writes");
    expect_read(REG_SEM, 32'h0, "SEM 0 after partial adds");
    read_ok(REG_STATUS, data);
    check(data[2:0] == RUN_IDLE, "a partial CONTROL write started the core");
    write_ok(REG_BREAK, 32'h0);
    write_ok(REG_IRQ_ENABLE, 32'h0);
    report("strobes");
  endtask

  task automatic test_unlisted();
    logic [11:0] offsets[$];
    logic [31:0] data;
    logic [ 1:0] resp;
    offsets = '{
      12'h028,
      12'h02C,
      12'h034,
      12'h03C,
      12'h08C,
      12'h0BC,
      12'h0C0,
      12'h0FC,
      12'h150,
      12'h17C,
      12'h200,
      12'h800,
      12'hFFC
    };
    if (LANES < 16) begin
      offsets.push_back(REG_FLAGS + 12'(4 * LANES));
      offsets.push_back(12'h07C);
    end
    foreach (offsets[index]) begin
      axil_read(offsets[index], data, resp);
      check(resp == RESP_SLVERR && data == '0, $sformatf(
            "read of %03h answered %0d with %08h", offsets[index], resp, data));
      axil_write(offsets[index], $urandom, resp);
      check(resp == RESP_SLVERR, $sformatf("write to %03h answered %0d", offsets[index], resp));
    end
    report("unlisted_offsets");
  endtask

  task automatic test_run_to_end();
    logic        [31:0] data;
    logic        [63:0] value;
    int unsigned        starts;
    make_program(40, ITEM_END);
    stall_percent = 30;
    starts        = fetch_starts;
    clear_irq();
    write_ok(REG_IRQ_ENABLE, 32'h1);
    check(debug_host_pmem_en, "host program memory access off while IDLE");
    start_program(16);
    wait_state(RUN_RUNNING, "after START");
    @(negedge clk);
    check(fetch_starts == starts + 1, "START gave no single fetch start");
    @(negedge clk);
    check(!debug_host_pmem_en, "host program memory access on while RUNNING");
    expect_status(RUN_RUNNING);
    wait_state(RUN_DONE, "after END");
    check(issued_pcs.size() == 40, $sformatf("%0d bundles issued, 40 expected", issued_pcs.size()));
    repeat (2) @(negedge clk);
    check(debug_host_pmem_en, "host program memory access off in DONE");
    check(irq, "irq low after completion with the done interrupt enabled");
    expect_status(RUN_DONE);
    expect_read(REG_IRQ_STATUS, 32'h1, "IRQ_STATUS after completion");
    expect_read(REG_FAULT, 32'h0, "FAULT after completion");

    write_ok(REG_SNAPSHOT, 32'h0);
    for (int unsigned counter = 0; counter < COUNTERS; counter++) begin
      read_counter(counter, value);
      check(value == seen_count[counter], $sformatf(
            "counter %0d reads %0d, expected %0d", counter, value, seen_count[counter]));
    end
    clear_irq();
    check(!irq, "irq high after IRQ_STATUS was cleared");
    read_ok(REG_IRQ_STATUS, data);
    check(data == 32'h0, "IRQ_STATUS not cleared");
    report("run_to_end");
  endtask

  task automatic test_faults();
    fault_e causes[3];
    causes = '{FAULT_ILLEGAL, FAULT_LOOP_NEST, FAULT_FETCH_END};
    write_ok(REG_IRQ_ENABLE, 32'h2);
    foreach (causes[index]) begin
      make_program(10 + index, ITEM_FAULT, causes[index]);
      if (causes[index] == FAULT_FETCH_END) begin
        program_items[$].pc = '0;
      end
      clear_irq();
      start_program(16);
      wait_state(RUN_FAULTED, "after a fault");
      @(negedge clk);
      check(irq, "irq low after a fault with the fault interrupt enabled");
      expect_status(RUN_FAULTED);
      expect_read(REG_IRQ_STATUS, 32'h2, "IRQ_STATUS after a fault");
      expect_read(REG_FAULT, {
                  4'd0,
                  (causes[index] == FAULT_FETCH_END) ? 12'h800 : 12'(16 + 9 + index),
                  13'd0,
                  causes[index]
                  }, "FAULT");
      check(issued_pcs.size() == 9 + index, "bundles issued after the fault");
    end
    // FAULT clears at the next START
    make_program(5, ITEM_END);
    start_program(16);
    wait_state(RUN_DONE, "after END");
    expect_read(REG_FAULT, 32'h0, "FAULT after a clean run");
    clear_irq();
    write_ok(REG_IRQ_ENABLE, 32'h0);
    report("faults");
  endtask

  task automatic test_halt_step_resume();
    int unsigned issued;
    make_program(200, ITEM_END);
    stall_percent = 20;
    start_program(16);
    repeat (30) @(negedge clk);
    write_ok(REG_CONTROL, CMD_HALT);
    wait_state(RUN_HALTED, "after HALT");
    expect_status(RUN_HALTED);
    issued = issued_pcs.size();
    repeat (20) @(negedge clk);
    check(issued_pcs.size() == issued, "a bundle issued while HALTED");
    check(!debug_host_pmem_en, "host program memory access on while HALTED");

    for (int unsigned step = 0; step < 5; step++) begin
      write_ok(REG_CONTROL, CMD_STEP);
      wait_state(RUN_HALTED, "after STEP");
      repeat (8) @(negedge clk);
      check(issued_pcs.size() == issued + step + 1, $sformatf(
            "step %0d issued %0d bundles", step, issued_pcs.size() - issued - step));
    end
    expect_read(REG_PC, 32'(queue_items[0].pc), "PC while HALTED");

    write_ok(REG_CONTROL, CMD_RESUME);
    wait_state(RUN_DONE, "after RESUME");
    check(issued_pcs.size() == 200, $sformatf("%0d of 200 bundles issued", issued_pcs.size()));
    for (int unsigned index = 0; index < issued_pcs.size(); index++) begin
      check(issued_pcs[index] == 16 + index, "bundles issued out of order");
    end
    report("halt_step_resume");
  endtask

  task automatic test_step_onto_end();
    make_program(30, ITEM_END);
    stall_percent = 0;
    write_ok(REG_BREAK, 32'h8000_0000 | 32'(16 + 29));
    start_program(16);
    wait_state(RUN_HALTED, "at the breakpoint on END");
    check(issued_pcs.size() == 29, "breakpoint on END did not stop before it");
    write_ok(REG_CONTROL, CMD_STEP);
    wait_state(RUN_DONE, "step onto END");
    check(issued_pcs.size() == 30, "step onto END did not issue it");

    make_program(30, ITEM_FAULT, FAULT_ILLEGAL);
    write_ok(REG_BREAK, 32'h8000_0000 | 32'(16 + 29));
    start_program(16);
    wait_state(RUN_HALTED, "at the breakpoint on a fault");
    write_ok(REG_CONTROL, CMD_STEP);
    wait_state(RUN_FAULTED, "step onto a fault");
    @(negedge clk);
    expect_read(REG_FAULT, {4'd0, 12'(16 + 29), 13'd0, FAULT_ILLEGAL}, "FAULT after a step");
    write_ok(REG_BREAK, 32'h0);
    clear_irq();
    report("step_onto_end_and_fault");
  endtask

  task automatic test_breakpoint();
    int unsigned hits;
    // The breakpoint bundle occurs three times, as in a loop.
    make_program(60, ITEM_END);
    for (int unsigned index = 10; index < 60; index += 20) begin
      program_items[index].pc = PC_W'(11'h155);
    end
    stall_percent = 25;
    write_ok(REG_BREAK, 32'h8000_0155);
    start_program(16);
    hits = 0;
    while (debug_csr_state != RUN_DONE && hits < 10) begin
      wait_state(RUN_HALTED, "at a breakpoint");
      if (debug_csr_state != RUN_HALTED) begin
        break;
      end
      hits++;
      check(issue_debug_head_pc == 11'h155, "halted away from the breakpoint");
      check(issued_pcs.size() == 10 + 20 * (hits - 1), "breakpoint bundle issued before the halt");
      write_ok(REG_CONTROL, CMD_RESUME);
      repeat (4) @(negedge clk);
      if (hits == 3) begin
        wait_state(RUN_DONE, "after the last breakpoint");
      end
    end
    check(hits == 3, $sformatf("%0d breakpoint hits, 3 expected", hits));
    check(issued_pcs.size() == 60, "bundles lost around breakpoints");
    write_ok(REG_BREAK, 32'h0);
    report("breakpoint");
  endtask

  task automatic test_abort_and_ignored();
    int unsigned starts;
    int unsigned flushes;
    make_program(300, ITEM_END);
    stall_percent = 10;
    starts        = fetch_starts;
    start_program(16);
    wait_state(RUN_RUNNING, "after START");

    // ignored while RUNNING
    write_ok(REG_CONTROL, CMD_START);
    write_ok(REG_CONTROL, CMD_RESUME);
    write_ok(REG_CONTROL, CMD_STEP);
    write_ok(REG_CONTROL, CMD_ABORT);
    write_ok(REG_CONTROL, CMD_HALT | CMD_ABORT);
    check(debug_csr_state == RUN_RUNNING, "an ignored command changed the state");
    check(fetch_starts == starts + 1, "START accepted while RUNNING");

    write_ok(REG_CONTROL, CMD_HALT);
    wait_state(RUN_HALTED, "after HALT");
    write_ok(REG_CONTROL, CMD_START);
    write_ok(REG_CONTROL, CMD_RESUME | CMD_STEP);
    repeat (5) @(negedge clk);
    check(debug_csr_state == RUN_HALTED, "an ignored command left HALTED");
    check(fetch_starts == starts + 1, "START accepted while HALTED");

    flushes = fetch_flushes;
    write_ok(REG_CONTROL, CMD_ABORT);
    wait_state(RUN_IDLE, "after ABORT");
    repeat (2) @(negedge clk);
    check(fetch_flushes == flushes + 1 && issue_flushes == fetch_flushes,
          "ABORT did not flush fetch and issue once");
    check(debug_host_pmem_en, "host program memory access off after ABORT");

    // ignored while IDLE
    write_ok(REG_CONTROL, CMD_HALT);
    write_ok(REG_CONTROL, CMD_RESUME);
    write_ok(REG_CONTROL, CMD_STEP);
    write_ok(REG_CONTROL, CMD_ABORT);
    repeat (5) @(negedge clk);
    check(debug_csr_state == RUN_IDLE, "an ignored command left IDLE");

    make_program(20, ITEM_END);
    start_program(16);
    wait_state(RUN_DONE, "run after ABORT");
    check(issued_pcs.size() == 20, "run after ABORT issued the wrong bundles");
    report("abort_and_ignored_commands");
  endtask

  // Each round holds END at the head until the HALT pulse, so both fall in
  // one cycle, with a random drain after it.
  task automatic test_halt_meets_end();
    int unsigned meets;
    int unsigned halted;
    int unsigned length;
    int unsigned waited;
    meets  = halt_end_meets;
    halted = halted_cycles;
    for (int unsigned round = 0; round < HALT_END_ROUNDS; round++) begin
      length = 12 + 7 * round;
      make_program(length, ITEM_END);
      stall_percent      = 20;
      end_waits_for_halt = 1'b1;
      start_program(16);
      wait_state(RUN_RUNNING, "after START");
      repeat (2) @(negedge clk);
      waited = 0;
      while (issued_pcs.size() < length - 1 && waited < TIMEOUT) begin
        @(negedge clk);
        waited++;
      end
      check(issued_pcs.size() == length - 1, "bundles before END not issued");
      repeat ($urandom_range(4, 0)) @(negedge clk);
      write_ok(REG_CONTROL, CMD_HALT);
      wait_state(RUN_DONE, "HALT in the cycle END issues");
      end_waits_for_halt = 1'b0;
      check(halt_end_meets == meets + round + 1, $sformatf(
            "round %0d: HALT and END not in one cycle", round));
      check(issued_pcs.size() == length, "END did not issue with the HALT");
      expect_status(RUN_DONE);
      clear_irq();
    end

    // The dropped HALT must not stop the next run.
    make_program(30, ITEM_END);
    start_program(16);
    wait_state(RUN_DONE, "run after a HALT that met END");
    check(issued_pcs.size() == 30, "run after a HALT that met END lost bundles");
    check(halted_cycles == halted, "HALTED reached after a HALT that met END");
    check(halt_end_meets == meets + HALT_END_ROUNDS, $sformatf(
          "%0d HALT and END meetings, %0d expected", halt_end_meets - meets, HALT_END_ROUNDS));
    clear_irq();
    report("halt_meets_end");
  endtask

  // Snapshot while running, then the same values again once stopped.
  task automatic test_counters();
    logic [63:0] running_value[COUNTERS];
    logic [63:0] value;
    make_program(400, ITEM_END);
    stall_percent = 40;
    start_program(16);
    repeat (200) @(negedge clk);
    write_ok(REG_SNAPSHOT, 32'h0);
    for (int unsigned counter = 0; counter < COUNTERS; counter++) begin
      read_counter(counter, running_value[counter]);
    end
    check(running_value[CNT_BUNDLES] <= running_value[CNT_CYCLES], "snapshot out of step");
    repeat (50) @(negedge clk);
    for (int unsigned counter = 0; counter < COUNTERS; counter++) begin
      read_counter(counter, value);
      check(value == running_value[counter], "read registers changed without SNAPSHOT");
    end
    wait_state(RUN_DONE, "counter run");
    repeat (4) @(negedge clk);
    write_ok(REG_SNAPSHOT, 32'h0);
    for (int unsigned counter = 0; counter < COUNTERS; counter++) begin
      read_counter(counter, value);
      check(value == seen_count[counter], $sformatf(
            "counter %0d reads %0d, expected %0d", counter, value, seen_count[counter]));
      check(value >= running_value[counter], "counter went backwards");
    end
    clear_irq();
    report("counters");
  endtask

  // ===========================================================================
  // Semaphores, flags and interrupt status
  // ===========================================================================

  int unsigned sem_model       [SEM_N];
  bit          sem_error_model;
  int          arm_take;
  int          arm_post;
  int unsigned arm_sem;
  int unsigned arm_flag_lane;
  flags_t      arm_flag;

  // Core events armed by a test are driven in the cycle the next register
  // write takes effect.
  initial begin
    issue_csr_sem_take = '0;
    issue_csr_sem_post = '0;
    lane_csr_flags_w   = '0;
    arm_take           = -1;
    arm_post           = -1;
    arm_flag           = '0;
    forever begin
      @(negedge clk);
      issue_csr_sem_take = '0;
      issue_csr_sem_post = '0;
      lane_csr_flags_w   = '0;
      if (u_csr.write_fire) begin
        if (arm_take >= 0) begin
          issue_csr_sem_take.valid = 1'b1;
          issue_csr_sem_take.sem   = SEM_IDX_W'(arm_sem);
          issue_csr_sem_take.count = 8'(arm_take);
          arm_take                 = -1;
        end
        if (arm_post >= 0) begin
          issue_csr_sem_post.valid = 1'b1;
          issue_csr_sem_post.sem   = SEM_IDX_W'(arm_sem);
          issue_csr_sem_post.count = 8'(arm_post);
          arm_post                 = -1;
        end
        if (arm_flag != '0) begin
          lane_csr_flags_w[arm_flag_lane] = arm_flag;
          arm_flag                        = '0;
        end
      end
    end
  end

  function automatic int unsigned saturate(int value);
    if (value < 0) begin
      sem_error_model = 1'b1;
      return 0;
    end
    if (value > 32'hFFFF) begin
      sem_error_model = 1'b1;
      return 32'hFFFF;
    end
    return value;
  endfunction

  // The widest sums: a full semaphore, a full host add and a post, then an
  // empty one with a full host subtract and a take.
  task automatic test_semaphore_extremes();
    logic [31:0] data;
    write_ok(REG_SEM + 12'h4, 32'hFFFF);
    arm_sem  = 0;
    arm_post = 255;
    write_ok(REG_SEM + 12'h4, 32'hFFFF);
    expect_read(REG_SEM, 32'hFFFF, "SEM after the largest add");
    read_ok(REG_STATUS, data);
    check(data[8], "largest add did not set the semaphore error");
    write_ok(REG_STATUS, 32'h100);
    write_ok(REG_SEM + 12'h8, 32'hFFFF);
    arm_sem  = 0;
    arm_take = 255;
    write_ok(REG_SEM + 12'h8, 32'hFFFF);
    expect_read(REG_SEM, 32'h0, "SEM after the largest subtract");
    read_ok(REG_STATUS, data);
    check(data[8], "largest subtract did not set the semaphore error");
    write_ok(REG_STATUS, 32'h100);
    read_ok(REG_STATUS, data);
    check(!data[8], "semaphore error not cleared");
    report("semaphore_extremes");
  endtask

  task automatic test_semaphores();
    logic [31:0] data;
    for (int unsigned trial = 0; trial < 200; trial++) begin
      int unsigned sem;
      int unsigned amount;
      int          take;
      int          post;
      bit          subtract;
      sem      = $urandom_range(SEM_N - 1, 0);
      subtract = $urandom_range(1, 0) == 1;
      amount   = ($urandom_range(3, 0) == 0) ? $urandom_range(32'hFFFF, 0) : $urandom_range(300, 0);
      take     = ($urandom_range(2, 0) == 0) ? $urandom_range(255, 0) : -1;
      post     = ($urandom_range(2, 0) == 0) ? $urandom_range(255, 0) : -1;
      arm_sem  = sem;
      arm_take = take;
      arm_post = post;
      write_ok(REG_SEM + 12'(16 * sem + (subtract ? 8 : 4)), amount);
      sem_model[sem] = saturate(int'(sem_model[sem]) + ((post >= 0) ? post : 0)
                                - ((take >= 0) ? take : 0)
                                + (subtract ? -int'(amount) : int'(amount)));
      for (int unsigned index = 0; index < SEM_N; index++) begin
        check(csr_issue_sem_count[index] == 16'(sem_model[index]), $sformatf(
              "semaphore %0d holds %0d, expected %0d",
              index,
              csr_issue_sem_count[index],
              sem_model[index]
              ));
      end
      expect_read(REG_SEM + 12'(16 * sem), sem_model[sem], "SEM");
      read_ok(REG_STATUS, data);
      check(data[8] == sem_error_model, "semaphore error bit wrong");
      if (sem_error_model && $urandom_range(1, 0) == 1) begin
        // a new saturation in the cycle of the clear keeps the bit set
        arm_sem         = sem;
        arm_take        = 255;
        sem_error_model = sem_model[sem] < 255;
        sem_model[sem]  = sem_error_model ? 0 : sem_model[sem] - 255;
        write_ok(REG_STATUS, 32'h100);
        read_ok(REG_STATUS, data);
        check(data[8] == sem_error_model, "semaphore error clear wrong");
      end
    end
    report("semaphores");
  endtask

  // Host and core updates of one semaphore in one cycle. Each result is the
  // exact sum of all updates, worked out by hand and saturated once.
  typedef struct packed {
    int unsigned count;
    bit          subtract;
    int unsigned amount;
    int          take;
    int          post;
    int unsigned result;
    bit          error;
  } sem_meet_t;

  localparam int unsigned SEM_MEET_CASES = 9;

  localparam sem_meet_t SEM_MEET[SEM_MEET_CASES] = '{
    '{32'hFFF0, 1'b0, 32'h0010, -1, 5, 32'hFFFF, 1'b1},  // above, add and post
    '{32'hFFFF, 1'b0, 32'hFFFF, 1, 255, 32'hFFFF, 1'b1},  // widest sum above
    '{32'hFF00, 1'b0, 32'h00F0, -1, 15, 32'hFFFF, 1'b0},  // exactly 0xFFFF
    '{32'hFFF0, 1'b0, 32'h0020, 48, -1, 32'hFFE0, 1'b0},  // take keeps the sum in range
    '{100, 1'b1, 80, 30, -1, 0, 1'b1},  // below, subtract and take
    '{200, 1'b1, 32'hFFFF, 200, 255, 0, 1'b1},  // widest sum below
    '{50, 1'b1, 20, 30, -1, 0, 1'b0},  // exactly zero
    '{10, 1'b1, 15, -1, 10, 5, 1'b0},  // post keeps the sum in range
    '{1000, 1'b0, 500, 100, 200, 1600, 1'b0}  // add, take and post
  };

  task automatic set_semaphore(int unsigned sem, int unsigned value);
    if (value > sem_model[sem]) begin
      write_ok(REG_SEM + 12'(16 * sem + 4), value - sem_model[sem]);
    end else if (value < sem_model[sem]) begin
      write_ok(REG_SEM + 12'(16 * sem + 8), sem_model[sem] - value);
    end
    sem_model[sem] = value;
    write_ok(REG_STATUS, 32'h100);
    sem_error_model = 1'b0;
    expect_read(REG_SEM + 12'(16 * sem), value, "SEM before the meeting");
  endtask

  task automatic test_semaphore_meeting();
    logic        [31:0] data;
    int unsigned        meets;
    int unsigned        above;
    int unsigned        below;
    int unsigned        seen;
    meets = sem_meets;
    above = 0;
    below = 0;
    for (int unsigned sem = 0; sem < SEM_N; sem++) begin
      for (int unsigned index = 0; index < SEM_MEET_CASES; index++) begin
        sem_meet_t item;
        item = SEM_MEET[index];
        set_semaphore(sem, item.count);
        seen     = sem_meets;
        arm_sem  = sem;
        arm_take = item.take;
        arm_post = item.post;
        write_ok(REG_SEM + 12'(16 * sem + (item.subtract ? 8 : 4)), item.amount);
        check(sem_meets == seen + 1, $sformatf(
              "semaphore %0d case %0d: host and core updates not in one cycle", sem, index));
        sem_model[sem] = item.result;
        for (int unsigned other = 0; other < SEM_N; other++) begin
          check(csr_issue_sem_count[other] == 16'(sem_model[other]), $sformatf(
                "semaphore %0d case %0d: semaphore %0d holds %0h, expected %0h",
                sem,
                index,
                other,
                csr_issue_sem_count[other],
                sem_model[other]
                ));
        end
        expect_read(REG_SEM + 12'(16 * sem), item.result, "SEM after the meeting");
        read_ok(REG_STATUS, data);
        check(data[8] == item.error, $sformatf(
              "semaphore %0d case %0d: error bit %0d, expected %0d", sem, index, data[8], item.error
              ));
        if (item.error && sem_meets == seen + 1) begin
          if (item.subtract) begin
            below++;
          end else begin
            above++;
          end
        end
        write_ok(REG_STATUS, 32'h100);
      end
    end
    check(sem_meets == meets + SEM_N * SEM_MEET_CASES, $sformatf(
          "%0d semaphore meetings, %0d expected", sem_meets - meets, SEM_N * SEM_MEET_CASES));
    check(above == 2 * SEM_N && below == 2 * SEM_N, $sformatf(
          "%0d meetings saturated above and %0d below, %0d each expected", above, below, 2 * SEM_N
          ));
    report("semaphore_meeting");
  endtask

  task automatic test_flags();
    logic   [31:0] data;
    flags_t        model_flags[LANES];
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      model_flags[lane] = '0;
    end
    for (int unsigned trial = 0; trial < 100; trial++) begin
      int unsigned lane;
      flags_t      raise;
      flags_t      clear;
      lane          = $urandom_range(LANES - 1, 0);
      raise         = flags_t'($urandom);
      clear         = flags_t'($urandom);
      arm_flag_lane = lane;
      arm_flag      = raise;
      write_ok(REG_FLAGS + 12'(4 * lane), 32'(clear));
      model_flags[lane] = (model_flags[lane] & ~clear) | raise;
      expect_read(REG_FLAGS + 12'(4 * lane), 32'(model_flags[lane]), "FLAGS");
    end
    report("flags");
  endtask

  // The IRQ_STATUS clear takes effect in the cycle the done event arrives.
  task automatic test_irq_same_cycle();
    logic [31:0] data;
    make_program(3, ITEM_END);
    stall_percent = 0;
    write_ok(REG_IRQ_ENABLE, 32'h1);
    clear_irq();
    busy_hold = 1'b1;
    start_program(16);
    wait_state(RUN_RUNNING, "after START");
    repeat (20) @(negedge clk);
    check(debug_csr_state == RUN_RUNNING, "run ended while busy");

    @(negedge clk);
    s_axil_awvalid = 1'b1;
    s_axil_awaddr  = REG_IRQ_STATUS;
    while (!s_axil_awready) @(negedge clk);
    @(negedge clk);
    s_axil_awvalid   = 1'b0;
    s_axil_wvalid    = 1'b1;
    s_axil_wdata     = 32'h1;
    busy_hold        = 1'b0;
    issue_debug_busy = 1'b0;
    @(negedge clk);
    s_axil_wvalid = 1'b0;
    check(u_csr.write_fire && debug_csr_done, "clear and done event not in one cycle");
    s_axil_bready = 1'b1;
    while (!s_axil_bvalid) @(negedge clk);
    @(negedge clk);
    s_axil_bready = 1'b0;
    read_ok(REG_IRQ_STATUS, data);
    check(data == 32'h1, "done event lost to a clear in the same cycle");
    check(irq, "irq low with done pending");
    clear_irq();
    write_ok(REG_IRQ_ENABLE, 32'h0);
    report("irq_clear_meets_event");
  endtask

  // ===========================================================================
  // Counter carry
  // ===========================================================================

  // A narrow copy of the counter wraps its lower half within a short run.
  localparam int unsigned SMALL_W = 8;

  logic               small_clear;
  logic [        1:0] small_increment;
  logic               small_snapshot;
  logic [SMALL_W-1:0] small_value;

  ils_csr_counter #(
    .WIDTH      (SMALL_W),
    .INCREMENT_W(2)
  ) u_small_counter (
    .clk                  (clk),
    .rst_n                (rst_n),
    .csr_counter_clear    (small_clear),
    .csr_counter_increment(small_increment),
    .csr_counter_snapshot (small_snapshot),
    .counter_csr_value    (small_value)
  );

  task automatic test_counter_carry();
    logic [SMALL_W-1:0] count;
    logic [SMALL_W-1:0] shadow;
    count  = '0;
    shadow = small_value;
    @(negedge clk);
    small_clear = 1'b1;
    @(negedge clk);
    small_clear = 1'b0;
    for (int unsigned step = 0; step < 5000; step++) begin
      small_increment = 2'($urandom);
      small_snapshot  = $urandom_range(3, 0) == 0;
      small_clear     = $urandom_range(499, 0) == 0;
      if (small_snapshot) begin
        shadow = count;
      end
      count = small_clear ? '0 : count + SMALL_W'(small_increment);
      @(negedge clk);
      check(small_value == shadow, $sformatf(
            "narrow counter snapshot %0d, expected %0d", small_value, shadow));
    end
    small_increment = '0;
    small_snapshot  = 1'b0;
    small_clear     = 1'b0;
    report("counter_carry");
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    passed             = 0;
    failed             = 0;
    failure            = "";
    backpressure       = 30;
    stall_percent      = 0;
    end_waits_for_halt = 1'b0;
    busy_hold          = 1'b0;
    fetch_starts       = 0;
    fetch_flushes      = 0;
    issue_flushes      = 0;
    sem_error_model    = 1'b0;
    for (int unsigned counter = 0; counter < COUNTERS; counter++) begin
      seen_count[counter] = '0;
    end
    for (int unsigned sem = 0; sem < SEM_N; sem++) begin
      sem_model[sem] = 0;
    end
    small_clear     = 1'b0;
    small_increment = '0;
    small_snapshot  = 1'b0;
    rst_n           = 1'b1;
    #1;
    rst_n          = 1'b0;
    s_axil_awvalid = 1'b0;
    s_axil_awaddr  = '0;
    s_axil_wvalid  = 1'b0;
    s_axil_wdata   = '0;
    s_axil_wstrb   = '0;
    s_axil_bready  = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_araddr  = '0;
    s_axil_rready  = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    test_first_cycle();
    test_identity();
    test_read_write();
    test_strobes();
    test_unlisted();
    test_run_to_end();
    test_faults();
    test_halt_step_resume();
    test_step_onto_end();
    test_breakpoint();
    test_abort_and_ignored();
    test_halt_meets_end();
    test_counters();
    test_semaphore_extremes();
    test_semaphores();
    test_semaphore_meeting();
    test_flags();
    test_irq_same_cycle();
    test_counter_carry();

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
