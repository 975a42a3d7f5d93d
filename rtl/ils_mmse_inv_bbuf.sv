// =============================================================================
// ils_mmse_inv_bbuf.sv : Inversion B halves in column banks
// =============================================================================

module ils_mmse_inv_bbuf
  import ils_mmse_pkg::*;
  import ils_mmse_inv_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // lane writes, bank j mod 8 holds columns j and j + 8 of both halves
  input logic      [LANES-1:0] lane_bbuf_we_e7,
  input lane_tag_t [LANES-1:0] lane_bbuf_tag_e7,
  input cf32_t     [LANES-1:0] lane_bbuf_data_e7,
  input logic                  seq_bbuf_half,

  // row reads, eight columns at a time
  input  logic              out_bbuf_re,
  input  logic              out_bbuf_half,
  input  logic  [      3:0] out_bbuf_row,
  input  logic              out_bbuf_high,
  output cf32_t [LANES-1:0] bbuf_out_data
);

  localparam int unsigned WORD_W = 6;

  for (genvar column = 0; column < LANES; column++) begin : g_bank
    logic               we;
    logic  [WORD_W-1:0] waddr;
    cf32_t              wdata;

    // The schedule gives each bank at most one lane write per cycle
    always_comb begin
      we    = 1'b0;
      waddr = '0;
      wdata = '0;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (lane_bbuf_we_e7[lane] && (lane_bbuf_tag_e7[lane].column == LANE_W'(column))) begin
          we    = 1'b1;
          waddr = {seq_bbuf_half, lane_bbuf_tag_e7[lane].word[HALF_W-1:0]};
          wdata = lane_bbuf_data_e7[lane];
        end
      end
    end

    ils_ram_rf #(
      .DEPTH    (BANK_DEPTH),
      .WIDTH    ($bits(cf32_t)),
      .READS    (1),
      .USE_MACRO(1'b1)
    ) u_bank (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (out_bbuf_re),
      .raddr({out_bbuf_half, out_bbuf_row, out_bbuf_high}),
      .rdata(bbuf_out_data[column])
    );
  end

endmodule
