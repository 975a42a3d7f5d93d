// =============================================================================
// ils_axi_tb_master.svh : AXI4 master with random delays and backpressure
// =============================================================================

class axi_master;
  virtual ils_axi_tb_if #(
    .LANES     (LANES),
    .DMEM_WORDS(DMEM_WORDS),
    .AXI_DATA_W(AXI_DATA_W)
  ) vif;

  burst_item aw_queue[$];
  burst_item w_queue[$];
  burst_item b_queue[$];
  burst_item ar_queue[$];
  burst_item r_queue[$];

  // percent chance of an idle cycle before a valid, and of ready per cycle
  int unsigned aw_gap = 0;
  int unsigned w_gap = 0;
  int unsigned ar_gap = 0;
  int unsigned bready_pct = 100;
  int unsigned rready_pct = 100;
  bit rready_hold;
  bit enabled;

  // handshakes of the cycle just sampled
  bit aw_fire;
  bit w_fire;
  bit b_fire;
  bit ar_fire;
  bit r_fire;

  // streaming statistics
  longint unsigned w_first;
  longint unsigned w_last;
  longint unsigned w_count;
  longint unsigned r_first;
  longint unsigned r_last;
  longint unsigned r_count;
  longint unsigned b_count;
  longint unsigned bytes_checked;
  longint unsigned b_resp_count[4];
  longint unsigned r_resp_count[4];

  function new(virtual ils_axi_tb_if #(
               .LANES     (LANES),
               .DMEM_WORDS(DMEM_WORDS),
               .AXI_DATA_W(AXI_DATA_W)
               ) vif);
    this.vif = vif;
  endfunction

  function void submit(burst_item burst);
    if (burst.is_write) begin
      aw_queue.push_back(burst);
      w_queue.push_back(burst);
      b_queue.push_back(burst);
    end else begin
      ar_queue.push_back(burst);
      r_queue.push_back(burst);
    end
  endfunction

  function int unsigned outstanding();
    return b_queue.size() + r_queue.size();
  endfunction

  function void clear_stream();
    w_count = 0;
    r_count = 0;
  endfunction

  function void clear_stats();
    clear_stream();
    b_count       = 0;
    bytes_checked = 0;
    foreach (b_resp_count[resp]) begin
      b_resp_count[resp] = 0;
      r_resp_count[resp] = 0;
    end
  endfunction

  // drops every transfer, used when reset cuts traffic
  function void abort();
    aw_queue.delete();
    w_queue.delete();
    b_queue.delete();
    ar_queue.delete();
    r_queue.delete();
    idle_outputs();
  endfunction

  function void idle_outputs();
    vif.awvalid = 1'b0;
    vif.wvalid  = 1'b0;
    vif.arvalid = 1'b0;
    vif.bready  = 1'b0;
    vif.rready  = 1'b0;
  endfunction

  // =========================================================================
  // Posedge: handshakes and response checks
  // =========================================================================

  function void sample ();
    aw_fire = vif.awvalid && vif.awready;
    w_fire  = vif.wvalid && vif.wready;
    b_fire  = vif.bvalid && vif.bready;
    ar_fire = vif.arvalid && vif.arready;
    r_fire  = vif.rvalid && vif.rready;

    if (w_fire) begin
      if (w_count == 0) begin
        w_first = cycle;
      end
      w_last = cycle;
      w_count++;
    end
    if (r_fire) begin
      if (r_count == 0) begin
        r_first = cycle;
      end
      r_last = cycle;
      r_count++;
    end
    if (b_fire) begin
      b_count++;
      check_b();
    end
    if (r_fire) begin
      check_r();
    end
  endfunction

  function void check_b();
    burst_item burst;
    if (b_queue.size() == 0) begin
      tb_error("write response with no write outstanding");
      return;
    end
    burst = b_queue.pop_front();
    b_resp_count[vif.bresp]++;
    if (burst.beats_sent != burst.len + 1) begin
      tb_error($sformatf("write response before all data: %s", burst.describe()));
    end
    if (vif.bid != AXI_ID_W'(burst.id)) begin
      tb_error($sformatf("BID %0d, expected %0d", vif.bid, burst.id));
    end
    if (int'(vif.bresp) != burst.resp) begin
      tb_error($sformatf("BRESP %0d, expected %0d for %s", vif.bresp, burst.resp, burst.describe()
               ));
    end
    if (burst.accesses_done != burst.accesses) begin
      tb_error($sformatf(
               "write response with %0d of %0d beats in memory: %s",
               burst.accesses_done,
               burst.accesses,
               burst.describe()
               ));
    end
  endfunction

  function void check_r();
    burst_item burst;
    beat_item  beat;
    bit        zero_data;
    if (r_queue.size() == 0) begin
      tb_error("read data with no read outstanding");
      return;
    end
    burst = r_queue[0];
    beat  = burst.beats[burst.beats_seen];
    if (vif.rid != AXI_ID_W'(burst.id)) begin
      tb_error($sformatf("RID %0d, expected %0d", vif.rid, burst.id));
    end
    if (int'(vif.rresp) != beat.resp) begin
      tb_error($sformatf(
               "RRESP %0d, expected %0d, beat %0d of %s",
               vif.rresp,
               beat.resp,
               beat.index,
               burst.describe()
               ));
    end
    if (vif.rlast != (burst.beats_seen == burst.len)) begin
      tb_error($sformatf("RLAST %0d on beat %0d of %s", vif.rlast, beat.index, burst.describe()));
    end
    if (beat.access && !beat.accessed) begin
      tb_error($sformatf(
               "read data before the memory read, beat %0d of %s", beat.index, burst.describe()));
    end

    beat.seen_data = vif.rdata;
    r_resp_count[vif.rresp]++;

    // failed beats return zero data on every byte lane
    zero_data = beat.resp != RESP_OKAY_CODE;
    for (int byte_index = 0; byte_index < BUS_BYTES; byte_index++) begin
      logic [7:0] seen;
      seen = vif.rdata[8*byte_index+:8];
      if (zero_data) begin
        if (seen != 8'h00) begin
          tb_error($sformatf(
                   "failed read beat carries data, beat %0d of %s", beat.index, burst.describe()));
          break;
        end
      end else if (beat.in_window(byte_index) && beat.expect_known[byte_index]) begin
        bytes_checked++;
        if (seen !== beat.expect_data[8*byte_index+:8]) begin
          tb_error($sformatf(
                   "RDATA byte %0d is %h, expected %h, beat %0d of %s",
                   byte_index,
                   seen,
                   beat.expect_data[8*byte_index+:8],
                   beat.index,
                   burst.describe()
                   ));
          break;
        end
      end
    end

    burst.beats_seen++;
    if (burst.beats_seen == burst.len + 1) begin
      void'(r_queue.pop_front());
    end
  endfunction

  // =========================================================================
  // Negedge: next values of the master outputs
  // =========================================================================

  function void drive();
    if (!enabled) begin
      return;
    end

    // write address
    if (aw_fire) begin
      void'(aw_queue.pop_front());
      vif.awvalid = 1'b0;
    end
    if (!vif.awvalid && (aw_queue.size() != 0) && ($urandom_range(99) >= aw_gap)) begin
      burst_item burst = aw_queue[0];
      vif.awvalid = 1'b1;
      vif.awid    = AXI_ID_W'(burst.id);
      vif.awaddr  = AXI_ADDR_W'(burst.addr);
      vif.awlen   = 8'(burst.len);
      vif.awsize  = 3'(burst.size);
      vif.awburst = 2'(burst.kind);
    end

    // write data
    if (w_fire) begin
      burst_item burst = w_queue[0];
      burst.beats_sent++;
      if (burst.beats_sent == burst.len + 1) begin
        void'(w_queue.pop_front());
      end
      vif.wvalid = 1'b0;
    end
    if (!vif.wvalid && (w_queue.size() != 0) && ($urandom_range(99) >= w_gap)) begin
      burst_item burst = w_queue[0];
      beat_item  beat = burst.beats[burst.beats_sent];
      vif.wvalid = 1'b1;
      vif.wdata  = beat.data;
      vif.wstrb  = beat.strb;
      vif.wlast  = burst.beats_sent == burst.len;
    end

    // read address
    if (ar_fire) begin
      void'(ar_queue.pop_front());
      vif.arvalid = 1'b0;
    end
    if (!vif.arvalid && (ar_queue.size() != 0) && ($urandom_range(99) >= ar_gap)) begin
      burst_item burst = ar_queue[0];
      vif.arvalid = 1'b1;
      vif.arid    = AXI_ID_W'(burst.id);
      vif.araddr  = AXI_ADDR_W'(burst.addr);
      vif.arlen   = 8'(burst.len);
      vif.arsize  = 3'(burst.size);
      vif.arburst = 2'(burst.kind);
    end

    // response readiness
    vif.bready = $urandom_range(99) < bready_pct;
    vif.rready = !rready_hold && ($urandom_range(99) < rready_pct);
  endfunction
endclass
