// =============================================================================
// ils_axi_rd_beat.sv : AXI4 read beat builder
// =============================================================================

module ils_axi_rd_beat
  import ils_pkg::*;
  import ils_axi_pkg::*;
#(
  parameter  int unsigned LANES      = 16,
  parameter  int unsigned DMEM_WORDS = 1024,
  parameter  int unsigned AXI_DATA_W = 512,
  localparam int unsigned ROW_W      = $clog2(DMEM_WORDS / SUB_BANKS),
  localparam int unsigned LANE_W     = $clog2(LANES),
  localparam int unsigned BEAT_LANES = AXI_DATA_W / VDATA_W,
  localparam int unsigned BUNDLES    = AXI_DATA_W / BUNDLE_W
) (
  input logic clk,
  input logic rst_n,

  // read address queue head
  input  logic     ar_valid,
  input  axi_cmd_t ar_cmd,
  output logic     ar_ready,

  // read buffer entry reservation
  input  logic r_credit_ok,
  output logic r_credit_take,

  // head read beat
  output logic                         beat_valid,
  output axi_target_e                  beat_target,
  output axi_resp_e                    beat_resp,
  output logic                         beat_last,
  output logic        [  AXI_ID_W-1:0] beat_id,
  output logic        [     ROW_W-1:0] beat_row,
  output logic        [SUB_BANK_W-1:0] beat_sub,
  output logic        [     LANES-1:0] beat_lanes,
  output logic        [    LANE_W-1:0] beat_lane_base,
  output logic        [BEAT_LANES-1:0] beat_chunks,
  output logic        [      PC_W-1:0] beat_bundle,
  output logic        [   BUNDLES-1:0] beat_bundle_en,
  input  logic                         beat_take
);

  localparam int unsigned BUS_BYTES = AXI_DATA_W / 8;
  localparam int unsigned WORD_BYTES = VDATA_W / 8;
  localparam int unsigned BUNDLE_BYTES = BUNDLE_W / 8;

  typedef struct packed {
    axi_target_e           target;
    axi_resp_e             resp;
    logic                  last;
    logic [AXI_ID_W-1:0]   id;
    logic [ROW_W-1:0]      row;
    logic [SUB_BANK_W-1:0] sub;
    logic [LANES-1:0]      lanes;
    logic [LANE_W-1:0]     lane_base;
    logic [BEAT_LANES-1:0] chunks;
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
  logic [ BUS_BYTES-1:0] burst_window;
  logic                  beat_valid_q;
  logic                  beat_load;

  assign beat_load   = burst_active && r_credit_ok && (!beat_valid_q || beat_take);
  assign burst_start = ar_valid && (!burst_active || (beat_load && burst_last));

  ils_axi_burst #(
    .AXI_DATA_W(AXI_DATA_W)
  ) u_burst (
    .clk         (clk),
    .rst_n       (rst_n),
    .burst_start (burst_start),
    .burst_cmd   (ar_cmd),
    .beat_advance(beat_load),
    .burst_active(burst_active),
    .beat_id     (burst_id),
    .beat_addr   (burst_addr),
    .beat_last   (burst_last),
    .beat_window (burst_window)
  );

  assign ar_ready      = burst_start;
  assign r_credit_take = beat_load;

  // ===========================================================================
  // Decode
  // ===========================================================================

  axi_target_e                  decode_target;
  logic        [     ROW_W-1:0] decode_row;
  logic        [SUB_BANK_W-1:0] decode_sub;
  logic        [    LANE_W-1:0] decode_lane_base;
  logic        [      PC_W-1:0] decode_bundle;
  beat_t                        beat_next;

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

  always_comb begin
    beat_next.target    = decode_target;
    beat_next.resp      = (decode_target == TARGET_NONE) ? RESP_DECERR : RESP_OKAY;
    beat_next.last      = burst_last;
    beat_next.id        = burst_id;
    beat_next.row       = decode_row;
    beat_next.sub       = decode_sub;
    beat_next.lane_base = decode_lane_base;
    beat_next.bundle    = decode_bundle;

    for (int unsigned chunk = 0; chunk < BEAT_LANES; chunk++) begin
      beat_next.chunks[chunk] = |burst_window[chunk*WORD_BYTES+:WORD_BYTES];
    end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      beat_next.lanes[lane] = (decode_target == TARGET_DMEM)
                              && (decode_lane_base == LANE_W'(lane - lane % BEAT_LANES))
                              && beat_next.chunks[lane % BEAT_LANES];
    end
    for (int unsigned bundle = 0; bundle < BUNDLES; bundle++) begin
      beat_next.bundle_en[bundle] = (decode_target == TARGET_PMEM)
                                    && |burst_window[bundle*BUNDLE_BYTES +: BUNDLE_BYTES];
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
  assign beat_lanes     = beat_q.lanes;
  assign beat_lane_base = beat_q.lane_base;
  assign beat_chunks    = beat_q.chunks;
  assign beat_bundle    = beat_q.bundle;
  assign beat_bundle_en = beat_q.bundle_en;

endmodule
