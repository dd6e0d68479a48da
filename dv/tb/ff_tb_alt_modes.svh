// SC-flip and list occasions in turn, with aborts in both modes

localparam int unsigned AltOccasions = 4;
localparam int unsigned AltAborted = 2;
localparam int unsigned AltMinRetryLength = 12;

// an abort planned from the model's schedule: ta, the attempt that it ends, and the records that
// the occasion writes up to ta
typedef struct {
  int ta;
  int hyp;
  int retry;
  int core;
  int set;
  int start;
  int select_index;
  int selected_before;
  int kept;
} tb_alt_abort_t;

// hypotheses whose record the model writes by cycle ta, which an abort in ta leaves in place
function automatic int alt_kept(ff_model_occasion m, int ta);
  int kept;
  kept = 0;
  foreach (m.hyps[i]) kept += m.hyps[i].write_cycle >= 0 && m.hyps[i].write_cycle <= ta;
  return kept;
endfunction

// cores that run an attempt in cycle ta
function automatic int alt_busy(ff_model_occasion m, int ta);
  bit [MaxCores-1:0] busy;
  busy = '0;
  foreach (m.hyps[i]) begin
    foreach (m.hyps[i].attempts[j]) begin
      ff_model_attempt at;
      at = m.hyps[i].attempts[j];
      if (at.start_cycle >= 0 && at.start_cycle <= ta && ta <= at.last_cycle) busy[at.core] = 1'b1;
    end
  end
  return $countones(busy);
endfunction

