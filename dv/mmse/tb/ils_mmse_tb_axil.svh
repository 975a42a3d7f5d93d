// =============================================================================
// ils_mmse_tb_axil.svh : AXI4-Lite register master
// =============================================================================

// Write and read use separate channels, so one of each can run at once.
// Handshakes are taken from the values sampled at the edge, and new values
// are driven with nonblocking assignments after it. A response of 2'bxx
// means that a reset cut the access short or that it timed out.
class ils_mmse_tb_axil;
  virtual ils_axil_if vif;
  ils_mmse_tb_rng     rng;
  int unsigned        delay_max = 3;
  int unsigned        timeout   = 500;

  // handshake times of the last access, for accesses that meet
  realtime            aw_time;
  realtime            w_time;
  realtime            ar_time;

  function new(virtual ils_axil_if vif, ils_mmse_tb_rng rng);
    this.vif = vif;
    this.rng = rng;
  endfunction

  function void idle_write();
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.bready  <= 1'b0;
    vif.awaddr  <= '0;
    vif.wdata   <= '0;
    vif.wstrb   <= '0;
  endfunction

  function void idle_read();
    vif.arvalid <= 1'b0;
    vif.rready  <= 1'b0;
    vif.araddr  <= '0;
  endfunction

  task write(bit [11:0] address, bit [31:0] data, output bit [1:0] resp,
             input bit [3:0] strb = 4'hF, input bit no_delay = 1'b0);
    int unsigned aw_wait;
    int unsigned w_wait;
    int unsigned b_wait;
    int unsigned waited;
    bit          aw_open;
    bit          w_open;
    aw_wait = no_delay ? 0 : rng.below(delay_max + 1);
    w_wait  = no_delay ? 0 : rng.below(delay_max + 1);
    b_wait  = no_delay ? 0 : rng.below(delay_max + 1);
    aw_open = 1'b1;
    w_open  = 1'b1;
    waited  = 0;
    resp    = 2'bxx;
    forever begin
      vif.awvalid <= aw_open && aw_wait == 0;
      vif.awaddr  <= address;
      vif.wvalid  <= w_open && w_wait == 0;
      vif.wdata   <= data;
      vif.wstrb   <= strb;
      vif.bready  <= b_wait == 0;
      @(posedge vif.clk);
      if (!vif.rst_n) break;
      if (waited++ > timeout) begin
        ils_mmse_tb_log::error($sformatf("AXI4-Lite write to 0x%03x timed out", address));
        break;
      end
      if (vif.awvalid && vif.awready) begin
        aw_open = 1'b0;
        aw_time = $realtime;
      end
      if (vif.wvalid && vif.wready) begin
        w_open = 1'b0;
        w_time = $realtime;
      end
      if (vif.bvalid && vif.bready) begin
        if (aw_open || w_open) ils_mmse_tb_log::error("AXI4-Lite B before address and data");
        resp = vif.bresp;
        break;
      end
      if (aw_wait != 0) aw_wait--;
      if (w_wait != 0) w_wait--;
      if (b_wait != 0) b_wait--;
    end
    idle_write();
  endtask

  task read(bit [11:0] address, output bit [31:0] data, output bit [1:0] resp,
            input bit no_delay = 1'b0);
    int unsigned ar_wait;
    int unsigned r_wait;
    int unsigned waited;
    bit          ar_open;
    ar_wait = no_delay ? 0 : rng.below(delay_max + 1);
    r_wait  = no_delay ? 0 : rng.below(delay_max + 1);
    ar_open = 1'b1;
    waited  = 0;
    resp    = 2'bxx;
    data    = '0;
    forever begin
      vif.arvalid <= ar_open && ar_wait == 0;
      vif.araddr  <= address;
      vif.rready  <= r_wait == 0;
      @(posedge vif.clk);
      if (!vif.rst_n) break;
      if (waited++ > timeout) begin
        ils_mmse_tb_log::error($sformatf("AXI4-Lite read of 0x%03x timed out", address));
        break;
      end
      if (vif.arvalid && vif.arready) begin
        ar_open = 1'b0;
        ar_time = $realtime;
      end
      if (vif.rvalid && vif.rready) begin
        if (ar_open) ils_mmse_tb_log::error("AXI4-Lite R before the address");
        resp = vif.rresp;
        data = vif.rdata;
        break;
      end
      if (ar_wait != 0) ar_wait--;
      if (r_wait != 0) r_wait--;
    end
    idle_read();
  endtask
endclass
