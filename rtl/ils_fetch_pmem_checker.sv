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
  input logic [  PMEM_BANKS-1:0] bank_en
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
  .bank_en             (bank_en)
);
