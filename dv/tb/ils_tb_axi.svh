// =============================================================================
// ils_tb_axi.svh : AXI4 and AXI4-Lite host masters
// =============================================================================

typedef bit [TB_AXI_DATA_W-1:0] axi_data_t;
typedef bit [TB_AXI_BYTES-1:0] axi_strb_t;

// ---------------------------------------------------------------------------
// AXI4 transaction
// ---------------------------------------------------------------------------

class ils_axi_txn;
  bit               write;
  bit        [ 3:0] id;
  bit        [31:0] address;
  bit        [ 7:0] len;
  bit        [ 2:0] size;
  bit        [ 1:0] burst;
  axi_data_t        data         [$];
  axi_strb_t        strb         [$];
  bit        [ 1:0] rresp        [$];
  bit        [ 1:0] bresp             = 2'b00;

  bit               address_done      = 1'b0;
  bit               data_done         = 1'b0;
  bit               done              = 1'b0;
  bit               lost              = 1'b0;
  longint           queue_cycle       = 0;
  longint           address_cycle     = 0;
  longint           done_cycle        = 0;
  longint           wbeat_cycle  [$];

  function bit [31:0] beat_address(int unsigned beat);
    return axi_beat_address(address, len, size, burst, beat);
  endfunction

  function axi_strb_t beat_lanes(int unsigned beat);
    return axi_beat_lanes(address, len, size, burst, beat);
  endfunction

  // byte span covered by the burst, inclusive
  function void span(output bit [31:0] low, output bit [31:0] high);
    bit [31:0] bytes;
    bytes = 32'd1 << size;
    low   = address;
    high  = address;
    for (int unsigned beat = 0; beat <= len; beat++) begin
      bit [31:0] first;
      first = (beat_address(beat) / bytes) * bytes;
      if (beat_address(beat) < low) low = beat_address(beat);
      if (first + bytes - 1 > high) high = first + bytes - 1;
    end
  endfunction

  function string describe();
    return $sformatf(
      "%s id %0d addr 0x%08x len %0d size %0d burst %0d",
      write ? "write" : "read",
      id,
      address,
      len,
      size,
      burst
    );
  endfunction
endclass

// ---------------------------------------------------------------------------
// AXI4 master
// ---------------------------------------------------------------------------

