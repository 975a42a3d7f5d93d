// =============================================================================
// ils_axi_burst.sv : AXI4 burst address sequencer
// =============================================================================

module ils_axi_burst
  import ils_pkg::*;
  import ils_axi_pkg::*;
#(
  parameter  int unsigned AXI_DATA_W = 512,
  localparam int unsigned BUS_BYTES  = AXI_DATA_W / 8,
  localparam int unsigned BUS_OFS_W  = $clog2(BUS_BYTES)
) (
  input logic clk,
  input logic rst_n,

  // burst start and beat advance
  input logic     burst_start,
  input axi_cmd_t burst_cmd,
  input logic     beat_advance,

  // current beat
  output logic                  burst_active,
  output logic [  AXI_ID_W-1:0] beat_id,
  output logic [AXI_ADDR_W-1:0] beat_addr,
  output logic                  beat_last,
  output logic [ BUS_BYTES-1:0] beat_window
);

  // AXI4 keeps an incrementing burst inside one 4 KB page
  localparam int unsigned PAGE_W = 12;
  localparam int unsigned SIZE_W = 3;

  logic                        active_q;
  logic       [  AXI_ID_W-1:0] id_q;
  logic       [AXI_ADDR_W-1:0] addr_q;
  logic       [           7:0] remaining_q;
  logic       [    SIZE_W-1:0] size_q;
  axi_burst_e                  burst_q;
  logic       [    PAGE_W-1:0] wrap_mask_q;

  // ===========================================================================
  // Start
  // ===========================================================================

  logic       [    SIZE_W-1:0] start_size;
  axi_burst_e                  start_burst;
  logic       [    PAGE_W-1:0] start_wrap_mask;

  always_comb begin
    // sizes above the bus width are clamped to it
    start_size = (burst_cmd.size > SIZE_W'(BUS_OFS_W)) ? SIZE_W'(BUS_OFS_W) : burst_cmd.size;

    case (burst_cmd.burst)
      BURST_FIXED: start_burst = BURST_FIXED;
      BURST_WRAP:  start_burst = BURST_WRAP;
      default:     start_burst = BURST_INCR;
    endcase

    start_wrap_mask = ((PAGE_W'(burst_cmd.len) + 1'b1) << start_size) - 1'b1;
  end

  // ===========================================================================
  // Next address
  // ===========================================================================

  logic [    PAGE_W-1:0] size_mask;
  logic [    PAGE_W-1:0] aligned_page;
  logic [    PAGE_W-1:0] incr_page;
  logic [AXI_ADDR_W-1:0] next_addr;

  always_comb begin
    size_mask    = (PAGE_W'(1) << size_q) - 1'b1;
    aligned_page = addr_q[PAGE_W-1:0] & ~size_mask;
    incr_page    = aligned_page + (PAGE_W'(1) << size_q);

    case (burst_q)
      BURST_FIXED: next_addr = addr_q;
      BURST_WRAP: begin
        next_addr = {
          addr_q[AXI_ADDR_W-1:PAGE_W], (aligned_page & ~wrap_mask_q) | (incr_page & wrap_mask_q)
        };
      end
      default:     next_addr = {addr_q[AXI_ADDR_W-1:PAGE_W], incr_page};
    endcase
  end

  // ===========================================================================
  // State
  // ===========================================================================

  logic beat_done;

  assign beat_done = beat_advance && (remaining_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (burst_start) begin
      active_q <= 1'b1;
    end else if (beat_done) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (burst_start) begin
      id_q        <= burst_cmd.id;
      addr_q      <= burst_cmd.addr;
      remaining_q <= burst_cmd.len;
      size_q      <= start_size;
      burst_q     <= start_burst;
      wrap_mask_q <= start_wrap_mask;
    end else if (beat_advance) begin
      addr_q      <= next_addr;
      remaining_q <= remaining_q - 1'b1;
    end
  end

  // ===========================================================================
  // Byte lanes of the current beat
  // ===========================================================================

  logic [BUS_OFS_W-1:0] lower;

  always_comb begin
    lower = addr_q[BUS_OFS_W-1:0];
    for (int unsigned byte_lane = 0; byte_lane < BUS_BYTES; byte_lane++) begin
      beat_window[byte_lane] = (BUS_OFS_W'(byte_lane) >= lower)
                               && ((BUS_OFS_W'(byte_lane) >> size_q) == (lower >> size_q));
    end
  end

  assign burst_active = active_q;
  assign beat_id      = id_q;
  assign beat_addr    = addr_q;
  assign beat_last    = remaining_q == '0;

endmodule
