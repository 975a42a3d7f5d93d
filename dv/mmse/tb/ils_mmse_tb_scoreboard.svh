// =============================================================================
// ils_mmse_tb_scoreboard.svh : Beat comparison against the reference model
// =============================================================================

// Records handed to the covergroups of a coverage build. A null entry marks
// a reset, which ends the run of consecutive sets.
class ils_mmse_tb_cover;
  static bit             enabled     = 1'b0;
  static ils_mmse_tb_set records[$];

  static function void record(ils_mmse_tb_set set);
    if (enabled) records.push_back(set);
  endfunction
endclass

// Every accepted input beat goes to the model in acceptance order, and every
// output beat and info record is compared with the model's next one. The
// record header is also checked against the set that the test sent.
typedef struct {
  bit [511:0]  data;
  bit          last;
  longint      cycle;
  int unsigned beat;
  int unsigned record;
} info_beat_t;

class ils_mmse_tb_scoreboard;
  ils_mmse_model_pkg::ils_mmse_model model;
  ils_mmse_tb_set                    sets           [$];
  int                                pending_records[$];
  info_beat_t                        held_info      [$];

  int unsigned                       chan_beats          = 0;
  int unsigned                       sample_beats        = 0;
  int unsigned                       out_beats           = 0;
  int unsigned                       out_packets         = 0;
  int unsigned                       info_beats          = 0;
  int unsigned                       records             = 0;
  int unsigned                       out_mismatches      = 0;
  int unsigned                       info_mismatches     = 0;
  int                                last_record_set     = -1;

  function new(ils_mmse_model_pkg::ils_mmse_model model);
    this.model = model;
  endfunction

  // a reset loses every set in flight
  function void reset();
    ils_mmse_tb_cover::record(null);
    pending_records.delete();
    held_info.delete();
    info_beats = 0;
  endfunction

  function void expect_record(int set_index);
    pending_records.push_back(set_index);
  endfunction

  function void chan(bit [511:0] data, bit last);
    chan_beats++;
    model.chan_beat(data, last);
  endfunction

  function void sample (bit [511:0] data, bit last, bit [15:0] user);
    sample_beats++;
    model.sample_beat(data, last, user);
  endfunction

  function string lanes_differing(bit [511:0] seen, bit [511:0] expected, bit [511:0] mask);
    string text;
    int    shown;
    text  = "";
    shown = 0;
    for (int unsigned lane = 0; lane < 16; lane++) begin
      if (((seen[lane*32+:32] ^ expected[lane*32+:32]) & mask[lane*32+:32]) != 0) begin
        if (shown < 4)
          text = {
            text,
            $sformatf(
              " [%0d] seen 0x%08x expected 0x%08x", lane, seen[lane*32+:32], expected[lane*32+:32]
            )
          };
        shown++;
      end
    end
    if (shown > 4) text = {text, $sformatf(" and %0d more", shown - 4)};
    return text;
  endfunction

  function void out(bit [511:0] data, bit last, longint cycle);
    bit [511:0] expected;
    bit         expected_last;
    out_beats++;
    if (!model.next_out(expected, expected_last)) begin
      out_mismatches++;
      ils_mmse_tb_log::error($sformatf(
                             "cycle %0d: output beat %0d (after %0d packets) not expected by the model",
                             cycle,
                             out_beats - 1,
                             out_packets
                             ), 1'b1);
    end else if (data != expected || last != expected_last) begin
      out_mismatches++;
      ils_mmse_tb_log::error($sformatf(
                             "cycle %0d: output beat %0d (after %0d packets, last record set %0d) TLAST %0b expected %0b:%s",
                             cycle,
                             out_beats - 1,
                             out_packets,
                             last_record_set,
                             last,
                             expected_last,
                             lanes_differing(
                               data, expected, '1
                             )
                             ), 1'b1);
    end
    if (last) out_packets++;
  endfunction

  // A SAMPLE_MISSING record may leave as soon as the newer packet's first
  // beat is offered, before the model is given that beat, so info beats
  // wait here until the model has its next ones.
  function void info(bit [511:0] data, bit last, longint cycle);
    int unsigned beat;
    beat = info_beats % 2;
    info_beats++;
    if (beat == 0) check_header(data, cycle);
    else records++;
    held_info.push_back('{data, last, cycle, beat, records - beat});
    match_info();
  endfunction

  function void match_info();
    bit [511:0] expected;
    bit [511:0] mask;
    bit         expected_last;
    while (held_info.size() > 0) begin
      info_beat_t seen;
      if (!model.next_info(expected, expected_last)) return;
      seen = held_info.pop_front();
      mask = model.info_compare_mask(seen.beat);
      if (((seen.data ^ expected) & mask) != 0 || seen.last != expected_last) begin
        info_mismatches++;
        ils_mmse_tb_log::error($sformatf(
                               "cycle %0d: info beat %0d of record %0d TLAST %0b expected %0b:%s",
                               seen.cycle,
                               seen.beat,
                               seen.record,
                               seen.last,
                               expected_last,
                               lanes_differing(
                                 seen.data, expected, mask
                               )
                               ), 1'b1);
      end
    end
  endfunction

  // header against the set sent, independent of the model
  function void check_header(bit [511:0] data, longint cycle);
    ils_mmse_tb_set       set;
    bit             [8:0] status;
    if (pending_records.size() == 0) begin
      ils_mmse_tb_log::error(
        $sformatf("cycle %0d: info record for seq %0d with no set outstanding", cycle, data[15:0]));
      return;
    end
    set                = sets[pending_records.pop_front()];
    last_record_set    = set.index;
    status             = data[72:64];
    set.recorded       = 1'b1;
    set.record_cycle   = cycle;
    set.status_seen    = status;
    set.res_seen       = data[60:48];
    set.saturated_seen = data[127:96];
    set.dropped_seen   = data[143:128];
    set.latency_seen   = data[191:160];
    ils_mmse_tb_cover::record(set);
    if (data[15:0] != set.seq || data[31:16] != set.tag || data[36:32] != set.k_field ||
        data[40] != set.mode)
      ils_mmse_tb_log::error($sformatf(
                             "cycle %0d: record seq %0d tag 0x%04x K %0d mode %0d, expected %s tag 0x%04x",
                             cycle,
                             data[15:0],
                             data[31:16],
                             data[36:32],
                             data[40],
                             set.describe(),
                             set.tag
                             ));
    if ((status & set.status_must[8:0]) != set.status_must[8:0] ||
        (status & set.status_must_not[8:0]) != 0)
      ils_mmse_tb_log::error($sformatf(
                             "cycle %0d: %s status 0x%03x, must have 0x%03x and not 0x%03x",
                             cycle,
                             set.describe(),
                             status,
                             set.status_must[8:0],
                             set.status_must_not[8:0]
                             ));
    if (set.dropped_must >= 0 && !data[128+set.dropped_must])
      ils_mmse_tb_log::error($sformatf(
                             "cycle %0d: %s layer %0d not dropped (DROPPED 0x%04x)",
                             cycle,
                             set.describe(),
                             set.dropped_must,
                             data[143:128]
                             ));
    if ((status & 9'h029) == 0 && data[60:48] != set.res_field)
      ils_mmse_tb_log::error(
        $sformatf(
        "cycle %0d: %s status 0x%03x gave RES %0d", cycle, set.describe(), status, data[60:48]));
  endfunction

  // every beat that the model still holds was never sent
  function void check_drained();
    bit          [511:0] data;
    bit                  last;
    int unsigned         missing;
    missing = 0;
    while (model.next_out(data, last) && missing < 100000) missing++;
    if (missing != 0)
      ils_mmse_tb_log::error($sformatf(
                             "%0d output beats expected by the model were not sent", missing));
    match_info();
    if (held_info.size() != 0)
      ils_mmse_tb_log::error($sformatf(
                             "%0d info beats sent that the model never expected, first in cycle %0d",
                             held_info.size(),
                             held_info[0].cycle
                             ));
    missing = 0;
    while (model.next_info(data, last) && missing < 100000) missing++;
    if (missing != 0)
      ils_mmse_tb_log::error($sformatf("%0d info beats expected by the model were not sent", missing
                             ));
    if (pending_records.size() != 0)
      ils_mmse_tb_log::error($sformatf(
                             "%0d info records not received, first for %s",
                             pending_records.size(),
                             sets[pending_records[0]].describe()
                             ));
  endfunction
endclass
