// =============================================================================
// ils_axi_decode.sv : Host address decode for one AXI4 beat
// =============================================================================

module ils_axi_decode
  import ils_pkg::*;
  import ils_axi_pkg::*;
#(
  parameter  int unsigned LANES      = 16,
  parameter  int unsigned DMEM_WORDS = 1024,
  parameter  int unsigned AXI_DATA_W = 512,
  localparam int unsigned ROW_W      = $clog2(DMEM_WORDS / SUB_BANKS),
  localparam int unsigned LANE_W     = $clog2(LANES)
) (
  input  logic        [AXI_ADDR_W-1:0] beat_addr,
  output axi_target_e                  beat_target,
  output logic        [     ROW_W-1:0] beat_row,
  output logic        [SUB_BANK_W-1:0] beat_sub,
  output logic        [    LANE_W-1:0] beat_lane_base,
  output logic        [      PC_W-1:0] beat_bundle
);

  localparam int unsigned WORD_BYTE_W = 3;
  localparam int unsigned BUS_OFS_W = $clog2(AXI_DATA_W / 8);
  localparam int unsigned BEAT_LANE_W = BUS_OFS_W - WORD_BYTE_W;
  localparam int unsigned WORD_LSB = WORD_BYTE_W + LANE_W;
  localparam int unsigned DMEM_ADDR_W = WORD_LSB + $clog2(DMEM_WORDS);
  localparam int unsigned BUNDLE_LSB = $clog2(BUNDLE_W / 8);
  localparam int unsigned BEAT_BUNDLE_W = BUS_OFS_W - BUNDLE_LSB;

  if ((AXI_DATA_W > LANES * VDATA_W) || (AXI_DATA_W < BUNDLE_W)) begin : g_bad_width
    $error("ils_axi_decode: AXI_DATA_W %0d does not fit %0d lanes", AXI_DATA_W, LANES);
  end

  logic in_dmem;
  logic in_pmem;

  always_comb begin
    in_dmem = beat_addr[AXI_ADDR_W-1:DMEM_ADDR_W] == '0;
    in_pmem = (beat_addr >= PMEM_BASE) && (beat_addr < PMEM_LIMIT);

    if (in_dmem) begin
      beat_target = TARGET_DMEM;
    end else if (in_pmem) begin
      beat_target = TARGET_PMEM;
    end else begin
      beat_target = TARGET_NONE;
    end

    beat_sub       = beat_addr[WORD_LSB+:SUB_BANK_W];
    beat_row       = beat_addr[WORD_LSB+SUB_BANK_W+:ROW_W];
    beat_lane_base = beat_addr[WORD_BYTE_W+:LANE_W] & ~LANE_W'((1 << BEAT_LANE_W) - 1);
    beat_bundle    = beat_addr[BUNDLE_LSB+:PC_W] & ~PC_W'((1 << BEAT_BUNDLE_W) - 1);
  end

endmodule
