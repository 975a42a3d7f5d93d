// =============================================================================
// ils_fma_lza.sv : Leading-zero anticipator for the FMA adder
// =============================================================================

module ils_fma_lza #(
  parameter  int unsigned WIDTH   = 77,
  localparam int unsigned COUNT_W = $clog2(WIDTH + 1)
) (
  input  logic [  WIDTH+1:0] fma_lza_x,
  input  logic [  WIDTH+1:0] fma_lza_y,
  input  logic               fma_lza_carry,
  output logic [COUNT_W-1:0] lza_fma_count
);

  localparam int unsigned GROUP_W = 8;
  localparam int unsigned GROUPS = (WIDTH + GROUP_W - 1) / GROUP_W;
  localparam int unsigned PAD_W = GROUPS * GROUP_W;

  // Operands carry two sign bits, and the carry-in sits below bit 0 as a
  // generate (or kill) position, so the string also covers a positive sum
  // that fills the top window bit.
  logic [WIDTH+2:0] x_ext;
  logic [WIDTH+2:0] y_ext;
  logic [WIDTH+2:2] propagate;
  logic [WIDTH+1:0] generate_bit;
  logic [WIDTH+1:0] kill_bit;
  logic [  WIDTH:0] indicator;
  logic [WIDTH-1:0] indicator_fold;

  assign x_ext        = {fma_lza_x, fma_lza_carry};
  assign y_ext        = {fma_lza_y, fma_lza_carry};

  assign propagate    = x_ext[WIDTH+2:2] ^ y_ext[WIDTH+2:2];
  assign generate_bit = x_ext[WIDTH+1:0] & y_ext[WIDTH+1:0];
  assign kill_bit     = ~(x_ext[WIDTH+1:0] | y_ext[WIDTH+1:0]);

  // indicator string
  for (genvar i = 1; i <= WIDTH + 1; i++) begin : g_indicator
    assign indicator[i-1] =
        ( propagate[i+1] & ((generate_bit[i] & ~kill_bit[i-1])
                          | (kill_bit[i] & ~generate_bit[i-1])))
      | (~propagate[i+1] & ((kill_bit[i] & ~kill_bit[i-1])
                          | (generate_bit[i] & ~generate_bit[i-1])));
  end

  // A mark in the sign position means no left shift at all
  assign indicator_fold = {indicator[WIDTH] | indicator[WIDTH-1], indicator[WIDTH-2:0]};

  // two-level leading-zero count
  logic [ PAD_W-1:0]              padded;
  logic [GROUPS-1:0]              group_any;
  logic [GROUPS-1:0][COUNT_W-1:0] group_count;

  assign padded = PAD_W'(indicator_fold) << (PAD_W - WIDTH);

  // group 0 holds the most significant bits
  always_comb begin
    for (int unsigned group = 0; group < GROUPS; group++) begin
      group_any[group]   = |padded[PAD_W-1-group*GROUP_W-:GROUP_W];
      group_count[group] = COUNT_W'(group * GROUP_W + GROUP_W - 1);
      for (int unsigned bit_index = 0; bit_index < GROUP_W; bit_index++) begin
        if (padded[PAD_W-GROUP_W-group*GROUP_W+bit_index]) begin
          group_count[group] = COUNT_W'(group * GROUP_W + GROUP_W - 1 - bit_index);
        end
      end
    end
  end

  always_comb begin
    lza_fma_count = COUNT_W'(WIDTH);
    for (int unsigned rank = 0; rank < GROUPS; rank++) begin
      if (group_any[GROUPS-1-rank]) begin
        lza_fma_count = group_count[GROUPS-1-rank];
      end
    end
  end

endmodule
