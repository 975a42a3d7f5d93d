// =============================================================================
// ils_axi_if.sv : AXI4 host port of the testbench
// =============================================================================

interface ils_axi_if #(
  parameter int unsigned DATA_W = 512
) (
  input logic clk,
  input logic rst_n
);

  localparam int unsigned ID_W = 4;
  localparam int unsigned ADDR_W = 32;
  localparam int unsigned STRB_W = DATA_W / 8;

  // write address
  logic [  ID_W-1:0] awid;
  logic [ADDR_W-1:0] awaddr;
  logic [       7:0] awlen;
  logic [       2:0] awsize;
  logic [       1:0] awburst;
  logic              awvalid;
  logic              awready;

  // write data
  logic [DATA_W-1:0] wdata;
  logic [STRB_W-1:0] wstrb;
  logic              wlast;
  logic              wvalid;
  logic              wready;

  // write response
  logic [  ID_W-1:0] bid;
  logic [       1:0] bresp;
  logic              bvalid;
  logic              bready;

  // read address
  logic [  ID_W-1:0] arid;
  logic [ADDR_W-1:0] araddr;
  logic [       7:0] arlen;
  logic [       2:0] arsize;
  logic [       1:0] arburst;
  logic              arvalid;
  logic              arready;

  // read data
  logic [  ID_W-1:0] rid;
  logic [DATA_W-1:0] rdata;
  logic [       1:0] rresp;
  logic              rlast;
  logic              rvalid;
  logic              rready;

endinterface
