// =============================================================================
// ils_mmse_hbuf.sv : Four-slot channel buffer and free list
// =============================================================================

module ils_mmse_hbuf
  import ils_mmse_pkg::*;
#(
  parameter bit USE_MACRO = 1'b1
) (
  input logic clk,
  input logic rst_n,

  // free slot and ingress writes
  output logic              hbuf_chan_free_valid,
  output logic [SLOT_W-1:0] hbuf_chan_free_slot,
  input  logic              chan_hbuf_take,
  input  logic              chan_hbuf_we,
  input  logic [SLOT_W-1:0] chan_hbuf_slot,
  input  logic [ ROW_W-1:0] chan_hbuf_row,
  input  logic [BEAT_W-1:0] chan_hbuf_data,

  // Gram reads
  input  logic              gram_hbuf_re,
  input  logic [SLOT_W-1:0] gram_hbuf_slot,
  input  logic [ ROW_W-1:0] gram_hbuf_row,
  output logic [BEAT_W-1:0] hbuf_gram_data,

  // weight reads and release
  input  logic              weight_hbuf_re,
  input  logic [SLOT_W-1:0] weight_hbuf_slot,
  input  logic [ ROW_W-1:0] weight_hbuf_row,
  output logic [BEAT_W-1:0] hbuf_weight_data,
  input  logic              weight_hbuf_release,
  input  logic [SLOT_W-1:0] weight_hbuf_release_slot
);

  // ===========================================================================
  // Free list
  // ===========================================================================

  logic [ SLOTS-1:0] allocated_q;
  logic [ SLOTS-1:0] allocated_next;
  logic [ SLOTS-1:0] take_mask;
  logic [ SLOTS-1:0] release_mask;
  logic              free_valid_q;
  logic [SLOT_W-1:0] free_slot_q;
  logic              free_any;
  logic [SLOT_W-1:0] free_lowest;

  always_comb begin
    take_mask    = '0;
    release_mask = '0;
    if (chan_hbuf_take) begin
      take_mask[free_slot_q] = 1'b1;
    end
    if (weight_hbuf_release) begin
      release_mask[weight_hbuf_release_slot] = 1'b1;
    end
    allocated_next = (allocated_q | take_mask) & ~release_mask;
  end

  // lowest free slot of the next cycle
  always_comb begin
    free_any    = 1'b0;
    free_lowest = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (!allocated_next[slot]) begin
        free_any    = 1'b1;
        free_lowest = SLOT_W'(slot);
      end
    end
  end

  // The offer resets valid, so a descriptor in the first cycle after reset
  // finds slot 0. Reset itself masks it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_q  <= '0;
      free_valid_q <= 1'b1;
      free_slot_q  <= '0;
    end else begin
      allocated_q  <= allocated_next;
      free_valid_q <= free_any;
      free_slot_q  <= free_lowest;
    end
  end

  assign hbuf_chan_free_valid = free_valid_q && rst_n;
  assign hbuf_chan_free_slot  = free_slot_q;

  // ===========================================================================
  // Slot RAMs
  // ===========================================================================

  logic [BEAT_W-1:0] slot_rdata[SLOTS];

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic             write_select;
    logic             gram_select;
    logic             weight_select;
    logic             ram_en;
    logic [ROW_W-1:0] ram_addr;

    assign write_select  = chan_hbuf_we && chan_hbuf_slot == SLOT_W'(slot);
    assign gram_select   = gram_hbuf_re && gram_hbuf_slot == SLOT_W'(slot);
    assign weight_select = weight_hbuf_re && weight_hbuf_slot == SLOT_W'(slot);
    assign ram_en        = write_select || gram_select || weight_select;

    // owners never meet on a slot, so the order only fixes the mux
    always_comb begin
      if (write_select) begin
        ram_addr = chan_hbuf_row;
      end else if (gram_select) begin
        ram_addr = gram_hbuf_row;
      end else begin
        ram_addr = weight_hbuf_row;
      end
    end

    ils_ram_sp #(
      .DEPTH    (ANTENNAS),
      .WIDTH    (BEAT_W),
      .USE_MACRO(USE_MACRO)
    ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ram_en),
      .we   (write_select),
      .addr (ram_addr),
      .wdata(chan_hbuf_data),
      .rdata(slot_rdata[slot])
    );
  end

  // ===========================================================================
  // Read return
  // ===========================================================================

  logic [SLOT_W-1:0] gram_read_slot_q;
  logic [SLOT_W-1:0] weight_read_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gram_read_slot_q   <= '0;
      weight_read_slot_q <= '0;
    end else begin
      if (gram_hbuf_re) begin
        gram_read_slot_q <= gram_hbuf_slot;
      end
      if (weight_hbuf_re) begin
        weight_read_slot_q <= weight_hbuf_slot;
      end
    end
  end

  assign hbuf_gram_data   = slot_rdata[gram_read_slot_q];
  assign hbuf_weight_data = slot_rdata[weight_read_slot_q];

endmodule
