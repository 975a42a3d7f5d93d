// =============================================================================
// ils_tb_coverage.sv : Test plan covergroups on the testbench view
// =============================================================================

module ils_tb_coverage
  import ils_pkg::*;
  import ils_tb_pkg::*;
#(
  parameter int unsigned LANES      = 16,
  parameter int unsigned DMEM_WORDS = 1024,
  parameter int unsigned AXI_DATA_W = 512
) (
  input logic clk,
  input logic rst_n,

  input logic [  AXI_ID_W-1:0] s_axi_awid,
  input logic [AXI_ADDR_W-1:0] s_axi_awaddr,
  input logic [           7:0] s_axi_awlen,
  input logic [           2:0] s_axi_awsize,
  input logic [           1:0] s_axi_awburst,
  input logic                  s_axi_awvalid,
  input logic                  s_axi_awready,

  input logic [  AXI_DATA_W-1:0] s_axi_wdata,
  input logic [AXI_DATA_W/8-1:0] s_axi_wstrb,
  input logic                    s_axi_wlast,
  input logic                    s_axi_wvalid,
  input logic                    s_axi_wready,

  input logic [1:0] s_axi_bresp,
  input logic       s_axi_bvalid,
  input logic       s_axi_bready,

  input logic [AXI_ADDR_W-1:0] s_axi_araddr,
  input logic [           7:0] s_axi_arlen,
  input logic [           2:0] s_axi_arsize,
  input logic [           1:0] s_axi_arburst,
  input logic                  s_axi_arvalid,
  input logic                  s_axi_arready,

  input logic s_axi_rlast,
  input logic s_axi_rvalid,
  input logic s_axi_rready,

  input logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
  input logic                   s_axil_awvalid,
  input logic                   s_axil_awready,
  input logic [AXIL_DATA_W-1:0] s_axil_wdata,
  input logic [            3:0] s_axil_wstrb,
  input logic                   s_axil_wvalid,
  input logic                   s_axil_wready,
  input logic [            1:0] s_axil_bresp,
  input logic                   s_axil_bvalid,
  input logic                   s_axil_bready,
  input logic [AXIL_ADDR_W-1:0] s_axil_araddr,
  input logic                   s_axil_arvalid,
  input logic                   s_axil_arready,
  input logic [AXIL_DATA_W-1:0] s_axil_rdata,
  input logic                   s_axil_rvalid,
  input logic                   s_axil_rready,

  input logic irq
);

  // ===========================================================================
  // Spec constants
  // ===========================================================================

  localparam int unsigned AXI_BYTES = AXI_DATA_W / 8;
  localparam longint unsigned DMEM_BYTES_ALL = LANES * DMEM_WORDS * 8;
  localparam int unsigned PMEM_FIRST = 32'h2_0000;
  localparam int unsigned PMEM_END = 32'h2_8000;

  // latency classes and their issue-to-use latencies
  localparam int CLASS_NONE = -1;
  localparam int CLASS_LOAD_STORE = 0;
  localparam int CLASS_COMPUTE = 1;
  localparam int CLASS_SPECIAL = 2;
  localparam int CLASS_EXCHANGE = 3;
  localparam int CLASS_REDUCTION = 4;
  localparam int CLASS_LATENCY[5] = '{4, 8, 10, 4, 14};

  // registers tracked for hazards: v0-v31, four accumulators per slot, lane offset
  localparam int RESOURCES = 41;
  localparam int RES_ACC = 32;
  localparam int RES_LANE_OFFSET = 40;

  localparam int WRAP_NONE = 0;
  localparam int WRAP_UP = 1;
  localparam int WRAP_DOWN = 2;

  localparam int STATE_UNKNOWN = 7;

  // special-function reads that are sampled
  localparam int READ_RCP = 0;
  localparam int READ_RSQ = 1;
  localparam int READ_F2Q = 2;

  // ===========================================================================
  // Covergroups
  // ===========================================================================

  covergroup cg_opcode with function sample (int slot, int opcode);
    cp_scalar: coverpoint opcode iff (slot == 0) {
      bins nop = {5'h00};
      bins alu = {5'h01};
      bins addi = {5'h02};
      bins movi = {5'h03};
      bins movhi = {5'h04};
      bins seta = {5'h05};
      bins loop = {5'h06};
      bins swait = {5'h07};
      bins spost = {5'h08};
      bins end_op = {5'h09};
      bins lofs = {5'h0A};
    }
    cp_load_store: coverpoint opcode iff (slot == 1) {
      bins nop = {5'h00};
      bins ld64 = {5'h01};
      bins ld32 = {5'h02};
      bins st64 = {5'h03};
      bins st32 = {5'h04};
      bins vmov = {5'h05};
      bins splat = {5'h06};
      bins lofsv = {5'h07};
    }
    cp_compute0: coverpoint opcode iff (slot == 2) {
      bins nop = {5'h00};
      bins mul = {5'h01};
      bins mac = {5'h02};
      bins add = {5'h03};
      bins sub = {5'h04};
      bins mov = {5'h05};
    }
    cp_compute1: coverpoint opcode iff (slot == 3) {
      bins nop = {5'h00};
      bins mul = {5'h01};
      bins mac = {5'h02};
      bins add = {5'h03};
      bins sub = {5'h04};
      bins mov = {5'h05};
      bins rcp = {5'h08};
      bins rsq = {5'h09};
      bins q2f32 = {5'h0A};
      bins q2f16 = {5'h0B};
      bins f2q = {5'h0C};
      bins bcast = {5'h10};
      bins bfly = {5'h11};
      bins red = {5'h12};
    }
  endgroup

  // one group per producer class, since the distance range follows its latency
  covergroup cg_hazard_load_store with function sample (int consumer, int distance);
    cp_consumer: coverpoint consumer {
      bins load_store = {0};
      bins compute = {1};
      bins special = {2};
      bins exchange = {3};
      bins reduction = {4};
    }
    cp_distance: coverpoint distance {bins d[] = {[0 : 4]};}
    cx_pair: cross cp_consumer, cp_distance;
  endgroup

  covergroup cg_hazard_compute with function sample (int consumer, int distance);
    cp_consumer: coverpoint consumer {
      bins load_store = {0};
      bins compute = {1};
      bins special = {2};
      bins exchange = {3};
      bins reduction = {4};
    }
    cp_distance: coverpoint distance {bins d[] = {[0 : 8]};}
    cx_pair: cross cp_consumer, cp_distance;
  endgroup

  covergroup cg_hazard_special with function sample (int consumer, int distance);
    cp_consumer: coverpoint consumer {
      bins load_store = {0};
      bins compute = {1};
      bins special = {2};
      bins exchange = {3};
      bins reduction = {4};
    }
    cp_distance: coverpoint distance {bins d[] = {[0 : 10]};}
    cx_pair: cross cp_consumer, cp_distance;
  endgroup

  covergroup cg_hazard_exchange with function sample (int consumer, int distance);
    cp_consumer: coverpoint consumer {
      bins load_store = {0};
      bins compute = {1};
      bins special = {2};
      bins exchange = {3};
      bins reduction = {4};
    }
    cp_distance: coverpoint distance {bins d[] = {[0 : 4]};}
    cx_pair: cross cp_consumer, cp_distance;
  endgroup

  covergroup cg_hazard_reduction with function sample (int consumer, int distance);
    cp_consumer: coverpoint consumer {
      bins load_store = {0};
      bins compute = {1};
      bins special = {2};
      bins exchange = {3};
      bins reduction = {4};
    }
    cp_distance: coverpoint distance {bins d[] = {[0 : 14]};}
    cx_pair: cross cp_consumer, cp_distance;
  endgroup

  covergroup cg_write_order with function sample (int order, int kind);
    cp_order: coverpoint order {bins same_cycle = {0}; bins earlier = {1};}
    cp_kind: coverpoint kind {bins vector_register = {0}; bins accumulator = {1};}
    cx_order_kind: cross cp_order, cp_kind;
  endgroup

  covergroup cg_fault with function sample (int cause);
    cp_cause: coverpoint cause {
      bins illegal = {1}; bins loop_depth = {2}; bins loop_nesting = {3}; bins fetch_end = {4};
    }
  endgroup

  covergroup cg_loop with function sample (int depth, int count);
    cp_depth: coverpoint depth {bins depth[] = {[1 : 3]};}
    cp_count: coverpoint count {bins zero = {0}; bins one = {1}; bins more = {2};}
    cx_depth_count: cross cp_depth, cp_count;
  endgroup

  covergroup cg_loop_end with function sample (int shared);
    cp_shared: coverpoint shared {
      bins two_loops = {2}; bins three_loops = {3}; bins zero_count = {0};
    }
  endgroup

  covergroup cg_stall with function sample (int place);
    cp_place: coverpoint place {
      bins loop_end = {0}; bins program_end = {1}; bins last_address = {2};
    }
  endgroup

  covergroup cg_address with function sample (int mode, int wrap);
    cp_mode: coverpoint mode {bins offset = {0}; bins post_increment = {1}; bins step = {2};}
    cp_wrap: coverpoint wrap {bins none = {0}; bins up = {1}; bins down = {2};}
    cx_mode_wrap: cross cp_mode, cp_wrap;
  endgroup

  // Narrow writes cannot cover a whole data-memory word, so writes start at
  // word size. FIXED and WRAP bursts are at most 16 beats, and WRAP has no
  // single-beat form.
  covergroup cg_axi_read_incr with function sample (int size, int length);
    cp_size: coverpoint size {
      bins byte_size = {0}; bins half = {1}; bins word = {2}; bins wide = {3}; bins full = {4};
    }
    cp_length: coverpoint length {
      bins beats_1 = {0};
      bins beats_2_to_4 = {1};
      bins beats_5_to_16 = {2};
      bins beats_17_to_256 = {3};
    }
    cx_size_length: cross cp_size, cp_length;
  endgroup

  covergroup cg_axi_read_fixed with function sample (int size, int length);
    cp_size: coverpoint size {
      bins byte_size = {0}; bins half = {1}; bins word = {2}; bins wide = {3}; bins full = {4};
    }
    cp_length: coverpoint length {
      bins beats_1 = {0}; bins beats_2_to_4 = {1}; bins beats_5_to_16 = {2};
    }
    cx_size_length: cross cp_size, cp_length;
  endgroup

  covergroup cg_axi_read_wrap with function sample (int size, int length);
    cp_size: coverpoint size {
      bins byte_size = {0}; bins half = {1}; bins word = {2}; bins wide = {3}; bins full = {4};
    }
    cp_length: coverpoint length {bins beats_2_to_4 = {1}; bins beats_5_to_16 = {2};}
    cx_size_length: cross cp_size, cp_length;
  endgroup

  covergroup cg_axi_write_incr with function sample (int size, int length);
    cp_size: coverpoint size {bins word = {2}; bins wide = {3}; bins full = {4};}
    cp_length: coverpoint length {
      bins beats_1 = {0};
      bins beats_2_to_4 = {1};
      bins beats_5_to_16 = {2};
      bins beats_17_to_256 = {3};
    }
    cx_size_length: cross cp_size, cp_length;
  endgroup

  covergroup cg_axi_write_fixed with function sample (int size, int length);
    cp_size: coverpoint size {bins word = {2}; bins wide = {3}; bins full = {4};}
    cp_length: coverpoint length {
      bins beats_1 = {0}; bins beats_2_to_4 = {1}; bins beats_5_to_16 = {2};
    }
    cx_size_length: cross cp_size, cp_length;
  endgroup

  covergroup cg_axi_write_wrap with function sample (int size, int length);
    cp_size: coverpoint size {bins word = {2}; bins wide = {3}; bins full = {4};}
    cp_length: coverpoint length {bins beats_2_to_4 = {1}; bins beats_5_to_16 = {2};}
    cx_size_length: cross cp_size, cp_length;
  endgroup

  covergroup cg_axi_contention with function sample (int write, int burst);
    cp_direction: coverpoint write {bins read = {0}; bins write = {1};}
    cp_burst: coverpoint burst {bins fixed = {0}; bins incr = {1}; bins wrap = {2};}
    cx_direction_burst: cross cp_direction, cp_burst;
  endgroup

  covergroup cg_backpressure with function sample (int channel, int running);
    cp_channel: coverpoint channel {bins rready_low = {0}; bins bready_low = {1};}
    cp_core: coverpoint running {bins idle = {0}; bins issuing = {1};}
    cx_channel_core: cross cp_channel, cp_core;
  endgroup

  covergroup cg_special_input with function sample (int function_code, int half, int input_class);
    cp_function: coverpoint function_code {bins rcp = {0}; bins rsq = {1};}
    cp_format: coverpoint half {bins binary32 = {0}; bins binary16 = {1};}
    cp_class: coverpoint input_class {
      bins positive_zero = {0};
      bins negative_zero = {1};
      bins positive_infinity = {2};
      bins negative_infinity = {3};
      bins subnormal = {4};
      bins quiet_nan = {5};
      bins signaling_nan = {6};
    }
    cx_input: cross cp_function, cp_format, cp_class;
  endgroup

  covergroup cg_q15_saturation with function sample (int half, int input_class);
    cp_format: coverpoint half {bins binary32 = {0}; bins binary16 = {1};}
    cp_class: coverpoint input_class {
      bins positive_infinity = {0};
      bins negative_infinity = {1};
      bins nan = {2};
      bins plus_one = {3};
      bins above_plus_one = {4};
      bins minus_one = {5};
      bins below_minus_one = {6};
    }
    cx_input: cross cp_format, cp_class;
  endgroup

  covergroup cg_f16_overflow with function sample (int slot);
    cp_slot: coverpoint slot {bins slot0 = {0}; bins slot1 = {1};}
  endgroup

  covergroup cg_run_control with function sample (int command, int state);
    cp_command: coverpoint command {
      bins start = {0}; bins halt = {1}; bins resume = {2}; bins step = {3}; bins abort = {4};
    }
    cp_state: coverpoint state {
      bins idle = {0}; bins running = {1}; bins halted = {2}; bins done = {3}; bins faulted = {4};
    }
    cx_command_state: cross cp_command, cp_state;
  endgroup

  cg_opcode            opcode_cg = new();
  cg_hazard_load_store hazard_load_store_cg = new();
  cg_hazard_compute    hazard_compute_cg = new();
  cg_hazard_special    hazard_special_cg = new();
  cg_hazard_exchange   hazard_exchange_cg = new();
  cg_hazard_reduction  hazard_reduction_cg = new();
  cg_write_order       write_order_cg = new();
  cg_fault             fault_cg = new();
  cg_loop              loop_cg = new();
  cg_loop_end          loop_end_cg = new();
  cg_stall             stall_cg = new();
  cg_address           address_cg = new();
  cg_axi_read_incr     axi_read_incr_cg = new();
  cg_axi_read_fixed    axi_read_fixed_cg = new();
  cg_axi_read_wrap     axi_read_wrap_cg = new();
  cg_axi_write_incr    axi_write_incr_cg = new();
  cg_axi_write_fixed   axi_write_fixed_cg = new();
  cg_axi_write_wrap    axi_write_wrap_cg = new();
  cg_axi_contention    axi_contention_cg = new();
  cg_backpressure      backpressure_cg = new();
  cg_special_input     special_input_cg = new();
  cg_q15_saturation    q15_saturation_cg = new();
  cg_f16_overflow      f16_overflow_cg = new();
  cg_run_control       run_control_cg = new();

  // ===========================================================================
  // Coverage data file
  // ===========================================================================

  // The runner passes no coverage file name, so each run names its own from
  // the test and seed, and runs in parallel never share a file.
`ifdef ILS_TB_COVERAGE_PREFIX
  initial begin
    string test_name;
    string seed_text;
    string file_name;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%s", seed_text)) seed_text = "1";
    file_name = {`ILS_TB_COVERAGE_PREFIX, ".", test_name, ".", seed_text, ".dat"};
    $c("Verilated::threadContextp()->coverageFilename(", file_name, ");");
  end
`endif

  // ===========================================================================
  // Program image from AXI4 writes
  // ===========================================================================

  typedef struct {
    bit [31:0] address;
    int        beats;
    int        size;
    int        burst;
    longint    start;
    int        done;
    bit [15:0] lanes[SUB_BANKS];
  } burst_t;

  typedef struct {
    bit [AXI_DATA_W-1:0]   data;
    bit [AXI_DATA_W/8-1:0] strobe;
  } beat_t;

  typedef struct {
    int         index;
    bit [127:0] bundle;
  } staged_t;

  bit      [127:0] program_image  [PMEM_DEPTH];
  burst_t          write_bursts   [         $];
  burst_t          response_bursts[         $];
  staged_t         staged         [         $] [        $];
  staged_t         staging        [         $];
  beat_t           write_beats    [         $];
  burst_t          read_bursts    [         $];
  longint          core_access    [     LANES] [SUB_BANKS];

  function automatic bit [31:0] beat_address(burst_t burst, int beat);
    int unsigned        bytes;
    bit          [31:0] aligned;
    bit          [31:0] span;
    bit          [31:0] boundary;
    bytes   = 1 << burst.size;
    aligned = burst.address & ~(32'(bytes) - 1);
    case (burst.burst)
      0:       return burst.address;
      2: begin
        span     = 32'(bytes * burst.beats);
        boundary = (burst.address / span) * span;
        return boundary + ((burst.address - boundary + 32'(beat * bytes)) % span);
      end
      default: return beat == 0 ? burst.address : aligned + 32'(beat * bytes);
    endcase
  endfunction

  // lanes and sub-banks of data memory that a burst touches
  function automatic void burst_lanes(ref burst_t burst);
    int unsigned bytes;
    bytes = 1 << burst.size;
    foreach (burst.lanes[sub]) burst.lanes[sub] = '0;
    for (int beat = 0; beat < burst.beats; beat++) begin
      bit [31:0] first;
      first = beat_address(burst, beat) & ~(32'(bytes) - 1);
      for (int offset = 0; offset < bytes || offset == 0; offset += 8) begin
        bit [31:0] word;
        if (longint'(first) + offset >= DMEM_BYTES_ALL) continue;
        word                                            = (first + 32'(offset)) >> 3;
        burst.lanes[(word/LANES)%SUB_BANKS][word%LANES] = 1'b1;
      end
    end
  endfunction

  function automatic bit contended(burst_t burst);
    for (int lane = 0; lane < LANES; lane++)
    for (int sub = 0; sub < SUB_BANKS; sub++)
    if (burst.lanes[sub][lane] && core_access[lane][sub] >= burst.start) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int size_class(int size);
    if (size <= 2) return size;
    return (1 << size) == AXI_BYTES ? 4 : 3;
  endfunction

  function automatic int length_class(int beats);
    if (beats == 1) return 0;
    if (beats <= 4) return 1;
    if (beats <= 16) return 2;
    return 3;
  endfunction

  function automatic void sample_burst(bit write, burst_t burst);
    int size;
    int length;
    size   = size_class(burst.size);
    length = length_class(burst.beats);
    case ({
      write, 2'(burst.burst)
    })
      3'b000:  axi_read_fixed_cg.sample(size, length);
      3'b001:  axi_read_incr_cg.sample(size, length);
      3'b010:  axi_read_wrap_cg.sample(size, length);
      3'b100:  axi_write_fixed_cg.sample(size, length);
      3'b101:  axi_write_incr_cg.sample(size, length);
      3'b110:  axi_write_wrap_cg.sample(size, length);
      default: ;
    endcase
  endfunction

  // whole bundles of one write beat, applied when the burst answers OKAY
  function automatic void stage_beat(burst_t burst, int beat, beat_t data);
    int unsigned        bytes;
    bit          [31:0] first;
    bytes = 1 << burst.size;
    if (bytes < 16) return;
    first = beat_address(burst, beat) & ~(32'(bytes) - 1);
    for (int offset = 0; offset < bytes; offset += 16) begin
      bit      [31:0] address;
      int             lane;
      staged_t        item;
      address = first + 32'(offset);
      lane    = int'(address % AXI_BYTES);
      if (address < PMEM_FIRST || address >= PMEM_END) continue;
      if (data.strobe[lane+:16] != '1) continue;
      item.index  = int'((address - PMEM_FIRST) >> 4);
      item.bundle = data.data[lane*8+:128];
      staging.push_back(item);
    end
  endfunction

  // ===========================================================================
  // Host port events
  // ===========================================================================

  int unsigned        run_state = RUN_IDLE;
  bit          [11:0] lite_write_address;
  bit          [31:0] lite_write_data;
  bit          [ 3:0] lite_write_strobe;
  bit          [11:0] lite_read_address          [$];
  bit                 irq_before = 1'b0;
  bit                 rready_stall_before = 1'b0;
  bit                 bready_stall_before = 1'b0;
  longint             last_issue_cycle = -100;
  longint             last_command_cycle = -100;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_bursts.delete();
      response_bursts.delete();
      staged.delete();
      staging.delete();
      write_beats.delete();
      read_bursts.delete();
      lite_read_address.delete();
      run_state = RUN_IDLE;
    end else begin
      longint now;
      now = ils_monitor_hub::cycle;

      // AXI4 addresses
      if (s_axi_awvalid && s_axi_awready) begin
        burst_t burst;
        burst.address = s_axi_awaddr;
        burst.beats   = int'(s_axi_awlen) + 1;
        burst.size    = int'(s_axi_awsize);
        burst.burst   = int'(s_axi_awburst);
        burst.start   = now;
        burst.done    = 0;
        burst_lanes(burst);
        sample_burst(1'b1, burst);
        write_bursts.push_back(burst);
      end
      if (s_axi_arvalid && s_axi_arready) begin
        burst_t burst;
        burst.address = s_axi_araddr;
        burst.beats   = int'(s_axi_arlen) + 1;
        burst.size    = int'(s_axi_arsize);
        burst.burst   = int'(s_axi_arburst);
        burst.start   = now;
        burst.done    = 0;
        burst_lanes(burst);
        sample_burst(1'b0, burst);
        read_bursts.push_back(burst);
      end

      // AXI4 write data, matched to addresses in order
      if (s_axi_wvalid && s_axi_wready) begin
        beat_t beat;
        beat.data   = s_axi_wdata;
        beat.strobe = s_axi_wstrb;
        write_beats.push_back(beat);
      end
      while (write_bursts.size() != 0 && write_beats.size() != 0) begin
        stage_beat(write_bursts[0], write_bursts[0].done, write_beats.pop_front());
        write_bursts[0].done++;
        if (write_bursts[0].done == write_bursts[0].beats) begin
          response_bursts.push_back(write_bursts.pop_front());
          staged.push_back(staging);
          staging.delete();
        end
      end

      // AXI4 responses
      if (s_axi_bvalid && s_axi_bready && response_bursts.size() != 0) begin
        burst_t  burst;
        staged_t items [$];
        burst = response_bursts.pop_front();
        items = staged.pop_front();
        if (s_axi_bresp == 2'b00)
          foreach (items[i]) program_image[items[i].index] = items[i].bundle;
        if (contended(burst)) axi_contention_cg.sample(1, burst.burst);
      end
      if (s_axi_rvalid && s_axi_rready && s_axi_rlast && read_bursts.size() != 0) begin
        burst_t burst;
        burst = read_bursts.pop_front();
        if (contended(burst)) axi_contention_cg.sample(0, burst.burst);
      end

      // backpressure, once per episode
      if (s_axi_rvalid && !s_axi_rready && !rready_stall_before)
        backpressure_cg.sample(0, int'(now - last_issue_cycle < 4));
      if (s_axi_bvalid && !s_axi_bready && !bready_stall_before)
        backpressure_cg.sample(1, int'(now - last_issue_cycle < 4));
      rready_stall_before = s_axi_rvalid && !s_axi_rready;
      bready_stall_before = s_axi_bvalid && !s_axi_bready;

      // AXI4-Lite
      if (s_axil_awvalid && s_axil_awready) lite_write_address = s_axil_awaddr;
      if (s_axil_wvalid && s_axil_wready) begin
        lite_write_data   = s_axil_wdata;
        lite_write_strobe = s_axil_wstrb;
      end
      if (s_axil_bvalid && s_axil_bready && s_axil_bresp == 2'b00 &&
          {lite_write_address[11:2], 2'b00} == REG_CONTROL && $onehot(
          lite_write_data[4:0]
        ) && lite_write_data[31:5] == '0)
        host_command(lite_write_data[4:0], now);
      if (s_axil_arvalid && s_axil_arready) lite_read_address.push_back(s_axil_araddr);
      if (s_axil_rvalid && s_axil_rready && lite_read_address.size() != 0) begin
        bit [11:0] address;
        address = {lite_read_address.pop_front() >> 2, 2'b00};
        if (address == REG_STATUS) run_state = int'(s_axil_rdata[2:0]);
        if (address == REG_FAULT && s_axil_rdata[2:0] inside {[1 : 4]})
          fault_cg.sample(int'(s_axil_rdata[2:0]));
      end

      // The run has ended, and the state is not known until STATUS is read.
      if (irq && !irq_before) begin
        run_state = STATE_UNKNOWN;
        flush_pending();
      end
      irq_before = irq;
    end
  end

  task automatic host_command(bit [4:0] command, longint now);
    int code;
    code = $clog2(command);
    if (run_state != STATE_UNKNOWN) run_control_cg.sample(code, int'(run_state));
    last_command_cycle = now;
    case (code)
      0:
      if (run_state inside {RUN_IDLE, RUN_DONE, RUN_FAULTED}) begin
        run_state = RUN_RUNNING;
        start_run();
      end
      2, 3:    if (run_state == RUN_HALTED) run_state = RUN_RUNNING;
      4:       if (run_state == RUN_HALTED) run_state = RUN_IDLE;
      default: ;
    endcase
  endtask

  // ===========================================================================
  // Issued-bundle trace
  // ===========================================================================

  typedef struct {
    int start;
    int end_pc;
    bit advance;
    int ar;
    int passes;
    int depth;
  } loop_t;

  typedef struct {
    bit [15:0] pointer;
    bit [15:0] step;
    bit [15:0] base;
    bit [15:0] length;
    bit        known;
  } areg_t;

  typedef struct {
    longint index;
    int     latency;
    int     class_code;
  } writer_t;

  typedef struct {
    longint deadline;
    int     function_code;
    bit     half;
    int     resource;
  } special_t;

  typedef struct {
    longint cycle;
    int     slot;
  } mac_t;

  loop_t            loops                [        $];
  areg_t            aregs                [   AREG_N];
  writer_t          writers              [RESOURCES];
  bit               writer_valid         [RESOURCES];
  longint           issue_index = 0;
  bit               pending_valid = 1'b0;
  bit       [ 10:0] pending_pc;
  bit       [127:0] pending_bundle;
  special_t         special_reads        [        $];
  mac_t             f16_macs             [        $];
  bit       [ 63:0] shadow               [    LANES] [RESOURCES];
  bit               shadow_valid         [    LANES] [RESOURCES];
  int               issues_seen = 0;
  int               writes_seen = 0;
  int               flags_seen = 0;
  int               loads_seen = 0;
  int               stores_seen = 0;

  function automatic void start_run();
    pending_valid = 1'b0;
    loops.delete();
    foreach (aregs[i]) aregs[i] = '{default: '0, known: 1'b1};
    foreach (writer_valid[i]) writer_valid[i] = 1'b0;
    special_reads.delete();
    f16_macs.delete();
  endfunction

  function automatic bit [31:0] slot_word(bit [127:0] bundle, int slot);
    return bundle[slot*32+:32];
  endfunction

  function automatic int compute_class(bit [4:0] opcode);
    if (opcode inside {[5'h01 : 5'h05]}) return CLASS_COMPUTE;
    if (opcode inside {[5'h08 : 5'h0C]}) return CLASS_SPECIAL;
    if (opcode inside {5'h10, 5'h11}) return CLASS_EXCHANGE;
    if (opcode == 5'h12) return CLASS_REDUCTION;
    return CLASS_NONE;
  endfunction

  // registers read by a slot, as resource numbers
  function automatic void slot_reads(bit [127:0] bundle, int slot, ref int reads[$],
                                     ref int consumer);
    bit [31:0] word;
    word = slot_word(bundle, slot);
    reads.delete();
    consumer = CLASS_NONE;
    if (slot == 1) begin
      consumer = CLASS_LOAD_STORE;
      case (word[31:27])
        5'h01, 5'h02: if (word[16]) reads.push_back(RES_LANE_OFFSET);
        5'h03, 5'h04: begin
          reads.push_back(int'(word[26:22]));
          if (word[16]) reads.push_back(RES_LANE_OFFSET);
        end
        5'h05, 5'h07: reads.push_back(int'(word[4:0]));
        default:      ;
      endcase
    end else if (slot >= 2) begin
      bit [4:0] opcode;
      int       slot_acc;
      opcode   = word[31:27];
      consumer = compute_class(opcode);
      slot_acc = RES_ACC + 4 * (slot - 2);
      if (consumer != CLASS_NONE) begin
        reads.push_back(word[19] ? slot_acc + int'(word[15:14]) : int'(word[18:14]));
        if (opcode inside {[5'h01 : 5'h04]}) reads.push_back(int'(word[13:9]));
        if (opcode == 5'h02 && word[8]) reads.push_back(slot_acc + int'(word[7:6]));
      end
    end
  endfunction

  // register written by a slot, -1 for none
  function automatic int slot_write(bit [127:0] bundle, int slot, ref int producer);
    bit [31:0] word;
    word     = slot_word(bundle, slot);
    producer = CLASS_NONE;
    case (slot)
      0:
      if (word[31:27] == 5'h0A) begin
        producer = CLASS_LOAD_STORE;
        return RES_LANE_OFFSET;
      end
      1: begin
        producer = CLASS_LOAD_STORE;
        case (word[31:27])
          5'h01, 5'h02, 5'h05, 5'h06: return int'(word[26:22]);
          5'h07:                      return RES_LANE_OFFSET;
          default:                    producer = CLASS_NONE;
        endcase
      end
      default: begin
        producer = compute_class(word[31:27]);
        if (producer != CLASS_NONE)
          return word[25] ? RES_ACC + 4 * (slot - 2) + int'(word[21:20]) : int'(word[24:20]);
      end
    endcase
    return -1;
  endfunction

  function automatic void sample_hazard(int producer, int consumer, int distance);
    case (producer)
      CLASS_LOAD_STORE: hazard_load_store_cg.sample(consumer, distance);
      CLASS_COMPUTE:    hazard_compute_cg.sample(consumer, distance);
      CLASS_SPECIAL:    hazard_special_cg.sample(consumer, distance);
      CLASS_EXCHANGE:   hazard_exchange_cg.sample(consumer, distance);
      default:          hazard_reduction_cg.sample(consumer, distance);
    endcase
  endfunction

  // producer and consumer pairs, and write order, by issue distance
  function automatic void sample_dependences(bit [127:0] bundle);
    int      reads    [$];
    int      consumer;
    int      producer;
    int      target;
    writer_t writes   [4];
    int      targets  [4];

    for (int slot = 0; slot < 4; slot++) begin
      targets[slot] = slot_write(bundle, slot, producer);
      writes[slot]  = '{index: issue_index, latency: 0, class_code: producer};
      if (producer != CLASS_NONE) writes[slot].latency = CLASS_LATENCY[producer];
    end

    for (int slot = 1; slot < 4; slot++) begin
      slot_reads(bundle, slot, reads, consumer);
      foreach (reads[i]) begin
        int resource;
        resource = reads[i];
        if (writer_valid[resource] &&
            issue_index - writers[resource].index <= writers[resource].latency)
          sample_hazard(writers[resource].class_code, consumer,
                        int'(issue_index - writers[resource].index));
        for (int other = 0; other < 4; other++)
        if (targets[other] == resource) sample_hazard(writes[other].class_code, consumer, 0);
      end
    end

    for (int slot = 0; slot < 4; slot++) begin
      target = targets[slot];
      if (target < 0) continue;
      if (writer_valid[target] && target != RES_LANE_OFFSET) begin
        longint lands_before;
        lands_before = writers[target].index + writers[target].latency;
        if (issue_index + writes[slot].latency == lands_before)
          write_order_cg.sample(0, int'(target >= RES_ACC));
        else if (issue_index + writes[slot].latency < lands_before)
          write_order_cg.sample(1, int'(target >= RES_ACC));
      end
      writers[target]      = writes[slot];
      writer_valid[target] = 1'b1;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Loops and address registers, one bundle behind the trace
  // ---------------------------------------------------------------------------

  function automatic int wrap_class(longint x, areg_t areg);
    if (areg.length == 0) return WRAP_NONE;
    if (x >= longint'(areg.base) + longint'(areg.length)) return WRAP_UP;
    if (x < longint'(areg.base)) return WRAP_DOWN;
    return WRAP_NONE;
  endfunction

  function automatic bit [15:0] ring(longint x, areg_t areg);
    case (wrap_class(
      x, areg
    ))
      WRAP_UP:   return 16'(x - longint'(areg.length));
      WRAP_DOWN: return 16'(x + longint'(areg.length));
      default:   return 16'(x);
    endcase
  endfunction

  // Evaluates the loops that end at a bundle, innermost first, and adds
  // their pointer advances.
  function automatic void loop_ends(int end_pc, bit next_valid, int next_pc,
                                    ref longint increments[AREG_N], ref bit applied[AREG_N]);
    int sharing;
    sharing = 0;
    foreach (loops[i]) if (loops[i].end_pc == end_pc) sharing++;
    if (sharing >= 2) loop_end_cg.sample(sharing);
    while (loops.size() != 0 && loops[$].end_pc == end_pc) begin
      if (loops[$].advance) begin
        increments[loops[$].ar] += longint'($signed(aregs[loops[$].ar].step));
        applied[loops[$].ar] = 1'b1;
      end
      if (next_valid && next_pc == loops[$].start) begin
        loops[$].passes++;
        break;
      end
      loop_cg.sample(loops[$].depth, loops[$].passes == 0 ? 1 : 2);
      void'(loops.pop_back());
    end
  endfunction

  function automatic void retire_bundle(bit [10:0] pc, bit [127:0] bundle, bit next_valid,
                                        int next_pc);
    bit     [31:0] scalar;
    bit     [31:0] memory;
    longint        increments [AREG_N];
    bit            applied    [AREG_N];
    int            access_mode[AREG_N];
    scalar = slot_word(bundle, 0);
    memory = slot_word(bundle, 1);
    foreach (increments[i]) begin
      increments[i]  = 0;
      applied[i]     = 1'b0;
      access_mode[i] = -1;
    end

    // loops
    if (scalar[31:27] == 5'h06) begin
      loop_t loop;
      loop.start   = int'(pc) + 1;
      loop.end_pc  = int'(scalar[26:16]);
      loop.advance = scalar[4];
      loop.ar      = int'(scalar[3:1]);
      loop.passes  = 0;
      loop.depth   = loops.size() + 1;
      if (next_valid && next_pc == loop.start) loops.push_back(loop);
      else begin
        loop_cg.sample(loop.depth, 0);
        if (loops.size() != 0 && loops[$].end_pc == loop.end_pc) loop_end_cg.sample(0);
        loop_ends(loop.end_pc, next_valid, next_pc, increments, applied);
      end
    end else loop_ends(int'(pc), next_valid, next_pc, increments, applied);

    // memory access
    if (memory[31:27] inside {[5'h01 : 5'h04]}) begin
      int     ar;
      int     mode;
      longint offset;
      ar     = int'(memory[21:19]);
      mode   = int'(memory[18:17]);
      offset = longint'($signed(memory[14:0]));
      if (mode == 0 && aregs[ar].known)
        address_cg.sample(0, wrap_class(longint'(aregs[ar].pointer) + offset, aregs[ar]));
      else if (mode == 1 || mode == 2) begin
        increments[ar] += mode == 1 ? offset : longint'($signed(aregs[ar].step));
        applied[ar]     = 1'b1;
        access_mode[ar] = mode;
      end
    end

    // pointer updates
    foreach (aregs[ar]) begin
      longint x;
      if (!applied[ar]) continue;
      x = longint'(aregs[ar].pointer) + increments[ar];
      if (aregs[ar].known && access_mode[ar] > 0)
        address_cg.sample(access_mode[ar], wrap_class(x, aregs[ar]));
      aregs[ar].pointer = ring(x, aregs[ar]);
    end

    // SETA, and LOFS has no address register
    if (scalar[31:27] == 5'h05) begin
      int ar;
      ar = int'(scalar[26:24]);
      if (scalar[21]) aregs[ar].known = 1'b0;
      else
        case (scalar[23:22])
          2'd0:    aregs[ar].pointer = scalar[15:0];
          2'd1:    aregs[ar].step = scalar[15:0];
          2'd2:    aregs[ar].base = scalar[15:0];
          default: aregs[ar].length = scalar[15:0];
        endcase
    end
  endfunction

  function automatic void flush_pending();
    if (pending_valid) retire_bundle(pending_pc, pending_bundle, 1'b0, 0);
    pending_valid = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Per-bundle samples at issue
  // ---------------------------------------------------------------------------

  function automatic void sample_issue(issue_event_t issue);
    bit [127:0] bundle;
    bit [ 31:0] special;
    bit         loop_end;
    bundle = program_image[issue.pc];

    if (pending_valid) retire_bundle(pending_pc, pending_bundle, 1'b1, int'(issue.pc));

    for (int slot = 0; slot < 4; slot++) opcode_cg.sample(slot, int'(bundle[slot*32+27+:5]));
    sample_dependences(bundle);

    // A gap with a host command inside is a halt, not a stall.
    if (issue.cycle - last_issue_cycle > 1 && last_command_cycle < last_issue_cycle) begin
      loop_end = 1'b0;
      foreach (loops[i]) if (loops[i].end_pc == int'(issue.pc)) loop_end = 1'b1;
      if (loop_end) stall_cg.sample(0);
      if (bundle[31:27] == 5'h09) stall_cg.sample(1);
      if (issue.pc == 11'h7FF) stall_cg.sample(2);
    end
    last_issue_cycle = issue.cycle;

    // special-function operands, read once their producers have written
    special          = slot_word(bundle, 3);
    if (special[31:27] inside {5'h08, 5'h09, 5'h0C})
      special_reads.push_back(
        '{deadline: issue.cycle + 4,
        function_code: special[31:27] == 5'h0C ? READ_F2Q : int'(special[27]), half: special[26],
        resource: special[19] ? RES_ACC + 4 + int'(special[15:14]) : int'(special[18:14])});

    // binary16 accumulations, matched to their flags
    for (int slot = 0; slot < 2; slot++) begin
      bit [31:0] word;
      word = slot_word(bundle, slot + 2);
      if (word[31:27] == 5'h02 && word[26] && word[8])
        f16_macs.push_back('{cycle: issue.cycle, slot: slot});
    end

    pending_valid  = 1'b1;
    pending_pc     = issue.pc;
    pending_bundle = bundle;
    issue_index++;
  endfunction

  function automatic int input_class(bit half, bit [31:0] value);
    bit        sign;
    bit [ 7:0] exponent;
    bit [22:0] fraction;
    if (half) begin
      sign     = value[15];
      exponent = value[14:10] == 5'h1F ? 8'hFF : {3'd0, value[14:10]};
      fraction = {value[9:0], 13'd0};
    end else begin
      sign     = value[31];
      exponent = value[30:23];
      fraction = value[22:0];
    end
    if (exponent == 0 && fraction == 0) return sign ? 1 : 0;
    if (exponent == 8'hFF && fraction == 0) return sign ? 3 : 2;
    if (exponent == 0) return 4;
    if (exponent == 8'hFF) return fraction[22] ? 5 : 6;
    return -1;
  endfunction

  // F2Q saturation classes of one binary32 or binary16 component
  function automatic int q15_class(bit half, bit [31:0] value);
    bit sign;
    bit beyond;
    bit one;
    bit nan;
    bit infinity;
    if (half) begin
      sign     = value[15];
      nan      = value[14:10] == 5'h1F && value[9:0] != 0;
      infinity = value[14:10] == 5'h1F && value[9:0] == 0;
      one      = value[14:0] == 15'h3C00;
      beyond   = value[14:0] > 15'h3C00;
    end else begin
      sign     = value[31];
      nan      = value[30:23] == 8'hFF && value[22:0] != 0;
      infinity = value[30:23] == 8'hFF && value[22:0] == 0;
      one      = value[30:0] == 31'h3F80_0000;
      beyond   = value[30:0] > 31'h3F80_0000;
    end
    if (nan) return 2;
    if (infinity) return sign ? 1 : 0;
    if (one) return sign ? 5 : 3;
    if (beyond) return sign ? 6 : 4;
    return -1;
  endfunction

  function automatic void sample_special(special_t read);
    for (int lane = 0; lane < LANES; lane++) begin
      bit [63:0] value;
      int        found;
      if (!shadow_valid[lane][read.resource]) continue;
      value = shadow[lane][read.resource];
      if (read.function_code == READ_F2Q) begin
        for (int part = 0; part < (read.half ? 4 : 2); part++) begin
          found = q15_class(read.half, read.half ? 32'(value[part*16+:16]) : value[part*32+:32]);
          if (found >= 0) q15_saturation_cg.sample(int'(read.half), found);
        end
        continue;
      end
      for (int element = 0; element < (read.half ? 2 : 1); element++) begin
        found = input_class(read.half, read.half ? 32'(value[element*32+:16]) : value[31:0]);
        if (found >= 0) special_input_cg.sample(read.function_code, int'(read.half), found);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Hub polling
  // ---------------------------------------------------------------------------

  // The monitors record at the rising edge, so the hub is read at the
  // falling edge. A shorter queue means a new run cleared it.
  always @(negedge clk) begin
    if (ils_monitor_hub::issues.size() < issues_seen) begin
      issues_seen = 0;
      flush_pending();
      start_run();
    end
    if (ils_monitor_hub::writes.size() < writes_seen) writes_seen = 0;
    if (ils_monitor_hub::flags.size() < flags_seen) flags_seen = 0;
    if (ils_monitor_hub::loads.size() < loads_seen) loads_seen = 0;
    if (ils_monitor_hub::stores.size() < stores_seen) stores_seen = 0;

    while (issues_seen < ils_monitor_hub::issues.size())
    sample_issue(ils_monitor_hub::issues[issues_seen++]);

    while (writes_seen < ils_monitor_hub::writes.size()) begin
      write_event_t write;
      int           resource;
      write = ils_monitor_hub::writes[writes_seen++];
      while (special_reads.size() != 0 && special_reads[0].deadline < write.cycle)
      sample_special(special_reads.pop_front());
      case (write.kind)
        ils_model_pkg::DST_VREG: resource = int'(write.index);
        ils_model_pkg::DST_ACC0: resource = RES_ACC + int'(write.index);
        default:                 resource = RES_ACC + 4 + int'(write.index);
      endcase
      if (write.lane < LANES) begin
        shadow[write.lane][resource]       = write.value;
        shadow_valid[write.lane][resource] = 1'b1;
      end
    end
    while (special_reads.size() != 0 && special_reads[0].deadline + 2 < ils_monitor_hub::cycle)
    sample_special(special_reads.pop_front());

    while (flags_seen < ils_monitor_hub::flags.size()) begin
      flag_event_t flag;
      flag = ils_monitor_hub::flags[flags_seen++];
      while (f16_macs.size() != 0 && f16_macs[0].cycle + 10 < flag.cycle)
      void'(f16_macs.pop_front());
      if (flag.flags[2])
        foreach (f16_macs[i])
        if (f16_macs[i].cycle + 10 == flag.cycle && f16_macs[i].slot == int'(flag.slot))
          f16_overflow_cg.sample(f16_macs[i].slot);
    end

    while (loads_seen < ils_monitor_hub::loads.size()) begin
      memory_event_t access;
      access = ils_monitor_hub::loads[loads_seen++];
      if (access.lane < LANES) core_access[access.lane][access.addr32[2:1]] = access.cycle;
    end
    while (stores_seen < ils_monitor_hub::stores.size()) begin
      memory_event_t access;
      access = ils_monitor_hub::stores[stores_seen++];
      if (access.lane < LANES) core_access[access.lane][access.addr32[2:1]] = access.cycle;
    end
  end

  initial foreach (core_access[lane, sub]) core_access[lane][sub] = -1;

  final flush_pending();

endmodule

bind ils_vdsp ils_tb_coverage #(
  .LANES     (LANES),
  .DMEM_WORDS(DMEM_WORDS),
  .AXI_DATA_W(AXI_DATA_W)
) u_tb_coverage (.*);
