// =============================================================================
// ils_ram_sp.sv : Single-port RAM wrapper
// =============================================================================

module ils_ram_sp #(
  parameter  int unsigned DEPTH     = 256,
  parameter  int unsigned WIDTH     = 32,
  parameter  bit          USE_MACRO = 1'b0,
  localparam int unsigned ADDR_W    = $clog2(DEPTH)
) (
  input  logic              clk,
  input  logic              rst_n,
  input  logic              en,
  input  logic              we,
  input  logic [ADDR_W-1:0] addr,
  input  logic [ WIDTH-1:0] wdata,
  output logic [ WIDTH-1:0] rdata
);

  localparam bit MACRO_256X32 = (DEPTH == 256) && (WIDTH == 32);
  localparam bit MACRO_256X128 = (DEPTH == 256) && (WIDTH == 128);
  localparam bit MACRO_64X256 = (DEPTH == 64) && (WIDTH >= 256) && (WIDTH % 256 == 0);

  if (USE_MACRO && !MACRO_256X32 && !MACRO_256X128 && !MACRO_64X256) begin : g_no_macro
    $error("ils_ram_sp: no ASAP7 macro for %0d x %0d", DEPTH, WIDTH);
  end

`ifdef SYNTHESIS

  // Reset does not reach the array in silicon
  logic unused_rst_n;
  assign unused_rst_n = rst_n;

  if (USE_MACRO && MACRO_256X32) begin : g_256x32
    fakeram7_256x32 u_macro (
      .clk    (clk),
      .ce_in  (en),
      .we_in  (we),
      .addr_in(addr),
      .wd_in  (wdata),
      .rd_out (rdata)
    );
  end else if (USE_MACRO && MACRO_256X128) begin : g_256x128
    fakeram_256x128 u_macro (
      .clk    (clk),
      .ce_in  (en),
      .we_in  (we),
      .addr_in(addr),
      .wd_in  (wdata),
      .rd_out (rdata)
    );
  end else if (USE_MACRO && MACRO_64X256) begin : g_64x256
    // macros side by side, one per 256-bit slice
    for (genvar part = 0; part < WIDTH / 256; part++) begin : g_part
      fakeram7_64x256 u_macro (
        .clk    (clk),
        .ce_in  (en),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata[part*256+:256]),
        .rd_out (rdata[part*256+:256])
      );
    end
  end else begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem_q[addr] <= wdata;
      end
      if (en && !we) begin
        rdata <= mem_q[addr];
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

  // Reset scrambles the array, because a reset that interrupts a write can
  // corrupt an unrelated word in silicon and software must not rely on it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned index = 0; index < DEPTH; index++) begin
        mem_q[index] <= random_word();
      end
    end else if (en && we) begin
      mem_q[addr] <= wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (en && !we) begin
      rdata <= mem_q[addr];
    end
  end

`endif

endmodule
