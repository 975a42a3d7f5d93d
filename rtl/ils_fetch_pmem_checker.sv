// =============================================================================
// ils_fetch_pmem_checker.sv : Program memory port sharing assertions
// =============================================================================

module ils_fetch_pmem_checker
  import ils_pkg::*;
#(
  parameter  int unsigned AXI_DATA_W   = 512,
  localparam int unsigned BEAT_BUNDLES = AXI_DATA_W / BUNDLE_W
) (
  input logic                    clk,
  input logic                    rst_n,
  input logic                    fetch_pmem_req_f1,
  input logic                    debug_host_pmem_en,
  input logic                    slave_pmem_req,
  input logic [        PC_W-1:0] slave_pmem_addr,
  input logic [BEAT_BUNDLES-1:0] slave_pmem_bundle_en,
  input logic                    host_req_q,
  input logic [  AXI_DATA_W-1:0] host_wdata_q,
  input logic [  PMEM_BANKS-1:0] bank_en,
  input logic [  PMEM_BANKS-1:0] bank_we,
  input logic [  PMEM_ROW_W-1:0] bank_addr           [PMEM_BANKS]
);

  logic host_pmem_en_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_pmem_en_q <= 1'b0;
    end else begin
      host_pmem_en_q <= debug_host_pmem_en;
    end
  end

  a_fetch_while_host :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_pmem_req_f1 |-> !debug_host_pmem_en && !host_pmem_en_q)
  else $error("ils_pmem: fetch read while host access is on or just off");

  // A fetch read that met a registered host beat would be dropped.
  a_fetch_after_host :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_pmem_req_f1 |-> !host_req_q)
  else $error("ils_pmem: fetch read in the cycle of a registered host beat");

  a_host_banks :
  assert property (@(posedge clk) disable iff (!rst_n) host_req_q |-> bank_en != '0)
  else $error("ils_pmem: registered host beat enables no bank");

  a_host_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    slave_pmem_req && debug_host_pmem_en
      |-> 32'(slave_pmem_addr) % BEAT_BUNDLES == 0 && slave_pmem_bundle_en != '0)
  else $error("ils_pmem: host beat at %0h is unaligned or enables no bundle", slave_pmem_addr);

  // ===========================================================================
  // Falling-edge macro inputs
  // ===========================================================================

  // The macro samples at the rising edge what its flops took at the falling
  // edge before it, which must be the bank request of the cycle that ends at
  // that rising edge. The g_bank names resolve upwards into ils_pmem.
  for (genvar bank = 0; bank < PMEM_BANKS; bank++) begin : g_macro
    localparam int unsigned SLOT = bank % BEAT_BUNDLES;

    a_macro_en :
    assert property (@(posedge clk) disable iff (!rst_n)
      g_bank[bank].macro_en_fall_q == bank_en[bank])
    else $error("ils_pmem: bank %0d enable is not the request of the ending cycle", bank);

    a_macro_we :
    assert property (@(posedge clk) disable iff (!rst_n)
      g_bank[bank].macro_we_fall_q == bank_we[bank])
    else $error("ils_pmem: bank %0d write enable is not the request of the ending cycle", bank);

    a_macro_addr :
    assert property (@(posedge clk) disable iff (!rst_n)
      bank_en[bank] |-> g_bank[bank].macro_addr_fall_q == bank_addr[bank])
    else $error("ils_pmem: bank %0d row is not the request of the ending cycle", bank);

    a_macro_wdata :
    assert property (@(posedge clk) disable iff (!rst_n)
      bank_we[bank] |-> g_bank[bank].macro_wdata_fall_q == host_wdata_q[SLOT*BUNDLE_W+:BUNDLE_W])
    else $error("ils_pmem: bank %0d write data is not the beat of the ending cycle", bank);
  end

endmodule

bind ils_pmem ils_fetch_pmem_checker #(
  .AXI_DATA_W(AXI_DATA_W)
) u_pmem_checker (
  .clk                 (clk),
  .rst_n               (rst_n),
  .fetch_pmem_req_f1   (fetch_pmem_req_f1),
  .debug_host_pmem_en  (debug_host_pmem_en),
  .slave_pmem_req      (slave_pmem_req),
  .slave_pmem_addr     (slave_pmem_addr),
  .slave_pmem_bundle_en(slave_pmem_bundle_en),
  .host_req_q          (host_req_q),
  .host_wdata_q        (host_wdata_q),
  .bank_en             (bank_en),
  .bank_we             (bank_we),
  .bank_addr           (bank_addr)
);
