// =============================================================================
// ils_ram_rf.sv : Register-file wrapper, one write and registered reads
// =============================================================================

module ils_ram_rf #(
  parameter  int unsigned DEPTH     = 64,
  parameter  int unsigned WIDTH     = 64,
  parameter  int unsigned READS     = 1,
  parameter  bit          USE_MACRO = 1'b0,
  localparam int unsigned ADDR_W    = $clog2(DEPTH)
) (
  input logic clk,
  input logic rst_n,

  // write
  input logic              we,
  input logic [ADDR_W-1:0] waddr,
  input logic [ WIDTH-1:0] wdata,

  // reads, data in the next cycle and held while re is low
  input  logic [READS-1:0]             re,
  input  logic [READS-1:0][ADDR_W-1:0] raddr,
  output logic [READS-1:0][ WIDTH-1:0] rdata
);

  localparam bit MACRO_64X64 = (DEPTH <= 64) && (WIDTH == 64);
  localparam bit MACRO_128X64 = (DEPTH > 64) && (DEPTH <= 128) && (WIDTH == 64);

  if (USE_MACRO && !MACRO_64X64 && !MACRO_128X64) begin : g_no_macro
    $error("ils_ram_rf: no ASAP7 register file for %0d x %0d", DEPTH, WIDTH);
  end

`ifdef SYNTHESIS

  // Reset does not reach the array in silicon
  logic unused_rst_n;
  assign unused_rst_n = rst_n;

  // One macro per read port, all written together
  if (USE_MACRO && MACRO_64X64) begin : g_64x64
    for (genvar port = 0; port < READS; port++) begin : g_port
      fakeregfile_64x64 u_macro (
        .rclk     (clk),
        .wclk     (clk),
        .ren_in   (re[port]),
        .raddr_in (6'(raddr[port])),
        .rdata_out(rdata[port]),
        .wen_in   (we),
        .waddr_in (6'(waddr)),
        .wdata_in (wdata)
      );
    end
  end else if (USE_MACRO && MACRO_128X64) begin : g_128x64
    for (genvar port = 0; port < READS; port++) begin : g_port
      fakeregfile_128x64 u_macro (
        .rclk     (clk),
        .wclk     (clk),
        .ren_in   (re[port]),
        .raddr_in (7'(raddr[port])),
        .rdata_out(rdata[port]),
        .wen_in   (we),
        .waddr_in (7'(waddr)),
        .wdata_in (wdata)
      );
    end
  end else begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk) begin
      if (we) begin
        mem_q[waddr] <= wdata;
      end
    end

    for (genvar port = 0; port < READS; port++) begin : g_read
      always_ff @(posedge clk) begin
        if (re[port]) begin
          rdata[port] <= mem_q[raddr[port]];
        end
      end
    end
  end

`else

  logic [WIDTH-1:0] mem_q[DEPTH];

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    word = '0;
    for (int unsigned chunk = 0; chunk < WIDTH; chunk += 32) begin
      word = WIDTH'({word, 32'($urandom)});
    end
    return word;
  endfunction

  // Reset scrambles the array, because nothing may rely on its contents
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned index = 0; index < DEPTH; index++) begin
        mem_q[index] <= random_word();
      end
    end else if (we) begin
      mem_q[waddr] <= wdata;
    end
  end

  // A read of the word written at the same edge is not defined for the
  // macro, so the model returns a random word.
  for (genvar port = 0; port < READS; port++) begin : g_read
    always_ff @(posedge clk) begin
      if (re[port]) begin
        if (we && (waddr == raddr[port])) begin
          rdata[port] <= random_word();
        end else begin
          rdata[port] <= mem_q[raddr[port]];
        end
      end
    end
  end

`endif

endmodule
