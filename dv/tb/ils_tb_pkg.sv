// =============================================================================
// ils_tb_pkg.sv : Top-level testbench classes and tests
// =============================================================================

`ifndef ILS_TB_LANES
`define ILS_TB_LANES 16
`endif
`ifndef ILS_TB_DMEM_WORDS
`define ILS_TB_DMEM_WORDS 1024
`endif
`ifndef ILS_TB_AXI_DATA_W
`define ILS_TB_AXI_DATA_W 512
`endif
`ifndef ILS_TB_DMEM_MACRO
`define ILS_TB_DMEM_MACRO 1
`endif

package ils_tb_pkg;
  import ils_pkg::*;

  // ===========================================================================
  // Build
  // ===========================================================================

  localparam int unsigned TB_LANES = `ILS_TB_LANES;
  localparam int unsigned TB_DMEM_WORDS = `ILS_TB_DMEM_WORDS;
  localparam int unsigned TB_AXI_DATA_W = `ILS_TB_AXI_DATA_W;
  localparam bit TB_DMEM_MACRO = `ILS_TB_DMEM_MACRO;
  localparam int unsigned TB_AXI_BYTES = TB_AXI_DATA_W / 8;
  localparam int unsigned TB_ROW_W = $clog2(TB_DMEM_WORDS) - SUB_BANK_W;

  `include "ils_tb_util.svh"
  `include "ils_tb_asm.svh"
  `include "ils_tb_axi.svh"
  `include "ils_tb_hub.svh"
  `include "ils_tb_scoreboard.svh"
  `include "ils_tb_env.svh"
  `include "ils_tb_test.svh"
  `include "ils_tb_traffic.svh"
  `include "ils_tb_directed.svh"
  `include "ils_tb_kernel.svh"
  `include "ils_tb_stream.svh"
  `include "ils_tb_cover_tests.svh"
  `include "ils_tb_tests.svh"

endpackage
