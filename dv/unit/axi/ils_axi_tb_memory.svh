// =============================================================================
// ils_axi_tb_memory.svh : Sub-bank and program memory access monitor
// =============================================================================

class memory_monitor;
  virtual ils_axi_tb_if #(
    .LANES     (LANES),
    .DMEM_WORDS(DMEM_WORDS),
    .AXI_DATA_W(AXI_DATA_W)
  ) vif;
  ref_memory mem;

  // expected accesses in channel order
  beat_item write_access[$];
  beat_item read_access[$];

  function new(
    virtual ils_axi_tb_if #(
      .LANES     (LANES),
      .DMEM_WORDS(DMEM_WORDS),
      .AXI_DATA_W(AXI_DATA_W)
    ) vif,
    ref_memory mem);
    this.vif = vif;
    this.mem = mem;
  endfunction

  function void expect_burst(burst_item burst);
    foreach (burst.beats[n]) begin
      if (burst.beats[n].access) begin
        if (burst.is_write) begin
          write_access.push_back(burst.beats[n]);
        end else begin
          read_access.push_back(burst.beats[n]);
        end
      end
    end
  endfunction

  function void abort();
    write_access.delete();
    read_access.delete();
  endfunction

  function bit idle();
    return (write_access.size() == 0) && (read_access.size() == 0);
  endfunction

  function beat_item next_access(ref beat_item pending[$], input region_e region,
                                 input string what);
    beat_item beat;
    if (pending.size() == 0) begin
      tb_error($sformatf("unexpected %s", what));
      return null;
    end
    beat = pending.pop_front();
    if (beat.region != region) begin
      tb_error($sformatf(
               "%s, expected a beat of region %0d: %s", what, beat.region, beat.parent.describe()));
      return null;
    end
    beat.accessed = 1'b1;
    beat.parent.accesses_done++;
    return beat;
  endfunction

  // =========================================================================
  // Reads, sampled before the writes of the same cycle
  // =========================================================================

  function void sample_reads();
    beat_item beat;

    if (vif.rd_req_m != '0) begin
      beat = next_access(read_access, REGION_DMEM, "data memory read");
      if (beat != null) begin
        int word_index = int'(vif.rd_row_m) * SUB_BANKS + int'(vif.rd_sub_m);
        if (word_index != beat.word_index) begin
          tb_error($sformatf(
                   "read of word %0d, expected %0d: %s",
                   word_index,
                   beat.word_index,
                   beat.parent.describe()
                   ));
        end
        if (vif.rd_req_m != beat.lanes) begin
          tb_error(
            $sformatf(
            "read of lanes %b, expected %b: %s", vif.rd_req_m, beat.lanes, beat.parent.describe()));
        end
        for (int byte_index = beat.lower; byte_index <= beat.upper; byte_index++) begin
          longint unsigned addr = beat.bus_addr + byte_index;
          int              lane = lane_of(addr);
          int              offset = int'(addr % 8);
          beat.expect_data[8*byte_index+:8] = mem.word[lane][beat.word_index][8*offset+:8];
          beat.expect_known[byte_index]     = mem.word_known[lane][beat.word_index][offset/4];
        end
      end
    end

    if (vif.pmem_req && !vif.pmem_we) begin
      beat = next_access(read_access, REGION_PMEM, "program memory read");
      if (beat != null) begin
        if ((int'(vif.pmem_addr) != beat.bundle_base)
              || (vif.pmem_bundle_en != beat.bundle_en)) begin
          tb_error($sformatf(
                   "program memory read of %0d/%b, expected %0d/%b: %s",
                   vif.pmem_addr,
                   vif.pmem_bundle_en,
                   beat.bundle_base,
                   beat.bundle_en,
                   beat.parent.describe()
                   ));
        end
        for (int byte_index = beat.lower; byte_index <= beat.upper; byte_index++) begin
          int bundle = beat.bundle_base + byte_index / 16;
          beat.expect_data[8*byte_index+:8] = mem.bundle[bundle][8*(byte_index%16)+:8];
          beat.expect_known[byte_index]     = mem.bundle_known[bundle];
        end
      end
    end
  endfunction

  // =========================================================================
  // Writes
  // =========================================================================

  function void sample_writes();
    beat_item beat;

    if (vif.wr_mask_m != '0) begin
      beat = next_access(write_access, REGION_DMEM, "data memory write");
      if (beat != null) begin
        int word_index = int'(vif.wr_row_m) * SUB_BANKS + int'(vif.wr_sub_m);
        if (word_index != beat.word_index) begin
          tb_error($sformatf(
                   "write of word %0d, expected %0d: %s",
                   word_index,
                   beat.word_index,
                   beat.parent.describe()
                   ));
        end
        if (vif.wr_mask_m != beat.halves) begin
          tb_error($sformatf(
                   "write of halves %b, expected %b: %s",
                   vif.wr_mask_m,
                   beat.halves,
                   beat.parent.describe()
                   ));
        end
        for (int lane = 0; lane < LANES; lane++) begin
          for (int half = 0; half < 2; half++) begin
            if (beat.halves[lane][half]) begin
              longint unsigned addr = longint'(beat.word_index) * LANES * 8 + lane * 8 + half * 4;
              int offset = int'(addr - beat.bus_addr);
              logic [31:0] value = beat.data[8*offset+:32];
              if (vif.wr_data_m[lane][32*half+:32] !== value) begin
                tb_error($sformatf(
                         "lane %0d half %0d written %h, expected %h: %s",
                         lane,
                         half,
                         vif.wr_data_m[lane][32*half+:32],
                         value,
                         beat.parent.describe()
                         ));
              end
              mem.write_half(lane, beat.word_index, half, value);
            end
          end
        end
      end
    end

    // a beat whose strobes cover no whole bundle asks for no bundle
    if (vif.pmem_req && vif.pmem_we && (vif.pmem_bundle_en != '0)) begin
      beat = next_access(write_access, REGION_PMEM, "program memory write");
      if (beat != null) begin
        if ((int'(vif.pmem_addr) != beat.bundle_base)
              || (vif.pmem_bundle_en != beat.bundle_en)) begin
          tb_error($sformatf(
                   "program memory write of %0d/%b, expected %0d/%b: %s",
                   vif.pmem_addr,
                   vif.pmem_bundle_en,
                   beat.bundle_base,
                   beat.bundle_en,
                   beat.parent.describe()
                   ));
        end
        for (int bundle = 0; bundle < BUNDLES; bundle++) begin
          if (beat.bundle_en[bundle]) begin
            logic [127:0] value = beat.data[128*bundle+:128];
            if (vif.pmem_wdata[128*bundle+:128] !== value) begin
              tb_error($sformatf(
                       "bundle %0d written %h, expected %h",
                       beat.bundle_base + bundle,
                       vif.pmem_wdata[128*bundle+:128],
                       value
                       ));
            end
            mem.write_bundle(beat.bundle_base + bundle, value);
          end
        end
      end
    end
  endfunction
endclass
