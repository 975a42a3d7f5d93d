// =============================================================================
// ils_axi_tb_if.sv : Signals between the AXI4 slave testbench and the DUT
// =============================================================================

interface ils_axi_tb_if
  import ils_pkg::*;
#(
  parameter int unsigned LANES      = 16,
  parameter int unsigned DMEM_WORDS = 1024,
  parameter int unsigned AXI_DATA_W = 512
) (
  input logic clk
);

  localparam int unsigned ROW_W = $clog2(DMEM_WORDS / SUB_BANKS);
  localparam int unsigned STRB_W = AXI_DATA_W / 8;
  localparam int unsigned BUNDLES = AXI_DATA_W / BUNDLE_W;

  logic                                  rst_n;

  // write address
  logic [  AXI_ID_W-1:0]                 awid;
  logic [AXI_ADDR_W-1:0]                 awaddr;
  logic [           7:0]                 awlen;
  logic [           2:0]                 awsize;
  logic [           1:0]                 awburst;
  logic                                  awvalid;
  logic                                  awready;

  // write data
  logic [AXI_DATA_W-1:0]                 wdata;
  logic [    STRB_W-1:0]                 wstrb;
  logic                                  wlast;
  logic                                  wvalid;
  logic                                  wready;

  // write response
  logic [  AXI_ID_W-1:0]                 bid;
  logic [           1:0]                 bresp;
  logic                                  bvalid;
  logic                                  bready;

  // read address
  logic [  AXI_ID_W-1:0]                 arid;
  logic [AXI_ADDR_W-1:0]                 araddr;
  logic [           7:0]                 arlen;
  logic [           2:0]                 arsize;
  logic [           1:0]                 arburst;
  logic                                  arvalid;
  logic                                  arready;

  // read data
  logic [  AXI_ID_W-1:0]                 rid;
  logic [AXI_DATA_W-1:0]                 rdata;
  logic [           1:0]                 rresp;
  logic                                  rlast;
  logic                                  rvalid;
  logic                                  rready;

  // core side of the sub-banks
  logic [     LANES-1:0][ SUB_BANKS-1:0] core_use_a;
  logic                                  issue_withhold;
  logic [     LANES-1:0]                 core_req_m;
  logic [     LANES-1:0]                 core_we_m;
  logic [     LANES-1:0][     ROW_W-1:0] core_row_m;
  logic [     LANES-1:0][SUB_BANK_W-1:0] core_sub_m;
  logic [     LANES-1:0][           1:0] core_mask_m;
  logic [     LANES-1:0][   VDATA_W-1:0] core_data_m;
  logic [     LANES-1:0][   VDATA_W-1:0] core_data_d;

  // host beats and sub-bank accesses, observed
  logic                                  wr_beat_valid;
  logic                                  wr_beat_ready;
  logic [SUB_BANK_W-1:0]                 wr_beat_sub;
  logic [     LANES-1:0][           1:0] wr_beat_halves;
  logic                                  rd_beat_valid;
  logic                                  rd_beat_ready;
  logic [SUB_BANK_W-1:0]                 rd_beat_sub;
  logic [     LANES-1:0]                 rd_beat_lanes;
  logic [     ROW_W-1:0]                 wr_row_m;
  logic [SUB_BANK_W-1:0]                 wr_sub_m;
  logic [     LANES-1:0][           1:0] wr_mask_m;
  logic [     LANES-1:0][   VDATA_W-1:0] wr_data_m;
  logic [     ROW_W-1:0]                 rd_row_m;
  logic [SUB_BANK_W-1:0]                 rd_sub_m;
  logic [     LANES-1:0]                 rd_req_m;

  // program memory
  logic                                  pmem_en;
  logic                                  pmem_req;
  logic                                  pmem_we;
  logic [      PC_W-1:0]                 pmem_addr;
  logic [   BUNDLES-1:0]                 pmem_bundle_en;
  logic [AXI_DATA_W-1:0]                 pmem_wdata;
  logic [AXI_DATA_W-1:0]                 pmem_rdata;

endinterface
