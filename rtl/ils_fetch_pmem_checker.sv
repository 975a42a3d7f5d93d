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
  input logic                    host_pmem_en_q,
  input logic                    slave_pmem_req,
  input logic [        PC_W-1:0] slave_pmem_addr,
  input logic [BEAT_BUNDLES-1:0] slave_pmem_bundle_en
);

  a_fetch_while_host :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_pmem_req_f1 |-> !debug_host_pmem_en && !host_pmem_en_q)
  else $error("ils_pmem: fetch read while host access is on or just off");

  a_host_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    slave_pmem_req |-> debug_host_pmem_en || host_pmem_en_q)
  else $error("ils_pmem: host beat outside the host access window");

  a_host_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    slave_pmem_req |-> 32'(slave_pmem_addr) % BEAT_BUNDLES == 0 && slave_pmem_bundle_en != '0)
  else $error("ils_pmem: host beat at %0h is unaligned or enables no bundle", slave_pmem_addr);

endmodule

bind ils_pmem ils_fetch_pmem_checker #(
  .AXI_DATA_W(AXI_DATA_W)
) u_pmem_checker (
  .clk                 (clk),
  .rst_n               (rst_n),
  .fetch_pmem_req_f1   (fetch_pmem_req_f1),
  .debug_host_pmem_en  (debug_host_pmem_en),
  .host_pmem_en_q      (host_pmem_en_q),
  .slave_pmem_req      (slave_pmem_req),
  .slave_pmem_addr     (slave_pmem_addr),
  .slave_pmem_bundle_en(slave_pmem_bundle_en)
);
