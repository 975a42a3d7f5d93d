// =============================================================================
// ils_mmse_tb_coverage.sv : MMSE test plan covergroups
// =============================================================================

module ils_mmse_tb_coverage
  import ils_mmse_pkg::*;
  import ils_mmse_tb_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
  input logic                   s_axil_awvalid,
  input logic                   s_axil_awready,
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
  input logic [            1:0] s_axil_rresp,
  input logic                   s_axil_rvalid,
  input logic                   s_axil_rready
);

  // ===========================================================================
  // Bin codes
  // ===========================================================================

  localparam int ACCESS_READ = 0;
  localparam int ACCESS_WRITE = 1;
  localparam int ACCESS_PARTIAL = 2;

  localparam int REGISTER_UNMAPPED = 13;

  localparam int STALL_WEIGHT = 0;
  localparam int STALL_INPUT = 1;
  localparam int STALL_OUTPUT = 2;

  localparam int ERROR_DESC_ILLEGAL = 0;
  localparam int ERROR_CHAN_EARLY = 1;
  localparam int ERROR_CHAN_LONG = 2;
  localparam int ERROR_SAMPLE_EARLY = 3;
  localparam int ERROR_SAMPLE_LONG = 4;
  localparam int ERROR_SAMPLE_MISSING = 5;
  localparam int ERROR_INV_FAILED = 6;
  localparam int ERROR_LAYER_DROPPED = 7;
  localparam int ERROR_SATURATED = 8;
  localparam int ERROR_SAMPLE_OLD = 9;

  // ===========================================================================
  // Covergroups
  // ===========================================================================

  covergroup cg_mmse_layers with function sample (int mode, int layers);
    cp_mode: coverpoint mode {bins detection = {0}; bins precoding = {1};}
    cp_layers: coverpoint layers {bins k[] = {[1 : 16]};}
    cx_mode_layers: cross cp_mode, cp_layers;
  endgroup

  covergroup cg_mmse_res with function sample (int mode, int res);
    cp_mode: coverpoint mode {bins detection = {0}; bins precoding = {1};}
    cp_res: coverpoint res {
      bins one = {1};
      bins short_set = {[2 : 143]};
      bins res_144 = {144};
      bins medium_set = {[145 : 287]};
      bins res_288 = {288};
      bins maximum = {4096};
    }
    cx_mode_res: cross cp_mode, cp_res;
  endgroup

  covergroup cg_mmse_pair with function sample (int previous, int next, int ready);
    cp_previous: coverpoint previous {bins detection = {0}; bins precoding = {1};}
    cp_next: coverpoint next {bins detection = {0}; bins precoding = {1};}
    cp_ready: coverpoint ready {bins late = {0}; bins early = {1};}
    cx_pair: cross cp_previous, cp_next, cp_ready;
  endgroup

  covergroup cg_mmse_error with function sample (int error);
    cp_error: coverpoint error {
      bins desc_illegal = {ERROR_DESC_ILLEGAL};
      bins chan_early = {ERROR_CHAN_EARLY};
      bins chan_long = {ERROR_CHAN_LONG};
      bins sample_early = {ERROR_SAMPLE_EARLY};
      bins sample_long = {ERROR_SAMPLE_LONG};
      bins sample_missing = {ERROR_SAMPLE_MISSING};
      bins inv_failed = {ERROR_INV_FAILED};
      bins layer_dropped = {ERROR_LAYER_DROPPED};
      bins saturated = {ERROR_SATURATED};
      bins sample_old = {ERROR_SAMPLE_OLD};
    }
  endgroup

  covergroup cg_mmse_pairing with function sample (int outcome);
    cp_outcome: coverpoint outcome {
      bins in_order = {ils_mmse_model_pkg::PAIR_IN_ORDER};
      bins older = {ils_mmse_model_pkg::PAIR_OLDER};
      bins newer = {ils_mmse_model_pkg::PAIR_NEWER};
    }
  endgroup

  covergroup cg_mmse_stall with function sample (int kind);
    cp_kind: coverpoint kind {
      bins weight = {STALL_WEIGHT};
      bins input_beat = {STALL_INPUT};
      bins output_room = {STALL_OUTPUT};
    }
  endgroup

  covergroup cg_mmse_saturation with function sample (int mode, int component, int limit);
    cp_mode: coverpoint mode {bins detection = {0}; bins precoding = {1};}
    cp_component: coverpoint component {bins real_part = {0}; bins imaginary_part = {1};}
    cp_limit: coverpoint limit {bins positive = {0}; bins negative = {1};}
    cx_saturation: cross cp_mode, cp_component, cp_limit;
  endgroup

  covergroup cg_mmse_dropped with function sample (int mode);
    cp_mode: coverpoint mode {bins detection = {0}; bins precoding = {1};}
  endgroup

  covergroup cg_mmse_s2_zero with function sample (int mode, int sign);
    cp_mode: coverpoint mode {bins detection = {0}; bins precoding = {1};}
    cp_sign: coverpoint sign {bins positive = {0}; bins negative = {1};}
    cx_s2_zero: cross cp_mode, cp_sign;
  endgroup

  covergroup cg_mmse_register with function sample (int index, int access);
    cp_register: coverpoint index {
      bins id = {0};
      bins control = {1};
      bins status = {2};
      bins error = {3};
      bins irq_enable = {4};
      bins cycles = {5};
      bins sets = {6};
      bins res_in = {7};
      bins res_out = {8};
      bins apply_busy = {9};
      bins stall_weight = {10};
      bins stall_input = {11};
      bins stall_output = {12};
      bins unmapped = {REGISTER_UNMAPPED};
    }
    cp_access: coverpoint access {
      bins read = {ACCESS_READ}; bins write = {ACCESS_WRITE}; bins partial_write = {ACCESS_PARTIAL};
    }
    cx_register_access: cross cp_register, cp_access;
  endgroup

  covergroup cg_mmse_response with function sample (int access, int response);
    cp_access: coverpoint access {
      bins read = {ACCESS_READ}; bins write = {ACCESS_WRITE}; bins partial_write = {ACCESS_PARTIAL};
    }
    cp_response: coverpoint response {
      bins okay = {RESP_OKAY}; bins slverr = {RESP_SLVERR}; bins decerr = {RESP_DECERR};
    }
    cx_access_response: cross cp_access, cp_response;
  endgroup

  cg_mmse_layers     layers_cg = new();
  cg_mmse_res        res_cg = new();
  cg_mmse_pair       pair_cg = new();
  cg_mmse_error      error_cg = new();
  cg_mmse_pairing    pairing_cg = new();
  cg_mmse_stall      stall_cg = new();
  cg_mmse_saturation saturation_cg = new();
  cg_mmse_dropped    dropped_cg = new();
  cg_mmse_s2_zero    s2_zero_cg = new();
  cg_mmse_register   register_cg = new();
  cg_mmse_response   response_cg = new();

  // ===========================================================================
  // Register accesses
  // ===========================================================================

  function automatic int register_index(logic [AXIL_ADDR_W-1:0] address);
    case ({
      address[AXIL_ADDR_W-1:2], 2'b00
    })
      REG_ID:           return 0;
      REG_CONTROL:      return 1;
      REG_STATUS:       return 2;
      REG_ERROR:        return 3;
      REG_IRQ_ENABLE:   return 4;
      REG_CYCLES:       return 5;
      REG_SETS:         return 6;
      REG_RES_IN:       return 7;
      REG_RES_OUT:      return 8;
      REG_APPLY_BUSY:   return 9;
      REG_STALL_WEIGHT: return 10;
      REG_STALL_INPUT:  return 11;
      REG_STALL_OUTPUT: return 12;
      default:          return REGISTER_UNMAPPED;
    endcase
  endfunction

  // The testbench master has one write and one read outstanding at most, so
  // the last address and strobe handshakes belong to the next response.
  int write_register;
  int write_access;
  int read_register;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_register <= REGISTER_UNMAPPED;
      write_access   <= ACCESS_WRITE;
      read_register  <= REGISTER_UNMAPPED;
    end else begin
      if (s_axil_awvalid && s_axil_awready) write_register <= register_index(s_axil_awaddr);
      if (s_axil_wvalid && s_axil_wready)
        write_access <= s_axil_wstrb == 4'hF ? ACCESS_WRITE : ACCESS_PARTIAL;
      if (s_axil_arvalid && s_axil_arready) read_register <= register_index(s_axil_araddr);
      if (s_axil_bvalid && s_axil_bready) begin
        register_cg.sample(write_register, write_access);
        response_cg.sample(write_access, int'(s_axil_bresp));
      end
      if (s_axil_rvalid && s_axil_rready) begin
        register_cg.sample(read_register, ACCESS_READ);
        response_cg.sample(ACCESS_READ, int'(s_axil_rresp));

        // a stall counter read above zero shows that the stall occurred
        if (s_axil_rresp == RESP_OKAY && s_axil_rdata != 0 && read_register >= 10 &&
            read_register <= 12)
          stall_cg.sample(read_register - 10);
      end
    end
  end

  // ===========================================================================
  // Sets
  // ===========================================================================

  function automatic int res_produced(ils_mmse_tb_set set);
    return int'(set.res_seen);
  endfunction

  // Early: the next set's weights were written before the last sample beat
  // of the set ahead was taken. Late: they were written after the record of
  // the set ahead was sent, so after its last weight read. Pairs in between
  // are not sampled.
  function automatic void sample_pair(ils_mmse_tb_set previous, ils_mmse_tb_set next);
    longint ready;
    if (previous == null || ((previous.status_seen | next.status_seen) & ST_FRAMING[8:0]) != 0)
      return;
    if (previous.res_seen == 0 || next.res_seen == 0 || previous.sample_end_cycle < 0) return;
    ready = next.chan_end_cycle + longint'(next.latency_seen);
    if (ready <= previous.sample_end_cycle) pair_cg.sample(previous.mode, next.mode, 1);
    else if (ready > previous.record_cycle) pair_cg.sample(previous.mode, next.mode, 0);
  endfunction

  function automatic void sample_set(ils_mmse_tb_set set);
    bit [8:0] status;
    status = set.status_seen;
    for (int bit_index = 0; bit_index < 9; bit_index++)
    if (status[bit_index]) error_cg.sample(bit_index);
    if (status[ERROR_DESC_ILLEGAL]) return;
    layers_cg.sample(set.mode, int'(set.k_field));
    if ((status & ST_FRAMING[8:0]) == 0) res_cg.sample(set.mode, res_produced(set));
    if (set.dropped_seen != 0) dropped_cg.sample(set.mode);
    if (set.s2[30:0] == 0) s2_zero_cg.sample(set.mode, set.s2[31]);
  endfunction

  ils_mmse_tb_set previous_set;
  int unsigned    pairing_seen   [3];
  int unsigned    saturation_seen[2] [2][2];

  initial begin
    ils_mmse_tb_cover::enabled = 1'b1;
    previous_set               = null;
    pairing_seen               = '{default: 0};
    saturation_seen            = '{default: '{default: '{default: 0}}};
  end

  always @(posedge clk) begin
    while (ils_mmse_tb_cover::records.size() > 0) begin
      ils_mmse_tb_set set;
      set = ils_mmse_tb_cover::records.pop_front();
      if (set == null) begin
        previous_set = null;
        continue;
      end
      sample_set(set);
      sample_pair(previous_set, set);
      previous_set = set;
    end

    // counts kept by the model
    for (int outcome = 0; outcome < 3; outcome++) begin
      if (ils_mmse_model_pkg::ils_mmse_model_cover::pairing[outcome] != pairing_seen[outcome]) begin
        pairing_seen[outcome] = ils_mmse_model_pkg::ils_mmse_model_cover::pairing[outcome];
        pairing_cg.sample(outcome);
        if (outcome == ils_mmse_model_pkg::PAIR_OLDER) error_cg.sample(ERROR_SAMPLE_OLD);
      end
    end
    for (int mode = 0; mode < 2; mode++)
    for (int component = 0; component < 2; component++)
    for (int limit = 0; limit < 2; limit++) begin
      if (ils_mmse_model_pkg::ils_mmse_model_cover::saturation[mode][component][limit] !=
          saturation_seen[mode][component][limit]) begin
        saturation_seen[mode][component][limit] =
            ils_mmse_model_pkg::ils_mmse_model_cover::saturation[mode][component][limit];
        saturation_cg.sample(mode, component, limit);
      end
    end
  end

endmodule
