// =============================================================================
// ils_tb_traffic.svh : Random AXI4 traffic checked against the host image
// =============================================================================

class ils_tb_traffic_item;
  ils_axi_txn        txn;
  bit         [31:0] low;
  bit         [31:0] high;
  bit         [ 1:0] expect_resp  = AXI_RESP_OKAY;
  bit                unmapped     = 1'b0;
  longint            posted_cycle = 0;
endclass

// burst shape chosen by a test, placed and filled when it is posted
typedef struct {
  bit          write;
  int unsigned size;
  int unsigned beats;
  bit [31:0]   address;
} ils_tb_burst_t;

// Reads and writes stay inside one byte range of data memory that the
// program leaves alone. A read never overlaps an outstanding write and the
// reverse, because their order is free on the port.
class ils_tb_traffic;
  ils_tb_env                 env;
  ils_tb_rng                 rng;
  bit                 [31:0] region_low;
  bit                 [31:0] region_high;
  bit                        stop                 = 1'b0;
  bit                        running              = 1'b0;
  int unsigned               max_outstanding      = 6;
  int unsigned               post_percent         = 50;
  int unsigned               partial_percent      = 4;
  int unsigned               unmapped_percent     = 3;
  int unsigned               max_beats            = 16;
  int unsigned               long_percent         = 10;
  int unsigned               reads                = 0;
  int unsigned               writes               = 0;
  int unsigned               beats                = 0;
  ils_tb_traffic_item        active          [$];
  ils_tb_burst_t             queued          [$];
  ils_tb_traffic_item        queued_items    [$];

  function new(ils_tb_env env, bit [63:0] seed, bit [31:0] region_low, bit [31:0] region_high);
    this.env         = env;
    this.rng         = new(seed);
    this.region_low  = region_low;
    this.region_high = region_high;
  endfunction

  function bit [7:0] image_byte(bit [31:0] address);
    bit [31:0] word;
    word = env.dmem_image[dmem_lane_of(address)][dmem_addr32_of(address)];
    return word[8*address[1:0]+:8];
  endfunction

  function bit overlaps(bit write, bit [31:0] low, bit [31:0] high);
    foreach (active[i])
    if (active[i].txn.write != write && !active[i].unmapped &&
          low <= active[i].high && active[i].low <= high)
      return 1'b1;
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Placement
  // ---------------------------------------------------------------------------

  // longest narrow INCR burst of one size that fits the region and a page
  function int unsigned long_beats(int unsigned size);
    int unsigned limit;
    limit = 256;
    if ((4096 >> size) < limit) limit = 4096 >> size;
    if (((region_high - region_low) >> size) < limit) limit = (region_high - region_low) >> size;
    return limit;
  endfunction

  // Random INCR start inside the region. A burst that would cross a 4 KiB
  // page is moved down to end on the page boundary instead.
  function bit place_incr(int unsigned bytes, bit [31:0] total, output bit [31:0] address);
    address = region_low + rng.below(region_high - region_low - total + 1);
    address = (address / bytes) * bytes;
    if ((address / 4096) != ((address + total - 1) / 4096))
      address = ((address + total - 1) / 4096) * 4096 - total;
    return address >= region_low && address + total <= region_high;
  endfunction

  function void queue_burst(bit write, int unsigned size, int unsigned beats);
    ils_tb_burst_t request;
    bit            placed;
    request.write = write;
    request.size  = size;
    request.beats = beats;
    placed        = 1'b0;
    for (int unsigned attempt = 0; attempt < 100 && !placed; attempt++) begin
      placed = place_incr(1 << size, beats << size, request.address);
    end
    if (!placed) begin
      ils_tb_log::error($sformatf("no place for %0d beats of size %0d", beats, size));
      return;
    end
    if (!write && rng.chance(30)) request.address += rng.below(1 << size);
    queued.push_back(request);
  endfunction

  // ---------------------------------------------------------------------------
  // Generation
  // ---------------------------------------------------------------------------

  function ils_tb_traffic_item generate_item();
    bit                 write;
    bit          [ 1:0] burst;
    int unsigned        size;
    int unsigned        bytes;
    int unsigned        count;
    int unsigned        pick;
    bit          [31:0] address;
    bit          [31:0] total;
    bit                 unmapped;

    write = rng.chance(50);
    size  = write ? rng.range(2, $clog2(TB_AXI_BYTES)) : rng.range(0, $clog2(TB_AXI_BYTES));
    bytes = 1 << size;
    pick  = rng.below(100);
    burst = pick < 60 ? AXI_BURST_INCR : pick < 85 ? AXI_BURST_WRAP : AXI_BURST_FIXED;
    case (burst)
      AXI_BURST_WRAP:  count = 2 << rng.below(4);
      AXI_BURST_FIXED: count = rng.range(1, 4);
      default: begin
        count = rng.range(1, max_beats);
        if (bytes < TB_AXI_BYTES && long_beats(size) > max_beats && rng.chance(long_percent))
          count = rng.range(max_beats + 1, long_beats(size));
      end
    endcase

    // whole burst inside the region and inside one 4 KiB page
    total = bytes * count;
    if (total > region_high - region_low) return null;
    if (burst == AXI_BURST_WRAP) begin
      address = region_low + rng.below((region_high - region_low) / total) * total;
      address = (address / total) * total + rng.below(count) * bytes;
      if ((address / total) * total < region_low) return null;
    end else if (burst == AXI_BURST_INCR) begin
      if (!place_incr(bytes, total, address)) return null;
      if (!write && rng.chance(20)) address += rng.below(bytes);
    end else begin
      address = region_low + rng.below(region_high - region_low - total + 1);
      address = (address / bytes) * bytes;
    end

    unmapped = rng.chance(unmapped_percent);
    if (unmapped) address = 32'h0004_0000 + (address & 32'hFFF);
    return build_item(write, address, count, size, burst, unmapped);
  endfunction

  function ils_tb_traffic_item build_item(bit write, bit [31:0] address, int unsigned count,
                                          int unsigned size, bit [1:0] burst, bit unmapped);
    ils_tb_traffic_item item;
    ils_axi_txn         txn;
    item          = new();
    item.unmapped = unmapped;
    txn           = env.axi.make(write, address, count, size, burst, rng.below(16));
    txn.span(item.low, item.high);
    if (!unmapped && (item.low < region_low || item.high >= region_high)) return null;
    if (overlaps(write, item.low, item.high)) return null;
    item.txn         = txn;
    item.expect_resp = unmapped ? AXI_RESP_DECERR : AXI_RESP_OKAY;
    if (write) fill_write(item);
    return item;
  endfunction

  // whole 32-bit units, with one partial unit now and then
  function void fill_write(ils_tb_traffic_item item);
    bit partial;
    partial = rng.chance(partial_percent);
    for (int unsigned beat = 0; beat <= item.txn.len; beat++) begin
      axi_data_t        data;
      axi_strb_t        strb;
      axi_strb_t        lanes;
      bit        [31:0] base;
      lanes = item.txn.beat_lanes(beat);
      base  = (item.txn.beat_address(beat) / TB_AXI_BYTES) * TB_AXI_BYTES;
      strb  = '0;
      for (int unsigned word = 0; word < TB_AXI_DATA_W / 64; word++)
      data[word*64+:64] = rng.next64();
      for (int unsigned unit = 0; unit < TB_AXI_BYTES / 4; unit++) begin
        if (lanes[unit*4+:4] != 4'hF || !rng.chance(85)) continue;
        if (partial && rng.chance(30)) begin
          strb[unit*4+:4] = 4'(rng.range(1, 14));
          partial         = 1'b0;
          if (!item.unmapped) item.expect_resp = AXI_RESP_SLVERR;
          continue;
        end
        strb[unit*4+:4] = 4'hF;
        if (!item.unmapped) begin
          bit [31:0] address;
          address                                                        = base + unit * 4;
          env.dmem_image[dmem_lane_of(address)][dmem_addr32_of(address)] = data[unit*32+:32];
        end
      end
      item.txn.data.push_back(data);
      item.txn.strb.push_back(strb);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Checking
  // ---------------------------------------------------------------------------

  function void retire(ils_tb_traffic_item item);
    ils_axi_txn txn;
    txn = item.txn;
    if (txn.lost) return;
    beats += txn.len + 1;
    if (txn.write) begin
      writes++;
      if (txn.bresp != item.expect_resp)
        ils_tb_log::error(
          $sformatf("%s answered %b, expected %b", txn.describe(), txn.bresp, item.expect_resp));
      return;
    end
    reads++;
    foreach (txn.data[beat]) begin
      axi_strb_t        lanes;
      bit        [31:0] base;
      lanes = txn.beat_lanes(beat);
      base  = (txn.beat_address(beat) / TB_AXI_BYTES) * TB_AXI_BYTES;
      if (txn.rresp[beat] != item.expect_resp)
        ils_tb_log::error($sformatf(
                          "%s beat %0d answered %b, expected %b",
                          txn.describe(),
                          beat,
                          txn.rresp[beat],
                          item.expect_resp
                          ));
      for (int unsigned lane = 0; lane < TB_AXI_BYTES; lane++) begin
        bit [7:0] expected;
        if (!lanes[lane]) continue;
        expected = item.unmapped ? 8'h00 : image_byte(base + lane);
        if (txn.data[beat][lane*8+:8] != expected) begin
          ils_tb_log::error($sformatf(
                            "%s beat %0d byte 0x%05x reads 0x%02x, expected 0x%02x",
                            txn.describe(),
                            beat,
                            base + lane,
                            txn.data[beat][lane*8+:8],
                            expected
                            ));
          break;
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Loop
  // ---------------------------------------------------------------------------

  task run();
    running = 1'b1;
    stop    = 1'b0;
    while (!stop || active.size() != 0) begin
      for (int i = active.size() - 1; i >= 0; i--) begin
        if (active[i].txn.done) begin
          retire(active[i]);
          active.delete(i);
        end
      end
      if (!stop && active.size() < max_outstanding) begin
        ils_tb_traffic_item item;
        item = null;
        if (queued.size() != 0) begin
          item = build_item(
            queued[0].write,
            queued[0].address,
            queued[0].beats,
            queued[0].size,
            AXI_BURST_INCR,
            1'b0
          );
          if (item != null) begin
            void'(queued.pop_front());
            queued_items.push_back(item);
          end
        end else if (rng.chance(post_percent)) begin
          item = generate_item();
        end
        if (item != null) begin
          item.posted_cycle = ils_monitor_hub::cycle;
          void'(env.axi.post(item.txn));
          active.push_back(item);
        end
      end
      @(posedge env.axi_vif.clk);
    end
    running = 1'b0;
  endtask

  // queued bursts go out before the loop stops
  task finish();
    while (running && queued.size() != 0) @(posedge env.axi_vif.clk);
    stop = 1'b1;
    while (running) @(posedge env.axi_vif.clk);
  endtask
endclass
