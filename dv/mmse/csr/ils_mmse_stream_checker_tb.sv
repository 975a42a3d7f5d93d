// =============================================================================
// ils_mmse_stream_checker_tb.sv : Stream checker legal and faulty traffic
// =============================================================================

// One stream feeds an outbound checker without TUSER and an inbound checker
// with TUSER. The +fault plusarg breaks one rule once, after which the run
// must stop on the matching assertion.

`timescale 1ns / 1ps

module ils_mmse_stream_checker_tb;

  localparam time PERIOD = 10ns;
  localparam int unsigned DATA_W = 64;
  localparam int unsigned USER_W = 16;
  localparam int unsigned CYCLES = 4000;
  localparam int unsigned FAULT_CYCLE = 1500;

  logic              clk = 1'b0;
  logic              rst_n = 1'b1;
  logic [DATA_W-1:0] tdata = '0;
  logic              tvalid = 1'b0;
  logic              tready = 1'b0;
  logic              tlast = 1'b0;
  logic [USER_W-1:0] tuser = '0;
  logic              unused_user = 1'b0;

  always #(PERIOD / 2) clk = !clk;

  ils_mmse_stream_checker #(
    .NAME    ("outbound"),
    .DATA_W  (DATA_W),
    .USER_W  (0),
    .OUTBOUND(1'b1)
  ) u_outbound (
    .clk   (clk),
    .rst_n (rst_n),
    .tdata (tdata),
    .tvalid(tvalid),
    .tready(tready),
    .tlast (tlast),
    .tuser (unused_user)
  );

  ils_mmse_stream_checker #(
    .NAME    ("inbound"),
    .DATA_W  (DATA_W),
    .USER_W  (USER_W),
    .OUTBOUND(1'b0)
  ) u_inbound (
    .clk   (clk),
    .rst_n (rst_n),
    .tdata (tdata),
    .tvalid(tvalid),
    .tready(tready),
    .tlast (tlast),
    .tuser (tuser)
  );

  // ===========================================================================
  // Source and sink
  // ===========================================================================

  string       fault = "none";
  logic        fault_armed = 1'b0;
  int unsigned cycle = 0;
  int unsigned beats = 0;

  function automatic logic chance(int unsigned pct);
    return $urandom_range(99, 0) < pct;
  endfunction

  always @(posedge clk) begin
    logic transfer;
    transfer = tvalid && tready;
    #1ns;
    cycle++;
    if (transfer) begin
      beats++;
    end
    fault_armed = fault != "none" && cycle >= FAULT_CYCLE;

    if (!rst_n) begin
      tvalid = fault_armed && fault == "valid_in_reset";
      tready = fault_armed && fault == "ready_in_reset";
    end else begin
      if (tvalid && !transfer) begin
        // waiting beat, where the faults are placed
        if (fault_armed) begin
          case (fault)
            "drop_valid":  tvalid = 1'b0;
            "change_data": tdata = ~tdata;
            "change_last": tlast = !tlast;
            "change_user": tuser = ~tuser;
            default:       ;
          endcase
        end
      end else begin
        tvalid = chance(60);
        tdata  = {$urandom(), $urandom()};
        tlast  = chance(20);
        tuser  = USER_W'($urandom());
      end
      tready = chance(50);
    end

    // The outbound checker has no TUSER, so its tied input may change freely.
    unused_user = !unused_user;
  end

  // resets in mid-stream, and the reset faults
  initial begin
    void'($value$plusargs("fault=%s", fault));
    #1ns;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.5ns;
    rst_n = 1'b1;
    while (cycle < CYCLES - 500) begin
      repeat ($urandom_range(400, 100)) @(posedge clk);
      #3ns;
      // as the asynchronous reset of a real source and sink
      rst_n  = 1'b0;
      tvalid = 1'b0;
      tready = 1'b0;
      repeat ($urandom_range(4, 2)) @(posedge clk);
      #0.5ns;
      rst_n = 1'b1;
    end
  end

  initial begin
    wait (cycle == CYCLES);
    $display("stream checker, fault %s: %0d beats", fault, beats);
    $finish;
  end

endmodule
