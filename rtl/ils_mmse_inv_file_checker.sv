// =============================================================================
// ils_mmse_inv_file_checker.sv : Inversion bank port assertions
// =============================================================================

module ils_mmse_inv_file_checker
  import ils_mmse_pkg::*;
  import ils_mmse_inv_pkg::*;
(
  input logic                                              clk,
  input logic                                              rst_n,
  input logic                                              seq_file_re_p1,
  input logic [     LANES-1:0][BANK_READS-1:0]             cb_re,
  input logic [     LANES-1:0][BANK_READS-1:0]             lx_re,
  input logic [     LANES-1:0][BANK_READS-1:0]             mn_re,
  input logic [BANK_READS-1:0]                             r_re,
  input logic [     LANES-1:0][BANK_READS-1:0][HALF_W-1:0] lx_raddr,
  input logic [     LANES-1:0][BANK_READS-1:0][HALF_W-1:0] mn_raddr,
  input logic [BANK_READS-1:0][       R_W-1:0]             r_raddr,
  input logic [     LANES-1:0]                             lane_file_we_e7,
  input dst_e [     LANES-1:0]                             lane_file_dst_e7,
  input logic [     LANES-1:0][    BANK_W-1:0]             lane_file_word_e7,
  input logic                                              sfu_file_we_s9,
  input logic                                              sfu_file_dst_r_s9,
  input logic [    LANE_W-1:0]                             sfu_file_lane_s9,
  input logic [       R_W-1:0]                             sfu_file_word_s9,
  input logic                                              abuf_file_we,
  input logic [    LANE_W-1:0]                             abuf_file_lane,
  input logic [     LANES-1:0][BANK_READS-1:0][BANK_W-1:0] cb_raddr,
  input logic [     LANES-1:0]                             cb_we,
  input logic [     LANES-1:0][    BANK_W-1:0]             cb_waddr
);

  // ===========================================================================
  // Write ports
  // ===========================================================================

  logic [LANES-1:0] cb_writers_over;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      cb_writers_over[lane] = 32'(lane_file_we_e7[lane] && (lane_file_dst_e7[lane] == DST_CB))
        + 32'(sfu_file_we_s9 && !sfu_file_dst_r_s9 && (sfu_file_lane_s9 == LANE_W'(lane)))
        + 32'(abuf_file_we && (abuf_file_lane == LANE_W'(lane))) > 1;
    end
  end

  // With the unit as the top level, Verilator reads the disable condition as
  // a synchronous use of the reset that the flops take asynchronously.
  /* verilator lint_off SYNCASYNCNET */
  a_cb_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) cb_writers_over == '0)
  else $error("ils_mmse_inv_file: two writes to one entry bank in a cycle");
  /* verilator lint_on SYNCASYNCNET */

  // ===========================================================================
  // Reads against writes
  // ===========================================================================

  // A registered read of the word written at the same edge is not defined
  logic [LANES-1:0] cb_clash;
  logic [LANES-1:0] lx_clash;
  logic [LANES-1:0] mn_clash;
  logic             r_clash;

  always_comb begin
    r_clash = 1'b0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      cb_clash[lane] = 1'b0;
      lx_clash[lane] = 1'b0;
      mn_clash[lane] = 1'b0;
      for (int unsigned port = 0; port < BANK_READS; port++) begin
        if (cb_re[lane][port] && cb_we[lane] && (cb_waddr[lane] == cb_raddr[lane][port])) begin
          cb_clash[lane] = 1'b1;
        end
        if (lx_re[lane][port] && lane_file_we_e7[lane] && (lane_file_dst_e7[lane] == DST_LX)
            && (lane_file_word_e7[lane][HALF_W-1:0] == lx_raddr[lane][port])) begin
          lx_clash[lane] = 1'b1;
        end
        if (mn_re[lane][port] && lane_file_we_e7[lane] && (lane_file_dst_e7[lane] == DST_MN)
            && (lane_file_word_e7[lane][HALF_W-1:0] == mn_raddr[lane][port])) begin
          mn_clash[lane] = 1'b1;
        end
      end
    end
    for (int unsigned port = 0; port < BANK_READS; port++) begin
      if (r_re[port] && sfu_file_we_s9 && sfu_file_dst_r_s9
          && (sfu_file_word_s9 == r_raddr[port])) begin
        r_clash = 1'b1;
      end
    end
  end

  a_read_write_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_file_re_p1 |-> (cb_clash == '0) && (lx_clash == '0) && (mn_clash == '0) && !r_clash)
  else $error("ils_mmse_inv_file: bank word read at the edge that writes it");

endmodule

bind ils_mmse_inv_file ils_mmse_inv_file_checker u_file_checker (
  .clk              (clk),
  .rst_n            (rst_n),
  .seq_file_re_p1   (seq_file_re_p1),
  .cb_re            (cb_re),
  .lx_re            (seq_file_read_p1.lx_re),
  .mn_re            (seq_file_read_p1.mn_re),
  .r_re             (seq_file_read_p1.r_re),
  .lx_raddr         (seq_file_read_p1.lx_word),
  .mn_raddr         (seq_file_read_p1.mn_word),
  .r_raddr          (seq_file_read_p1.r_word),
  .lane_file_we_e7  (lane_file_we_e7),
  .lane_file_dst_e7 (lane_file_dst_e7),
  .lane_file_word_e7(lane_file_word_e7),
  .sfu_file_we_s9   (sfu_file_we_s9),
  .sfu_file_dst_r_s9(sfu_file_dst_r_s9),
  .sfu_file_lane_s9 (sfu_file_lane_s9),
  .sfu_file_word_s9 (sfu_file_word_s9[R_W-1:0]),
  .abuf_file_we     (abuf_file_we),
  .abuf_file_lane   (abuf_file_lane),
  .cb_raddr         (cb_raddr),
  .cb_we            (cb_we),
  .cb_waddr         (cb_waddr)
);
