// =============================================================================
// ils_axi_pkg.sv : AXI4 slave encodings and command types
// =============================================================================

package ils_axi_pkg;

  import ils_pkg::*;

  typedef enum logic [1:0] {
    BURST_FIXED = 2'd0,
    BURST_INCR  = 2'd1,
    BURST_WRAP  = 2'd2
  } axi_burst_e;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'd0,
    RESP_EXOKAY = 2'd1,
    RESP_SLVERR = 2'd2,
    RESP_DECERR = 2'd3
  } axi_resp_e;

  // Where a beat goes once it is taken
  typedef enum logic [1:0] {
    TARGET_NONE = 2'd0,
    TARGET_DMEM = 2'd1,
    TARGET_PMEM = 2'd2
  } axi_target_e;

  // Read or write address channel command
  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
  } axi_cmd_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    axi_resp_e           resp;
  } axi_b_t;

  // Alternation between the read and the write channel
  typedef enum logic {
    TURN_WRITE = 1'b0,
    TURN_READ  = 1'b1
  } axi_turn_e;

  // DECERR outranks SLVERR, which outranks OKAY
  function automatic axi_resp_e resp_merge(axi_resp_e first, axi_resp_e second);
    return (first > second) ? first : second;
  endfunction

endpackage
