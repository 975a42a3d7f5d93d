// =============================================================================
// ils_tb_hub.svh : Events collected by the bound monitors
// =============================================================================

typedef enum int {
  SOURCE_LOAD_STORE,
  SOURCE_SLOT0,
  SOURCE_SLOT1
} write_source_e;

typedef struct {
  longint    cycle;
  bit [10:0] pc;
} issue_event_t;

typedef struct {
  longint                   cycle;
  int unsigned              lane;
  write_source_e            source;
  ils_model_pkg::dst_kind_e kind;
  int unsigned              index;
  bit [63:0]                value;
} write_event_t;

typedef struct {
  longint      cycle;
  int unsigned lane;
  int unsigned slot;
  bit [4:0]    flags;
} flag_event_t;

typedef struct {
  longint      cycle;
  int unsigned lane;
  bit          write;
  int unsigned addr32;
  bit [1:0]    mask;
  bit [63:0]   data;
} memory_event_t;

// The monitors call these from their clocked blocks. The cycle number moves
// on the falling edge, so every monitor sees the same value at a rising edge.
class ils_monitor_hub;
  static longint        cycle      = 0;
  static bit            armed      = 1'b0;
  static issue_event_t  issues[$];
  static write_event_t  writes[$];
  static flag_event_t   flags [$];
  static memory_event_t stores[$];
  static memory_event_t loads [$];

  static function void clear();
    issues.delete();
    writes.delete();
    flags.delete();
    stores.delete();
    loads.delete();
  endfunction

  static function void tick();
    cycle++;
  endfunction

  static function void record_issue(bit [10:0] pc);
    issue_event_t event_record;
    if (!armed) return;
    event_record.cycle = cycle;
    event_record.pc    = pc;
    issues.push_back(event_record);
  endfunction

  static function void record_write(int unsigned lane, write_source_e source,
                                    ils_model_pkg::dst_kind_e kind, int unsigned index,
                                    bit [63:0] value);
    write_event_t event_record;
    if (!armed) return;
    event_record.cycle  = cycle;
    event_record.lane   = lane;
    event_record.source = source;
    event_record.kind   = kind;
    event_record.index  = index;
    event_record.value  = value;
    writes.push_back(event_record);
  endfunction

  static function void record_flags(int unsigned lane, int unsigned slot, bit [4:0] value);
    flag_event_t event_record;
    if (!armed) return;
    event_record.cycle = cycle;
    event_record.lane  = lane;
    event_record.slot  = slot;
    event_record.flags = value;
    flags.push_back(event_record);
  endfunction

  static function void record_memory(int unsigned lane, bit write, int unsigned addr32,
                                     bit [1:0] mask, bit [63:0] data);
    memory_event_t event_record;
    if (!armed) return;
    event_record.cycle  = cycle;
    event_record.lane   = lane;
    event_record.write  = write;
    event_record.addr32 = addr32;
    event_record.mask   = mask;
    event_record.data   = data;
    if (write) stores.push_back(event_record);
    else loads.push_back(event_record);
  endfunction
endclass
