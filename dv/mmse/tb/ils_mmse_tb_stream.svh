// =============================================================================
// ils_mmse_tb_stream.svh : Stream packets, sources and sinks
// =============================================================================

// ---------------------------------------------------------------------------
// Packet
// ---------------------------------------------------------------------------

class ils_mmse_tb_packet;
  bit          [511:0] data        [$];
  bit                  last        [$];
  bit          [ 15:0] user;
  int                  set_index        = -1;
  string               label;

  // idle cycles before one beat of the packet
  int                  pause_beat       = -1;
  int unsigned         pause_cycles     = 0;

  function void add(bit [511:0] value, bit is_last);
    data.push_back(value);
    last.push_back(is_last);
  endfunction

  function int unsigned beats();
    return data.size();
  endfunction
endclass

// ---------------------------------------------------------------------------
// Source
// ---------------------------------------------------------------------------

// Sends queued packets in order. A gap of idle cycles may come before any
// beat. A reset drops the packet under way, and the test refills the queue.
class ils_mmse_tb_source;
  string                     name;
  virtual ils_mmse_stream_if vif;
  ils_mmse_tb_rng            rng;
  ils_mmse_tb_packet         queue         [$];
  int unsigned               gap_percent        = 0;
  int unsigned               gap_max            = 0;
  int unsigned               packet_gap_max     = 0;
  bit                        hold               = 1'b0;
  bit                        sending            = 1'b0;

  function new(string name, virtual ils_mmse_stream_if vif, ils_mmse_tb_rng rng);
    this.name = name;
    this.vif  = vif;
    this.rng  = rng;
  endfunction

  function void push(ils_mmse_tb_packet packet);
    queue.push_back(packet);
  endfunction

  function bit idle();
    return queue.size() == 0 && !sending;
  endfunction

  function void flush();
    queue.delete();
  endfunction

  function void drive_idle();
    vif.tvalid <= 1'b0;
    vif.tlast  <= 1'b0;
    vif.tdata  <= '0;
    vif.tuser  <= '0;
  endfunction

  function void set_gaps(int unsigned percent, int unsigned beat_max, int unsigned packet_max);
    gap_percent    = percent;
    gap_max        = beat_max;
    packet_gap_max = packet_max;
  endfunction

  task run();
    drive_idle();
    forever begin
      ils_mmse_tb_packet packet;
      if (hold || queue.size() == 0 || !vif.rst_n) begin
        @(posedge vif.clk);
        continue;
      end
      packet  = queue.pop_front();
      sending = 1'b1;
      if (packet_gap_max != 0) repeat (rng.below(packet_gap_max + 1)) @(posedge vif.clk);
      send(packet);
      sending = 1'b0;
    end
  endtask

  task send(ils_mmse_tb_packet packet);
    for (int unsigned beat = 0; beat < packet.beats(); beat++) begin
      if (int'(beat) == packet.pause_beat) begin
        vif.tvalid <= 1'b0;
        repeat (packet.pause_cycles) @(posedge vif.clk);
      end
      if (gap_percent != 0 && rng.chance(gap_percent)) begin
        vif.tvalid <= 1'b0;
        repeat (rng.range(1, gap_max)) @(posedge vif.clk);
      end
      vif.tvalid <= 1'b1;
      vif.tdata  <= packet.data[beat];
      vif.tlast  <= packet.last[beat];
      vif.tuser  <= packet.user;
      do @(posedge vif.clk); while (vif.rst_n && !vif.tready);
      if (!vif.rst_n) break;
    end
    drive_idle();
  endtask
endclass

// ---------------------------------------------------------------------------
// Sink
// ---------------------------------------------------------------------------

// Random backpressure: a stall of 1 to stall_max cycles starts with
// stall_percent in each ready cycle.
class ils_mmse_tb_sink;
  string                     name;
  virtual ils_mmse_stream_if vif;
  ils_mmse_tb_rng            rng;
  int unsigned               stall_percent = 0;
  int unsigned               stall_max     = 1;
  bit                        hold          = 1'b0;

  function new(string name, virtual ils_mmse_stream_if vif, ils_mmse_tb_rng rng);
    this.name = name;
    this.vif  = vif;
    this.rng  = rng;
  endfunction

  function void set_stalls(int unsigned percent, int unsigned length_max);
    stall_percent = percent;
    stall_max     = length_max == 0 ? 1 : length_max;
  endfunction

  task run();
    int unsigned stall;
    stall = 0;
    vif.tready <= 1'b0;
    forever begin
      if (stall == 0 && stall_percent != 0 && rng.chance(stall_percent))
        stall = rng.range(1, stall_max);
      vif.tready <= !hold && stall == 0;
      @(posedge vif.clk);
      if (stall != 0) stall--;
    end
  endtask
endclass
