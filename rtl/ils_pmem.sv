// =============================================================================
// ils_pmem.sv : Program memory with fetch and host ports
// =============================================================================

module ils_pmem
  import ils_pkg::*;
#(
  parameter  int unsigned AXI_DATA_W   = 512,
  localparam int unsigned BEAT_BUNDLES = AXI_DATA_W / BUNDLE_W
) (
  input logic clk,
  input logic rst_n,

  // fetch port
  input  logic               fetch_pmem_req_f1,
  input  logic    [PC_W-1:0] fetch_pmem_addr_f1,
  output bundle_t            pmem_fetch_bundle_f2,

  // host port
  input  logic                    debug_host_pmem_en,
  input  logic                    slave_pmem_req,
  input  logic                    slave_pmem_we,
  // A beat address is aligned, so its low bits are zero on wide beats.
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [        PC_W-1:0] slave_pmem_addr,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [BEAT_BUNDLES-1:0] slave_pmem_bundle_en,
  input  logic [  AXI_DATA_W-1:0] slave_pmem_wdata,
  output logic [  AXI_DATA_W-1:0] pmem_slave_rdata
);

  localparam int unsigned BEAT_W = $clog2(BEAT_BUNDLES);
  localparam int unsigned BEAT_GROUPS = PMEM_BANKS / BEAT_BUNDLES;
  localparam int unsigned GROUP_W = PMEM_BANK_W - BEAT_W;

  if (BEAT_BUNDLES < 1 || BEAT_BUNDLES > PMEM_BANKS / 2) begin : g_width_check
    $error("ils_pmem: AXI_DATA_W %0d gives %0d bundles per beat", AXI_DATA_W, BEAT_BUNDLES);
  end

  // ===========================================================================
  // Port select
  // ===========================================================================

  // The slave grants a beat while host access is on and presents it one
  // cycle later, so a request is still served in the cycle after access
  // turns off. Fetch starts no earlier than the cycle after that.
  logic host_pmem_en_q;
  logic host_act;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_pmem_en_q <= 1'b0;
    end else begin
      host_pmem_en_q <= debug_host_pmem_en;
    end
  end

  assign host_act = slave_pmem_req && (debug_host_pmem_en || host_pmem_en_q);

  logic [    GROUP_W-1:0] host_group;
  logic [ PMEM_ROW_W-1:0] host_row;
  logic [PMEM_BANK_W-1:0] fetch_bank_f1;
  logic [ PMEM_ROW_W-1:0] fetch_row_f1;

  assign host_group    = slave_pmem_addr[PMEM_BANK_W-1:BEAT_W];
  assign host_row      = slave_pmem_addr[PC_W-1:PMEM_BANK_W];
  assign fetch_bank_f1 = fetch_pmem_addr_f1[PMEM_BANK_W-1:0];
  assign fetch_row_f1  = fetch_pmem_addr_f1[PC_W-1:PMEM_BANK_W];

  // ===========================================================================
  // Banks
  // ===========================================================================

  logic    [PMEM_BANKS-1:0] bank_en;
  logic    [PMEM_BANKS-1:0] bank_we;
  logic    [PMEM_ROW_W-1:0] bank_addr [PMEM_BANKS];
  bundle_t                  bank_rdata[PMEM_BANKS];

  for (genvar bank = 0; bank < PMEM_BANKS; bank++) begin : g_bank
    localparam int unsigned SLOT = bank % BEAT_BUNDLES;
    localparam int unsigned GROUP = bank / BEAT_BUNDLES;
    localparam bit [PMEM_BANK_W-1:0] INDEX = PMEM_BANK_W'(bank);

    logic host_en;
    logic fetch_en;

    assign host_en = host_act && slave_pmem_bundle_en[SLOT] && host_group == GROUP_W'(GROUP);
    assign fetch_en = fetch_pmem_req_f1 && !host_act && fetch_bank_f1 == INDEX;

    assign bank_en[bank] = host_en || fetch_en;
    assign bank_we[bank] = host_en && slave_pmem_we;
    assign bank_addr[bank] = host_act ? host_row : fetch_row_f1;

    ils_ram_sp #(
      .DEPTH    (PMEM_ROWS),
      .WIDTH    (BUNDLE_W),
      .USE_MACRO(1'b1)
    ) u_bank (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (bank_en[bank]),
      .we   (bank_we[bank]),
      .addr (bank_addr[bank]),
      .wdata(slave_pmem_wdata[SLOT*BUNDLE_W+:BUNDLE_W]),
      .rdata(bank_rdata[bank])
    );
  end

  // ===========================================================================
  // Fetch read data
  // ===========================================================================

  logic [PMEM_BANK_W-1:0] fetch_bank_f2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_bank_f2_q <= '0;
    end else if (fetch_pmem_req_f1) begin
      fetch_bank_f2_q <= fetch_bank_f1;
    end
  end

  assign pmem_fetch_bundle_f2 = bank_rdata[fetch_bank_f2_q];

  // ===========================================================================
  // Host read data
  // ===========================================================================

  logic [     GROUP_W-1:0] host_group_q;
  logic [BEAT_BUNDLES-1:0] host_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_group_q <= '0;
      host_read_q  <= '0;
    end else begin
      host_read_q <= (host_act && !slave_pmem_we) ? slave_pmem_bundle_en : '0;
      if (host_act) begin
        host_group_q <= host_group;
      end
    end
  end

  // Bundles that the beat did not read return zero.
  always_comb begin
    pmem_slave_rdata = '0;
    for (int unsigned slot = 0; slot < BEAT_BUNDLES; slot++) begin
      for (int unsigned group = 0; group < BEAT_GROUPS; group++) begin
        if (host_read_q[slot] && host_group_q == GROUP_W'(group)) begin
          pmem_slave_rdata[slot*BUNDLE_W+:BUNDLE_W] = bank_rdata[group*BEAT_BUNDLES+slot];
        end
      end
    end
  end

endmodule
