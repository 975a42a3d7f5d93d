// =============================================================================
// ils_axi_tb_model.svh : Reference memory and expected AXI4 beats
// =============================================================================

typedef logic [AXI_DATA_W-1:0] bus_t;
typedef logic [BUS_BYTES-1:0] strb_t;
typedef logic [BUNDLES-1:0] bundle_en_t;

typedef enum int {
  REGION_NONE,
  REGION_DMEM,
  REGION_PMEM
} region_e;

typedef enum int {
  KIND_FIXED = 0,
  KIND_INCR  = 1,
  KIND_WRAP  = 2
} kind_e;

localparam int RESP_OKAY_CODE = 0;
localparam int RESP_SLVERR_CODE = 2;
localparam int RESP_DECERR_CODE = 3;

// ===========================================================================
// Error log
// ===========================================================================

int unsigned error_count;
longint unsigned cycle;

function automatic void tb_error(string message);
  error_count++;
  if (error_count <= 40) begin
    $display("ERROR cycle %0d: %s", cycle, message);
  end
endfunction

// ===========================================================================
// Address map
// ===========================================================================

function automatic region_e region_of(longint unsigned addr);
  if (addr < DMEM_BYTES) begin
    return REGION_DMEM;
  end
  if ((addr >= PMEM_BASE_ADDR) && (addr < PMEM_END_ADDR)) begin
    return REGION_PMEM;
  end
  return REGION_NONE;
endfunction

function automatic int lane_of(longint unsigned addr);
  return int'((addr / 8) % LANES);
endfunction

function automatic int word_of(longint unsigned addr);
  return int'(addr / (8 * LANES));
endfunction

function automatic int bundle_of(longint unsigned addr);
  return int'((addr - PMEM_BASE_ADDR) / 16);
endfunction

// ===========================================================================
// Reference memory
// ===========================================================================

class ref_memory;
  logic [ 63:0] word        [       LANES] [DMEM_WORDS];
  bit   [  1:0] word_known  [       LANES] [DMEM_WORDS];
  logic [127:0] bundle      [PMEM_BUNDLES];
  bit           bundle_known[PMEM_BUNDLES];

  // reset leaves both memories undefined
  function void forget();
    foreach (word_known[lane, index]) begin
      word_known[lane][index] = '0;
    end
    foreach (bundle_known[index]) begin
      bundle_known[index] = 1'b0;
    end
  endfunction

  function void write_half(int lane, int index, int half, logic [31:0] value);
    word[lane][index][half*32+:32] = value;
    word_known[lane][index][half]  = 1'b1;
  endfunction

  function void write_bundle(int index, logic [127:0] value);
    bundle[index]       = value;
    bundle_known[index] = 1'b1;
  endfunction
endclass

// ===========================================================================
// Beats and bursts
// ===========================================================================

typedef class burst_item;

class beat_item;
  burst_item                        parent;
  int                               index;
  longint unsigned                  addr;
  longint unsigned                  bus_addr;
  int                               lower;
  int                               upper;
  region_e                          region;
  int                               resp;
  bus_t                             data;
  strb_t                            strb;

  // expected memory access
  bit                               access;
  bit                               accessed;
  int                               word_index;
  bit              [LANES-1:0][1:0] halves;
  bit              [LANES-1:0]      lanes;
  int                               bundle_base;
  bundle_en_t                       bundle_en;

  // read data captured at the access, and as returned
  bus_t                             expect_data;
  strb_t                            expect_known;
  bus_t                             seen_data;

  function bit in_window(int byte_lane);
    return (byte_lane >= lower) && (byte_lane <= upper);
  endfunction
endclass

class burst_item;
  bit              is_write;
  int              id;
  longint unsigned addr;
  int              len;
  int              size;
  kind_e           kind;
  beat_item        beats         [$];
  int              resp;
  int              accesses;
  int              accesses_done;
  int              beats_sent;
  int              beats_seen;

  function string describe();
    return $sformatf(
      "%s id %0d addr %h len %0d size %0d kind %0d",
      is_write ? "write" : "read",
      id,
      addr,
      len,
      size,
      kind
    );
  endfunction
endclass

