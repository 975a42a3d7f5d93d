// =============================================================================
// ils_rst_sync.sv : Reset synchronizer wrapper with replicated last stage
// =============================================================================

module ils_rst_sync #(
  parameter int unsigned STAGES = 2,
  parameter int unsigned COPIES = 1
) (
  input  logic              clk,
  input  logic              rst_n,
  output logic [COPIES-1:0] rst_sync_n
);

  if (STAGES < 2) begin : g_stages_check
    $error("ils_rst_sync: STAGES must be at least 2");
  end

  // Assertion is asynchronous, release is synchronous to clk
  logic [STAGES-2:0] stage_q;
  logic [STAGES-2:0] stage_d;

  // leading stages
  assign stage_d[0] = 1'b1;

  for (genvar stage = 1; stage < STAGES - 1; stage++) begin : g_stage
    assign stage_d[stage] = stage_q[stage-1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else begin
      stage_q <= stage_d;
    end
  end

  // last stage, one flop per copy
  // Every copy loads the same value, so keep stops synthesis from merging the
  // copies back into one flop that drives every unit. Each copy drives
  // asynchronous resets by design, which Verilator reports as a net used both
  // ways.
  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    /* verilator lint_off SYNCASYNCNET */
    logic copy_q;
    /* verilator lint_on SYNCASYNCNET */

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        copy_q <= 1'b0;
      end else begin
        copy_q <= stage_q[STAGES-2];
      end
    end

    assign rst_sync_n[copy] = copy_q;
  end

endmodule
