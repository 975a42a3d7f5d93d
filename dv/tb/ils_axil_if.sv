// =============================================================================
// ils_axil_if.sv : AXI4-Lite control port of the testbench
// =============================================================================

interface ils_axil_if (
  input logic clk,
  input logic rst_n
);

  localparam int unsigned ADDR_W = 12;
  localparam int unsigned DATA_W = 32;

  // write address and data
  logic [  ADDR_W-1:0] awaddr;
  logic                awvalid;
  logic                awready;
  logic [  DATA_W-1:0] wdata;
  logic [DATA_W/8-1:0] wstrb;
  logic                wvalid;
  logic                wready;

  // write response
  logic [         1:0] bresp;
  logic                bvalid;
  logic                bready;

  // read address and data
  logic [  ADDR_W-1:0] araddr;
  logic                arvalid;
  logic                arready;
  logic [  DATA_W-1:0] rdata;
  logic [         1:0] rresp;
  logic                rvalid;
  logic                rready;

  // interrupt sideband
  logic                irq;

endinterface
