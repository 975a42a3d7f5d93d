// =============================================================================
// ils_tb_env.svh : Host agents, memory images and run helpers
// =============================================================================

// ---------------------------------------------------------------------------
// Register map
// ---------------------------------------------------------------------------

localparam bit [11:0] REG_ID = 12'h000;
localparam bit [11:0] REG_CONFIG = 12'h004;
localparam bit [11:0] REG_CONTROL = 12'h008;
localparam bit [11:0] REG_START_PC = 12'h00C;
localparam bit [11:0] REG_STATUS = 12'h010;
localparam bit [11:0] REG_FAULT = 12'h014;
localparam bit [11:0] REG_PC = 12'h018;
localparam bit [11:0] REG_BREAK = 12'h01C;
localparam bit [11:0] REG_IRQ_STATUS = 12'h020;
localparam bit [11:0] REG_IRQ_ENABLE = 12'h024;
localparam bit [11:0] REG_SNAPSHOT = 12'h030;
localparam bit [11:0] REG_FLAGS = 12'h040;
localparam bit [11:0] REG_SEM = 12'h080;
localparam bit [11:0] REG_SEM_ADD = 12'h084;
localparam bit [11:0] REG_SEM_SUB = 12'h088;
localparam bit [11:0] REG_CYCLES = 12'h100;
localparam bit [11:0] REG_BUNDLES = 12'h108;
localparam bit [11:0] REG_STALL_EMPTY = 12'h110;
localparam bit [11:0] REG_STALL_OPERAND = 12'h118;
localparam bit [11:0] REG_STALL_ORDER = 12'h120;
localparam bit [11:0] REG_STALL_MEMORY = 12'h128;
localparam bit [11:0] REG_STALL_SEMAPHORE = 12'h130;
localparam bit [11:0] REG_COMPUTE_OPS = 12'h138;
localparam bit [11:0] REG_READ_BEATS = 12'h140;
localparam bit [11:0] REG_WRITE_BEATS = 12'h148;

localparam bit [31:0] CMD_START = 32'h01;
localparam bit [31:0] CMD_HALT = 32'h02;
localparam bit [31:0] CMD_RESUME = 32'h04;
localparam bit [31:0] CMD_STEP = 32'h08;
localparam bit [31:0] CMD_ABORT = 32'h10;

localparam bit [31:0] ID_VALUE = 32'h494C_5356;

localparam bit [31:0] DMEM_BYTES = TB_LANES * TB_DMEM_WORDS * 8;

typedef struct {
  longint cycles;
  longint bundles;
  longint stall_empty;
  longint stall_operand;
  longint stall_order;
  longint stall_memory;
  longint stall_semaphore;
  longint compute_ops;
} counters_t;

// ---------------------------------------------------------------------------
// Environment
// ---------------------------------------------------------------------------