// ta in the middle of a retry, after some record of the occasion, preferring both cores busy
function automatic tb_alt_abort_t alt_retry_abort(ff_model_occasion m);
  tb_alt_abort_t best;
  int best_busy;
  best.ta   = -1;
  best_busy = -1;
  foreach (m.hyps[i]) begin
    for (int j = 1; j < m.hyps[i].attempts.size(); j++) begin
      ff_model_attempt at;
      int ta;
      int busy;
      at = m.hyps[i].attempts[j];
      if (at.start_cycle < 0 || at.length < int'(AltMinRetryLength)) continue;
      ta = at.start_cycle + at.length / 2;
      if (alt_kept(m, ta) == 0) continue;
      busy = alt_busy(m, ta);
      if (busy <= best_busy) continue;
      best_busy = busy;
      best.ta = ta;
      best.hyp = i;
      best.retry = j;
      best.core = at.core;
      best.set = m.hyps[i].set;
      best.start = at.start_cycle;
      best.select_index = -1;
      best.selected_before = 0;
      best.kept = alt_kept(m, ta);
    end
  end
  return best;
endfunction

// ta in the first or second selection cycle of a split other than the first and the last, after some
// record of the occasion, preferring eight live slots before the split, then both cores busy, then
// the split nearest the middle of its attempt's selections
function automatic tb_alt_abort_t alt_select_abort(ff_model_occasion m, bit second);
  tb_alt_abort_t best;
  int best_score;
  int best_offset;
  best.ta = -1;
  best_score = -1;
  best_offset = 0;
  foreach (m.hyps[i]) begin
    ff_model_attempt at;
    if (m.hyps[i].attempts.size() == 0) continue;
    at = m.hyps[i].attempts[0];
    if (at.start_cycle < 0) continue;
    for (int k = 1; k + 1 < at.selects.size(); k++) begin
      int ta;
      int score;
      int offset;
      if (!at.selects[k].split) continue;
      ta = at.decision_cycle(at.selects[k].step) - (second ? 0 : 1);
      if (alt_kept(m, ta) == 0) continue;
      score  = 4 * ($countones(at.selects[k-1].slot_live) == NumSlots) + alt_busy(m, ta);
      offset = 2 * k > at.selects.size() ? 2 * k - at.selects.size() : at.selects.size() - 2 * k;
      if (score < best_score || score == best_score && offset >= best_offset) continue;
      best_score = score;
      best_offset = offset;
      best.ta = ta;
      best.hyp = i;
      best.retry = 0;
      best.core = at.core;
      best.set = m.hyps[i].set;
      best.start = at.start_cycle;
      best.select_index = k;
      best.selected_before = at.decision_cycle(at.selects[k-1].step);
      best.kept = alt_kept(m, ta);
    end
  end
  return best;
endfunction

// the hypothesis of occasion index whose first attempt is the first on a core and set, else null
function automatic ff_model_hyp alt_first_on(int unsigned index, int core, int set);
  ff_model_hyp first;
  first = null;
  if (index >= scoreboard.started.size()) return null;
  foreach (scoreboard.started[index].model.hyps[i]) begin
    ff_model_hyp h;
    h = scoreboard.started[index].model.hyps[i];
    if (h.attempt_start < 0 || h.core != core || h.set != set) continue;
    if (first == null || h.attempt_start < first.attempt_start) first = h;
  end
  return first;
endfunction

task automatic test_alt_modes();
  tb_occasion plan[$];
  ff_model_occasion predicted[AltAborted];
  tb_alt_abort_t abort_plan[AltAborted];
  int unsigned index;
  int unsigned records_before;
  string phase;
  int gap;
  bit second;

  need_vectors();
  if (vectors.size() != AltOccasions) begin
    $fatal(1, "%0d occasion files, the test takes %0d", vectors.size(), AltOccasions);
  end
  for (int o = 0; o < int'(AltOccasions); o++) begin
    mode_e want;
    want = o % 2 ? ModeList : ModeFlip;
    plan.push_back(vectors[o]);
    if (plan[o].set.mode != want || plan[o].hyps() > ModelRobDepth / 2) begin
      $fatal(1, "%s: mode %0d with %0d hypotheses, the test takes mode %0d with at most %0d",
             plan[o].label, plan[o].set.mode, plan[o].hyps(), want, ModelRobDepth / 2);
    end
    if (want == ModeFlip && plan[o].set.retries == 0) $fatal(1, "%s has T = 0", plan[o].label);
  end
  if ($value$plusargs("READ_GAP=%d", gap)) begin
    read_mode = ReadRandom;
    max_read_gap = gap;
  end
  if (!$value$plusargs("PHASE=%s", phase)) phase = "second";
  if (phase != "first" && phase != "second") $fatal(1, "unknown selection cycle %s", phase);
  second = phase == "second";

  // with at most half the reorder buffer in each occasion, records of the occasion before never
  // hold back a prep, so each occasion keeps the schedule of a run on its own whatever the sink does
  predicted[0] = predict(plan[0]);
  predicted[1] = predict_list(plan[1]);
  abort_plan[0] = alt_retry_abort(predicted[0]);
  abort_plan[1] = alt_select_abort(predicted[1], second);
  foreach (abort_plan[o]) begin
    if (abort_plan[o].ta < 0) $fatal(1, "no abort point in %s", plan[o].label);
    $display(
        "occasion %0d (%s): ta in occasion cycle %0d, in %s %0d of hyp %0d on core %0d set %0d from cycle %0d, %0d cores busy, %0d records kept",
        o, o ? "list" : "SC-flip", abort_plan[o].ta, o ? "selection" : "retry",
        o ? abort_plan[o].select_index : abort_plan[o].retry, abort_plan[o].hyp,
        abort_plan[o].core, abort_plan[o].set, abort_plan[o].start, alt_busy(
        predicted[o], abort_plan[o].ta), abort_plan[o].kept);
  end

  index = monitor.starts.size();
  records_before = scoreboard.records_read;
  fork
    arm_all(plan, 0);
    begin
      foreach (plan[o]) source.send(plan[o]);
    end
    begin
      for (int o = 0; o < int'(AltAborted); o++) begin
        longint unsigned start;
        wait_start(index + o, start);
        abort_at(plan[o].number, start + longint'(abort_plan[o].ta) - AbortLatency);
      end
    end
  join
  wait_records(records_before + plan_records(plan));
  alt_check(plan, index, abort_plan);
endtask

// what the run must show beside the lockstep comparison
function automatic void alt_check(tb_occasion plan[$], int unsigned index,
                                  tb_alt_abort_t abort_plan[AltAborted]);
  if (scoreboard.started.size() != index + AltOccasions) begin
    fail($sformatf(
         "%0d occasions started, expected %0d", scoreboard.started.size() - index, AltOccasions));
    return;
  end
  for (int o = 0; o < int'(AltOccasions); o++) begin
    mode_e want;
    want = o % 2 ? ModeList : ModeFlip;
    if (scoreboard.started[index+o].model.set.mode != want) begin
      fail($sformatf(
           "occasion %0d took mode %0d", plan[o].number, scoreboard.started[index+o].model.set.mode
           ));
    end
    alt_check_aborts(plan[o], index + o, o < int'(AltAborted) ? abort_plan[o].ta : -1);
    alt_check_records(plan[o], index + o, o < int'(AltAborted) ? abort_plan[o].kept : -1);
    alt_check_attempts(plan[o], index + o, want);
  end
  for (int o = 0; o < int'(AltAborted); o++) alt_check_aborted(plan[o], index + o, abort_plan[o]);
  for (int o = 1; o < int'(AltOccasions); o++) alt_check_change(plan[o], index + o);
endfunction

// one abort in ta of an aborted occasion, none in the others
function automatic void alt_check_aborts(tb_occasion occ, int unsigned occ_index, int ta);
  int seen;
  seen = 0;
  foreach (monitor.aborts[i]) begin
    if (monitor.aborts[i].occ_index != occ_index) continue;
    seen++;
    if (monitor.aborts[i].cycle != longint'(ta)) begin
      fail($sformatf(
           "occasion %0d: ta in occasion cycle %0d, planned %0d",
           occ.number,
           monitor.aborts[i].cycle,
           ta
           ));
    end
  end
  if (seen != (ta >= 0 ? 1 : 0)) begin
    fail($sformatf(
         "occasion %0d: %0d aborts took effect, expected %0d", occ.number, seen, ta >= 0 ? 1 : 0));
  end
endfunction

// one record a hypothesis, the kept ones and ABORTED ones of an aborted occasion, and a FOUND record
// in every occasion that is not aborted
function automatic void alt_check_records(tb_occasion occ, int unsigned occ_index, int kept);
  int unsigned total;
  int unsigned aborted;
  int unsigned found;
  int unsigned verdicts;
  total = 0;
  aborted = 0;
  found = 0;
  verdicts = 0;
  foreach (records_seen[i]) begin
    if (records_seen[i].occasion != 8'(occ.number)) continue;
    total++;
    aborted += records_seen[i].status == StatusAborted;
    found += records_seen[i].status inside {StatusFound, StatusDuplicate};
    verdicts += records_seen[i].status inside {StatusFound, StatusFailed, StatusDuplicate};
  end
  $display("occasion %0d: %0d records, %0d FOUND, %0d FOUND or FAILED, %0d ABORTED", occ.number,
           total, found, verdicts, aborted);
  if (total != occ.hyps() || total != scoreboard.started[occ_index].hyps) begin
    fail($sformatf("occasion %0d: %0d records for %0d hypotheses", occ.number, total, occ.hyps()));
  end
  if (verdicts == 0) fail($sformatf("occasion %0d completed no hypothesis", occ.number));
  if (kept < 0) begin
    if (aborted != 0) fail($sformatf("occasion %0d: ABORTED records without an abort", occ.number));
    if (found == 0) fail($sformatf("occasion %0d: no FOUND record", occ.number));
  end else if (total - aborted != kept || aborted == 0) begin
    fail($sformatf(
         "occasion %0d: %0d records kept and %0d ABORTED, the schedule gives %0d kept",
         occ.number,
         total - aborted,
         aborted,
         kept
         ));
  end
endfunction

// every attempt in the model's cycles and core, retries in SC-flip mode and selections of eight
// live slots in list mode
function automatic void alt_check_attempts(tb_occasion occ, int unsigned occ_index, mode_e mode);
  int unsigned retries;
  int unsigned full_lists;
  retries = 0;
  full_lists = 0;
  foreach (scoreboard.started[occ_index].model.hyps[i]) begin
    ff_model_hyp h;
    h = scoreboard.started[occ_index].model.hyps[i];
    for (int j = 0; j < h.made; j++) begin
      if (h.attempts[j].aborted) continue;
      at_expect(occ_index, h, h.attempts[j], 1'b0, $sformatf("occasion %0d", occ.number));
    end
  end
  foreach (monitor.attempts[i]) begin
    if (monitor.attempts[i].occ_index != occ_index) continue;
    retries += monitor.attempts[i].retry != 0;
    foreach (monitor.attempts[i].selection[s]) begin
      full_lists += monitor.attempts[i].selection[s].slot_live == '1;
    end
  end
  if (mode == ModeFlip && retries == 0) fail($sformatf("occasion %0d showed no retry", occ.number));
  if (mode == ModeList && full_lists == 0) begin
    fail($sformatf("occasion %0d showed no selection with eight live slots", occ.number));
  end
endfunction

// the planned attempt ended by the abort in ta, with the selections before ta shown
function automatic void alt_check_aborted(tb_occasion occ, int unsigned occ_index,
                                          tb_alt_abort_t a);
  int i;
  i = at_seen(occ_index, a.hyp, a.retry);
  if (i < 0) begin
    fail($sformatf("occasion %0d: hyp %0d attempt %0d never started", occ.number, a.hyp, a.retry));
    return;
  end
  if (!monitor.attempts[i].aborted || monitor.attempts[i].stop != longint'(a.ta) ||
      monitor.attempts[i].start != longint'(a.start) || monitor.attempts[i].core != a.core) begin
    fail($sformatf(
         "occasion %0d: hyp %0d attempt %0d on core %0d in cycles %0d to %0d (aborted %0d), planned core %0d from %0d aborted in %0d",
         occ.number,
         a.hyp,
         a.retry,
         monitor.attempts[i].core,
         monitor.attempts[i].start,
         monitor.attempts[i].stop,
         monitor.attempts[i].aborted,
         a.core,
         a.start,
         a.ta
         ));
  end
  if (a.select_index >= 0 && (monitor.attempts[i].selection.size() != a.select_index ||
      monitor.attempts[i].selection[$].cycle != longint'(a.selected_before))) begin
    fail($sformatf(
         "occasion %0d: hyp %0d showed %0d selections before ta, expected %0d",
         occ.number,
         a.hyp,
         monitor.attempts[i].selection.size(),
         a.select_index
         ));
  end
  if (alt_first_on(occ_index + 1, a.core, a.set) == null) begin
    fail($sformatf(
         "occasion %0d: no attempt after the abort on core %0d set %0d", occ.number, a.core, a.set
         ));
  end
endfunction

// the first attempt on every core and set that both occasions of a mode change use, in the model's
// cycles, with every core taking part on both sides
function automatic void alt_check_change(tb_occasion occ, int unsigned occ_index);
  for (int c = 0; c < int'(TbCfg.num_cores); c++) begin
    int shared;
    shared = 0;
    for (int s = 0; s < int'(NumSets); s++) begin
      ff_model_hyp earlier;
      ff_model_hyp after;
      earlier = null;
      foreach (scoreboard.started[occ_index-1].model.hyps[i]) begin
        ff_model_hyp h;
        h = scoreboard.started[occ_index-1].model.hyps[i];
        if (h.attempt_start >= 0 && h.core == c && h.set == s) earlier = h;
      end
      after = alt_first_on(occ_index, c, s);
      if (earlier == null || after == null) continue;
      shared++;
      if (after.attempts[0].aborted) continue;
      at_expect(occ_index, after, after.attempts[0], 1'b0, $sformatf(
                "first attempt on core %0d set %0d after the mode change", c, s));
    end
    if (shared == 0) begin
      fail($sformatf(
           "occasion %0d: no set of core %0d used on both sides of the mode change", occ.number, c
           ));
    end
  end
endfunction