// One clocked loop serves all five channels. Handshakes are taken from the
// values sampled at the edge, and new values are driven with nonblocking
// assignments after it.
class ils_axi_master;
  virtual ils_axi_if #(.DATA_W(TB_AXI_DATA_W)) vif;
  ils_tb_rng                                   rng;

  // delays and backpressure
  int unsigned                                 address_delay_max      = 3;
  int unsigned                                 beat_gap_max           = 2;
  int unsigned                                 bready_percent         = 70;
  int unsigned                                 rready_percent         = 70;
  bit                                          rready_hold_low        = 1'b0;
  bit                                          data_after_address     = 1'b0;

  // channel state
  ils_axi_txn                                  aw_queue          [$];
  ils_axi_txn                                  w_queue           [$];
  ils_axi_txn                                  b_queue           [$];
  ils_axi_txn                                  ar_queue          [$];
  ils_axi_txn                                  r_queue           [$];
  ils_axi_txn                                  aw_current;
  ils_axi_txn                                  ar_current;
  bit                                          w_presented;
  int unsigned                                 w_beat;
  int unsigned                                 r_beat;
  int unsigned                                 aw_wait;
  int unsigned                                 ar_wait;
  int unsigned                                 w_wait;
  longint                                      cycle;
  int unsigned                                 outstanding;
  longint                                      read_beats;
  longint                                      write_beats;

  function new(virtual ils_axi_if #(.DATA_W(TB_AXI_DATA_W)) vif, ils_tb_rng rng);
    this.vif    = vif;
    this.rng    = rng;
    cycle       = 0;
    outstanding = 0;
    read_beats  = 0;
    write_beats = 0;
    w_beat      = 0;
    r_beat      = 0;
    aw_wait     = 0;
    ar_wait     = 0;
    w_wait      = 0;
    w_presented = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Request interface
  // ---------------------------------------------------------------------------

  function ils_axi_txn post(ils_axi_txn txn);
    txn.queue_cycle = cycle;
    if (txn.write) begin
      aw_queue.push_back(txn);
      w_queue.push_back(txn);
    end else begin
      ar_queue.push_back(txn);
    end
    outstanding++;
    return txn;
  endfunction

  task wait_done(ils_axi_txn txn);
    while (!txn.done) @(posedge vif.clk);
  endtask

  task wait_idle();
    while (outstanding != 0) @(posedge vif.clk);
  endtask

  function ils_axi_txn make(bit write, bit [31:0] address, int unsigned beats, int unsigned size,
                            bit [1:0] burst, int unsigned id = 0);
    ils_axi_txn txn;
    txn         = new();
    txn.write   = write;
    txn.id      = 4'(id);
    txn.address = address;
    txn.len     = 8'(beats - 1);
    txn.size    = 3'(size);
    txn.burst   = burst;
    return txn;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  // Transactions outstanding at reset are dropped and marked lost.
  function void flush();
    foreach (aw_queue[i]) drop(aw_queue[i]);
    foreach (w_queue[i]) drop(w_queue[i]);
    foreach (b_queue[i]) drop(b_queue[i]);
    foreach (ar_queue[i]) drop(ar_queue[i]);
    foreach (r_queue[i]) drop(r_queue[i]);
    if (aw_current != null) drop(aw_current);
    if (ar_current != null) drop(ar_current);
    aw_queue.delete();
    w_queue.delete();
    b_queue.delete();
    ar_queue.delete();
    r_queue.delete();
    aw_current  = null;
    ar_current  = null;
    w_presented = 1'b0;
    w_beat      = 0;
    r_beat      = 0;
    aw_wait     = 0;
    ar_wait     = 0;
    w_wait      = 0;
    outstanding = 0;
  endfunction

  function void drop(ils_axi_txn txn);
    if (!txn.done) begin
      txn.lost = 1'b1;
      txn.done = 1'b1;
    end
  endfunction

  function void drive_idle();
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.bready  <= 1'b0;
    vif.rready  <= 1'b0;
    vif.awid    <= '0;
    vif.awaddr  <= '0;
    vif.awlen   <= '0;
    vif.awsize  <= '0;
    vif.awburst <= '0;
    vif.wdata   <= '0;
    vif.wstrb   <= '0;
    vif.wlast   <= 1'b0;
    vif.arid    <= '0;
    vif.araddr  <= '0;
    vif.arlen   <= '0;
    vif.arsize  <= '0;
    vif.arburst <= '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Channel loop
  // ---------------------------------------------------------------------------

  task run();
    drive_idle();
    forever begin
      @(posedge vif.clk);
      cycle++;
      if (!vif.rst_n) begin
        flush();
        drive_idle();
      end else begin
        step();
      end
    end
  endtask

  function void step();
    bit aw_fire;
    bit w_fire;
    bit b_fire;
    bit ar_fire;
    bit r_fire;
    aw_fire = vif.awvalid && vif.awready;
    w_fire  = vif.wvalid && vif.wready;
    b_fire  = vif.bvalid && vif.bready;
    ar_fire = vif.arvalid && vif.arready;
    r_fire  = vif.rvalid && vif.rready;
    if (r_fire) read_beats++;
    if (w_fire) write_beats++;

    // write address
    if (aw_fire) begin
      aw_current.address_done  = 1'b1;
      aw_current.address_cycle = cycle;
      b_queue.push_back(aw_current);
      aw_current = null;
      aw_wait    = rng.below(address_delay_max + 1);
    end
    if (aw_current == null) begin
      if (aw_wait != 0) aw_wait--;
      else if (aw_queue.size() != 0) aw_current = aw_queue.pop_front();
    end
    vif.awvalid <= aw_current != null;
    if (aw_current != null) begin
      vif.awid    <= aw_current.id;
      vif.awaddr  <= aw_current.address;
      vif.awlen   <= aw_current.len;
      vif.awsize  <= aw_current.size;
      vif.awburst <= aw_current.burst;
    end

    // write data
    if (w_fire) begin
      ils_axi_txn txn;
      txn = w_queue[0];
      txn.wbeat_cycle.push_back(cycle);
      w_beat++;
      if (w_beat == int'(txn.len) + 1) begin
        txn.data_done = 1'b1;
        void'(w_queue.pop_front());
        w_beat = 0;
      end
      w_presented = 1'b0;
      w_wait      = rng.below(beat_gap_max + 1);
    end
    if (!w_presented) begin
      if (w_wait != 0) w_wait--;
      else if (w_queue.size() != 0 && (!data_after_address || w_queue[0].address_done))
        w_presented = 1'b1;
    end
    vif.wvalid <= w_presented;
    if (w_presented) begin
      vif.wdata <= w_queue[0].data[w_beat];
      vif.wstrb <= w_queue[0].strb[w_beat];
      vif.wlast <= w_beat == int'(w_queue[0].len);
    end

    // write response
    if (b_fire) begin
      if (b_queue.size() == 0) begin
        ils_tb_log::error($sformatf("AXI4 B response id %0d with no write outstanding", vif.bid));
      end else begin
        ils_axi_txn txn;
        txn = b_queue.pop_front();
        if (vif.bid != txn.id)
          ils_tb_log::error($sformatf(
                            "AXI4 B id %0d, expected %0d for %s", vif.bid, txn.id, txn.describe()));
        if (!txn.data_done)
          ils_tb_log::error($sformatf("AXI4 B before the last W beat of %s", txn.describe()));
        txn.bresp      = vif.bresp;
        txn.done       = 1'b1;
        txn.done_cycle = cycle;
        outstanding--;
      end
    end
    vif.bready <= rng.chance(bready_percent);

    // read address
    if (ar_fire) begin
      ar_current.address_done  = 1'b1;
      ar_current.address_cycle = cycle;
      r_queue.push_back(ar_current);
      ar_current = null;
      ar_wait    = rng.below(address_delay_max + 1);
    end
    if (ar_current == null) begin
      if (ar_wait != 0) ar_wait--;
      else if (ar_queue.size() != 0) ar_current = ar_queue.pop_front();
    end
    vif.arvalid <= ar_current != null;
    if (ar_current != null) begin
      vif.arid    <= ar_current.id;
      vif.araddr  <= ar_current.address;
      vif.arlen   <= ar_current.len;
      vif.arsize  <= ar_current.size;
      vif.arburst <= ar_current.burst;
    end

    // read data
    if (r_fire) begin
      if (r_queue.size() == 0) begin
        ils_tb_log::error($sformatf("AXI4 R beat id %0d with no read outstanding", vif.rid));
      end else begin
        ils_axi_txn txn;
        txn = r_queue[0];
        if (vif.rid != txn.id)
          ils_tb_log::error($sformatf(
                            "AXI4 R id %0d, expected %0d for %s", vif.rid, txn.id, txn.describe()));
        if (vif.rlast != (r_beat == int'(txn.len)))
          ils_tb_log::error($sformatf(
                            "AXI4 RLAST %0d on beat %0d of %s", vif.rlast, r_beat, txn.describe()));
        txn.data.push_back(vif.rdata);
        txn.rresp.push_back(vif.rresp);
        r_beat++;
        if (r_beat == int'(txn.len) + 1) begin
          void'(r_queue.pop_front());
          r_beat         = 0;
          txn.done       = 1'b1;
          txn.done_cycle = cycle;
          outstanding--;
        end
      end
    end
    vif.rready <= !rready_hold_low && rng.chance(rready_percent);
  endfunction

  // ---------------------------------------------------------------------------
  // Word access
  // ---------------------------------------------------------------------------

  // Full-width INCR bursts over 32-bit words, split at 4 KiB and 256 beats.
  task write_words(bit [31:0] address, bit [31:0] words[$], output bit [1:0] worst);
    ils_axi_txn         posted [$];
    int unsigned        index;
    bit          [31:0] cursor;
    index  = 0;
    cursor = address;
    worst  = AXI_RESP_OKAY;
    while (index < words.size()) begin
      ils_axi_txn         txn;
      bit          [31:0] beat_base;
      int unsigned        beats;
      beat_base = (cursor / TB_AXI_BYTES) * TB_AXI_BYTES;
      beats     = 0;
      txn       = make(1'b1, beat_base, 1, $clog2(TB_AXI_BYTES), AXI_BURST_INCR, rng.below(16));
      while (index < words.size() && beats < 256) begin
        axi_data_t        data;
        axi_strb_t        strb;
        bit        [31:0] here;
        here = beat_base + beats * TB_AXI_BYTES;
        data = '0;
        strb = '0;
        for (int unsigned unit = 0; unit < TB_AXI_BYTES / 4; unit++) begin
          if (here + unit * 4 == cursor && index < words.size()) begin
            data[unit*32+:32] = words[index];
            strb[unit*4+:4]   = 4'hF;
            cursor += 4;
            index++;
          end
        end
        txn.data.push_back(data);
        txn.strb.push_back(strb);
        beats++;
        if ((cursor % 4096) == 0) break;
      end
      txn.len = 8'(beats - 1);
      posted.push_back(post(txn));
    end
    foreach (posted[i]) begin
      wait_done(posted[i]);
      if (posted[i].lost) worst = 2'bxx;
      else if (posted[i].bresp > worst || posted[i].bresp == AXI_RESP_DECERR)
        worst = posted[i].bresp;
    end
  endtask

  task read_words(bit [31:0] address, int unsigned count, output bit [31:0] words[$],
                  output bit [1:0] worst);
    ils_axi_txn        posted [$];
    bit         [31:0] cursor;
    bit         [31:0] last;
    worst  = AXI_RESP_OKAY;
    cursor = (address / TB_AXI_BYTES) * TB_AXI_BYTES;
    last   = address + count * 4;
    while (cursor < last) begin
      int unsigned beats;
      beats = 0;
      while (cursor + beats * TB_AXI_BYTES < last && beats < 256) begin
        beats++;
        if (((cursor + beats * TB_AXI_BYTES) % 4096) == 0) break;
      end
      posted.push_back(
        post(make(1'b0, cursor, beats, $clog2(TB_AXI_BYTES), AXI_BURST_INCR, rng.below(16))));
      cursor += beats * TB_AXI_BYTES;
    end
    words.delete();
    foreach (posted[i]) begin
      wait_done(posted[i]);
      if (posted[i].lost) begin
        worst = 2'bxx;
        continue;
      end
      foreach (posted[i].data[beat]) begin
        if (posted[i].rresp[beat] > worst) worst = posted[i].rresp[beat];
        for (int unsigned unit = 0; unit < TB_AXI_BYTES / 4; unit++) begin
          bit [31:0] here;
          here = posted[i].address + beat * TB_AXI_BYTES + unit * 4;
          if (here >= address && here < last) words.push_back(posted[i].data[beat][unit*32+:32]);
        end
      end
    end
  endtask
endclass

// ---------------------------------------------------------------------------
// AXI4-Lite master
// ---------------------------------------------------------------------------

class ils_axil_master;
  virtual ils_axil_if vif;
  ils_tb_rng          rng;
  int unsigned        delay_max = 3;
  int unsigned        timeout   = 200;

  function new(virtual ils_axil_if vif, ils_tb_rng rng);
    this.vif = vif;
    this.rng = rng;
  endfunction

  function void drive_idle();
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.bready  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.rready  <= 1'b0;
    vif.awaddr  <= '0;
    vif.wdata   <= '0;
    vif.wstrb   <= '0;
    vif.araddr  <= '0;
  endfunction

  // Address and data go out with independent delays. A response of 2'bxx
  // means the access was cut short by reset or timed out.
  task write(bit [11:0] address, bit [31:0] data, output bit [1:0] resp,
             input bit [3:0] strb = 4'hF);
    int unsigned aw_wait;
    int unsigned w_wait;
    int unsigned b_wait;
    int unsigned waited;
    bit          aw_open;
    bit          w_open;
    bit          b_open;
    aw_wait = rng.below(delay_max + 1);
    w_wait  = rng.below(delay_max + 1);
    b_wait  = rng.below(delay_max + 1);
    aw_open = 1'b1;
    w_open  = 1'b1;
    b_open  = 1'b1;
    waited  = 0;
    resp    = 2'bxx;
    while (b_open) begin
      vif.awvalid <= aw_open && aw_wait == 0;
      vif.awaddr  <= address;
      vif.wvalid  <= w_open && w_wait == 0;
      vif.wdata   <= data;
      vif.wstrb   <= strb;
      vif.bready  <= b_wait == 0;
      @(posedge vif.clk);
      if (!vif.rst_n || waited++ > timeout) begin
        if (vif.rst_n) ils_tb_log::error($sformatf("AXI4-Lite write to 0x%03x timed out", address));
        break;
      end
      if (vif.awvalid && vif.awready) aw_open = 1'b0;
      if (vif.wvalid && vif.wready) w_open = 1'b0;
      if (vif.bvalid && vif.bready) begin
        if (aw_open || w_open) ils_tb_log::error("AXI4-Lite B before address and data");
        resp   = vif.bresp;
        b_open = 1'b0;
      end
      if (aw_wait != 0) aw_wait--;
      if (w_wait != 0) w_wait--;
      if (b_wait != 0) b_wait--;
    end
    drive_idle();
  endtask

  task read(bit [11:0] address, output bit [31:0] data, output bit [1:0] resp);
    int unsigned ar_wait;
    int unsigned r_wait;
    int unsigned waited;
    bit          ar_open;
    bit          r_open;
    ar_wait = rng.below(delay_max + 1);
    r_wait  = rng.below(delay_max + 1);
    ar_open = 1'b1;
    r_open  = 1'b1;
    waited  = 0;
    resp    = 2'bxx;
    data    = '0;
    while (r_open) begin
      vif.arvalid <= ar_open && ar_wait == 0;
      vif.araddr  <= address;
      vif.rready  <= r_wait == 0;
      @(posedge vif.clk);
      if (!vif.rst_n || waited++ > timeout) begin
        if (vif.rst_n) ils_tb_log::error($sformatf("AXI4-Lite read of 0x%03x timed out", address));
        break;
      end
      if (vif.arvalid && vif.arready) ar_open = 1'b0;
      if (vif.rvalid && vif.rready) begin
        if (ar_open) ils_tb_log::error("AXI4-Lite R before the address");
        resp   = vif.rresp;
        data   = vif.rdata;
        r_open = 1'b0;
      end
      if (ar_wait != 0) ar_wait--;
      if (r_wait != 0) r_wait--;
    end
    drive_idle();
  endtask
endclass
