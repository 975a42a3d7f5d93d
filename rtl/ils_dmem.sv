// =============================================================================
// ils_dmem.sv : Lane data memory of four sub-banks
// =============================================================================

module ils_dmem
  import ils_pkg::*;
#(
  parameter  int unsigned DMEM_WORDS = 1024,
  parameter  bit          USE_MACRO  = 1'b1,
  localparam int unsigned ROW_W      = $clog2(DMEM_WORDS / SUB_BANKS)
) (
  input logic clk,
  input logic rst_n,

  // core port
  input  logic                  lsu_dmem_req_m,
  input  logic                  lsu_dmem_we_m,
  input  logic [     ROW_W-1:0] lsu_dmem_row_m,
  input  logic [SUB_BANK_W-1:0] lsu_dmem_sub_m,
  input  logic [           1:0] lsu_dmem_mask_m,
  input  logic [   VDATA_W-1:0] lsu_dmem_data_m,
  output logic [   VDATA_W-1:0] dmem_lsu_data_d,

  // host write port
  input logic [     ROW_W-1:0] arb_dmem_wr_row_m,
  input logic [SUB_BANK_W-1:0] arb_dmem_wr_sub_m,
  input logic [           1:0] arb_dmem_wr_mask_m,
  input logic [   VDATA_W-1:0] arb_dmem_wr_data_m,

  // host read port
  input  logic [     ROW_W-1:0] arb_dmem_rd_row_m,
  input  logic [SUB_BANK_W-1:0] arb_dmem_rd_sub_m,
  input  logic                  arb_dmem_rd_req_m,
  output logic [   VDATA_W-1:0] dmem_arb_rd_data_d
);

  localparam int unsigned ROWS = DMEM_WORDS / SUB_BANKS;
  localparam int unsigned HALVES = 2;

  logic [SUB_BANKS-1:0][HALVES-1:0][HALF_W-1:0] bank_rdata_d;

  // ===========================================================================
  // Sub-bank halves
  // ===========================================================================

  for (genvar sub = 0; sub < SUB_BANKS; sub++) begin : g_sub
    for (genvar half = 0; half < HALVES; half++) begin : g_half
      logic              core_hit_m;
      logic              write_hit_m;
      logic              read_hit_m;
      logic              bank_en_m;
      logic              bank_we_m;
      logic [ ROW_W-1:0] bank_row_m;
      logic [HALF_W-1:0] bank_wdata_m;

      always_comb begin
        core_hit_m  = lsu_dmem_req_m && (lsu_dmem_sub_m == SUB_BANK_W'(sub))
                      && lsu_dmem_mask_m[half];
        write_hit_m = arb_dmem_wr_mask_m[half] && (arb_dmem_wr_sub_m == SUB_BANK_W'(sub));
        read_hit_m = arb_dmem_rd_req_m && (arb_dmem_rd_sub_m == SUB_BANK_W'(sub));

        bank_en_m = core_hit_m || write_hit_m || read_hit_m;
        bank_we_m = (core_hit_m && lsu_dmem_we_m) || (!core_hit_m && write_hit_m);

        if (core_hit_m) begin
          bank_row_m = lsu_dmem_row_m;
        end else if (write_hit_m) begin
          bank_row_m = arb_dmem_wr_row_m;
        end else begin
          bank_row_m = arb_dmem_rd_row_m;
        end

        bank_wdata_m = core_hit_m ? lsu_dmem_data_m[half*HALF_W +: HALF_W]
                                  : arb_dmem_wr_data_m[half*HALF_W +: HALF_W];
      end

      ils_ram_sp #(
        .DEPTH    (ROWS),
        .WIDTH    (HALF_W),
        .USE_MACRO(USE_MACRO)
      ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (bank_en_m),
        .we   (bank_we_m),
        .addr (bank_row_m),
        .wdata(bank_wdata_m),
        .rdata(bank_rdata_d[sub][half])
      );
    end
  end

  // ===========================================================================
  // Read data return
  // ===========================================================================

  logic [SUB_BANK_W-1:0] core_sub_d;
  logic [SUB_BANK_W-1:0] host_sub_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_sub_d <= '0;
      host_sub_d <= '0;
    end else begin
      if (lsu_dmem_req_m && !lsu_dmem_we_m) begin
        core_sub_d <= lsu_dmem_sub_m;
      end
      if (arb_dmem_rd_req_m) begin
        host_sub_d <= arb_dmem_rd_sub_m;
      end
    end
  end

  assign dmem_lsu_data_d    = bank_rdata_d[core_sub_d];
  assign dmem_arb_rd_data_d = bank_rdata_d[host_sub_d];

endmodule