class ils_tb_env;
  virtual ils_axi_if #(.DATA_W(TB_AXI_DATA_W))        axi_vif;
  virtual ils_axil_if                                 axil_vif;
  virtual ils_tb_reset_if                             reset_vif;
  ils_tb_rng                                          rng;
  ils_axi_master                                      axi;
  ils_axil_master                                     axil;

  // host view of data memory, 32-bit units per lane
  bit                                          [31:0] dmem_image[TB_LANES][TB_DMEM_WORDS*2];

  function new(virtual ils_axi_if #(.DATA_W(TB_AXI_DATA_W)) axi_vif, virtual ils_axil_if axil_vif,
               virtual ils_tb_reset_if reset_vif, bit [63:0] seed);
    ils_tb_rng axi_rng;
    ils_tb_rng axil_rng;
    this.axi_vif   = axi_vif;
    this.axil_vif  = axil_vif;
    this.reset_vif = reset_vif;
    rng            = new(seed);
    axi_rng        = new(seed + 1);
    axil_rng       = new(seed + 2);
    axi            = new(axi_vif, axi_rng);
    axil           = new(axil_vif, axil_rng);
  endfunction

  // Asserts reset now and releases it on a falling edge. The core's own
  // synchronizer adds two more cycles before the ports wake up.
  task reset(int unsigned cycles = 6, int unsigned settle = 4);
    reset_vif.rst_n = 1'b0;
    repeat (cycles) @(posedge reset_vif.clk);
    @(negedge reset_vif.clk);
    reset_vif.rst_n = 1'b1;
    repeat (settle) @(posedge reset_vif.clk);
  endtask

  task start_agents();
    axil.drive_idle();
    fork
      axi.run();
    join_none
  endtask

  task clocks(int unsigned count);
    repeat (count) @(posedge axi_vif.clk);
  endtask

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  task reg_write(bit [11:0] address, bit [31:0] data, bit [1:0] expect_resp = AXI_RESP_OKAY);
    bit [1:0] resp;
    axil.write(address, data, resp);
    if (resp !== expect_resp)
      ils_tb_log::error(
        $sformatf(
        "register write 0x%03x = 0x%08x answered %b, expected %b", address, data, resp, expect_resp
        ));
  endtask

  task reg_write_strobe(bit [11:0] address, bit [31:0] data, bit [3:0] strb, bit [1:0] expect_resp);
    bit [1:0] resp;
    axil.write(address, data, resp, strb);
    if (resp !== expect_resp)
      ils_tb_log::error($sformatf(
                        "register write 0x%03x = 0x%08x strobes %b answered %b, %s %b",
                        address,
                        data,
                        strb,
                        resp,
                        "expected",
                        expect_resp
                        ));
  endtask

  task reg_read(bit [11:0] address, output bit [31:0] data,
                input bit [1:0] expect_resp = AXI_RESP_OKAY);
    bit [1:0] resp;
    axil.read(address, data, resp);
    if (resp !== expect_resp)
      ils_tb_log::error(
        $sformatf("register read 0x%03x answered %b, expected %b", address, resp, expect_resp));
  endtask

  task reg_expect(bit [11:0] address, bit [31:0] expected, string what,
                  bit [31:0] mask = 32'hFFFF_FFFF);
    bit [31:0] data;
    reg_read(address, data);
    if ((data & mask) != (expected & mask))
      ils_tb_log::error(
        $sformatf("%s reads 0x%08x, expected 0x%08x (mask 0x%08x)", what, data, expected, mask));
  endtask

  task read_state(output run_state_e state);
    bit [31:0] data;
    reg_read(REG_STATUS, data);
    state = run_state_e'(data[2:0]);
  endtask

  task read_counters(output counters_t counters);
    bit     [31:0] low;
    bit     [31:0] high;
    longint        values[8];
    reg_write(REG_SNAPSHOT, 32'h1);
    for (int unsigned i = 0; i < 8; i++) begin
      reg_read(REG_CYCLES + 12'(8 * i), low);
      reg_read(REG_CYCLES + 12'(8 * i + 4), high);
      values[i] = longint'({high, low});
    end
    counters.cycles          = values[0];
    counters.bundles         = values[1];
    counters.stall_empty     = values[2];
    counters.stall_operand   = values[3];
    counters.stall_order     = values[4];
    counters.stall_memory    = values[5];
    counters.stall_semaphore = values[6];
    counters.compute_ops     = values[7];
  endtask

  // READ_BEATS and WRITE_BEATS from a new snapshot
  task read_beats(output longint read_beats, output longint write_beats);
    bit [31:0] low;
    bit [31:0] high;
    reg_write(REG_SNAPSHOT, 32'h1);
    reg_read(REG_READ_BEATS, low);
    reg_read(REG_READ_BEATS + 12'h4, high);
    read_beats = longint'({high, low});
    reg_read(REG_WRITE_BEATS, low);
    reg_read(REG_WRITE_BEATS + 12'h4, high);
    write_beats = longint'({high, low});
  endtask

  function string counters_text(counters_t counters);
    return $sformatf(
      {
        "cycles %0d bundles %0d empty %0d operand %0d order %0d memory %0d",
        " semaphore %0d compute %0d"
      },
      counters.cycles,
      counters.bundles,
      counters.stall_empty,
      counters.stall_operand,
      counters.stall_order,
      counters.stall_memory,
      counters.stall_semaphore,
      counters.compute_ops
    );
  endfunction

  // ---------------------------------------------------------------------------
  // Memories
  // ---------------------------------------------------------------------------

  function void randomize_dmem_image();
    foreach (dmem_image[lane, addr32]) dmem_image[lane][addr32] = rng.next32();
  endfunction

  // words of the image between two byte addresses, in address order
  function void image_words(bit [31:0] first, bit [31:0] last, ref bit [31:0] words[$]);
    words.delete();
    for (bit [31:0] address = first; address < last; address += 4)
    words.push_back(dmem_image[dmem_lane_of(address)][dmem_addr32_of(address)]);
  endfunction

  task load_dmem(bit [31:0] first = 0, bit [31:0] last = DMEM_BYTES);
    bit [31:0] words[$];
    bit [ 1:0] resp;
    image_words(first, last, words);
    axi.write_words(first, words, resp);
    if (resp !== AXI_RESP_OKAY) ils_tb_log::error($sformatf("data memory load answered %b", resp));
  endtask

  // compares data memory with the image, or with the model where given
  task check_dmem(ils_model_pkg::ils_model model, bit [31:0] first = 0,
                  bit [31:0] last = DMEM_BYTES);
    bit          [31:0] words[$];
    bit          [ 1:0] resp;
    int unsigned        bad;
    axi.read_words(first, (last - first) / 4, words, resp);
    if (resp !== AXI_RESP_OKAY) ils_tb_log::error($sformatf("data memory read answered %b", resp));
    bad = 0;
    foreach (words[i]) begin
      bit [31:0] address;
      bit [31:0] expected;
      address = first + 4 * i;
      expected = model != null ? model.dmem_read32(dmem_lane_of(address), dmem_addr32_of(address)) :
        dmem_image[dmem_lane_of(address)][dmem_addr32_of(address)];
      if (words[i] != expected && bad++ < 4)
        ils_tb_log::error($sformatf(
                          "data memory lane %0d word32 0x%0x reads 0x%08x, expected %s",
                          dmem_lane_of(
                            address
                          ),
                          dmem_addr32_of(
                            address
                          ),
                          words[i],
                          $sformatf(
                            "0x%08x", expected
                          )
                          ));
    end
  endtask

  task load_program(ils_tb_program code, bit [31:0] first = 0, int unsigned count = PMEM_DEPTH);
    bit [31:0] words[$];
    bit [ 1:0] resp;
    for (int unsigned pc = first; pc < first + count; pc++)
      for (int unsigned unit = 0; unit < 4; unit++) words.push_back(code.image[pc][unit*32+:32]);
    axi.write_words(PMEM_BASE + first * 16, words, resp);
    if (resp !== AXI_RESP_OKAY)
      ils_tb_log::error($sformatf("program memory load answered %b", resp));
  endtask

  // ---------------------------------------------------------------------------
  // Run control
  // ---------------------------------------------------------------------------

  task start(bit [10:0] pc);
    reg_write(REG_START_PC, 32'(pc));
    reg_write(REG_CONTROL, CMD_START);
  endtask

  // waits for the interrupt, then for STATUS to leave RUNNING
  task wait_stop(longint limit, output run_state_e state, output bit timed_out);
    longint waited;
    waited    = 0;
    timed_out = 1'b0;
    while (!axil_vif.irq && waited < limit) begin
      @(posedge axil_vif.clk);
      waited++;
    end
    if (!axil_vif.irq) begin
      timed_out = 1'b1;
      ils_tb_log::error($sformatf("no interrupt within %0d cycles", limit));
    end
    read_state(state);
  endtask
endclass
