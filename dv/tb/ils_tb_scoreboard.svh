// =============================================================================
// ils_tb_scoreboard.svh : Comparison of monitored events with the model
// =============================================================================

class ils_tb_scoreboard;
  ils_model_pkg::ils_model        model;
  ils_tb_program                  code;

  int unsigned                    category_limit              = 8;

  // Records of bundles at or past seq_limit are left out, for runs that
  // stop early. Vector registers in skip_vreg are compared by the test.
  int unsigned                    seq_limit                   = 32'hFFFF_FFFF;
  longint                         earliest                    = -1;
  bit                             skip_vreg[int unsigned];
  int unsigned                    reported                    = 0;
  bit                      [10:0] pc_of_cycle[longint];
  int unsigned                    seq_of_cycle[longint];
  longint                         cycle_of_seq[int unsigned];

  function new(ils_model_pkg::ils_model model, ils_tb_program code);
    this.model = model;
    this.code  = code;
  endfunction

  function void report(string message);
    reported++;
    if (reported <= category_limit) ils_tb_log::error(message);
    else ils_tb_log::errors++;
  endfunction

  function string kind_name(ils_model_pkg::dst_kind_e kind);
    case (kind)
      ils_model_pkg::DST_VREG: return "v";
      ils_model_pkg::DST_ACC0: return "acc0.";
      default:                 return "acc1.";
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Issue order
  // ---------------------------------------------------------------------------

  function void compare_issues();
    int unsigned count;
    reported = 0;
    pc_of_cycle.delete();
    seq_of_cycle.delete();
    cycle_of_seq.delete();
    count = ils_monitor_hub::issues.size();
    if (seq_limit != 32'hFFFF_FFFF && model.issues.size() < seq_limit)
      report($sformatf("%0d bundles issued, model issued only %0d", seq_limit, model.issues.size()
             ));
    else if (seq_limit == 32'hFFFF_FFFF && count != model.issues.size())
      report($sformatf("%0d bundles issued, model issued %0d", count, model.issues.size()));
    foreach (ils_monitor_hub::issues[i]) begin
      int unsigned seq;
      seq = (i < model.issues.size()) ? model.issues[i].seq : 32'h4000_0000 + i;
      pc_of_cycle[ils_monitor_hub::issues[i].cycle] = ils_monitor_hub::issues[i].pc;
      seq_of_cycle[ils_monitor_hub::issues[i].cycle] = seq;
      cycle_of_seq[seq] = ils_monitor_hub::issues[i].cycle;
      if (i < model.issues.size() && ils_monitor_hub::issues[i].pc != model.issues[i].pc)
        report($sformatf(
               "issue %0d (cycle %0d): pc 0x%03x, model pc 0x%03x",
               i,
               ils_monitor_hub::issues[i].cycle,
               ils_monitor_hub::issues[i].pc,
               model.issues[i].pc
               ));
    end
  endfunction

  // bundle sequence number behind a result seen in cycle, -1 when none fits
  function longint seq_of_result(longint cycle, int unsigned slot);
    longint      issue_cycle;
    longint      found;
    int unsigned candidates  [4];
    found = -1;
    if (slot != 1) begin
      issue_cycle = cycle - (slot == 0 ? LAT_CMAC : LAT_LS) - DIST_STAGES;
      if (seq_of_cycle.exists(issue_cycle)) found = seq_of_cycle[issue_cycle];
      return found;
    end
    candidates = '{LAT_PERM_XCHG, LAT_CMAC, LAT_SFU, LAT_PERM_RED};
    foreach (candidates[i]) begin
      issue_cycle = cycle - candidates[i] - DIST_STAGES;
      if (pc_of_cycle.exists(
          issue_cycle
        ) && code.slot1_latency(
          pc_of_cycle[issue_cycle]
        ) == candidates[i]) begin
        if (found >= 0) report($sformatf("cycle %0d: slot 1 result fits two bundles", cycle));
        found = seq_of_cycle[issue_cycle];
      end
    end
    return found;
  endfunction

  // ---------------------------------------------------------------------------
  // Register and accumulator writes
  // ---------------------------------------------------------------------------

  function void compare_writes();
    longint        seen_seq  [string][$];
    bit     [63:0] seen_value[string][$];
    longint        want_seq  [string][$];
    bit     [63:0] want_value[string][$];
    reported = 0;

    foreach (ils_monitor_hub::writes[i]) begin
      write_event_t seen;
      string        key;
      int unsigned  slot;
      longint       seq;
      seen = ils_monitor_hub::writes[i];
      key  = $sformatf("lane %0d %s%0d", seen.lane, kind_name(seen.kind), seen.index);
      slot = seen.source == SOURCE_LOAD_STORE ? 2 : seen.source == SOURCE_SLOT0 ? 0 : 1;
      seq  = seq_of_result(seen.cycle, slot);
      if (seq < 0)
        report(
          $sformatf(
          "%s written in cycle %0d by no issued bundle (value 0x%016x)", key, seen.cycle, seen.value
          ));
      if (seen.kind == ils_model_pkg::DST_VREG && skip_vreg.exists(seen.index)) continue;
      seen_seq[key].push_back(seq);
      seen_value[key].push_back(seen.value);
    end

    foreach (model.writes[i]) begin
      string key;
      if (model.writes[i].seq >= seq_limit) continue;
      if (model.writes[i].kind == ils_model_pkg::DST_VREG && skip_vreg.exists(
          model.writes[i].index
        ))
        continue;
      key = $sformatf(
        "lane %0d %s%0d",
        model.writes[i].lane,
        kind_name(
          model.writes[i].kind
        ),
        model.writes[i].index
      );
      want_seq[key].push_back(model.writes[i].seq);
      want_value[key].push_back(model.writes[i].value);
    end

    foreach (want_seq[key]) begin
      int unsigned count;
      count = seen_seq.exists(key) ? seen_seq[key].size() : 0;
      for (int unsigned n = 0; n < want_seq[key].size(); n++) begin
        if (n >= count) begin
          report($sformatf(
                 "%s: write %0d of bundle %0d (0x%016x) missing",
                 key,
                 n,
                 want_seq[key][n],
                 want_value[key][n]
                 ));
          break;
        end
        if (seen_seq[key][n] != want_seq[key][n] || seen_value[key][n] != want_value[key][n]) begin
          note_earliest(want_seq[key][n]);
          report($sformatf(
                 "%s: write %0d is 0x%016x from bundle %0d, model %s",
                 key,
                 n,
                 seen_value[key][n],
                 seen_seq[key][n],
                 $sformatf(
                   "0x%016x from bundle %0d", want_value[key][n], want_seq[key][n]
                 )
                 ));
          break;
        end
      end
      if (count > want_seq[key].size())
        report($sformatf("%s: %0d writes, model %0d", key, count, want_seq[key].size()));
    end
    foreach (seen_seq[key]) begin
      if (!want_seq.exists(key))
        report($sformatf(
               "%s: %0d writes (first 0x%016x from bundle %0d), model none",
               key,
               seen_seq[key].size(),
               seen_value[key][0],
               seen_seq[key][0]
               ));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stores
  // ---------------------------------------------------------------------------

  function bit [63:0] half_mask(bit [1:0] mask);
    return {{32{mask[1]}}, {32{mask[0]}}};
  endfunction

  function void compare_stores();
    memory_event_t             seen[int unsigned][$];
    ils_model_pkg::store_rec_t want[int unsigned][$];
    reported = 0;
    foreach (ils_monitor_hub::stores[i])
    seen[ils_monitor_hub::stores[i].lane].push_back(ils_monitor_hub::stores[i]);
    foreach (model.stores[i])
    if (model.stores[i].seq < seq_limit) want[model.stores[i].lane].push_back(model.stores[i]);
    for (int unsigned lane = 0; lane < TB_LANES; lane++) begin
      int unsigned seen_count;
      int unsigned want_count;
      seen_count = seen.exists(lane) ? seen[lane].size() : 0;
      want_count = want.exists(lane) ? want[lane].size() : 0;
      if (seen_count != want_count)
        report($sformatf("lane %0d: %0d stores, model %0d", lane, seen_count, want_count));
      for (int unsigned n = 0; n < seen_count && n < want_count; n++) begin
        memory_event_t                    got;
        ils_model_pkg::store_rec_t        exp;
        bit                        [63:0] enabled;
        got     = seen[lane][n];
        exp     = want[lane][n];
        enabled = half_mask(exp.mask);
        if ((got.addr32 >> 1) != (exp.addr32 >> 1) || got.mask != exp.mask ||
            (got.data & enabled) != (exp.data & enabled)) begin
          note_earliest(exp.seq);
          report($sformatf(
                 {
                   "lane %0d store %0d (bundle %0d): word 0x%0x mask %b data 0x%016x,",
                   " model word 0x%0x mask %b data 0x%016x"
                 },
                 lane,
                 n,
                 exp.seq,
                 got.addr32 >> 1,
                 got.mask,
                 got.data & half_mask(
                   got.mask
                 ),
                 exp.addr32 >> 1,
                 exp.mask,
                 exp.data & enabled
                 ));
          break;
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Flag contributions
  // ---------------------------------------------------------------------------

  function void compare_flags();
    bit [4:0] seen[string][$];
    bit [4:0] want[string][$];
    reported = 0;
    foreach (ils_monitor_hub::flags[i]) begin
      flag_event_t contribution;
      longint      seq;
      string       key;
      contribution = ils_monitor_hub::flags[i];
      seq = seq_of_result(contribution.cycle, contribution.slot);
      key = $sformatf("bundle %0d slot %0d lane %0d", seq, contribution.slot, contribution.lane);
      if (seq < 0)
        report($sformatf(
               "flags %b from slot %0d lane %0d in cycle %0d tie to no bundle",
               contribution.flags,
               contribution.slot,
               contribution.lane,
               contribution.cycle
               ));
      seen[key].push_back(contribution.flags);
    end
    foreach (model.flag_contrib[i]) begin
      string key;
      if (model.flag_contrib[i].seq >= seq_limit) continue;
      key = $sformatf(
        "bundle %0d slot %0d lane %0d",
        model.flag_contrib[i].seq,
        model.flag_contrib[i].slot,
        model.flag_contrib[i].lane
      );
      want[key].push_back(model.flag_contrib[i].flags);
    end
    foreach (want[key]) begin
      if (!seen.exists(key)) begin
        report($sformatf("%s: flag contribution %b missing", key, want[key][0]));
      end else if (seen[key].size() != want[key].size() || seen[key][0] != want[key][0]) begin
        report($sformatf(
               "%s: %0d flag contributions, first %b, model %0d, first %b",
               key,
               seen[key].size(),
               seen[key][0],
               want[key].size(),
               want[key][0]
               ));
      end
    end
    foreach (seen[key]) begin
      if (!want.exists(key))
        report($sformatf("%s: flag contribution %b, model none", key, seen[key][0]));
    end
  endfunction

  function void note_earliest(longint seq);
    if (earliest < 0 || seq < earliest) earliest = seq;
  endfunction

  // the first bundle whose result differs, for triage
  function void report_earliest();
    bit [10:0] pc;
    if (earliest < 0 || earliest >= model.issues.size()) return;
    pc = model.issues[earliest].pc;
    ils_tb_log::info(
      $sformatf(
      "earliest differing result from bundle %0d at pc 0x%03x: %032x", earliest, pc, code.image[pc]
      ));
  endfunction

  function void compare_all();
    compare_issues();
    compare_writes();
    compare_stores();
    compare_flags();
    report_earliest();
    ils_tb_log::info($sformatf(
                     "compared %0d issues, %0d writes, %0d stores, %0d flag records",
                     ils_monitor_hub::issues.size(),
                     ils_monitor_hub::writes.size(),
                     ils_monitor_hub::stores.size(),
                     ils_monitor_hub::flags.size()
                     ));
  endfunction
endclass
