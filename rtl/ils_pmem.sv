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
  // Host request register
  // ===========================================================================

  typedef struct packed {
    logic [GROUP_W-1:0]      group;
    logic [PMEM_ROW_W-1:0]   row;
    logic [BEAT_BUNDLES-1:0] bundle_en;
  } host_request_t;

  // The request is registered here so that the macro inputs come from flops
  // placed beside the macros. A request presented while host access is off
  // is dropped.
  logic                           host_take;
  logic                           host_req_q;
  logic                           host_we_q;
  host_request_t                  host_request_q;
  logic          [AXI_DATA_W-1:0] host_wdata_q;

  assign host_take = slave_pmem_req && debug_host_pmem_en;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_req_q <= 1'b0;
      host_we_q  <= 1'b0;
    end else begin
      host_req_q <= host_take;
      host_we_q  <= host_take && slave_pmem_we;
    end
  end

  always_ff @(posedge clk) begin
    if (host_take) begin
      host_request_q.group     <= slave_pmem_addr[PMEM_BANK_W-1:BEAT_W];
      host_request_q.row       <= slave_pmem_addr[PC_W-1:PMEM_BANK_W];
      host_request_q.bundle_en <= slave_pmem_bundle_en;
    end
    if (host_take && slave_pmem_we) begin
      host_wdata_q <= slave_pmem_wdata;
    end
  end

  // ===========================================================================
  // Fetch address
  // ===========================================================================

  logic [PMEM_BANK_W-1:0] fetch_bank_f1;
  logic [ PMEM_ROW_W-1:0] fetch_row_f1;

  assign fetch_bank_f1 = fetch_pmem_addr_f1[PMEM_BANK_W-1:0];
  assign fetch_row_f1  = fetch_pmem_addr_f1[PC_W-1:PMEM_BANK_W];

  // ===========================================================================
  // Banks
  // ===========================================================================

  logic                     macro_addr_load;
  logic    [PMEM_BANKS-1:0] bank_en;
  logic    [PMEM_BANKS-1:0] bank_we;
  logic    [PMEM_ROW_W-1:0] bank_addr       [PMEM_BANKS];
  bundle_t                  bank_rdata      [PMEM_BANKS];

  // Every row copy loads on any access, which keeps the bank decode off the
  // half-cycle path from the fetch address to the row flops.
  assign macro_addr_load = host_req_q || fetch_pmem_req_f1;

  for (genvar bank = 0; bank < PMEM_BANKS; bank++) begin : g_bank
    localparam int unsigned SLOT = bank % BEAT_BUNDLES;
    localparam int unsigned GROUP = bank / BEAT_BUNDLES;
    localparam bit [PMEM_BANK_W-1:0] INDEX = PMEM_BANK_W'(bank);

    logic host_en;
    logic fetch_en;

    // The registered host beat goes first. Run control keeps fetch off the
    // banks in the cycle after host access turns off, so no fetch read is lost.
    assign host_en = host_req_q && host_request_q.bundle_en[SLOT]
                     && host_request_q.group == GROUP_W'(GROUP);
    assign fetch_en = fetch_pmem_req_f1 && !host_req_q && fetch_bank_f1 == INDEX;

    assign bank_en[bank] = host_en || fetch_en;
    assign bank_we[bank] = host_en && host_we_q;
    assign bank_addr[bank] = host_req_q ? host_request_q.row : fetch_row_f1;

    // Macro inputs launch on the falling edge from flops beside the macro.
    // The macro clock pins sit up to about 200 ps later on the clock tree
    // than the flops, which a rising-edge launch cannot hold against. Half a
    // cycle of launch time meets hold by construction and leaves half a cycle
    // of setup to the macro pins.
    logic                     macro_en_fall_q;
    logic                     macro_we_fall_q;
    logic    [PMEM_ROW_W-1:0] macro_addr_fall_q;
    bundle_t                  macro_wdata_fall_q;

    always_ff @(negedge clk or negedge rst_n) begin
      if (!rst_n) begin
        macro_en_fall_q <= 1'b0;
        macro_we_fall_q <= 1'b0;
      end else begin
        macro_en_fall_q <= bank_en[bank];
        macro_we_fall_q <= bank_we[bank];
      end
    end

    always_ff @(negedge clk) begin
      if (macro_addr_load) begin
        macro_addr_fall_q <= bank_addr[bank];
      end
      if (bank_we[bank]) begin
        macro_wdata_fall_q <= host_wdata_q[SLOT*BUNDLE_W+:BUNDLE_W];
      end
    end

    ils_ram_sp #(
      .DEPTH    (PMEM_ROWS),
      .WIDTH    (BUNDLE_W),
      .USE_MACRO(1'b1)
    ) u_bank (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (macro_en_fall_q),
      .we   (macro_we_fall_q),
      .addr (macro_addr_fall_q),
      .wdata(macro_wdata_fall_q),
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
      host_read_q <= (host_req_q && !host_we_q) ? host_request_q.bundle_en : '0;
      if (host_req_q) begin
        host_group_q <= host_request_q.group;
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