// Beat addresses and byte lanes follow the AXI4 burst equations
function automatic void plan_beats(burst_item burst);
  longint unsigned number_bytes;
  longint unsigned total;
  longint unsigned aligned;
  longint unsigned wrap_boundary;
  longint unsigned beat_addr;

  number_bytes  = longint'(1) << burst.size;
  total         = number_bytes * (burst.len + 1);
  aligned       = (burst.addr / number_bytes) * number_bytes;
  wrap_boundary = (burst.addr / total) * total;

  for (int n = 1; n <= burst.len + 1; n++) begin
    beat_item beat = new();
    beat.parent = burst;
    beat.index  = n - 1;
    if ((n == 1) || (burst.kind == KIND_FIXED)) begin
      beat_addr  = burst.addr;
      beat.lower = int'(burst.addr % BUS_BYTES);
      beat.upper = int'(aligned + number_bytes - 1 - (burst.addr / BUS_BYTES) * BUS_BYTES);
    end else begin
      beat_addr = aligned + (n - 1) * number_bytes;
      if ((burst.kind == KIND_WRAP) && (beat_addr >= wrap_boundary + total)) begin
        beat_addr -= total;
      end
      beat.lower = int'(beat_addr % BUS_BYTES);
      beat.upper = beat.lower + int'(number_bytes) - 1;
    end
    beat.addr     = beat_addr;
    beat.bus_addr = (beat_addr / BUS_BYTES) * BUS_BYTES;
    beat.region   = region_of(beat_addr);
    burst.beats.push_back(beat);
  end
endfunction

// Write beat effects: whole 32-bit words of data memory and whole bundles
// of program memory are written, part of one makes the burst SLVERR.
function automatic void plan_write(burst_item burst, bit pmem_en);
  burst.resp = RESP_OKAY_CODE;
  foreach (burst.beats[n]) begin
    beat_item beat = burst.beats[n];
    bit       partial = 1'b0;
    beat.halves    = '0;
    beat.bundle_en = '0;
    case (beat.region)
      REGION_DMEM: begin
        for (int unit = 0; unit < BUS_BYTES / 4; unit++) begin
          int set = 0;
          for (int byte_index = 4 * unit; byte_index < 4 * unit + 4; byte_index++) begin
            if (beat.strb[byte_index] && beat.in_window(byte_index)) begin
              set++;
            end
          end
          if (set == 4) begin
            longint unsigned unit_addr = beat.bus_addr + 4 * unit;
            beat.halves[lane_of(unit_addr)][(unit_addr/4)%2] = 1'b1;
          end else if (set != 0) begin
            partial = 1'b1;
          end
        end
        beat.word_index = word_of(beat.bus_addr);
        beat.access     = beat.halves != '0;
      end
      REGION_PMEM: begin
        for (int bundle = 0; bundle < BUNDLES; bundle++) begin
          int set = 0;
          for (int byte_index = 16 * bundle; byte_index < 16 * bundle + 16; byte_index++) begin
            if (beat.strb[byte_index] && beat.in_window(byte_index)) begin
              set++;
            end
          end
          if (set == 16) begin
            beat.bundle_en[bundle] = 1'b1;
          end else if (set != 0) begin
            partial = 1'b1;
          end
        end
        beat.bundle_base = bundle_of(beat.bus_addr);
        beat.access      = pmem_en && (beat.bundle_en != '0);
        if (!pmem_en) begin
          partial = 1'b1;
        end
      end
      default: begin
        beat.access = 1'b0;
        burst.resp  = RESP_DECERR_CODE;
      end
    endcase
    if (partial && (burst.resp == RESP_OKAY_CODE)) begin
      burst.resp = RESP_SLVERR_CODE;
    end
    if (beat.access) begin
      burst.accesses++;
    end
  end
endfunction

function automatic void plan_read(burst_item burst, bit pmem_en);
  foreach (burst.beats[n]) begin
    beat_item beat = burst.beats[n];
    beat.lanes        = '0;
    beat.bundle_en    = '0;
    beat.expect_data  = '0;
    beat.expect_known = '1;
    case (beat.region)
      REGION_DMEM: begin
        for (int byte_index = beat.lower; byte_index <= beat.upper; byte_index++) begin
          beat.lanes[lane_of(beat.bus_addr+byte_index)] = 1'b1;
        end
        beat.word_index = word_of(beat.bus_addr);
        beat.access     = 1'b1;
        beat.resp       = RESP_OKAY_CODE;
      end
      REGION_PMEM: begin
        for (int byte_index = beat.lower; byte_index <= beat.upper; byte_index++) begin
          beat.bundle_en[byte_index/16] = 1'b1;
        end
        beat.bundle_base = bundle_of(beat.bus_addr);
        beat.access      = pmem_en;
        beat.resp        = pmem_en ? RESP_OKAY_CODE : RESP_SLVERR_CODE;
      end
      default: begin
        beat.access = 1'b0;
        beat.resp   = RESP_DECERR_CODE;
      end
    endcase
    if (beat.access) begin
      burst.accesses++;
    end
  end
endfunction
