// =============================================================================
// ils_axi_wr_beat.sv : AXI4 write beat builder
// =============================================================================

module ils_axi_wr_beat
  import ils_pkg::*;
  import ils_axi_pkg::*;
#(
  parameter  int unsigned LANES      = 16,
  parameter  int unsigned DMEM_WORDS = 1024,
  parameter  int unsigned AXI_DATA_W = 512,
  localparam int unsigned ROW_W      = $clog2(DMEM_WORDS / SUB_BANKS),
  localparam int unsigned STRB_W     = AXI_DATA_W / 8,
  localparam int unsigned BUNDLES    = AXI_DATA_W / BUNDLE_W
) (
  input logic clk,
  input logic rst_n,

  // write address queue head
  input  logic     aw_valid,
  input  axi_cmd_t aw_cmd,
  output logic     aw_ready,
  input  logic     b_credit_ok,

  // write data queue head
  input  logic                  w_valid,
  input  logic [AXI_DATA_W-1:0] w_data,
  input  logic [    STRB_W-1:0] w_strb,
  output logic                  w_ready,

  // head write beat
  output logic                              beat_valid,
  output axi_target_e                       beat_target,
  output axi_resp_e                         beat_resp,
  output logic                              beat_last,
  output logic        [  AXI_ID_W-1:0]      beat_id,
  output logic        [     ROW_W-1:0]      beat_row,
  output logic        [SUB_BANK_W-1:0]      beat_sub,
  output logic        [     LANES-1:0][1:0] beat_halves,
  output logic        [AXI_DATA_W-1:0]      beat_data,
  output logic        [      PC_W-1:0]      beat_bundle,
  output logic        [   BUNDLES-1:0]      beat_bundle_en,
  input  logic                              beat_take
);

  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned BEAT_LANES = AXI_DATA_W / VDATA_W;
  localparam int unsigned HALF_BYTES = HALF_W / 8;
  localparam int unsigned WORD_BYTES = VDATA_W / 8;
  localparam int unsigned UNITS = STRB_W / HALF_BYTES;
  localparam int unsigned BUNDLE_BYTES = BUNDLE_W / 8;

  typedef struct packed {
    axi_target_e           target;
    axi_resp_e             resp;
    logic                  last;
    logic [AXI_ID_W-1:0]   id;
    logic [ROW_W-1:0]      row;
    logic [SUB_BANK_W-1:0] sub;
    logic [LANES-1:0][1:0] halves;
    logic [AXI_DATA_W-1:0] data;
    logic [PC_W-1:0]       bundle;
    logic [BUNDLES-1:0]    bundle_en;
  } beat_t;

  // ===========================================================================
  // Burst sequence
  // ===========================================================================

  logic                  burst_active;
  logic                  burst_start;
  logic [  AXI_ID_W-1:0] burst_id;
  logic [AXI_ADDR_W-1:0] burst_addr;
  logic                  burst_last;
  logic [    STRB_W-1:0] burst_window;
  logic                  beat_valid_q;
  logic                  beat_load;

  assign beat_load   = w_valid && burst_active && (!beat_valid_q || beat_take);
  assign burst_start = aw_valid && b_credit_ok && (!burst_active || (beat_load && burst_last));

  ils_axi_burst #(
    .AXI_DATA_W(AXI_DATA_W)
  ) u_burst (
    .clk         (clk),
    .rst_n       (rst_n),
    .burst_start (burst_start),
    .burst_cmd   (aw_cmd),
    .beat_advance(beat_load),
    .burst_active(burst_active),
    .beat_id     (burst_id),
    .beat_addr   (burst_addr),
    .beat_last   (burst_last),
    .beat_window (burst_window)
  );

  assign aw_ready = burst_start;
  assign w_ready  = beat_load;

  // ===========================================================================
  // Decode
  // ===========================================================================

  axi_target_e                  decode_target;
  logic        [     ROW_W-1:0] decode_row;
  logic        [SUB_BANK_W-1:0] decode_sub;
  logic        [    LANE_W-1:0] decode_lane_base;
  logic        [      PC_W-1:0] decode_bundle;

  ils_axi_decode #(
    .LANES     (LANES),
    .DMEM_WORDS(DMEM_WORDS),
    .AXI_DATA_W(AXI_DATA_W)
  ) u_decode (
    .beat_addr     (burst_addr),
    .beat_target   (decode_target),
    .beat_row      (decode_row),
    .beat_sub      (decode_sub),
    .beat_lane_base(decode_lane_base),
    .beat_bundle   (decode_bundle)
  );

  // ===========================================================================
  // Strobes
  // ===========================================================================

  logic  [ STRB_W-1:0] strobe;
  logic  [  UNITS-1:0] unit_full;
  logic  [  UNITS-1:0] unit_part;
  logic  [BUNDLES-1:0] bundle_full;
  logic  [BUNDLES-1:0] bundle_part;
  logic                partial;
  beat_t               beat_next;

  always_comb begin
    // bytes outside the transfer never write
    strobe = w_strb & burst_window;

    for (int unsigned unit = 0; unit < UNITS; unit++) begin
      unit_full[unit] = &strobe[unit*HALF_BYTES+:HALF_BYTES];
      unit_part[unit] = |strobe[unit*HALF_BYTES+:HALF_BYTES] && !unit_full[unit];
    end
    for (int unsigned bundle = 0; bundle < BUNDLES; bundle++) begin
      bundle_full[bundle] = &strobe[bundle*BUNDLE_BYTES+:BUNDLE_BYTES];
      bundle_part[bundle] = |strobe[bundle*BUNDLE_BYTES+:BUNDLE_BYTES] && !bundle_full[bundle];
    end

    beat_next.target = decode_target;
    beat_next.last   = burst_last;
    beat_next.id     = burst_id;
    beat_next.row    = decode_row;
    beat_next.sub    = decode_sub;
    beat_next.data   = w_data;
    beat_next.bundle = decode_bundle;

    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic in_beat;
      in_beat = (decode_target == TARGET_DMEM)
                && (decode_lane_base == LANE_W'(lane - lane % BEAT_LANES));
      for (int unsigned half = 0; half < 2; half++) begin
        beat_next.halves[lane][half] = in_beat
          && unit_full[(lane % BEAT_LANES) * (WORD_BYTES / HALF_BYTES) + half];
      end
    end
    beat_next.bundle_en = (decode_target == TARGET_PMEM) ? bundle_full : '0;

    case (decode_target)
      TARGET_DMEM: partial = |unit_part;
      TARGET_PMEM: partial = |bundle_part;
      default:     partial = 1'b0;
    endcase

    if (decode_target == TARGET_NONE) begin
      beat_next.resp = RESP_DECERR;
    end else if (partial) begin
      beat_next.resp = RESP_SLVERR;
    end else begin
      beat_next.resp = RESP_OKAY;
    end
  end

  // ===========================================================================
  // Head beat register
  // ===========================================================================

  beat_t beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else if (beat_load) begin
      beat_valid_q <= 1'b1;
    end else if (beat_take) begin
      beat_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_load) begin
      beat_q <= beat_next;
    end
  end

  assign beat_valid     = beat_valid_q;
  assign beat_target    = beat_q.target;
  assign beat_resp      = beat_q.resp;
  assign beat_last      = beat_q.last;
  assign beat_id        = beat_q.id;
  assign beat_row       = beat_q.row;
  assign beat_sub       = beat_q.sub;
  assign beat_halves    = beat_q.halves;
  assign beat_data      = beat_q.data;
  assign beat_bundle    = beat_q.bundle;
  assign beat_bundle_en = beat_q.bundle_en;

endmodule
