// =============================================================================
// ils_mmse_csr_tb.sv : MMSE register block testbench
// =============================================================================

// Inputs change 1 ns after the rising edge and everything is sampled at the
// falling edge, so the sampler sees each cycle's settled values. The model
// is written from the register map of the specification with the offsets and
// fields of the C header. It applies a write in the cycle before BVALID
// rises and answers a read with the values of its AR handshake cycle.

`timescale 1ns / 1ps

module ils_mmse_csr_tb;
  import ils_mmse_pkg::*;
  import ils_mmse_csr_tb_regs_pkg::*;

  localparam time PERIOD = 10ns;
  localparam int unsigned COUNTERS = 8;
  localparam int unsigned DRAIN_LIMIT = 20000;
  localparam int unsigned OPEN_LIMIT = 16;

  // ===========================================================================
  // Clock, reset and design
  // ===========================================================================

  // The reset falls before the first edge, so the design sees it.
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #(PERIOD / 2) clk = !clk;

  logic    [  AXIL_ADDR_W-1:0] awaddr;
  logic                        awvalid;
  logic                        awready;
  logic    [  AXIL_DATA_W-1:0] wdata;
  logic    [AXIL_DATA_W/8-1:0] wstrb;
  logic                        wvalid;
  logic                        wready;
  logic    [              1:0] bresp;
  logic                        bvalid;
  logic                        bready;
  logic    [  AXIL_ADDR_W-1:0] araddr;
  logic                        arvalid;
  logic                        arready;
  logic    [  AXIL_DATA_W-1:0] rdata;
  logic    [              1:0] rresp;
  logic                        rvalid;
  logic                        rready;
  logic                        chan_enable;
  logic                        set_start;
  logic                        apply_busy;
  logic                        stall_weight;
  logic                        stall_input;
  logic                        stall_output;
  logic                        re_in;
  logic                        re_out;
  logic                        set_done;
  status_t                     set_status;
  logic                        sample_old;
  logic                        irq;

  ils_mmse_csr u_dut (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .s_axil_awaddr         (awaddr),
    .s_axil_awvalid        (awvalid),
    .s_axil_awready        (awready),
    .s_axil_wdata          (wdata),
    .s_axil_wstrb          (wstrb),
    .s_axil_wvalid         (wvalid),
    .s_axil_wready         (wready),
    .s_axil_bresp          (bresp),
    .s_axil_bvalid         (bvalid),
    .s_axil_bready         (bready),
    .s_axil_araddr         (araddr),
    .s_axil_arvalid        (arvalid),
    .s_axil_arready        (arready),
    .s_axil_rdata          (rdata),
    .s_axil_rresp          (rresp),
    .s_axil_rvalid         (rvalid),
    .s_axil_rready         (rready),
    .csr_chan_enable       (chan_enable),
    .chan_csr_set_start    (set_start),
    .apply_csr_busy        (apply_busy),
    .apply_csr_stall_weight(stall_weight),
    .apply_csr_stall_input (stall_input),
    .apply_csr_stall_output(stall_output),
    .apply_csr_re_in       (re_in),
    .apply_csr_re_out      (re_out),
    .apply_csr_set_done    (set_done),
    .apply_csr_set_status  (set_status),
    .apply_csr_sample_old  (sample_old),
    .irq                   (irq)
  );

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  int unsigned     errors = 0;
  int unsigned     passed = 0;
  int unsigned     failed = 0;
  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string text);
    errors++;
    if (errors <= 40) begin
      $display("ERROR: cycle %0d: %s", cycle, text);
    end
  endfunction

  // ===========================================================================
  // AXI4-Lite master
  // ===========================================================================

  typedef struct {
    logic [AXIL_DATA_W-1:0]   data;
    logic [AXIL_DATA_W/8-1:0] strb;
  } wbeat_t;

  logic        [AXIL_ADDR_W-1:0] aw_req_q         [$];
  wbeat_t                        w_req_q          [$];
  logic        [AXIL_ADDR_W-1:0] ar_req_q         [$];

  // gap limits in cycles, and the percentage of cycles with BREADY or RREADY
  int unsigned                   aw_gap_max = 3;
  int unsigned                   w_gap_max = 3;
  int unsigned                   ar_gap_max = 3;
  int unsigned                   b_ready_pct = 70;
  int unsigned                   r_ready_pct = 70;

  int unsigned                   aw_wait = 0;
  int unsigned                   w_wait = 0;
  int unsigned                   ar_wait = 0;

  // handshakes of the cycle that just ended, from the sampler
  logic                          aw_done = 1'b0;
  logic                          w_done = 1'b0;
  logic                          ar_done = 1'b0;

  function automatic int unsigned gap(int unsigned limit);
    if (limit == 0 || $urandom_range(1, 0) == 0) begin
      return 0;
    end
    return $urandom_range(limit, 1);
  endfunction

  always @(posedge clk) begin
    #1ns;
    if (!rst_n) begin
      awvalid = 1'b0;
      wvalid  = 1'b0;
      arvalid = 1'b0;
      bready  = 1'b0;
      rready  = 1'b0;
      awaddr  = '0;
      wdata   = '0;
      wstrb   = '0;
      araddr  = '0;
      aw_req_q.delete();
      w_req_q.delete();
      ar_req_q.delete();
      aw_wait = 0;
      w_wait  = 0;
      ar_wait = 0;
    end else begin
      // write address
      if (awvalid && aw_done) begin
        awvalid = 1'b0;
        void'(aw_req_q.pop_front());
        aw_wait = gap(aw_gap_max);
      end
      if (!awvalid && aw_req_q.size() != 0) begin
        if (aw_wait == 0) begin
          awvalid = 1'b1;
          awaddr  = aw_req_q[0];
        end else begin
          aw_wait--;
        end
      end

      // write data
      if (wvalid && w_done) begin
        wvalid = 1'b0;
        void'(w_req_q.pop_front());
        w_wait = gap(w_gap_max);
      end
      if (!wvalid && w_req_q.size() != 0) begin
        if (w_wait == 0) begin
          wvalid = 1'b1;
          wdata  = w_req_q[0].data;
          wstrb  = w_req_q[0].strb;
        end else begin
          w_wait--;
        end
      end

      // read address
      if (arvalid && ar_done) begin
        arvalid = 1'b0;
        void'(ar_req_q.pop_front());
        ar_wait = gap(ar_gap_max);
      end
      if (!arvalid && ar_req_q.size() != 0) begin
        if (ar_wait == 0) begin
          arvalid = 1'b1;
          araddr  = ar_req_q[0];
        end else begin
          ar_wait--;
        end
      end

      // responses
      bready = $urandom_range(99, 0) < b_ready_pct;
      rready = $urandom_range(99, 0) < r_ready_pct;
    end
  end

  task automatic write(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    wbeat_t beat;
    beat.data = data;
    beat.strb = strb;
    aw_req_q.push_back(addr);
    w_req_q.push_back(beat);
  endtask

  task automatic read(logic [AXIL_ADDR_W-1:0] addr);
    ar_req_q.push_back(addr);
  endtask

  // ===========================================================================
  // Event driver
  // ===========================================================================

  // percentages per cycle
  int unsigned start_pct = 0;
  int unsigned done_pct = 0;
  int unsigned apply_pct = 0;
  int unsigned re_pct = 0;
  int unsigned status_pct = 0;
  int unsigned old_pct = 0;

  int unsigned driven_open = 0;

  function automatic int unsigned pick4();
    return $urandom_range(3, 0);
  endfunction

  function automatic logic chance(int unsigned pct);
    return $urandom_range(99, 0) < pct;
  endfunction

  always @(posedge clk) begin
    #1ns;
    set_start    = 1'b0;
    set_done     = 1'b0;
    set_status   = '0;
    sample_old   = 1'b0;
    apply_busy   = 1'b0;
    stall_weight = 1'b0;
    stall_input  = 1'b0;
    stall_output = 1'b0;
    re_in        = 1'b0;
    re_out       = 1'b0;
    if (!rst_n) begin
      driven_open = 0;
    end else begin
      // the pipeline holds a few sets at most
      set_start = driven_open < OPEN_LIMIT && chance(start_pct);
      set_done  = driven_open != 0 && chance(done_pct);
      if (set_done) begin
        for (int bit_index = 0; bit_index < STATUS_W; bit_index++) begin
          set_status[bit_index] = chance(status_pct);
        end
      end
      sample_old  = chance(old_pct);
      driven_open = driven_open + int'(set_start) - int'(set_done);

      // the apply unit is in one condition per cycle
      if (chance(apply_pct)) begin
        case (pick4())
          0:       apply_busy = 1'b1;
          1:       stall_weight = 1'b1;
          2:       stall_input = 1'b1;
          default: stall_output = 1'b1;
        endcase
      end
      re_in  = chance(re_pct);
      re_out = chance(re_pct);
    end
  end

  task automatic events_off();
    start_pct  = 0;
    done_pct   = 0;
    apply_pct  = 0;
    re_pct     = 0;
    status_pct = 0;
    old_pct    = 0;
  endtask

  task automatic events_dense();
    start_pct  = 40;
    done_pct   = 45;
    apply_pct  = 80;
    re_pct     = 50;
    status_pct = 40;
    old_pct    = 20;
  endtask

  // ===========================================================================
  // Register model
  // ===========================================================================

  typedef struct {
    logic                             enable;
    logic [ERROR_W-1:0]               error;
    logic [ERROR_W-1:0]               irq_enable;
    int                               open;
    logic [COUNTERS-1:0][COUNT_W-1:0] count;
  } model_t;

  typedef struct {
    logic                start;
    logic                done;
    logic [STATUS_W-1:0] status;
    logic                old;
    logic [COUNTERS-1:0] step;
  } events_t;

  typedef struct {
    logic [AXIL_ADDR_W-1:0] addr;
    longint unsigned        cycle;
  } aw_seen_t;

  typedef struct {
    logic [AXIL_DATA_W-1:0]   data;
    logic [AXIL_DATA_W/8-1:0] strb;
    longint unsigned          cycle;
  } w_seen_t;

  typedef struct {
    logic [AXIL_DATA_W-1:0] data;
    logic [1:0]             resp;
    logic [AXIL_ADDR_W-1:0] addr;
  } r_expect_t;

  localparam logic [31:0] COUNTER_OFFSET[COUNTERS] = '{
    ILS_MMSE_REG_CYCLES,
    ILS_MMSE_REG_SETS,
    ILS_MMSE_REG_RES_IN,
    ILS_MMSE_REG_RES_OUT,
    ILS_MMSE_REG_APPLY_BUSY,
    ILS_MMSE_REG_STALL_WEIGHT,
    ILS_MMSE_REG_STALL_INPUT,
    ILS_MMSE_REG_STALL_OUTPUT
  };

  localparam logic [31:0] LISTED[13] = '{
    ILS_MMSE_REG_ID,
    ILS_MMSE_REG_CONTROL,
    ILS_MMSE_REG_STATUS,
    ILS_MMSE_REG_ERROR,
    ILS_MMSE_REG_IRQ_ENABLE,
    ILS_MMSE_REG_CYCLES,
    ILS_MMSE_REG_SETS,
    ILS_MMSE_REG_RES_IN,
    ILS_MMSE_REG_RES_OUT,
    ILS_MMSE_REG_APPLY_BUSY,
    ILS_MMSE_REG_STALL_WEIGHT,
    ILS_MMSE_REG_STALL_INPUT,
    ILS_MMSE_REG_STALL_OUTPUT
  };

  model_t                                     model;
  events_t                                    events_q;
  aw_seen_t                                   aw_seen_q                  [$];
  w_seen_t                                    w_seen_q                   [$];
  logic        [            1:0]              b_expect_q                 [$];
  r_expect_t                                  r_expect_q                 [$];

  logic                                       bvalid_q = 1'b0;
  logic                                       bready_q = 1'b0;
  logic                                       in_reset_q = 1'b1;
  logic                                       ar_done_q = 1'b0;
  logic        [AXIL_ADDR_W-1:0]              araddr_q = '0;

  // counter deposit, the test hook for wrap
  logic                                       deposit_request = 1'b0;
  logic        [   COUNTERS-1:0][COUNT_W-1:0] deposit_value;

  // coverage
  int unsigned                                cover_aw_first = 0;
  int unsigned                                cover_w_first = 0;
  int unsigned                                cover_same_cycle = 0;
  int unsigned                                cover_error_meet = 0;
  int unsigned                                cover_clear_meet = 0;
  int unsigned                                cover_read_meets_write = 0;
  int unsigned                                cover_wrap = 0;
  int unsigned                                cover_irq_rise = 0;
  int unsigned                                cover_irq_fall = 0;
  int unsigned                                cover_first_cycle = 0;
  int unsigned                                cover_reset_busy = 0;
  int unsigned                                cover_okay = 0;
  int unsigned                                cover_slverr = 0;
  int unsigned                                cover_decerr = 0;
  int unsigned                                cover_ro_write = 0;
  int unsigned                                cover_busy_read = 0;
  logic                                       irq_model_q = 1'b0;

  function automatic model_t model_reset();
    model_t reset_model;
    reset_model.enable     = 1'b0;
    reset_model.error      = '0;
    reset_model.irq_enable = '0;
    reset_model.open       = 0;
    reset_model.count      = '0;
    return reset_model;
  endfunction

  function automatic logic model_irq(model_t state);
    return |(state.error & state.irq_enable);
  endfunction

  // listed offset and, for counters, the counter index
  function automatic int offset_index(logic [AXIL_ADDR_W-1:0] addr);
    logic [31:0] offset;
    offset = {20'd0, addr[AXIL_ADDR_W-1:2], 2'b00};
    for (int index = 0; index < 13; index++) begin
      if (offset == LISTED[index]) begin
        return index;
      end
    end
    return -1;
  endfunction

  function automatic logic [31:0] model_read(model_t state, logic [AXIL_ADDR_W-1:0] addr);
    logic [31:0] offset;
    offset = {20'd0, addr[AXIL_ADDR_W-1:2], 2'b00};
    if (offset == ILS_MMSE_REG_ID) begin
      return ILS_MMSE_ID_VALUE;
    end
    if (offset == ILS_MMSE_REG_CONTROL) begin
      return state.enable ? ILS_MMSE_CONTROL_ENABLE : 32'd0;
    end
    if (offset == ILS_MMSE_REG_STATUS) begin
      return (state.open != 0 ? ILS_MMSE_STATUS_BUSY : 32'd0) |
        (model_irq(state) ? ILS_MMSE_STATUS_IRQ : 32'd0);
    end
    if (offset == ILS_MMSE_REG_ERROR) begin
      return 32'(state.error);
    end
    if (offset == ILS_MMSE_REG_IRQ_ENABLE) begin
      return 32'(state.irq_enable);
    end
    for (int index = 0; index < COUNTERS; index++) begin
      if (offset == COUNTER_OFFSET[index]) begin
        return state.count[index];
      end
    end
    return 32'd0;
  endfunction

  function automatic logic [1:0] model_resp(logic [AXIL_ADDR_W-1:0] addr, logic [3:0] strb);
    if (offset_index(addr) < 0) begin
      return RESP_DECERR;
    end
    if (strb != 4'hF) begin
      return RESP_SLVERR;
    end
    return RESP_OKAY;
  endfunction

  // ===========================================================================
  // Sampler
  // ===========================================================================

  always @(negedge clk) begin
    events_t                now;
    model_t                 next;
    logic                   commit;
    aw_seen_t               aw_commit;
    w_seen_t                w_commit;
    logic     [       31:0] offset;
    logic                   whole;
    logic                   listed;
    logic     [ERROR_W-1:0] clear_mask;
    logic                   counter_clear;
    logic                   irq_expect;

    if (!rst_n) begin
      if (awready || wready || arready || bvalid || rvalid || irq) begin
        fail("ready, valid or irq high in reset");
      end
      model = model_reset();
      aw_seen_q.delete();
      w_seen_q.delete();
      b_expect_q.delete();
      r_expect_q.delete();
      in_reset_q  = 1'b1;
      bvalid_q    = 1'b0;
      bready_q    = 1'b0;
      ar_done_q   = 1'b0;
      events_q    = '{default: '0};
      aw_done     = 1'b0;
      w_done      = 1'b0;
      ar_done     = 1'b0;
      irq_model_q = 1'b0;
    end else begin
      // -----------------------------------------------------------------------
      // State of this cycle from the last one
      // -----------------------------------------------------------------------
      if (in_reset_q) begin
        // first cycle after reset
        model = model_reset();
        if ((awvalid && awready) || (wvalid && wready) || (arvalid && arready)) begin
          cover_first_cycle++;
        end
        if ((awvalid && !awready) || (wvalid && !wready) || (arvalid && !arready)) begin
          fail("request not taken in the first cycle after reset");
        end
      end else begin
        next          = model;
        commit        = bvalid && (!bvalid_q || bready_q);
        clear_mask    = '0;
        counter_clear = 1'b0;

        if (commit) begin
          if (aw_seen_q.size() == 0 || w_seen_q.size() == 0) begin
            fail("write response with no write taken");
          end else begin
            aw_commit = aw_seen_q.pop_front();
            w_commit  = w_seen_q.pop_front();
            b_expect_q.push_back(model_resp(aw_commit.addr, w_commit.strb));
            if (aw_commit.cycle < w_commit.cycle) begin
              cover_aw_first++;
            end else if (aw_commit.cycle > w_commit.cycle) begin
              cover_w_first++;
            end else begin
              cover_same_cycle++;
            end

            offset = {20'd0, aw_commit.addr[AXIL_ADDR_W-1:2], 2'b00};
            whole  = w_commit.strb == 4'hF;
            listed = offset_index(aw_commit.addr) >= 0;
            if (listed && whole) begin
              if (offset == ILS_MMSE_REG_CONTROL) begin
                next.enable   = (w_commit.data & ILS_MMSE_CONTROL_ENABLE) != 0;
                counter_clear = (w_commit.data & ILS_MMSE_CONTROL_CLEAR) != 0;
              end else if (offset == ILS_MMSE_REG_ERROR) begin
                clear_mask = ERROR_W'(w_commit.data & ILS_MMSE_ERROR_MASK);
              end else if (offset == ILS_MMSE_REG_IRQ_ENABLE) begin
                next.irq_enable = ERROR_W'(w_commit.data & ILS_MMSE_IRQ_ENABLE_MASK);
              end else begin
                cover_ro_write++;
              end
              if (ar_done_q && araddr_q[AXIL_ADDR_W-1:2] == aw_commit.addr[AXIL_ADDR_W-1:2]) begin
                cover_read_meets_write++;
              end
            end
          end
        end

        // errors, a new error wins over its clear
        next.error = (model.error & ~clear_mask)
                   | (events_q.done ? ERROR_W'(events_q.status) : '0)
                   | (events_q.old ? ERROR_W'(1 << 9) : '0);
        if ((clear_mask & next.error) != '0) begin
          cover_error_meet++;
        end

        next.open = model.open + int'(events_q.start) - int'(events_q.done);

        for (int index = 0; index < COUNTERS; index++) begin
          if (counter_clear) begin
            next.count[index] = '0;
          end else if (events_q.step[index]) begin
            next.count[index] = model.count[index] + 1;
            if (model.count[index] == '1) begin
              cover_wrap++;
            end
          end
        end
        if (counter_clear && events_q.step[COUNTERS-1:1] != '0) begin
          cover_clear_meet++;
        end

        model = next;
      end
      in_reset_q = 1'b0;

      // -----------------------------------------------------------------------
      // Test hook
      // -----------------------------------------------------------------------
      if (deposit_request) begin
        for (int index = 0; index < COUNTERS; index++) begin
          u_dut.count_q[index] = deposit_value[index];
          model.count[index]   = deposit_value[index];
        end
        deposit_request = 1'b0;
      end

      // -----------------------------------------------------------------------
      // Checks of this cycle
      // -----------------------------------------------------------------------
      irq_expect = model_irq(model);
      if (irq !== irq_expect) begin
        fail($sformatf("irq %b, expected %b", irq, irq_expect));
      end
      if (irq_expect && !irq_model_q) begin
        cover_irq_rise++;
      end
      if (!irq_expect && irq_model_q) begin
        cover_irq_fall++;
      end
      irq_model_q = irq_expect;
      if (chan_enable !== model.enable) begin
        fail($sformatf("csr_chan_enable %b, expected %b", chan_enable, model.enable));
      end

      // handshakes of this cycle
      aw_done = awvalid && awready;
      w_done  = wvalid && wready;
      ar_done = arvalid && arready;

      if (aw_done) begin
        aw_seen_q.push_back('{addr: awaddr, cycle: cycle});
      end
      if (w_done) begin
        w_seen_q.push_back('{data: wdata, strb: wstrb, cycle: cycle});
      end
      if (ar_done) begin
        r_expect_q.push_back('{data: model_read(model, araddr),
                             resp: offset_index(araddr) < 0 ? RESP_DECERR : RESP_OKAY,
                             addr: araddr});
        if (offset_index(araddr) == 2 && model.open != 0) begin
          cover_busy_read++;
        end
      end
      if (bvalid && bready) begin
        if (b_expect_q.size() == 0) begin
          fail("write response taken with none expected");
        end else begin
          logic [1:0] expect_resp;
          expect_resp = b_expect_q.pop_front();
          if (bresp !== expect_resp) begin
            fail($sformatf("BRESP %0d, expected %0d", bresp, expect_resp));
          end
          case (expect_resp)
            RESP_OKAY:   cover_okay++;
            RESP_SLVERR: cover_slverr++;
            default:     cover_decerr++;
          endcase
        end
      end
      if (rvalid && rready) begin
        if (r_expect_q.size() == 0) begin
          fail("read response with no read taken");
        end else begin
          r_expect_t expect_read;
          expect_read = r_expect_q.pop_front();
          if (rdata !== expect_read.data || rresp !== expect_read.resp) begin
            fail($sformatf(
                 "read of 0x%03h returned %08h resp %0d, expected %08h resp %0d",
                 expect_read.addr,
                 rdata,
                 rresp,
                 expect_read.data,
                 expect_read.resp
                 ));
          end
        end
      end

      // events of this cycle, applied at the next sample
      now.start = set_start;
      now.done = set_done;
      now.status = set_status;
      now.old = sample_old;
      now.step = {
        stall_output, stall_input, stall_weight, apply_busy, re_out, re_in, set_done, 1'b1
      };
      events_q = now;
      bvalid_q = bvalid;
      bready_q = bready;
      ar_done_q = ar_done;
      araddr_q = araddr;
    end
  end

  // ===========================================================================
  // Test helpers
  // ===========================================================================

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  function automatic logic idle();
    return aw_req_q.size() == 0 && w_req_q.size() == 0 && ar_req_q.size() == 0
        && !awvalid && !wvalid && !arvalid && !bvalid && !rvalid
        && aw_seen_q.size() == 0 && w_seen_q.size() == 0
        && b_expect_q.size() == 0 && r_expect_q.size() == 0;
  endfunction

  task automatic drain();
    int unsigned waited = 0;
    @(posedge clk);
    while (!idle() && waited < DRAIN_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (!idle()) begin
      fail("accesses did not finish");
    end
    @(posedge clk);
  endtask

  // Assertion lands 3 ns or 7 ns after an edge, on either side of the sampler.
  task automatic assert_reset();
    @(posedge clk);
    if ($urandom_range(1, 0) == 0) begin
      #3ns;
    end else begin
      #7ns;
    end
    rst_n = 1'b0;
    @(posedge clk);
    #2ns;
  endtask

  // Release follows an edge, as from the synchronizer.
  task automatic release_reset();
    @(posedge clk);
    #0.5ns;
    rst_n = 1'b1;
  endtask

  task automatic reset_block();
    assert_reset();
    wait_cycles($urandom_range(3, 1));
    release_reset();
  endtask

  task automatic read_all();
    for (int index = 0; index < 13; index++) begin
      read(LISTED[index][AXIL_ADDR_W-1:0]);
    end
  endtask

  function automatic logic [AXIL_ADDR_W-1:0] random_listed();
    logic [AXIL_ADDR_W-1:0] addr;
    addr = LISTED[$urandom_range(12, 0)][AXIL_ADDR_W-1:0];
    return addr | AXIL_ADDR_W'($urandom_range(3, 0));
  endfunction

  function automatic logic [AXIL_ADDR_W-1:0] random_unlisted();
    logic [AXIL_ADDR_W-1:0] addr;
    do begin
      addr = AXIL_ADDR_W'($urandom());
    end while (offset_index(
      addr
    ) >= 0);
    return addr;
  endfunction

  function automatic logic [3:0] random_strobe();
    return $urandom_range(3, 0) == 0 ? 4'($urandom_range(14, 0)) : 4'hF;
  endfunction

  task automatic random_access(int unsigned unlisted_pct);
    logic [AXIL_ADDR_W-1:0] addr;
    addr = chance(unlisted_pct) ? random_unlisted() : random_listed();
    if ($urandom_range(1, 0) == 0) begin
      read(addr);
    end else begin
      write(addr, $urandom(), random_strobe());
    end
  endtask

  task automatic set_gaps(int unsigned aw, int unsigned w, int unsigned ar, int unsigned ready_pct);
    aw_gap_max  = aw;
    w_gap_max   = w;
    ar_gap_max  = ar;
    b_ready_pct = ready_pct;
    r_ready_pct = ready_pct;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  int unsigned test_errors;
  string       test_name;

  task automatic begin_test(string name);
    test_name   = name;
    test_errors = errors;
  endtask

  task automatic end_test(logic covered, string missing = "");
    if (errors == test_errors && covered) begin
      passed++;
      $display("PASS %s", test_name);
    end else begin
      failed++;
      if (!covered) begin
        $display("FAIL %s: not covered: %s", test_name, missing);
      end else begin
        $display("FAIL %s: %0d mismatches", test_name, errors - test_errors);
      end
    end
  endtask

  // header against the shared package and the specification
  task automatic test_header();
    status_t one_status;
    begin_test("header");
    if (ILS_MMSE_REG_ID != 32'(REG_ID) || ILS_MMSE_REG_CONTROL != 32'(REG_CONTROL)
        || ILS_MMSE_REG_STATUS != 32'(REG_STATUS) || ILS_MMSE_REG_ERROR != 32'(REG_ERROR)
        || ILS_MMSE_REG_IRQ_ENABLE != 32'(REG_IRQ_ENABLE)
        || ILS_MMSE_REG_CYCLES != 32'(REG_CYCLES) || ILS_MMSE_REG_SETS != 32'(REG_SETS)
        || ILS_MMSE_REG_RES_IN != 32'(REG_RES_IN) || ILS_MMSE_REG_RES_OUT != 32'(REG_RES_OUT)
        || ILS_MMSE_REG_APPLY_BUSY != 32'(REG_APPLY_BUSY)
        || ILS_MMSE_REG_STALL_WEIGHT != 32'(REG_STALL_WEIGHT)
        || ILS_MMSE_REG_STALL_INPUT != 32'(REG_STALL_INPUT)
        || ILS_MMSE_REG_STALL_OUTPUT != 32'(REG_STALL_OUTPUT)) begin
      fail("register offsets differ from the package");
    end
    if (ILS_MMSE_ID_VALUE != 32'h0100_1040 || ILS_MMSE_ID_VALUE != MMSE_ID) begin
      fail("ID value differs");
    end
    if (((ILS_MMSE_ID_VALUE & ILS_MMSE_ID_ANTENNAS_MASK) >> ILS_MMSE_ID_ANTENNAS_SHIFT) != 64
        || ((ILS_MMSE_ID_VALUE & ILS_MMSE_ID_LAYERS_MASK) >> ILS_MMSE_ID_LAYERS_SHIFT) != 16
        || ((ILS_MMSE_ID_VALUE & ILS_MMSE_ID_VERSION_MASK) >> ILS_MMSE_ID_VERSION_SHIFT)
           != 32'(MMSE_VERSION)) begin
      fail("ID fields differ");
    end
    if (ILS_MMSE_CONTROL_ENABLE != 32'(1) << ILS_MMSE_CONTROL_ENABLE_SHIFT
        || ILS_MMSE_CONTROL_CLEAR != 32'(1) << ILS_MMSE_CONTROL_CLEAR_SHIFT
        || ILS_MMSE_STATUS_BUSY != 32'(1) << ILS_MMSE_STATUS_BUSY_SHIFT
        || ILS_MMSE_STATUS_IRQ != 32'(1) << ILS_MMSE_STATUS_IRQ_SHIFT
        || ILS_MMSE_CONTROL_ENABLE != 32'h1 || ILS_MMSE_CONTROL_CLEAR != 32'h2
        || ILS_MMSE_STATUS_BUSY != 32'h1 || ILS_MMSE_STATUS_IRQ != 32'h2) begin
      fail("CONTROL or STATUS fields differ");
    end

    // status bits by name through the package struct
    one_status              = '0;
    one_status.desc_illegal = 1'b1;
    if (32'(one_status) != ILS_MMSE_ERROR_DESC_ILLEGAL) fail("DESC_ILLEGAL bit");
    one_status            = '0;
    one_status.chan_early = 1'b1;
    if (32'(one_status) != ILS_MMSE_ERROR_CHAN_EARLY) fail("CHAN_EARLY bit");
    one_status           = '0;
    one_status.chan_long = 1'b1;
    if (32'(one_status) != ILS_MMSE_ERROR_CHAN_LONG) fail("CHAN_LONG bit");
    one_status              = '0;
    one_status.sample_early = 1'b1;
    if (32'(one_status) != ILS_MMSE_ERROR_SAMPLE_EARLY) fail("SAMPLE_EARLY bit");
    one_status             = '0;
    one_status.sample_long = 1'b1;
    if (32'(one_status) != ILS_MMSE_ERROR_SAMPLE_LONG) fail("SAMPLE_LONG bit");
    one_status                = '0;
    one_status.sample_missing = 1'b1;
    if (32'(one_status) != ILS_MMSE_ERROR_SAMPLE_MISSING) fail("SAMPLE_MISSING bit");
    one_status            = '0;
    one_status.inv_failed = 1'b1;
    if (32'(one_status) != ILS_MMSE_ERROR_INV_FAILED) fail("INV_FAILED bit");
    one_status               = '0;
    one_status.layer_dropped = 1'b1;
    if (32'(one_status) != ILS_MMSE_ERROR_LAYER_DROPPED) fail("LAYER_DROPPED bit");
    one_status           = '0;
    one_status.saturated = 1'b1;
    if (32'(one_status) != ILS_MMSE_ERROR_SATURATED) fail("SATURATED bit");
    if (ILS_MMSE_ERROR_SAMPLE_OLD != 32'(1) << ERROR_SAMPLE_OLD
        || ILS_MMSE_ERROR_MASK != (32'(1) << ERROR_W) - 1
        || ILS_MMSE_IRQ_ENABLE_MASK != ILS_MMSE_ERROR_MASK
        || ILS_MMSE_INFO_STATUS_MASK != (32'(1) << STATUS_W) - 1) begin
      fail("ERROR or STATUS masks differ");
    end

    // descriptor and info fields against the package bit positions
    check_field("DESC_SEQ", ILS_MMSE_DESC_SEQ_WORD, ILS_MMSE_DESC_SEQ_SHIFT, ILS_MMSE_DESC_SEQ_MASK,
                DESC_SEQ_LSB, SEQ_W);
    check_field("DESC_TAG", ILS_MMSE_DESC_TAG_WORD, ILS_MMSE_DESC_TAG_SHIFT, ILS_MMSE_DESC_TAG_MASK,
                DESC_TAG_LSB, TAG_W);
    check_field("DESC_K", ILS_MMSE_DESC_K_WORD, ILS_MMSE_DESC_K_SHIFT, ILS_MMSE_DESC_K_MASK,
                DESC_K_LSB, K_W);
    check_field("DESC_MODE", ILS_MMSE_DESC_MODE_WORD, ILS_MMSE_DESC_MODE_SHIFT,
                ILS_MMSE_DESC_MODE_MASK, DESC_MODE_BIT, 1);
    check_field("DESC_RES", ILS_MMSE_DESC_RES_WORD, ILS_MMSE_DESC_RES_SHIFT, ILS_MMSE_DESC_RES_MASK,
                DESC_RE_LSB, RE_W);
    check_field("DESC_S2", ILS_MMSE_DESC_S2_WORD, ILS_MMSE_DESC_S2_SHIFT, ILS_MMSE_DESC_S2_MASK,
                DESC_S2_LSB, 32);
    check_field("DESC_SHIFT", ILS_MMSE_DESC_SHIFT_WORD, ILS_MMSE_DESC_SHIFT_SHIFT,
                ILS_MMSE_DESC_SHIFT_MASK, DESC_SHIFT_LSB, SHIFT_W);
    if (ILS_MMSE_DESC_RESERVED_WORD0 != DESC_RESERVED[31:0]
        || ILS_MMSE_DESC_RESERVED_WORD1 != DESC_RESERVED[63:32]
        || ILS_MMSE_DESC_RESERVED_WORD2 != DESC_RESERVED[95:64]
        || ILS_MMSE_DESC_RESERVED_WORD3 != DESC_RESERVED[127:96]
        || DESC_RESERVED[BEAT_W-1:128] != '1) begin
      fail("descriptor reserved bits differ");
    end
    check_field("INFO_SEQ", ILS_MMSE_INFO_SEQ_WORD, ILS_MMSE_INFO_SEQ_SHIFT, ILS_MMSE_INFO_SEQ_MASK,
                INFO_SEQ_LSB, SEQ_W);
    check_field("INFO_TAG", ILS_MMSE_INFO_TAG_WORD, ILS_MMSE_INFO_TAG_SHIFT, ILS_MMSE_INFO_TAG_MASK,
                INFO_TAG_LSB, TAG_W);
    check_field("INFO_K", ILS_MMSE_INFO_K_WORD, ILS_MMSE_INFO_K_SHIFT, ILS_MMSE_INFO_K_MASK,
                INFO_K_LSB, K_W);
    check_field("INFO_MODE", ILS_MMSE_INFO_MODE_WORD, ILS_MMSE_INFO_MODE_SHIFT,
                ILS_MMSE_INFO_MODE_MASK, INFO_MODE_BIT, 1);
    check_field("INFO_RES", ILS_MMSE_INFO_RES_WORD, ILS_MMSE_INFO_RES_SHIFT, ILS_MMSE_INFO_RES_MASK,
                INFO_RE_LSB, RE_W);
    check_field("INFO_STATUS", ILS_MMSE_INFO_STATUS_WORD, ILS_MMSE_INFO_STATUS_SHIFT,
                ILS_MMSE_INFO_STATUS_MASK, INFO_STATUS_LSB, STATUS_W);
    check_field("INFO_SATURATED", ILS_MMSE_INFO_SATURATED_WORD, ILS_MMSE_INFO_SATURATED_SHIFT,
                ILS_MMSE_INFO_SATURATED_MASK, INFO_SAT_LSB, 32);
    check_field("INFO_DROPPED", ILS_MMSE_INFO_DROPPED_WORD, ILS_MMSE_INFO_DROPPED_SHIFT,
                ILS_MMSE_INFO_DROPPED_MASK, INFO_DROPPED_LSB, LAYERS);
    check_field("INFO_LATENCY", ILS_MMSE_INFO_LATENCY_WORD, ILS_MMSE_INFO_LATENCY_SHIFT,
                ILS_MMSE_INFO_LATENCY_MASK, INFO_LATENCY_LSB, TIME_W);
    if (ILS_MMSE_MODE_DETECT != 32'(MODE_DETECT) || ILS_MMSE_MODE_PRECODE != 32'(MODE_PRECODE)
        || ILS_MMSE_K_MAX != 32'(LAYERS) || ILS_MMSE_K_MIN != 1 || ILS_MMSE_RES_MIN != 1
        || ILS_MMSE_RES_MAX != 32'(RE_MAX) || ILS_MMSE_ANTENNAS != 32'(ANTENNAS)
        || ILS_MMSE_LAYERS != 32'(LAYERS) || ILS_MMSE_BEAT_BYTES != 32'(BEAT_W / 8)
        || ILS_MMSE_BEAT_WORDS != 32'(BEAT_W / 32) || ILS_MMSE_CHAN_BEATS != 65
        || ILS_MMSE_INFO_BEATS != 2 || $signed(
        ILS_MMSE_SHIFT_MIN
      ) != -16 || ILS_MMSE_SHIFT_MAX != 15 || ILS_MMSE_INFO_VALUE_WORD_0 != 0 ||
        ILS_MMSE_INFO_VALUE_WORD_15 != 15) begin
      fail("header sizes or limits differ");
    end
    end_test(1'b1);
  endtask

  task automatic check_field(string name, logic [31:0] word, logic [31:0] shift, logic [31:0] mask,
                             int unsigned lsb, int unsigned width);
    logic [31:0] expect_mask;
    expect_mask = (width == 32) ? 32'hFFFF_FFFF : ((32'(1) << width) - 1) << shift;
    if (32 * word + shift != lsb || mask != expect_mask) begin
      fail($sformatf(
           "%s: word %0d shift %0d mask %08h, expected bit %0d width %0d",
           name,
           word,
           shift,
           mask,
           lsb,
           width
           ));
    end
  endtask

  task automatic test_reset_values();
    begin_test("reset values");
    events_off();
    set_gaps(0, 0, 0, 100);
    reset_block();
    read_all();
    read(12'h001);
    read(12'h00F);
    drain();
    end_test(1'b1);
  endtask

  task automatic test_first_cycle();
    int unsigned baseline;
    begin_test("access in the first cycle after reset");
    events_off();
    set_gaps(0, 0, 0, 100);
    baseline = cover_first_cycle;
    for (int round = 0; round < 4; round++) begin
      assert_reset();
      wait_cycles($urandom_range(2, 0));
      // queued while in reset, presented 0.5 ns after release
      @(posedge clk);
      #2ns;
      write(ILS_MMSE_REG_IRQ_ENABLE[AXIL_ADDR_W-1:0], 32'h3FF);
      read(ILS_MMSE_REG_ID[AXIL_ADDR_W-1:0]);
      release_reset();
      drain();
      read(ILS_MMSE_REG_IRQ_ENABLE[AXIL_ADDR_W-1:0]);
      drain();
    end
    end_test(cover_first_cycle - baseline >= 4, "handshake in the first cycle");
  endtask

  task automatic test_read_only();
    int unsigned baseline;
    begin_test("read-only writes");
    baseline = cover_ro_write;
    events_dense();
    set_gaps(3, 3, 3, 70);
    for (int round = 0; round < 40; round++) begin
      int index;
      index = $urandom_range(12, 0);
      if (index inside {1, 3, 4}) begin
        index = 2;
      end
      write(LISTED[index][AXIL_ADDR_W-1:0], $urandom());
      read(LISTED[index][AXIL_ADDR_W-1:0]);
    end
    drain();
    read_all();
    drain();
    end_test(cover_ro_write - baseline >= 40, "read-only writes");
  endtask

  task automatic test_strobes();
    int unsigned baseline;
    begin_test("partial strobes");
    events_off();
    set_gaps(2, 2, 2, 80);
    baseline = cover_slverr;
    write(ILS_MMSE_REG_IRQ_ENABLE[AXIL_ADDR_W-1:0], 32'h155);
    write(ILS_MMSE_REG_CONTROL[AXIL_ADDR_W-1:0], 32'h1);
    for (int strobe = 0; strobe < 15; strobe++) begin
      write(ILS_MMSE_REG_IRQ_ENABLE[AXIL_ADDR_W-1:0], 32'h2AA, 4'(strobe));
      write(ILS_MMSE_REG_CONTROL[AXIL_ADDR_W-1:0], 32'h2, 4'(strobe));
      write(ILS_MMSE_REG_ERROR[AXIL_ADDR_W-1:0], 32'h3FF, 4'(strobe));
      write(ILS_MMSE_REG_ID[AXIL_ADDR_W-1:0], 32'h0, 4'(strobe));
      read(ILS_MMSE_REG_IRQ_ENABLE[AXIL_ADDR_W-1:0]);
      read(ILS_MMSE_REG_CONTROL[AXIL_ADDR_W-1:0]);
    end
    drain();
    read_all();
    drain();
    end_test(cover_slverr - baseline >= 60, "SLVERR responses");
  endtask

  task automatic test_decode();
    int unsigned baseline;
    begin_test("unlisted offsets");
    events_dense();
    set_gaps(2, 2, 2, 80);
    baseline = cover_decerr;
    foreach (LISTED[index]) begin
      read(LISTED[index][AXIL_ADDR_W-1:0] | 12'h001);
      read(LISTED[index][AXIL_ADDR_W-1:0] | 12'h002);
      read(LISTED[index][AXIL_ADDR_W-1:0] | 12'h003);
    end
    foreach (LISTED[index]) begin
      write(LISTED[index][AXIL_ADDR_W-1:0] | 12'h003, 32'h0000_0001);
    end
    for (logic [AXIL_ADDR_W-1:0] addr = 12'h014; addr <= 12'h01C; addr += 4) begin
      read(addr);
      write(addr, 32'hFFFF_FFFF);
      write(addr, 32'hFFFF_FFFF, 4'h3);
    end
    for (int round = 0; round < 100; round++) begin
      read(random_unlisted());
      write(random_unlisted(), $urandom(), random_strobe());
    end
    write(12'hFFC, 32'hFFFF_FFFF);
    read(12'hFFF);
    read(12'h040);
    drain();
    read_all();
    drain();
    end_test(cover_decerr - baseline >= 100, "DECERR responses");
  endtask

  task automatic test_error_meet();
    int unsigned baseline;
    begin_test("ERROR clear meeting a new error");
    events_dense();
    status_pct = 50;
    done_pct   = 60;
    set_gaps(2, 2, 2, 80);
    baseline = cover_error_meet;
    write(ILS_MMSE_REG_IRQ_ENABLE[AXIL_ADDR_W-1:0], 32'h3FF);
    for (int round = 0; round < 300; round++) begin
      write(ILS_MMSE_REG_ERROR[AXIL_ADDR_W-1:0], $urandom_range(1, 0) ? 32'h3FF : $urandom());
      read(ILS_MMSE_REG_ERROR[AXIL_ADDR_W-1:0]);
    end
    drain();
    end_test(cover_error_meet - baseline >= 20, "clear and new error on one bit");
  endtask

  task automatic test_clear_meet();
    int unsigned baseline;
    begin_test("CLEAR meeting increments");
    events_dense();
    set_gaps(3, 3, 3, 70);
    baseline = cover_clear_meet;
    for (int round = 0; round < 200; round++) begin
      write(ILS_MMSE_REG_CONTROL[AXIL_ADDR_W-1:0], {30'd0, 1'b1, 1'($urandom())});
      read(COUNTER_OFFSET[$urandom_range(COUNTERS-1, 0)][AXIL_ADDR_W-1:0]);
      read(ILS_MMSE_REG_CONTROL[AXIL_ADDR_W-1:0]);
    end
    drain();
    read_all();
    drain();
    end_test(cover_clear_meet - baseline >= 50, "CLEAR in a cycle with an increment");
  endtask

  task automatic test_wrap();
    int unsigned baseline;
    begin_test("counter wrap");
    events_dense();
    apply_pct = 100;
    re_pct    = 90;
    start_pct = 90;
    done_pct  = 90;
    set_gaps(0, 0, 0, 100);
    baseline = cover_wrap;
    for (int round = 0; round < 6; round++) begin
      drain();
      for (int index = 0; index < COUNTERS; index++) begin
        deposit_value[index] = 32'hFFFF_FFF0 + 32'($urandom_range(12, 0));
      end
      @(posedge clk);
      deposit_request = 1'b1;
      @(posedge clk);
      for (int step = 0; step < 16; step++) begin
        read(COUNTER_OFFSET[$urandom_range(COUNTERS-1, 0)][AXIL_ADDR_W-1:0]);
      end
      drain();
      wait_cycles(40);
      foreach (COUNTER_OFFSET[index]) read(COUNTER_OFFSET[index][AXIL_ADDR_W-1:0]);
      drain();
    end
    end_test(cover_wrap - baseline >= 6 * COUNTERS - 6, "every counter wrapping");
  endtask

  task automatic test_irq();
    int unsigned rise;
    int unsigned fall;
    begin_test("interrupt");
    events_dense();
    status_pct = 10;
    old_pct    = 3;
    set_gaps(4, 4, 4, 60);
    rise = cover_irq_rise;
    fall = cover_irq_fall;
    for (int round = 0; round < 200; round++) begin
      case (pick4())
        0:       write(ILS_MMSE_REG_IRQ_ENABLE[AXIL_ADDR_W-1:0], 32'(1) << $urandom_range(9, 0));
        1:       write(ILS_MMSE_REG_IRQ_ENABLE[AXIL_ADDR_W-1:0], $urandom());
        2:       write(ILS_MMSE_REG_ERROR[AXIL_ADDR_W-1:0], $urandom());
        default: read(ILS_MMSE_REG_STATUS[AXIL_ADDR_W-1:0]);
      endcase
    end
    drain();
    end_test(cover_irq_rise - rise >= 10 && cover_irq_fall - fall >= 10, "irq rising and falling");
  endtask

  task automatic test_random(int unsigned rounds);
    int unsigned aw_first;
    int unsigned w_first;
    int unsigned same;
    int unsigned meet;
    begin_test("random traffic");
    aw_first = cover_aw_first;
    w_first  = cover_w_first;
    same     = cover_same_cycle;
    meet     = cover_read_meets_write;
    for (int round = 0; round < rounds; round++) begin
      if (round % 100 == 0) begin
        events_dense();
        start_pct = $urandom_range(60, 0);
        done_pct  = $urandom_range(60, 0);
        case (pick4())
          0:       set_gaps(8, 0, 2, 50);
          1:       set_gaps(0, 8, 2, 50);
          2:       set_gaps(0, 0, 0, 100);
          default: set_gaps(5, 5, 5, 40);
        endcase
      end
      random_access(10);
      if (round % 50 == 49) begin
        drain();
      end
    end
    drain();
    read_all();
    drain();
    end_test(
      cover_aw_first - aw_first >= 20 && cover_w_first - w_first >= 20
             && cover_same_cycle - same >= 20 && cover_read_meets_write - meet >= 1,
      "address first, data first, both at once, read meeting a write");
  endtask

  task automatic test_reset_mid_access();
    int unsigned busy;
    begin_test("reset in the middle of accesses");
    busy = 0;
    for (int round = 0; round < 30; round++) begin
      events_dense();
      set_gaps(3, 3, 3, 50);
      for (int access = 0; access < 20; access ++) begin
        random_access(10);
      end
      wait_cycles($urandom_range(30, 2));
      if (awvalid || wvalid || arvalid || bvalid || rvalid) begin
        busy++;
      end
      reset_block();
      for (int access = 0; access < 10; access ++) begin
        random_access(10);
      end
      drain();
      read_all();
      drain();
    end
    cover_reset_busy = busy;
    end_test(busy >= 15, "reset with an access under way");
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int unsigned random_rounds;
    if (!$value$plusargs("rounds=%d", random_rounds)) begin
      random_rounds = 3000;
    end
    events_off();
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b0;
    rready  = 1'b0;
    #1ns;
    rst_n = 1'b0;
    wait_cycles(3);
    release_reset();

    test_header();
    test_reset_values();
    test_first_cycle();
    test_read_only();
    test_strobes();
    test_decode();
    test_error_meet();
    test_clear_meet();
    test_wrap();
    test_irq();
    test_random(random_rounds);
    test_reset_mid_access();

    $display("coverage: address first %0d, data first %0d, same cycle %0d", cover_aw_first,
             cover_w_first, cover_same_cycle);
    $display("coverage: error meet %0d, clear meet %0d, read meeting write %0d, wraps %0d",
             cover_error_meet, cover_clear_meet, cover_read_meets_write, cover_wrap);
    $display("coverage: irq rise %0d fall %0d, OKAY %0d SLVERR %0d DECERR %0d, BUSY reads %0d",
             cover_irq_rise, cover_irq_fall, cover_okay, cover_slverr, cover_decerr,
             cover_busy_read);
    $display("coverage: first-cycle handshakes %0d, resets under way %0d", cover_first_cycle,
             cover_reset_busy);
    if (cover_busy_read == 0) begin
      $display("FAIL coverage: no STATUS read with BUSY set");
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // run-away guard
  initial begin
    #50ms;
    $display("ERROR: time-out");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "time-out");
  end

endmodule
