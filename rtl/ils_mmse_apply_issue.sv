// =============================================================================
// ils_mmse_apply_issue.sv : Sample framing, set pairing and pass issue
// =============================================================================

module ils_mmse_apply_issue
  import ils_mmse_pkg::*;
#(
  parameter  int unsigned OUT_DEPTH     = 12,
  parameter  int unsigned INFO_DEPTH    = 2,
  parameter  int unsigned HEADER_W      = 192,
  localparam int unsigned OUT_CREDIT_W  = $clog2(OUT_DEPTH + 1),
  localparam int unsigned INFO_CREDIT_W = $clog2(INFO_DEPTH + 1)
) (
  input logic clk,
  input logic rst_n,

  // sample beats from the input slice
  input  logic              skid_issue_valid,
  input  logic [BEAT_W-1:0] skid_issue_data,
  input  logic              skid_issue_last,
  input  logic [ SEQ_W-1:0] skid_issue_seq,
  output logic              issue_skid_pop,
  output logic              issue_skid_open,
  input  logic              s_axis_in_tvalid,

  // active bank
  output logic                   issue_bank_release,
  output logic        [     1:0] issue_bank_tile,
  input  logic                   bank_issue_loaded,
  /* verilator lint_off UNUSEDSIGNAL */
  input  weight_set_t            bank_issue_set,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic        [RE_W-2:0] bank_issue_re_last,

  // pass into the array
  output logic  issue_array_pass_p0,
  output logic  issue_array_first_p0,
  output logic  issue_array_emit_p0,
  output logic  issue_array_last_p0,
  output logic  issue_array_re_end_p0,
  output logic  issue_array_set_end_p0,
  output logic  issue_array_wait_drop_p0,
  output beat_t issue_array_sample_p0,

  // credits returned by the output and info paths
  input logic out_issue_pop,
  input logic info_issue_pop,

  // info record of a closed set
  output logic                issue_info_push,
  output logic [HEADER_W-1:0] issue_info_header,
  output logic [  BEAT_W-1:0] issue_info_values,
  output logic                issue_info_drop_long,

  // cycle events
  output logic apply_csr_busy,
  output logic apply_csr_stall_weight,
  output logic apply_csr_stall_input,
  output logic apply_csr_stall_output,
  output logic apply_csr_re_in,
  output logic apply_csr_sample_old
);

  localparam logic [1:0] TILE_LAST = 2'd3;

  // ===========================================================================
  // Set progress
  // ===========================================================================

  logic                      started_q;
  logic                      drop_q;
  logic                      drop_long_q;
  logic  [              1:0] tile_q;
  logic  [         RE_W-2:0] re_count_q;
  logic  [ OUT_CREDIT_W-1:0] out_credit_q;
  logic  [INFO_CREDIT_W-1:0] info_credit_q;

  /* verilator lint_off UNUSEDSIGNAL */
  desc_t                     desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      detect;
  logic                      first_beat;
  logic  [        SEQ_W-1:0] distance;
  logic                      older;
  logic                      newer;
  logic                      tile_final;
  logic                      re_final;
  logic                      set_final;
  logic                      set_ends;
  logic                      emit;
  logic                      out_room;
  logic                      info_room;
  logic                      pass_room;

  assign desc       = bank_issue_set.inv.set.desc;
  assign detect     = desc.mode == MODE_DETECT;
  assign first_beat = !started_q && tile_q == '0;
  assign distance   = skid_issue_seq - desc.seq;
  assign older      = distance[SEQ_W-1];
  assign newer      = !older && distance != '0;
  assign tile_final = tile_q == TILE_LAST;
  assign re_final   = re_count_q == bank_issue_re_last;
  assign set_final  = tile_final && re_final;
  assign emit       = !detect || tile_final;
  assign out_room   = out_credit_q != '0;
  assign info_room  = info_credit_q != '0;

  // In precoding the sample TLAST is read with the fourth pass, which takes
  // the beat. In detection a TLAST inside an RE ends the set there.
  assign set_ends   = tile_final ? (re_final || skid_issue_last) : (detect && skid_issue_last);
  assign pass_room  = (!emit || out_room) && (!set_ends || info_room);

  // ===========================================================================
  // Cycle decision
  // ===========================================================================

  logic take;
  logic pass;
  logic close_missing;
  logic old_packet;
  logic stall_weight;
  logic stall_input;
  logic stall_output;

  always_comb begin
    take          = 1'b0;
    pass          = 1'b0;
    close_missing = 1'b0;
    old_packet    = 1'b0;
    stall_weight  = 1'b0;
    stall_input   = 1'b0;
    stall_output  = 1'b0;
    if (drop_q) begin
      take = skid_issue_valid;
    end else if (!bank_issue_loaded) begin
      stall_weight = skid_issue_valid || s_axis_in_tvalid;
    end else if (!skid_issue_valid) begin
      stall_input = out_room && info_room;
    end else if (first_beat && older) begin
      take       = 1'b1;
      old_packet = 1'b1;
    end else if (first_beat && newer) begin
      close_missing = info_room;
      stall_output  = !info_room;
    end else if (pass_room) begin
      pass = 1'b1;
      take = detect || tile_final;
    end else begin
      stall_output = 1'b1;
    end
  end

  assign issue_skid_pop = take;

  // Without weights the slice stays closed, so sample beats wait at the port
  // and the set's first beat is accepted no earlier than its weights.
  assign issue_skid_open = drop_q || bank_issue_loaded;

  // ===========================================================================
  // State update
  // ===========================================================================

  logic set_closes;
  logic long_packet;

  assign set_closes  = close_missing || (pass && set_ends);
  assign long_packet = pass && set_final && !skid_issue_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q   <= 1'b0;
      drop_q      <= 1'b0;
      drop_long_q <= 1'b0;
      tile_q      <= '0;
      re_count_q  <= '0;
    end else begin
      if (drop_q && take && skid_issue_last) begin
        drop_q      <= 1'b0;
        drop_long_q <= 1'b0;
      end
      if (old_packet && !skid_issue_last) begin
        drop_q <= 1'b1;
      end
      if (long_packet) begin
        drop_q      <= 1'b1;
        drop_long_q <= 1'b1;
      end
      if (pass) begin
        tile_q <= tile_q + 1'b1;
        if (take) begin
          started_q <= 1'b1;
        end
        if (tile_final) begin
          re_count_q <= re_count_q + 1'b1;
        end
      end
      if (set_closes) begin
        started_q  <= 1'b0;
        tile_q     <= '0;
        re_count_q <= '0;
      end
    end
  end

  // ===========================================================================
  // Credits
  // ===========================================================================

  logic out_take;
  logic info_take;

  assign out_take  = pass && emit;
  assign info_take = set_closes;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_credit_q  <= OUT_CREDIT_W'(OUT_DEPTH);
      info_credit_q <= INFO_CREDIT_W'(INFO_DEPTH);
    end else begin
      if (out_take != out_issue_pop) begin
        out_credit_q <= out_take ? out_credit_q - 1'b1 : out_credit_q + 1'b1;
      end
      if (info_take != info_issue_pop) begin
        info_credit_q <= info_take ? info_credit_q - 1'b1 : info_credit_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Pass and bank
  // ===========================================================================

  assign issue_bank_release       = set_closes;
  assign issue_bank_tile          = tile_q;
  assign issue_array_pass_p0      = pass;
  assign issue_array_first_p0     = !detect || tile_q == '0;
  assign issue_array_emit_p0      = pass && emit;
  assign issue_array_last_p0      = pass && set_ends && tile_final;
  assign issue_array_re_end_p0    = pass && tile_final;
  assign issue_array_set_end_p0   = set_closes;
  assign issue_array_wait_drop_p0 = long_packet;
  assign issue_array_sample_p0    = beat_t'(skid_issue_data);

  // ===========================================================================
  // Info record
  // ===========================================================================

  status_t            status;
  logic    [RE_W-1:0] re_produced;

  always_comb begin
    status                = bank_issue_set.inv.set.status;
    status.sample_missing = status.sample_missing || close_missing;
    status.sample_long    = status.sample_long || long_packet;
    status.sample_early   = status.sample_early || (pass && set_ends && !set_final);
    status.saturated      = 1'b0;
    re_produced           = RE_W'(re_count_q) + RE_W'(pass && tile_final);
    if (close_missing) begin
      re_produced = '0;
    end
  end

  always_comb begin
    issue_info_header                            = '0;
    issue_info_header[INFO_SEQ_LSB+:SEQ_W]       = desc.seq;
    issue_info_header[INFO_TAG_LSB+:TAG_W]       = desc.tag;
    issue_info_header[INFO_K_LSB+:K_W]           = desc.k;
    issue_info_header[INFO_MODE_BIT]             = desc.mode;
    issue_info_header[INFO_RE_LSB+:RE_W]         = re_produced;
    issue_info_header[INFO_STATUS_LSB+:STATUS_W] = status;
    issue_info_header[INFO_DROPPED_LSB+:LAYERS]  = bank_issue_set.inv.dropped;
    issue_info_header[INFO_LATENCY_LSB+:TIME_W]  = bank_issue_set.latency;
  end

  assign issue_info_push      = set_closes;
  assign issue_info_values    = bank_issue_set.inv.value;
  assign issue_info_drop_long = drop_long_q;

  // ===========================================================================
  // Events
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_csr_busy         <= 1'b0;
      apply_csr_stall_weight <= 1'b0;
      apply_csr_stall_input  <= 1'b0;
      apply_csr_stall_output <= 1'b0;
      apply_csr_re_in        <= 1'b0;
      apply_csr_sample_old   <= 1'b0;
    end else begin
      apply_csr_busy         <= pass;
      apply_csr_stall_weight <= stall_weight;
      apply_csr_stall_input  <= stall_input;
      apply_csr_stall_output <= stall_output;
      apply_csr_re_in        <= pass && tile_final;
      apply_csr_sample_old   <= old_packet;
    end
  end

endmodule
