// =============================================================================
// ils_gates_tb.sv : Gate-level testbench of the small build
// =============================================================================

`timescale 1ns / 1ps

module ils_gates_tb;

  localparam integer DATA_W = 128;
  localparam integer STRB_W = DATA_W / 8;
  localparam integer BEAT_BYTES = DATA_W / 8;
  localparam integer BURST_BEATS = 16;
  localparam integer PMEM_BUNDLES = 2048;
  localparam integer IMAGE_BEATS = 1024;
  localparam integer STATUS_WORDS = 10;
  localparam integer RESET_CYCLES = 10;
  localparam integer RUN_LIMIT = 20000;
  localparam integer TEST_LIMIT = 200000;
  localparam integer REPORT_LIMIT = 10;
  localparam integer CONTROL_PORTS = 18;

  localparam [31:0] PMEM_BASE = 32'h0002_0000;
  localparam [3:0] WRITE_ID = 4'h3;
  localparam [3:0] READ_ID = 4'h5;

  // AXI4-Lite registers
  localparam [11:0] REG_ID = 12'h000;
  localparam [11:0] REG_CONFIG = 12'h004;
  localparam [11:0] REG_CONTROL = 12'h008;
  localparam [11:0] REG_START_PC = 12'h00C;
  localparam [11:0] REG_STATUS = 12'h010;
  localparam [11:0] REG_FAULT = 12'h014;
  localparam [11:0] REG_IRQ_STATUS = 12'h020;
  localparam [11:0] REG_IRQ_ENABLE = 12'h024;
  localparam [11:0] REG_SNAPSHOT = 12'h030;
  localparam [11:0] REG_FLAGS = 12'h040;
  localparam [11:0] REG_SEM = 12'h080;
  localparam [11:0] REG_BUNDLES = 12'h108;

  localparam [31:0] ID_VALUE = 32'h494C_5356;
  localparam [31:0] CONFIG_VALUE = 32'h0004_0804;
  localparam [1:0] RESP_OKAY = 2'b00;

  // ===========================================================================
  // Clock, reset and ports
  // ===========================================================================

  reg clk;
  reg rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  reg  [       3:0] s_axi_awid;
  reg  [      31:0] s_axi_awaddr;
  reg  [       7:0] s_axi_awlen;
  reg  [       2:0] s_axi_awsize;
  reg  [       1:0] s_axi_awburst;
  reg               s_axi_awvalid;
  wire              s_axi_awready;
  reg  [DATA_W-1:0] s_axi_wdata;
  reg  [STRB_W-1:0] s_axi_wstrb;
  reg               s_axi_wlast;
  reg               s_axi_wvalid;
  wire              s_axi_wready;
  wire [       3:0] s_axi_bid;
  wire [       1:0] s_axi_bresp;
  wire              s_axi_bvalid;
  reg               s_axi_bready;
  reg  [       3:0] s_axi_arid;
  reg  [      31:0] s_axi_araddr;
  reg  [       7:0] s_axi_arlen;
  reg  [       2:0] s_axi_arsize;
  reg  [       1:0] s_axi_arburst;
  reg               s_axi_arvalid;
  wire              s_axi_arready;
  wire [       3:0] s_axi_rid;
  wire [DATA_W-1:0] s_axi_rdata;
  wire [       1:0] s_axi_rresp;
  wire              s_axi_rlast;
  wire              s_axi_rvalid;
  reg               s_axi_rready;
  reg  [      11:0] s_axil_awaddr;
  reg               s_axil_awvalid;
  wire              s_axil_awready;
  reg  [      31:0] s_axil_wdata;
  reg  [       3:0] s_axil_wstrb;
  reg               s_axil_wvalid;
  wire              s_axil_wready;
  wire [       1:0] s_axil_bresp;
  wire              s_axil_bvalid;
  reg               s_axil_bready;
  reg  [      11:0] s_axil_araddr;
  reg               s_axil_arvalid;
  wire              s_axil_arready;
  wire [      31:0] s_axil_rdata;
  wire [       1:0] s_axil_rresp;
  wire              s_axil_rvalid;
  reg               s_axil_rready;
  wire              irq;

  ils_vdsp dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axi_awid    (s_axi_awid),
    .s_axi_awaddr  (s_axi_awaddr),
    .s_axi_awlen   (s_axi_awlen),
    .s_axi_awsize  (s_axi_awsize),
    .s_axi_awburst (s_axi_awburst),
    .s_axi_awvalid (s_axi_awvalid),
    .s_axi_awready (s_axi_awready),
    .s_axi_wdata   (s_axi_wdata),
    .s_axi_wstrb   (s_axi_wstrb),
    .s_axi_wlast   (s_axi_wlast),
    .s_axi_wvalid  (s_axi_wvalid),
    .s_axi_wready  (s_axi_wready),
    .s_axi_bid     (s_axi_bid),
    .s_axi_bresp   (s_axi_bresp),
    .s_axi_bvalid  (s_axi_bvalid),
    .s_axi_bready  (s_axi_bready),
    .s_axi_arid    (s_axi_arid),
    .s_axi_araddr  (s_axi_araddr),
    .s_axi_arlen   (s_axi_arlen),
    .s_axi_arsize  (s_axi_arsize),
    .s_axi_arburst (s_axi_arburst),
    .s_axi_arvalid (s_axi_arvalid),
    .s_axi_arready (s_axi_arready),
    .s_axi_rid     (s_axi_rid),
    .s_axi_rdata   (s_axi_rdata),
    .s_axi_rresp   (s_axi_rresp),
    .s_axi_rlast   (s_axi_rlast),
    .s_axi_rvalid  (s_axi_rvalid),
    .s_axi_rready  (s_axi_rready),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .irq           (irq)
  );

  // ===========================================================================
  // Result accounting
  // ===========================================================================

  integer                     errors = 0;
  integer                     x_errors = 0;
  reg     [CONTROL_PORTS-1:0] reset_unknown = '0;
  integer                     cycle = 0;

  function automatic integer ports_set(input [CONTROL_PORTS-1:0] ports);
    integer index;
    begin
      ports_set = 0;
      for (index = 0; index < CONTROL_PORTS; index = index + 1)
      ports_set = ports_set + ports[index];
    end
  endfunction

  task automatic fail(input [8*200-1:0] message);
    begin
      errors = errors + 1;
      if (errors <= REPORT_LIMIT) $display("ERROR cycle %0d: %0s", cycle, message);
    end
  endtask

  task automatic finish_test;
    begin
      $display("gates: %0d control ports unknown at reset, %0d cycles with an unknown control port",
               ports_set(reset_unknown), x_errors);
      $display("gates: %0d cycles, %0d errors", cycle, errors);
      if (errors == 0 && x_errors == 0 && reset_unknown == 0) $display("gates: PASS");
      else $display("gates: FAIL");
      $finish;
    end
  endtask

  always @(posedge clk) begin
    cycle = cycle + 1;
    if (cycle >= TEST_LIMIT) begin
      fail("test watchdog expired");
      finish_test;
    end
  end

  // ===========================================================================
  // Unknown control outputs
  // ===========================================================================

  // One flag per control port, set while any bit of the port is X or Z
  wire [CONTROL_PORTS-1:0] control_unknown;

  assign control_unknown[0]  = ^s_axi_awready === 1'bx;
  assign control_unknown[1]  = ^s_axi_wready === 1'bx;
  assign control_unknown[2]  = ^s_axi_bvalid === 1'bx;
  assign control_unknown[3]  = ^s_axi_bresp === 1'bx;
  assign control_unknown[4]  = ^s_axi_bid === 1'bx;
  assign control_unknown[5]  = ^s_axi_arready === 1'bx;
  assign control_unknown[6]  = ^s_axi_rvalid === 1'bx;
  assign control_unknown[7]  = ^s_axi_rresp === 1'bx;
  assign control_unknown[8]  = ^s_axi_rid === 1'bx;
  assign control_unknown[9]  = ^s_axi_rlast === 1'bx;
  assign control_unknown[10] = ^s_axil_awready === 1'bx;
  assign control_unknown[11] = ^s_axil_wready === 1'bx;
  assign control_unknown[12] = ^s_axil_bvalid === 1'bx;
  assign control_unknown[13] = ^s_axil_bresp === 1'bx;
  assign control_unknown[14] = ^s_axil_arready === 1'bx;
  assign control_unknown[15] = ^s_axil_rvalid === 1'bx;
  assign control_unknown[16] = ^s_axil_rresp === 1'bx;
  assign control_unknown[17] = ^irq === 1'bx;

  function automatic [8*16-1:0] control_name(input integer index);
    case (index)
      0:       control_name = "s_axi_awready";
      1:       control_name = "s_axi_wready";
      2:       control_name = "s_axi_bvalid";
      3:       control_name = "s_axi_bresp";
      4:       control_name = "s_axi_bid";
      5:       control_name = "s_axi_arready";
      6:       control_name = "s_axi_rvalid";
      7:       control_name = "s_axi_rresp";
      8:       control_name = "s_axi_rid";
      9:       control_name = "s_axi_rlast";
      10:      control_name = "s_axil_awready";
      11:      control_name = "s_axil_wready";
      12:      control_name = "s_axil_bvalid";
      13:      control_name = "s_axil_bresp";
      14:      control_name = "s_axil_arready";
      15:      control_name = "s_axil_rvalid";
      16:      control_name = "s_axil_rresp";
      default: control_name = "irq";
    endcase
  endfunction

  // Every control port must be known at the end of reset. While running, the
  // ID and last ports are checked only while their valid is high.
  // s_axi_bid, s_axi_rid and s_axi_rlast
  localparam [CONTROL_PORTS-1:0] PAYLOAD_PORTS = 18'h00310;

  reg                      check_en = 1'b0;
  wire [CONTROL_PORTS-1:0] control_run_mask;

  assign control_run_mask = ~PAYLOAD_PORTS | {
    8'b0, s_axi_rvalid === 1'b1, s_axi_rvalid === 1'b1, 3'b0, s_axi_bvalid === 1'b1, 4'b0
  };

  task automatic list_unknown(input [CONTROL_PORTS-1:0] unknown, input [8*24-1:0] phase);
    integer index;
    begin
      for (index = 0; index < CONTROL_PORTS; index = index + 1)
      if (unknown[index])
        $display("ERROR cycle %0d: %0s unknown %0s", cycle, control_name(index), phase);
    end
  endtask

  task automatic check_reset_outputs(input [8*24-1:0] phase);
    begin
      reset_unknown = reset_unknown | control_unknown;
      list_unknown(control_unknown, phase);
    end
  endtask

  always @(negedge clk) begin
    if (check_en && (control_unknown & control_run_mask) != 0) begin
      x_errors = x_errors + 1;
      if (x_errors <= REPORT_LIMIT)
        list_unknown(control_unknown & control_run_mask, "while running");
    end
  end

  // ===========================================================================
  // Case images
  // ===========================================================================

  reg     [DATA_W-1:0] program_image  [0:PMEM_BUNDLES-1];
  reg     [DATA_W-1:0] input_image    [ 0:IMAGE_BEATS-1];
  reg     [DATA_W-1:0] expected_image [ 0:IMAGE_BEATS-1];
  reg     [      31:0] status_image   [0:STATUS_WORDS-1];
  reg     [DATA_W-1:0] burst_data     [ 0:BURST_BEATS-1];
  integer              program_length;
  integer              image_beats;

  task automatic require_file(input [8*400-1:0] name);
    integer fd;
    begin
      fd = $fopen(name, "r");
      if (fd == 0) begin
        fail("case file missing");
        $display("missing: %0s", name);
        finish_test;
      end
      $fclose(fd);
    end
  endtask

  task automatic load_cases(input [8*300-1:0] dir);
    integer index;
    begin
      require_file({dir, "/gates_program.hex"});
      require_file({dir, "/gates_input.hex"});
      require_file({dir, "/gates_expected.hex"});
      require_file({dir, "/gates_status.hex"});
      for (index = 0; index < PMEM_BUNDLES; index = index + 1)
      program_image[index] = {DATA_W{1'bx}};
      for (index = 0; index < IMAGE_BEATS; index = index + 1) begin
        input_image[index]    = {DATA_W{1'bx}};
        expected_image[index] = {DATA_W{1'bx}};
      end
      for (index = 0; index < STATUS_WORDS; index = index + 1) status_image[index] = 32'bx;
      $readmemh({dir, "/gates_program.hex"}, program_image);
      $readmemh({dir, "/gates_input.hex"}, input_image);
      $readmemh({dir, "/gates_expected.hex"}, expected_image);
      $readmemh({dir, "/gates_status.hex"}, status_image);

      program_length = 0;
      while (program_length < PMEM_BUNDLES && ^program_image[program_length] !== 1'bx)
      program_length = program_length + 1;
      image_beats = 0;
      while (image_beats < IMAGE_BEATS && ^input_image[image_beats] !== 1'bx)
      image_beats = image_beats + 1;
      for (index = 0; index < image_beats; index = index + 1)
      if (^expected_image[index] === 1'bx) fail("expected image shorter than the input image");
      for (index = 0; index < STATUS_WORDS; index = index + 1)
      if (^status_image[index] === 1'bx) fail("status file short");
      if (program_length == 0 || image_beats == 0 || image_beats % BURST_BEATS != 0)
        fail("program or input image empty or not whole bursts");
      if (errors != 0) finish_test;
      $display("gates: %0d bundles, %0d data beats", program_length, image_beats);
    end
  endtask

  // ===========================================================================
  // AXI4 master
  // ===========================================================================

  // Inputs change at the falling edge and ready is sampled just after it, so
  // a transfer takes place at the next rising edge.
  task automatic axi_write_burst(input [31:0] addr, input integer beats, output [1:0] resp);
    integer beat;
    begin
      @(negedge clk);
      s_axi_awid    = WRITE_ID;
      s_axi_awaddr  = addr;
      s_axi_awlen   = beats - 1;
      s_axi_awsize  = 3'd4;
      s_axi_awburst = 2'b01;
      s_axi_awvalid = 1'b1;
      fork
        begin
          #1;
          while (s_axi_awready !== 1'b1) begin
            @(negedge clk);
            #1;
          end
          @(negedge clk);
          s_axi_awvalid = 1'b0;
        end
        begin
          for (beat = 0; beat < beats; beat = beat + 1) begin
            s_axi_wdata  = burst_data[beat];
            s_axi_wstrb  = {STRB_W{1'b1}};
            s_axi_wlast  = (beat == beats - 1);
            s_axi_wvalid = 1'b1;
            #1;
            while (s_axi_wready !== 1'b1) begin
              @(negedge clk);
              #1;
            end
            @(negedge clk);
          end
          s_axi_wvalid = 1'b0;
          s_axi_wlast  = 1'b0;
        end
      join
      s_axi_bready = 1'b1;
      #1;
      while (s_axi_bvalid !== 1'b1) begin
        @(negedge clk);
        #1;
      end
      resp = s_axi_bresp;
      if (s_axi_bid !== WRITE_ID) fail("write response with a wrong ID");
      @(negedge clk);
      s_axi_bready = 1'b0;
    end
  endtask

  task automatic axi_read_burst(input [31:0] addr, input integer beats, output [1:0] resp);
    integer beat;
    begin
      resp = RESP_OKAY;
      @(negedge clk);
      s_axi_arid    = READ_ID;
      s_axi_araddr  = addr;
      s_axi_arlen   = beats - 1;
      s_axi_arsize  = 3'd4;
      s_axi_arburst = 2'b01;
      s_axi_arvalid = 1'b1;
      s_axi_rready  = 1'b1;
      #1;
      while (s_axi_arready !== 1'b1) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      s_axi_arvalid = 1'b0;
      beat          = 0;
      while (beat < beats) begin
        #1;
        if (s_axi_rvalid === 1'b1) begin
          burst_data[beat] = s_axi_rdata;
          if (s_axi_rresp !== RESP_OKAY) resp = s_axi_rresp;
          if (s_axi_rid !== READ_ID) fail("read data with a wrong ID");
          if (s_axi_rlast !== (beat == beats - 1)) fail("read last on a wrong beat");
          beat = beat + 1;
        end
        @(negedge clk);
      end
      s_axi_rready = 1'b0;
    end
  endtask

  // ===========================================================================
  // AXI4-Lite master
  // ===========================================================================

  task automatic axil_write(input [11:0] addr, input [31:0] data);
    begin
      @(negedge clk);
      s_axil_awaddr  = addr;
      s_axil_awvalid = 1'b1;
      s_axil_wdata   = data;
      s_axil_wstrb   = 4'hF;
      s_axil_wvalid  = 1'b1;
      fork
        begin
          #1;
          while (s_axil_awready !== 1'b1) begin
            @(negedge clk);
            #1;
          end
          @(negedge clk);
          s_axil_awvalid = 1'b0;
        end
        begin
          #1;
          while (s_axil_wready !== 1'b1) begin
            @(negedge clk);
            #1;
          end
          @(negedge clk);
          s_axil_wvalid = 1'b0;
        end
      join
      s_axil_bready = 1'b1;
      #1;
      while (s_axil_bvalid !== 1'b1) begin
        @(negedge clk);
        #1;
      end
      if (s_axil_bresp !== RESP_OKAY) fail("register write not OKAY");
      @(negedge clk);
      s_axil_bready = 1'b0;
    end
  endtask

  task automatic axil_read(input [11:0] addr, output [31:0] data);
    begin
      @(negedge clk);
      s_axil_araddr  = addr;
      s_axil_arvalid = 1'b1;
      #1;
      while (s_axil_arready !== 1'b1) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      s_axil_arvalid = 1'b0;
      s_axil_rready  = 1'b1;
      #1;
      while (s_axil_rvalid !== 1'b1) begin
        @(negedge clk);
        #1;
      end
      data = s_axil_rdata;
      if (s_axil_rresp !== RESP_OKAY) fail("register read not OKAY");
      @(negedge clk);
      s_axil_rready = 1'b0;
    end
  endtask

  task automatic axil_expect(input [11:0] addr, input [31:0] expected, input [8*40-1:0] name);
    reg [31:0] data;
    begin
      axil_read(addr, data);
      if (data !== expected) begin
        fail("register mismatch");
        $display("  %0s: read %h, expected %h", name, data, expected);
      end
    end
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  reg     [8*300-1:0] case_dir;
  reg     [      1:0] resp;
  integer             first;
  integer             beat;
  integer             index;
  integer             mismatches;
  integer             run_start;

  initial begin
    rst_n          = 1'b0;
    s_axi_awid     = 4'h0;
    s_axi_awaddr   = 32'h0;
    s_axi_awlen    = 8'h0;
    s_axi_awsize   = 3'h0;
    s_axi_awburst  = 2'h0;
    s_axi_awvalid  = 1'b0;
    s_axi_wdata    = {DATA_W{1'b0}};
    s_axi_wstrb    = {STRB_W{1'b0}};
    s_axi_wlast    = 1'b0;
    s_axi_wvalid   = 1'b0;
    s_axi_bready   = 1'b0;
    s_axi_arid     = 4'h0;
    s_axi_araddr   = 32'h0;
    s_axi_arlen    = 8'h0;
    s_axi_arsize   = 3'h0;
    s_axi_arburst  = 2'h0;
    s_axi_arvalid  = 1'b0;
    s_axi_rready   = 1'b0;
    s_axil_awaddr  = 12'h0;
    s_axil_awvalid = 1'b0;
    s_axil_wdata   = 32'h0;
    s_axil_wstrb   = 4'h0;
    s_axil_wvalid  = 1'b0;
    s_axil_bready  = 1'b0;
    s_axil_araddr  = 12'h0;
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b0;

    if (!$value$plusargs("cases=%s", case_dir)) case_dir = "dv/tests/cases";
    load_cases(case_dir);

    // Reset from an unknown state
    repeat (RESET_CYCLES) @(negedge clk);
    check_reset_outputs("in reset");
    rst_n    = 1'b1;
    check_en = 1'b1;
    repeat (4) @(negedge clk);
    check_reset_outputs("after reset");
    $display("gates: %0d control ports unknown at reset", ports_set(reset_unknown));
    $fflush;

    axil_expect(REG_ID, ID_VALUE, "ID");
    axil_expect(REG_CONFIG, CONFIG_VALUE, "CONFIG");
    axil_expect(REG_STATUS, 32'h0, "STATUS after reset");

    // Program and data through AXI4
    for (first = 0; first < program_length; first = first + BURST_BEATS) begin
      for (beat = 0; beat < BURST_BEATS; beat = beat + 1)
      burst_data[beat] = (first + beat < program_length) ? program_image[first+beat] : {DATA_W{1'b0}};
      axi_write_burst(PMEM_BASE + first * BEAT_BYTES, BURST_BEATS, resp);
      if (resp !== RESP_OKAY) fail("program write not OKAY");
    end
    for (first = 0; first < image_beats; first = first + BURST_BEATS) begin
      for (beat = 0; beat < BURST_BEATS; beat = beat + 1)
      burst_data[beat] = input_image[first+beat];
      axi_write_burst(first * BEAT_BYTES, BURST_BEATS, resp);
      if (resp !== RESP_OKAY) fail("data write not OKAY");
    end
    $display("gates: loaded at cycle %0d", cycle);
    $fflush;

    // Run to the done interrupt
    axil_write(REG_IRQ_ENABLE, 32'h3);
    axil_write(REG_START_PC, 32'h0);
    axil_write(REG_CONTROL, 32'h1);
    run_start = cycle;
    while (irq !== 1'b1 && cycle - run_start < RUN_LIMIT) @(negedge clk);
    if (irq !== 1'b1) begin
      fail("run watchdog expired");
      finish_test;
    end
    $display("gates: done interrupt %0d cycles after START", cycle - run_start);
    $fflush;

    axil_expect(REG_STATUS, status_image[0], "STATUS");
    axil_expect(REG_FAULT, 32'h0, "FAULT");
    axil_expect(REG_IRQ_STATUS, 32'h1, "IRQ_STATUS");
    axil_write(REG_SNAPSHOT, 32'h1);
    axil_expect(REG_BUNDLES, status_image[1], "BUNDLES");
    for (index = 0; index < 4; index = index + 1)
    axil_expect(REG_FLAGS + 4 * index, status_image[2+index], "FLAGS");
    for (index = 0; index < 4; index = index + 1)
    axil_expect(REG_SEM + 16 * index, status_image[6+index], "SEM");

    // Result memory
    mismatches = 0;
    for (first = 0; first < image_beats; first = first + BURST_BEATS) begin
      axi_read_burst(first * BEAT_BYTES, BURST_BEATS, resp);
      if (resp !== RESP_OKAY) fail("data read not OKAY");
      for (beat = 0; beat < BURST_BEATS; beat = beat + 1) begin
        if (burst_data[beat] !== expected_image[first+beat]) begin
          mismatches = mismatches + 1;
          fail("result beat mismatch");
          if (mismatches <= REPORT_LIMIT)
            $display(
              "  beat %0d: read %h, expected %h",
              first + beat,
              burst_data[beat],
              expected_image[first+beat]
            );
        end
      end
    end
    $display("gates: %0d result beats compared, %0d mismatches", image_beats, mismatches);

    // Interrupt clear
    axil_write(REG_IRQ_STATUS, 32'h3);
    repeat (2) @(negedge clk);
    if (irq !== 1'b0) fail("interrupt still high after IRQ_STATUS clear");
    finish_test;
  end

endmodule
