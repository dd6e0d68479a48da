// list-mode stress scenarios of ff_scf_ue_tb, selected by +TEST=name

// cases a scenario reached in the design, by name
int unsigned stress_seen[string];

// the first split of hypothesis 0 in list_stop_range, and the LIST_STOP at which it goes on
int stop_first_bit;
int stop_edge;

function automatic void stress_note(string name);
  if (stress_seen.exists(name)) stress_seen[name]++;
  else stress_seen[name] = 1;
endfunction

function automatic void stress_expect(string name);
  if (!stress_seen.exists(name)) fail($sformatf("the scenario never reached: %s", name));
endfunction

function automatic void stress_report();
  foreach (stress_seen[name]) $display("reached %0d times: %s", stress_seen[name], name);
endfunction

// eight enabled entries with distinct values, two of them at the ends of the RNTI range
function automatic void stress_rntis(tb_occasion occ);
  int unsigned low;
  int unsigned high;
  occ.enable_rntis(NumRnti);
  low  = $urandom_range(NumRnti - 1);
  high = (low + $urandom_range(NumRnti - 1, 1)) % NumRnti;
  for (int i = 0; i < NumRnti; i++) begin
    bit clash;
    if (i == int'(low)) occ.set.rnti[i].rnti = 16'h0000;
    else if (i == int'(high)) occ.set.rnti[i].rnti = 16'hFFFF;
    else begin
      do begin
        occ.set.rnti[i].rnti = 16'($urandom_range(16'hFFFE, 1));
        clash = 1'b0;
        for (int j = 0; j < i; j++) if (occ.set.rnti[j].rnti == occ.set.rnti[i].rnti) clash = 1'b1;
      end while (clash);
    end
  end
endfunction

function automatic int size_index(tb_occasion occ, int unsigned a);
  for (int z = 0; z < NumSizes; z++) begin
    if (occ.set.size[z].valid && occ.set.size[z].a == AWidth'(a)) return z;
  end
  $fatal(1, "no SIZE entry for A = %0d", a);
  return -1;
endfunction

// the six codes of the specification by N and rate matching, -1 for an invalid one
function automatic int code_class(ff_model_code code);
  if (!code.valid) return -1;
  case (code.n)
    128: return code.mode == RmPuncturing ? 0 : 1;
    256: return code.mode == RmPuncturing ? 2 : 3;
    default: return code.mode == RmPuncturing ? 4 : 5;
  endcase
endfunction

function automatic string class_name(int k);
  string names[6] = '{
      "N = 128 punctured",
      "N = 128 shortened",
      "N = 256 punctured",
      "N = 256 shortened",
      "N = 512 punctured",
      "N = 512 repeated"
  };
  return names[k];
endfunction

// candidates of every code class in turn over sizes from the four bands of A, noise below, and a
// DCI on most candidates under the RNTI entries in turn, clean or noisy
function automatic tb_occasion codes_occasion(int unsigned hyps_max, inout int unsigned next_rnti);
  tb_occasion  occ;
  int unsigned low        [NumSizes] = '{12, 24, 71, 85};
  int unsigned high       [NumSizes] = '{23, 70, 84, 140};
  int unsigned class_level[       6] = '{1, 1, 2, 2, 4, 8};
  int unsigned class_band [       6] = '{0, 1, 1, 3, 0, 0};
  int          band       [ NumCand];
  int unsigned cce;
  int unsigned total;
  int unsigned first;
  int unsigned used;
  occ = new();
  stress_rntis(occ);
  for (int z = 0; z < NumSizes; z++) begin
    occ.set.size[z] = '{valid: 1'b1, a: AWidth'($urandom_range(high[z], low[z]))};
  end
  cce   = 0;
  total = 0;
  used  = 0;
  first = $urandom_range(5);
  for (int c = 0; c < NumCand && total < hyps_max; c++) begin
    int unsigned k;
    int unsigned level;
    int unsigned mask;
    k = (first + c) % 6;
    level = class_level[k];
    if (k == 5 && $urandom_range(1)) level = 16;
    band[c] = k >= 4 ? $urandom_range(NumSizes - 1) : class_band[k];
    mask = 1 << band[c];
    if ($urandom_range(2) == 0) mask |= $urandom_range(15);
    if (total + popcount4(NumSizes'(mask)) > hyps_max) mask = 1 << band[c];
    if (cce % level != 0) cce += level - cce % level;
    if (cce + level > NumCce) break;
    occ.set.cand[c] = '{
        level: LevelWidth'(level),
        start_cce: CceWidth'(cce),
        size_mask: NumSizes'(mask)
    };
    cce += level;
    total += popcount4(NumSizes'(mask));
    used++;
  end
  occ.noise(cce, $urandom_range(32, 4));

  for (int c = 0; c < int'(used); c++) begin
    real mean;
    if ($urandom_range(4) == 0) continue;
    mean = $urandom_range(3) == 0 ? real'($urandom_range(50, 15)) / 10.0 :
        real'($urandom_range(16, 8));
    put_word(occ, c, band[c], next_rnti % NumRnti, mean);
    next_rnti++;
  end
  occ.label = $sformatf("%0d hypotheses of every code class", total);
  return occ;
endfunction

// random list occasions over every code class, with every RNTI entry carrying a DCI, and more
// occasions while the model has not found a DCI under every entry; the model's attempt lengths are
// checked against the step walk
function automatic void plan_list_codes(inout tb_occasion plan[$]);
  int unsigned count;
  int unsigned next_rnti;
  bit [NumRnti-1:0] found;
  pm_t stops[6] = '{16'd0, 16'd1, 16'd200, 16'h7FFF, 16'hFFFE, 16'hFFFF};
  if (!$value$plusargs("OCCASIONS=%d", count)) count = 4;
  source.stall_percent = 30;
  read_mode = ReadRandom;
  max_read_gap = 40;
  next_rnti = $urandom_range(NumRnti - 1);
  found = '0;
  for (int i = 0; i < int'(count) + 4 && (i < int'(count) || found != '1); i++) begin
    tb_occasion occ;
    ff_model_occasion m;
    occ = codes_occasion($urandom_range(14, 8), next_rnti);
    make_list(occ);
    occ.set.retries = RetryWidth'($urandom_range(MaxRetries));
    if ($urandom_range(2) == 0) occ.set.list_stop = stops[$urandom_range(5)];
    m = predict_list(occ);
    foreach (m.hyps[h])
    if (m.hyps[h].record.status == StatusFound) found[m.hyps[h].record.rnti_idx] = 1'b1;
    plan.push_back(occ);
  end
  if (found != '1) $fatal(1, "the model finds DCIs under RNTI entries %b only", found);
endfunction

// list attempts ended in every code class, and DCIs found under every RNTI entry
function automatic void expect_list_codes();
  bit [NumRnti-1:0] found;
  found = '0;
  foreach (monitor.attempts[i]) begin
    ff_model_hyp h;
    if (!monitor.attempts[i].closed || monitor.attempts[i].aborted) continue;
    if (scoreboard.started[monitor.attempts[i].occ_index].model.set.mode != ModeList) continue;
    h = scoreboard.model_hyp(monitor.attempts[i].occ_index, monitor.attempts[i].hyp);
    if (h == null || code_class(h.code) < 0) continue;
    stress_note({"list attempt of ", class_name(code_class(h.code))});
  end
  for (int k = 0; k < 6; k++) stress_expect({"list attempt of ", class_name(k)});
  foreach (records_seen[i]) begin
    if (records_seen[i].status inside {StatusFound, StatusDuplicate}) begin
      found[records_seen[i].rnti_idx] = 1'b1;
    end
  end
  $display("DCIs found under RNTI entries %b", found);
  if (found != '1) fail($sformatf("DCIs found under RNTI entries %b only", found));
endfunction

// the same occasion at LIST_STOP values from 0 to 0xFFFF, with the value one below and at the
// smallest PM of hypothesis 0's first split less its bit index, so that the first of the two stops
// the attempt at its first split and the second does not; hypothesis 0 is noise at N = 512, and
// hypotheses 1 and 4 carry noiseless DCIs that pass at any value
function automatic tb_occasion stop_range_occasion(output int first_bit, output int threshold);
  for (int draws = 0; draws < 40; draws++) begin
    tb_occasion occ;
    ff_model_occasion m;
    ff_model_attempt at;
    int open_pm;
    occ = at_occasion('{4, 8, 16, 2, 1, 4}, '{140, 40, 64, 100, 40, 64}, 0);
    occ.noise(occ.llr.size() / CceLlrs, $urandom_range(32, 16));
    stress_rntis(occ);
    rv_put_dci(occ, 1, size_index(occ, 40), 3, rv_payload(40));
    put_word(occ, 2, size_index(occ, 64), 5, 3.0);
    put_word(occ, 3, size_index(occ, 100), 0, 6.0);
    rv_put_dci(occ, 4, size_index(occ, 40), 7, rv_payload(40));
    make_list(occ);
    occ.set.list_stop = ModelListStopOff;
    m = predict_list(occ);
    at = m.hyps[0].attempts[0];
    first_bit = -1;
    open_pm = -1;
    foreach (at.selects[s]) begin
      if (!at.selects[s].split) continue;
      first_bit = at.selects[s].bit_index;
      for (int r = 0; r < NumSlots; r++) begin
        if (!at.selects[s].slot_live[r] || at.selects[s].slot_flag[r]) continue;
        if (open_pm < 0 || int'(at.selects[s].slot_pm[r]) < open_pm)
          open_pm = at.selects[s].slot_pm[r];
      end
      break;
    end
    if (first_bit < 0 || open_pm < 0) continue;
    threshold = open_pm - first_bit;
    if (threshold < 1) continue;
    $display("hyp 0: first split at bit %0d with smallest PM %0d, LIST_STOP edge %0d", first_bit,
             open_pm, threshold);
    return occ;
  end
  $fatal(1, "no noise draw whose first split is over its bound");
  return null;
endfunction

function automatic void plan_list_stop_range(inout tb_occasion plan[$]);
  tb_occasion base;
  int first_bit;
  int threshold;
  pm_t values[$];
  base = stop_range_occasion(first_bit, threshold);
  values = '{
      16'd0,
      16'd1,
      pm_t'(threshold - 1),
      pm_t'(threshold),
      16'h7FFF,
      16'h8000,
      16'hFF00,
      16'hFFF0,
      16'hFFFE,
      16'hFFFF
  };
  stop_first_bit = first_bit;
  stop_edge = threshold;
  foreach (values[i]) begin
    tb_occasion occ;
    occ = base.copy();
    occ.set.list_stop = values[i];
    plan.push_back(occ);
  end
  read_mode = ReadRandom;
  max_read_gap = 20;
endfunction

// the first split stops hypothesis 0 one below the edge and not at it, the noiseless DCIs pass at
// every value, and from LIST_STOP 0xFF00 no attempt stops while an unflagged path is live
function automatic void expect_list_stop_range(tb_occasion plan[$], int unsigned base);
  foreach (plan[i]) begin
    int  k;
    pm_t value;
    value = plan[i].set.list_stop;
    k = at_seen(base + i, 0, 0);
    if (k < 0) begin
      fail($sformatf("LIST_STOP %0d: hyp 0 never ran", value));
      continue;
    end
    if (int'(value) == stop_edge - 1) begin
      if (monitor.attempts[k].stop_bit == stop_first_bit && !monitor.attempts[k].pass)
        stress_note("stop at the first split one below the edge");
      else fail($sformatf("LIST_STOP %0d: hyp 0 went past its first split", value));
    end
    if (int'(value) == stop_edge) begin
      if (monitor.attempts[k].stop_bit > stop_first_bit)
        stress_note("first split passed at the edge");
      else fail($sformatf("LIST_STOP %0d: hyp 0 stopped at its first split", value));
    end
    foreach (monitor.attempts[j]) begin
      tb_select_t last;
      if (monitor.attempts[j].occ_index != base + i || !monitor.attempts[j].closed ||
          monitor.attempts[j].aborted || monitor.attempts[j].pass || value < 16'hFF00)
        continue;
      if (monitor.attempts[j].selection.size() == 0) continue;
      last = monitor.attempts[j].selection[$];
      if ((last.slot_live & ~last.slot_flag) != '0) begin
        fail($sformatf(
             "LIST_STOP %0d: hyp %0d stopped at bit %0d with an unflagged path",
             value,
             monitor.attempts[j].hyp,
             monitor.attempts[j].stop_bit
             ));
      end else stress_note("high LIST_STOP: stop with every path flagged");
    end
  end
  foreach (records_seen[i]) begin
    foreach (plan[p]) begin
      if (records_seen[i].occasion != 8'(plan[p].number) || !(records_seen[i].hyp inside {1, 4}))
        continue;
      if (records_seen[i].status != StatusFound ||
          records_seen[i].payload != plan[p].word[records_seen[i].hyp][records_seen[i].size_idx].payload) begin
        fail($sformatf(
             "LIST_STOP %0d: noiseless DCI not found: %s",
             plan[p].set.list_stop,
             record_text(
                 records_seen[i]
             )
             ));
      end else if (plan[p].set.list_stop == 0) stress_note("noiseless DCI found at LIST_STOP 0");
    end
  end
  stress_expect("stop at the first split one below the edge");
  stress_expect("first split passed at the edge");
  stress_expect("noiseless DCI found at LIST_STOP 0");
  stress_expect("high LIST_STOP: stop with every path flagged");
endfunction

// short hypotheses at N = 128 and 256, noise with DCIs on half of them, in one mode
function automatic tb_occasion short_occasion(int unsigned hyps, mode_e mode);
  tb_occasion  occ;
  int unsigned cce;
  pm_t         stops[4] = '{16'd32, 16'd0, 16'd100, 16'hFFFF};
  occ = new();
  stress_rntis(occ);
  occ.set.retries = RetryWidth'($urandom_range(MaxRetries));
  occ.set.size[0] = '{valid: 1'b1, a: 8'd12};
  occ.set.size[1] = '{valid: 1'b1, a: 8'd40};
  occ.set.size[2] = '{valid: 1'b1, a: 8'd24};
  cce = 0;
  for (int c = 0; c < int'(hyps); c++) begin
    int unsigned level;
    level = c % 2 ? 2 : 1;
    if (cce % level != 0) cce++;
    occ.set.cand[c] = '{
        level: LevelWidth'(level),
        start_cce: CceWidth'(cce),
        size_mask: NumSizes'(level == 2 ? 2 : c % 4 ? 4 : 1)
    };
    cce += level;
  end
  occ.noise(cce, 20);
  for (int c = 0; c < int'(hyps); c++) begin
    if ($urandom_range(1)) begin
      put_word(occ, c, occ.set.cand[c].level == 2 ? 1 : c % 4 ? 2 : 0, $urandom_range(NumRnti - 1),
               real'($urandom_range(16, 5)));
    end
  end
  if (mode == ModeList) begin
    make_list(occ);
    occ.set.list_stop = stops[$urandom_range(3)];
  end
  occ.label = $sformatf("%0d short hypotheses, %s", hyps, mode == ModeList ? "list" : "SC-flip");
  return occ;
endfunction

// records the sink can hold with nothing read: the FIFO or the ring with its staging entries, the
// FIFO writer's record, the duplicate check's record and the reorder buffer
function automatic int unsigned sink_capacity();
`ifdef FF_TB_UE2
  return ring_records() + ModelRingStaged + 1 + ModelRobDepth;
`else
  return ModelFifoRecords + 1 + 1 + ModelRobDepth;
`endif
endfunction

// reads records at a random pace until `count` have been read since the test began
task automatic read_to(input int unsigned count);
  while (scoreboard.records_read < count) begin
    int unsigned waiting;
    bit done;
    records_waiting(waiting);
    if (waiting == 0) begin
      repeat ($urandom_range(20, 1)) @(posedge clk);
      continue;
    end
    read_record(done);
    repeat ($urandom_range(max_read_gap)) @(posedge clk);
  end
endtask

// occasions that change mode, or LIST_STOP, with the reader held so that the records of the
// occasions before fill the sink and the reorder buffer exactly when the next one starts; the
// reader then waits a while longer, so the new occasion's prep stage waits for records of the
// other mode to retire, and the list occasion of the LIST_STOP change is aborted in that wait
task automatic test_list_mode_rob();
  tb_occasion plan[$];
  int unsigned sizes[$];
  mode_e modes[6] = '{ModeFlip, ModeList, ModeFlip, ModeList, ModeList, ModeFlip};
  int unsigned base;
  int unsigned read_start;
  int unsigned capacity;
  int unsigned total;
`ifdef FF_TB_UE2
  sizes = '{12, 10, 8, 8, 6, 6};
`else
  sizes = '{24, 20, 16, 16, 12, 12};
`endif
  foreach (modes[i]) plan.push_back(short_occasion(sizes[i], modes[i]));
  while (plan[4].set.list_stop == plan[3].set.list_stop) plan[4].set.list_stop++;
  capacity = sink_capacity();
  total = plan_records(plan);
  max_read_gap = 30;
  reader_on = 1'b0;
  base = monitor.starts.size();
  read_start = scoreboard.records_read;
  $display("%0d records in %0d occasions, %0d held by the sink and the reorder buffer", total,
           plan.size(), capacity);
  fork
    arm_all(plan, 0);
    begin
      foreach (plan[i]) source.send(plan[i]);
    end
    begin
      int unsigned sum;
      sum = 0;
      foreach (plan[i]) begin
        if (i > 0 && (plan[i].set.mode != plan[i-1].set.mode ||
                      plan[i].set.mode == ModeList && plan[i].set.list_stop != plan[i-1].set.list_stop)) begin
          longint unsigned waited;
          string change;
          int unsigned held;
          if (sum > capacity) read_to(read_start + sum - capacity);
          waited = 0;
          while (monitor.starts.size() <= base + i) begin
            @(posedge clk);
            waited++;
            if (waited > 40_000) begin
              fail($sformatf(
                   "occasion %0d did not start with %0d records unread",
                   i,
                   sum + read_start - scoreboard.records_read
                   ));
              read_to(scoreboard.records_read + 1);
              waited = 0;
            end
          end
          @(negedge clk);
          held = scoreboard.sched.rob.size();
          change = plan[i].set.mode == plan[i-1].set.mode ? "LIST_STOP change" :
              plan[i].set.mode == ModeList ? "change to list mode" : "change to SC-flip mode";
          $display("occasion %0d starts with %0d records in the reorder buffer (%s)", i, held,
                   change);
          if (held >= ModelRobDepth) stress_note({change, " with the reorder buffer full"});

          // the list occasion of the LIST_STOP change is aborted while its prep stage waits for
          // room in the reorder buffer
          if (i == 4) begin
            repeat ($urandom_range(700, 100)) @(posedge clk);
            reg_write(RegAbort, 32'(monitor.starts[base+i].occasion));
          end
          repeat ($urandom_range(1500, 200)) @(posedge clk);
        end
        sum += plan[i].hyps();
      end
      read_to(read_start + total);
    end
  join
  reader_on = 1'b1;
  begin
    ff_model_occasion m;
    int unsigned waiting;
    m = scoreboard.started[base+4].model;
    waiting = 0;
    foreach (m.hyps[h])
    waiting += m.hyps[h].record.status == StatusAborted && m.hyps[h].prep_start < 0;
    if (waiting == m.hyps.size()) stress_note("abort of a list occasion before its first prep");
  end
  stress_expect("abort of a list occasion before its first prep");
  stress_expect("change to list mode with the reorder buffer full");
  stress_expect("change to SC-flip mode with the reorder buffer full");
  stress_expect("LIST_STOP change with the reorder buffer full");
endtask

// model run of an occasion and the cycle its last record is written
function automatic int last_write(ff_model_occasion m);
  int last;
  last = -1;
  foreach (m.hyps[i]) if (m.hyps[i].write_cycle > last) last = m.hyps[i].write_cycle;
  return last;
endfunction

// an occasion cycle for ta at a point of the model's schedule, or -1: the start or last cycle
// of a prep, a cycle in which the prep stage waits for a usable set, the start, first step,
// last cycle or verdict of an attempt, a selection cycle, or any cycle of an attempt
function automatic int stress_abort_cycle(ff_model_occasion m, string kind);
  int choices[$];
  int last;
  last = last_write(m);
  foreach (m.hyps[i]) begin
    ff_model_hyp h;
    ff_model_attempt at;
    h = m.hyps[i];
    case (kind)
      "prep": if (h.prep_start >= 0) choices.push_back(h.prep_start + $urandom_range(40, 12));
      "prep_end": if (h.prep_start >= 0) choices.push_back(h.ready - 1);
      "prep_wait": begin
        if (i > 0 && h.prep_start >= 0 && m.hyps[i-1].ready >= 0 && h.prep_start > m.hyps[i-1].ready)
          choices.push_back($urandom_range(h.prep_start - 1, m.hyps[i-1].ready));
      end
      default: begin
        if (h.attempt_start < 0) continue;
        at = h.attempts[0];
        case (kind)
          "start": choices.push_back(at.start_cycle + $urandom_range(1));
          "last":  choices.push_back(at.last_cycle + 1);
          "select": begin
            if (at.selects.size() != 0) begin
              choices.push_back(at.decision_cycle(
                                at.selects[$urandom_range(at.selects.size()-1)].step
                                ) - $urandom_range(1));
            end
          end
          default: choices.push_back($urandom_range(at.last_cycle, at.start_cycle));
        endcase
      end
    endcase
  end
  for (int i = choices.size() - 1; i >= 0; i--) begin
    if (choices[i] < 8 || choices[i] > last) choices.delete(i);
  end
  if (choices.size() == 0) return -1;
  return choices[$urandom_range(choices.size()-1)];
endfunction

// the hypothesis of the model's run whose prep starts last, at least twelve cycles before
// cycle x, or -1 for none
function automatic int prep_anchor(ff_model_occasion m, int x);
  int best;
  best = -1;
  foreach (m.hyps[h]) begin
    if (m.hyps[h].prep_start < 0 || m.hyps[h].prep_start + 12 > x) continue;
    if (best < 0 || m.hyps[h].prep_start > m.hyps[best].prep_start) best = h;
  end
  return best;
endfunction

// occasion cycle of the prep start of hypothesis h in the occasion started index-th, or -1 once
// the model has written its record without a prep
task automatic wait_prep(input int unsigned index, input int h, output int at);
  forever begin
    ff_model_hyp model;
    foreach (monitor.preps[p]) begin
      if (monitor.preps[p].occ_index == index && monitor.preps[p].hyp == h) begin
        at = int'(monitor.preps[p].cycle);
        return;
      end
    end
    model = scoreboard.model_hyp(index, h);
    if (model != null && model.written && model.prep_start < 0) begin
      at = -1;
      return;
    end
    @(posedge clk);
  end
endtask

// arms the occasions in turn and aborts occasion i at the point of its schedule in cycle ta[i] of
// the model's run pred[i] (none for -1); ta is taken relative to the prep start of a hypothesis
// shortly before it, since the design's schedule can shift with the sink, and ta[i] returns the
// cycle aimed at; the next arm waits for the abort write, so that the write finds the bus free
task automatic stress_run(input tb_occasion plan[$], input ff_model_occasion pred[$], ref int ta[$],
                          output int unsigned base);
  int unsigned read_start;
  base = monitor.starts.size();
  read_start = scoreboard.records_read;
  fork
    begin
      foreach (plan[i]) source.send(plan[i]);
    end
    begin
      foreach (plan[i]) begin
        bit done;
        longint unsigned start;
        int anchor;
        int at;
        arm(plan[i], done);
        if (!done) fail($sformatf("occasion %0d was not armed", i));
        if (ta[i] < 0) continue;
        wait_start(base + i, start);
        anchor = prep_anchor(pred[i], ta[i]);
        if (anchor >= 0) begin
          wait_prep(base + i, anchor, at);
          if (at < 0) begin
            fail($sformatf(
                 "occasion %0d: hyp %0d, the abort's reference, was never prepped", i, anchor));
            ta[i] = -1;
            continue;
          end
          ta[i] = at + ta[i] - pred[i].hyps[anchor].prep_start;
        end
        abort_at(monitor.starts[base+i].occasion, start + longint'(ta[i]) - AbortLatency);
      end
    end
  join
  wait_records(read_start + plan_records(plan));
endtask

// whether the abort of occasion index took effect in occasion cycle ta
function automatic bit abort_seen(int unsigned index, int ta);
  foreach (monitor.aborts[i]) begin
    if (monitor.aborts[i].occ_index == index && monitor.aborts[i].cycle == longint'(ta))
      return 1'b1;
  end
  return 1'b0;
endfunction

// what the lockstep model did in an aborted or deadline-cut occasion
function automatic void classify_cut(int unsigned index, int ta);
  ff_model_occasion m;
  bit list;
  m = scoreboard.started[index].model;
  list = m.set.mode == ModeList;
  foreach (m.hyps[i]) begin
    ff_model_hyp h;
    h = m.hyps[i];
    if (h.record.status == StatusSkipped) begin
      if (h.prep_start >= 0) stress_note({list ? "list" : "SC-flip", " skip at dispatch"});
      else stress_note({list ? "list" : "SC-flip", " skip in the prep stage"});
    end
    if (!list || ta < 0) continue;
    foreach (h.attempts[j]) if (h.attempts[j].aborted) stress_note("list attempt aborted");
    if (h.record.status == StatusAborted && h.prep_start < 0 && i > 0 &&
        m.hyps[i-1].prep_start >= 0 && m.hyps[i-1].ready < ta && h.write_cycle == ta)
      stress_note("abort while the prep stage waits for a usable set");
    if (h.record.status == StatusAborted && h.prep_start >= 0 && h.ready > ta)
      stress_note("abort of a list prep in flight");
    if (h.attempt_last == ta - 1 && h.record.status inside {StatusFound, StatusFailed})
      stress_note("list verdict kept in ta");
  end
endfunction

// a DEADLINE just before the prep of some hypothesis at which the prep stage itself skips a
// hypothesis, with the model's run at it
function automatic bit prep_deadline(tb_occasion occ, inout ff_model_occasion m);
  ff_model_occasion unbounded;
  unbounded = m;
  foreach (unbounded.hyps[k]) begin
    if (k == 0 || unbounded.hyps[k].prep_start <= 1) continue;
    for (int back = 1; back <= 200 && back < unbounded.hyps[k].prep_start; back += 20) begin
      occ.set.deadline = cycle_t'(unbounded.hyps[k].prep_start - back);
      m = predict(occ);
      foreach (m.hyps[j]) begin
        if (m.hyps[j].record.status == StatusSkipped && m.hyps[j].prep_start < 0) return 1'b1;
      end
    end
  end
  occ.set.deadline = '1;
  return 1'b0;
endfunction

// list occasions, two of ten in SC-flip mode, each aborted at a point of its schedule, cut by a
// deadline on the edge of an attempt or in the prep stage, or both
task automatic test_list_abort_cut();
  tb_occasion plan[$];
  ff_model_occasion pred[$];
  int ta[$];
  int unsigned count;
  int unsigned next_rnti;
  int unsigned base;
  // per occasion: list mode, deadline (none, on an attempt's edge, in the prep stage) and abort
  bit list_of[10] = '{1, 1, 1, 0, 1, 1, 1, 1, 1, 0};
  string cut_of[10] = '{"", "edge", "", "edge", "prep", "", "edge", "", "", ""};
  string kind_of[10] = '{
      "prep_wait",
      "",
      "prep",
      "attempt",
      "",
      "select",
      "prep_wait",
      "prep_end",
      "last",
      "start"
  };
  if (!$value$plusargs("OCCASIONS=%d", count)) count = 10;
  next_rnti = 0;
  for (int i = 0; i < int'(count); i++) begin
    tb_occasion occ;
    ff_model_occasion m;
    int x;
    int row;
    row = i % 10;
    x   = -1;
    for (int draws = 0; draws < 30; draws++) begin
      int picks[$];
      occ = codes_occasion(8, next_rnti);
      if (list_of[row]) make_list(occ);
      m = predict(occ);
      if (cut_of[row] == "edge") begin
        ff_model_hyp h;
        foreach (m.hyps[k]) if (m.hyps[k].attempt_start >= 0) picks.push_back(k);
        if (picks.size() == 0) continue;
        h = m.hyps[picks[$urandom_range(picks.size()-1)]];
        occ.set.deadline = cycle_t'(h.attempt_start + h.l_full - $urandom_range(1));
        m = predict(occ);
      end
      if (cut_of[row] == "prep" && !prep_deadline(occ, m)) continue;
      if (kind_of[row] == "") break;
      x = stress_abort_cycle(m, kind_of[row]);
      if (x >= 0) break;
    end
    if (kind_of[row] != "" && x < 0)
      $fatal(1, "no abort point %s in occasion %0d", kind_of[row], i);
    $display("occasion %0d: %s, %s, DEADLINE %0d, ta %0d %s", i, occ.label,
             list_of[row] ? "list" : "SC-flip", occ.set.deadline, x, kind_of[row]);
    plan.push_back(occ);
    pred.push_back(m);
    ta.push_back(x);
  end

  stress_run(plan, pred, ta, base);
  foreach (plan[i]) begin
    if (ta[i] >= 0 && !abort_seen(base + i, ta[i])) begin
      fail($sformatf("the abort of occasion %0d did not take effect in cycle %0d", i, ta[i]));
    end
    classify_cut(base + i, ta[i]);
  end
  stress_expect("list attempt aborted");
  stress_expect("abort while the prep stage waits for a usable set");
  stress_expect("abort of a list prep in flight");
  stress_expect("list verdict kept in ta");
  stress_expect("list skip at dispatch");
  stress_expect("list skip in the prep stage");
endtask

// an occasion of clean and noise-only hypotheses, one of each code given
function automatic tb_occasion cores_occasion(int unsigned levels[$], int unsigned sizes[$],
                                              bit clean[$]);
  tb_occasion occ;
  occ = at_occasion(levels, sizes, 0);
  stress_rntis(occ);
  foreach (levels[c]) begin
    if (clean[c]) rv_put_dci(occ, c, size_index(occ, sizes[c]), c % NumRnti, rv_payload(sizes[c]));
  end
  make_list(occ);
  return occ;
endfunction

// in the model: the last attempt of the occasion on the other core ends while the list attempt
// on core c runs, and that list attempt ends the occasion's attempts
function automatic bit model_other_ends(ff_model_occasion m, int c, output int from, output int to);
  ff_model_attempt mine;
  int other_last;
  mine = null;
  other_last = -1;
  foreach (m.hyps[i]) begin
    ff_model_attempt at;
    if (m.hyps[i].attempt_start < 0) continue;
    at = m.hyps[i].attempts[0];
    if (at.core == c && (mine == null || at.last_cycle > mine.last_cycle)) mine = at;
    if (at.core != c && at.last_cycle > other_last) other_last = at.last_cycle;
  end
  if (mine == null || other_last < 0) return 1'b0;
  from = other_last + 2;
  to   = mine.last_cycle - 1;
  return mine.start_cycle <= other_last && to - from >= 20;
endfunction

// two attempts on the two cores that end in the same cycle
function automatic bit model_same_end(ff_model_occasion m);
  foreach (m.hyps[i]) begin
    foreach (m.hyps[j]) begin
      if (j <= i || m.hyps[i].attempt_start < 0 || m.hyps[j].attempt_start < 0) continue;
      if (m.hyps[i].core != m.hyps[j].core && m.hyps[i].attempt_last == m.hyps[j].attempt_last)
        return 1'b1;
    end
  end
  return 1'b0;
endfunction

// a dispatch skip on one core while a list attempt runs on the other
function automatic bit model_skip_beside(ff_model_occasion m);
  foreach (m.hyps[i]) begin
    if (m.hyps[i].record.status != StatusSkipped || m.hyps[i].prep_start < 0) continue;
    foreach (m.hyps[j]) begin
      if (m.hyps[j].attempt_start < 0 || m.hyps[j].core == m.hyps[i].core) continue;
      if (m.hyps[j].attempt_start <= m.hyps[i].write_cycle &&
          m.hyps[i].write_cycle <= m.hyps[j].attempt_last)
        return 1'b1;
    end
  end
  return 1'b0;
endfunction

// a long clean N = 512 hypothesis on core c and short noise-only ones on the other core, which
// runs out of work first
function automatic tb_occasion cores_long_short(int c);
  int unsigned a;
  a = $urandom_range(140, 64);
  if (c == 0) return cores_occasion('{16, 1, 2, 1}, '{a, 12, 40, 24}, '{1'b1, 1'b0, 1'b0, 1'b0});
  return cores_occasion('{1, 16, 2, 1}, '{12, a, 40, 24}, '{1'b0, 1'b1, 1'b0, 1'b0});
endfunction

// dual-core list occasions in which one core runs a list attempt while the other finishes its
// last attempt, is skipped by the deadline, or ends an attempt in the same cycle, with aborts
// while one core is idle, and an SC-flip and a list occasion after them
task automatic test_list_cores();
  tb_occasion plan[$];
  ff_model_occasion pred[$];
  int ta[$];
  int unsigned base;
  int from;
  int to;
  if (TbCfg.num_cores < 2) $fatal(1, "list_cores needs the dual-core build");

  // the other core finishes first, with core 0 and then core 1 in the long attempt
  for (int c = 0; c < 2; c++) begin
    tb_occasion occ;
    ff_model_occasion m;
    int draws;
    for (draws = 0; draws < 20; draws++) begin
      occ = cores_long_short(c);
      m   = predict(occ);
      if (model_other_ends(m, c, from, to)) break;
    end
    if (draws == 20) $fatal(1, "no occasion where core %0d outlasts the other", c);
    plan.push_back(occ);
    pred.push_back(m);
    ta.push_back(-1);

    // the same again, aborted while core c runs and the other core is idle
    occ = occ.copy();
    make_list(occ);
    plan.push_back(occ);
    pred.push_back(m);
    ta.push_back($urandom_range(to, from));
  end

  // attempts on both cores that end in the same cycle: a clean N = 512 hypothesis on core 0 whose
  // L_full is the prep of an N = 128 one plus its L_full
  begin
    int pairs[$];
    int pick;
    tb_occasion occ;
    for (int a0 = 12; a0 <= 140; a0++) begin
      for (int a1 = 12; a1 <= 84; a1++) begin
        ff_model_code long_code;
        ff_model_code short_code;
        long_code  = new(16, a0);
        short_code = new(1, a1);
        if (long_code.l_full_list == int'(prep_cycles(1)) + short_code.l_full_list && a0 != a1)
          pairs.push_back(1000 * a0 + a1);
      end
    end
    if (pairs.size() == 0) $fatal(1, "no pair of codes whose attempts end together");
    pick = pairs[$urandom_range(pairs.size()-1)];
    occ  = cores_occasion('{16, 1}, '{pick / 1000, pick % 1000}, '{1'b1, 1'b1});
    if (!model_same_end(predict(occ))) $fatal(1, "the model does not end both attempts together");
    plan.push_back(occ);
    pred.push_back(null);
    ta.push_back(-1);
  end

  // a deadline that skips a short hypothesis on one core while the other runs the long one
  begin
    tb_occasion occ;
    ff_model_occasion m;
    bit found;
    found = 1'b0;
    for (int draws = 0; draws < 20 && !found; draws++) begin
      occ = cores_occasion(
          '{16, 1, 2, 1, 2, 1},
          '{$urandom_range(140, 64), 12, 40, 24, 40, 12},
          '{1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1}
      );
      m = predict(occ);
      foreach (m.hyps[h]) begin
        if (found || h == 0 || m.hyps[h].attempt_start < 0) continue;
        occ.set.deadline = cycle_t'(m.hyps[h].attempt_start + m.hyps[h].l_full - 1);
        if (model_skip_beside(predict(occ))) found = 1'b1;
      end
    end
    if (!found) $fatal(1, "no deadline that skips beside a running list attempt");
    plan.push_back(occ);
    pred.push_back(null);
    ta.push_back(-1);
  end

  // then an SC-flip and a list occasion
  begin
    tb_occasion occ;
    occ = at_occasion('{2, 1, 4}, '{40, 12, 64}, MaxRetries);
    plan.push_back(occ);
    pred.push_back(null);
    ta.push_back(-1);
    occ = at_occasion('{1, 2, 4}, '{24, 40, 100}, 0);
    make_list(occ);
    plan.push_back(occ);
    pred.push_back(null);
    ta.push_back(-1);
  end

  stress_run(plan, pred, ta, base);

  // the same cases in the design
  foreach (plan[i]) begin
    if (ta[i] >= 0 && !abort_seen(base + i, ta[i])) begin
      fail($sformatf("the abort of occasion %0d did not take effect in cycle %0d", i, ta[i]));
    end
    classify_cores(base + i, ta[i]);
  end
  stress_expect("core 1 finishes while core 0 runs a list attempt");
  stress_expect("core 0 finishes while core 1 runs a list attempt");
  stress_expect("list attempts of both cores end in one cycle");
  stress_expect("dispatch skip on one core while the other runs a list attempt");
  stress_expect("abort of a list attempt on core 0 with core 1 idle");
  stress_expect("abort of a list attempt on core 1 with core 0 idle");
endtask

function automatic void classify_cores(int unsigned index, int ta);
  ff_model_occasion m;
  m = scoreboard.started[index].model;
  if (m.set.mode != ModeList) return;
  foreach (monitor.attempts[i]) begin
    if (monitor.attempts[i].occ_index != index) continue;
    foreach (monitor.attempts[j]) begin
      if (monitor.attempts[j].occ_index != index || monitor.attempts[j].core == monitor.attempts[i].core)
        continue;
      if (!monitor.attempts[i].aborted && !monitor.attempts[j].aborted &&
          monitor.attempts[i].stop == monitor.attempts[j].stop && i < j)
        stress_note("list attempts of both cores end in one cycle");
    end
  end
  for (int c = 0; c < 2; c++) begin
    longint unsigned other_last;
    int mine;
    other_last = 0;
    mine = -1;
    foreach (monitor.attempts[i]) begin
      if (monitor.attempts[i].occ_index != index) continue;
      if (monitor.attempts[i].core == c) begin
        if (mine < 0 || monitor.attempts[i].stop > monitor.attempts[mine].stop) mine = i;
      end else if (monitor.attempts[i].stop > other_last) other_last = monitor.attempts[i].stop;
    end
    if (mine < 0 || other_last == 0) continue;
    if (monitor.attempts[mine].start < other_last && other_last + 1 < monitor.attempts[mine].stop) begin
      if (monitor.attempts[mine].aborted && longint'(ta) == monitor.attempts[mine].stop)
        stress_note($sformatf("abort of a list attempt on core %0d with core %0d idle", c, 1 - c));
      else if (!monitor.attempts[mine].aborted)
        stress_note($sformatf("core %0d finishes while core %0d runs a list attempt", 1 - c, c));
    end
  end
  foreach (m.hyps[h]) begin
    if (m.hyps[h].record.status != StatusSkipped || m.hyps[h].prep_start < 0) continue;
    foreach (monitor.attempts[i]) begin
      if (monitor.attempts[i].occ_index == index && monitor.attempts[i].core != m.hyps[h].core &&
          monitor.attempts[i].start <= longint'(m.hyps[h].write_cycle) &&
          longint'(m.hyps[h].write_cycle) <= monitor.attempts[i].stop)
        stress_note("dispatch skip on one core while the other runs a list attempt");
    end
  end
endfunction

// one DCI per candidate under entry i1 whose payload, changed in one to three bits, gives the
// same CRC field under entry i2, so both are codewords that pass under their own entry
typedef struct {
  int unsigned     occ;
  int unsigned     hyp;
  int unsigned     sent_idx;
  int unsigned     other_idx;
  logic [AMax-1:0] sent;
  logic [AMax-1:0] other;
} collide_t;

collide_t collisions[$];

// the payload change of weight one to three whose CRC field difference is zero in CRC bits 0 to
// 7, with the difference of the last 16 bits as the RNTI change; none when the change is 0
function automatic logic [15:0] collide_change(int unsigned a, output logic [AMax-1:0] change);
  logic [23:0] column[AMax];
  logic [23:0] zero;
  logic [AMax-1:0] picks[$];
  zero = crc24c_ones('0, a);
  for (int j = 0; j < int'(a); j++) begin
    logic [AMax-1:0] one;
    one = '0;
    one[j] = 1'b1;
    column[j] = crc24c_ones(one, a) ^ zero;
  end
  for (int weight = 1; weight <= 3 && picks.size() == 0; weight++) begin
    for (int i = 0; i < int'(a); i++) begin
      for (int j = weight > 1 ? i + 1 : i; j < (weight > 1 ? int'(a) : i + 1); j++) begin
        for (int k = weight > 2 ? j + 1 : j; k < (weight > 2 ? int'(a) : j + 1); k++) begin
          logic [23:0] sum;
          logic [AMax-1:0] bits;
          bits = '0;
          bits[i] = 1'b1;
          bits[j] = 1'b1;
          bits[k] = 1'b1;
          sum = column[i];
          if (weight > 1) sum ^= column[j];
          if (weight > 2) sum ^= column[k];
          if (sum[23:16] == 0 && sum[15:0] != 0) picks.push_back(bits);
        end
      end
    end
  end
  if (picks.size() == 0) $fatal(1, "no payload change for A = %0d", a);
  change = picks[$urandom_range(picks.size()-1)];
  return 16'(crc24c_ones(change, a) ^ zero);
endfunction

// one collision on candidate c: a sent payload under entry i1, entry i2 set to the RNTI under
// which the changed payload has the same CRC field, and the LLRs of both codewords side by side:
// where they agree the agreed bit, and where they differ 0 (tie), three toward either of them
// (lean), or the sent codeword through noise everywhere (noise)
function automatic void collide_put(tb_occasion occ, int unsigned c, int unsigned size_idx,
                                    int unsigned i1, int unsigned i2, string kind,
                                    output collide_t entry);
  ff_model_code code;
  bit sent_bits[$];
  bit other_bits[$];
  llr_in_t noisy[$];
  int unsigned first;
  int lean;
  code = new(occ.set.cand[c].level, occ.set.size[size_idx].a);
  entry.sent = rv_payload(code.a);
  occ.set.rnti[i2].rnti = occ.set.rnti[i1].rnti ^ collide_change(code.a, entry.other);
  entry.other ^= entry.sent;
  entry.sent_idx = i1;
  entry.other_idx = i2;
  entry.hyp = c;
  if (crc_field(
          entry.sent, code.a, occ.set.rnti[i1].rnti
      ) != crc_field(
          entry.other, code.a, occ.set.rnti[i2].rnti
      )) begin
    $fatal(1, "the changed payload does not collide");
  end
  encode_dci(code, entry.sent, occ.set.rnti[i1].rnti, sent_bits);
  encode_dci(code, entry.other, occ.set.rnti[i2].rnti, other_bits);
  transmit(sent_bits, real'($urandom_range(10, 4)), noisy);
  lean  = kind == "sent" || $urandom_range(1) ? 3 : -3;
  first = occ.set.cand[c].start_cce * CceLlrs;
  foreach (sent_bits[k]) begin
    llr_in_t value;
    if (kind == "noise") value = noisy[k];
    else if (sent_bits[k] == other_bits[k]) value = sent_bits[k] ? -llr_in_t'(16) : llr_in_t'(16);
    else if (kind == "tie") value = 0;
    else value = llr_in_t'(sent_bits[k] ? -lean : lean);
    occ.llr[first+k] = value;
  end
endfunction

// a clean DCI under entry 5 and a payload one to three bits away whose CRC field under entry 2 is
// the same, with the LLRs of both codewords side by side and 0 where they differ, so that the two
// paths end unflagged under their own entries with equal PMs (CASE=tie), or with one of those LLRs
// leaning toward the DCI, which then wins (CASE=two_rnti)
function automatic tb_occasion near_pair_occasion(string kind, int unsigned level);
  for (int tries = 0; tries < 20; tries++) begin
    tb_occasion occ;
    ff_model_occasion m;
    ff_record_t r;
    collide_t entry;
    bit clash;
    occ = dci_occasion(level, 40, 0, 1'b0, 12.0);
    collide_put(occ, 0, 0, 5, 2, "tie", entry);

    // one coded bit of those where the codewords differ leans toward the DCI
    if (kind != "tie") begin
      ff_model_code code;
      bit sent_bits[$];
      code = new(level, 40);
      encode_dci(code, entry.sent, occ.set.rnti[5].rnti, sent_bits);
      foreach (sent_bits[k]) begin
        if (occ.llr[k] != 0) continue;
        occ.llr[k] = sent_bits[k] ? -llr_in_t'(1) : llr_in_t'(1);
        break;
      end
    end
    clash = 1'b0;
    for (int i = 0; i < NumRnti; i++) begin
      if (i != 2 && occ.set.rnti[i].rnti == occ.set.rnti[2].rnti) clash = 1'b1;
    end
    if (clash) continue;
    occ.word[0][0] = '{valid: 1'b1, rnti_idx: 5, payload: entry.sent};
    make_list(occ);

    // the model finds one of the two payloads, and shows the case in its last selection
    m = predict_list(occ);
    r = m.hyps[0].record;
    if (r.status != StatusFound || r.payload != entry.sent && r.payload != entry.other ||
        kind != "tie" && r.payload != entry.sent || !model_final(m.hyps[0], occ.set, "two_rnti") ||
        kind == "tie" && !model_final(m.hyps[0], occ.set, "tie"))
      continue;
    occ.word[0][0] = '{valid: 1'b1, rnti_idx: r.rnti_idx, payload: r.payload};
    occ.must_find = 1'b1;
    occ.label = $sformatf("L %0d A 40, a DCI and a payload with its CRC field under another entry",
                          level);
    $display("L %0d: the model finds the payload under entry %0d", level, r.rnti_idx);
    return occ;
  end
  $fatal(1, "L %0d: the model does not show the %s case", level, kind);
  return null;
endfunction

// three or four candidates of collisions on pairs of RNTI entries; in occasion 1 of every four
// the sent entry of candidate 0 is disabled, so only the changed payload can pass, and in occasion
// 2 the sent entry of candidate 0 has an enabled copy at entry 7 and a disabled one at entry 0
function automatic tb_occasion collide_occasion(int unsigned index, ref collide_t entries[$]);
  tb_occasion  occ;
  int unsigned pool_levels[5] = '{8, 4, 2, 16, 1};
  int unsigned pool_sizes [5] = '{40, 64, 100, 140, 24};
  string       kinds      [3] = '{"tie", "lean", "noise"};
  int unsigned levels     [$];
  int unsigned sizes      [$];
  int unsigned pairs;
  bit          copies;
  copies = index % 4 == 2;
  pairs  = copies ? 3 : 4;
  for (int c = 0; c < int'(pairs); c++) begin
    levels.push_back(pool_levels[(index+c)%5]);
    sizes.push_back(pool_sizes[(index+2*c)%5]);
    if (levels[c] == 1 && sizes[c] > 84) sizes[c] = 24;
  end
  for (int tries = 0; tries < 100; tries++) begin
    int unsigned perm[NumRnti];
    collide_t found[$];
    bit clash;
    occ = at_occasion(levels, sizes, 0);
    occ.noise(occ.llr.size() / CceLlrs, 24);
    stress_rntis(occ);
    foreach (perm[i]) perm[i] = i;
    if (copies) begin
      int unsigned inner[6] = '{1, 2, 3, 4, 5, 6};
      inner.shuffle();
      foreach (inner[i]) perm[i] = inner[i];
    end else perm.shuffle();
    for (int c = 0; c < int'(pairs); c++) begin
      collide_t entry;
      collide_put(occ, c, size_index(occ, sizes[c]), perm[2*c], perm[2*c+1],
                  copies && c == 0 ? "sent" : kinds[(index+c)%3], entry);
      found.push_back(entry);
    end
    if (copies) begin
      occ.set.rnti[0] = '{enable: 1'b0, rnti: occ.set.rnti[perm[0]].rnti};
      occ.set.rnti[7] = '{enable: 1'b1, rnti: occ.set.rnti[perm[0]].rnti};
    end
    if (index % 4 == 1) occ.set.rnti[perm[0]].enable = 1'b0;

    // every value once, apart from the copies
    clash = 1'b0;
    for (int i = 0; i < NumRnti; i++) begin
      for (int j = 0; j < i; j++) begin
        if (occ.set.rnti[i].rnti == occ.set.rnti[j].rnti && !(copies && (i == 7 || j == 0)))
          clash = 1'b1;
      end
    end
    if (clash) continue;
    make_list(occ);
    occ.label = $sformatf("%0d CRC collisions", pairs);
    foreach (found[i]) entries.push_back(found[i]);
    return occ;
  end
  $fatal(1, "no RNTI table without a clash");
  return null;
endfunction

// occasions of collisions, until the model shows every case: the sent and the changed payloads
// found, the sent one under the lower of two copies, the changed one with the sent entry disabled,
// and a passing attempt that ends with unflagged paths of equal PM and with paths under two entries
function automatic void plan_list_collide(inout tb_occasion plan[$]);
  int unsigned count;
  bit [5:0] seen;
  if (!$value$plusargs("OCCASIONS=%d", count)) count = 4;
  seen = '0;
  collisions.delete();
  for (int i = 0; i < 16 && (i < int'(count) || seen != '1); i++) begin
    tb_occasion occ;
    ff_model_occasion m;
    collide_t entries[$];
    entries.delete();
    occ = collide_occasion(i, entries);
    m   = predict_list(occ);
    foreach (entries[e]) begin
      ff_model_hyp h;
      ff_record_t  r;
      h = m.hyps[entries[e].hyp];
      r = h.record;
      if (model_final(h, occ.set, "tie")) seen[4] = 1'b1;
      if (model_final(h, occ.set, "two_rnti")) seen[5] = 1'b1;
      if (r.status != StatusFound) continue;
      if (r.payload == entries[e].sent) seen[0] = 1'b1;
      if (r.payload == entries[e].other) seen[1] = 1'b1;
      if (r.payload == entries[e].sent && i % 4 == 2 && e == 0) seen[2] = 1'b1;
      if (r.payload == entries[e].other && i % 4 == 1 && e == 0) seen[3] = 1'b1;
    end
    foreach (entries[e]) begin
      entries[e].occ = plan.size();
      collisions.push_back(entries[e]);
    end
    plan.push_back(occ);
  end
  $display("%0d occasions of CRC collisions, cases of the model %b", plan.size(), seen);
  if (seen != '1) $fatal(1, "the model does not show every collision case");
endfunction

// FOUND records of both payloads of collisions, each under its own entry, the sent payload under
// the lower of two enabled copies, and the changed one with the sent entry disabled
function automatic void expect_list_collide(tb_occasion plan[$]);
  foreach (collisions[e]) begin
    collide_t entry;
    ff_set_t  set;
    entry = collisions[e];
    set   = plan[entry.occ].set;
    foreach (records_seen[i]) begin
      ff_record_t r;
      r = records_seen[i];
      if (r.occasion != 8'(plan[entry.occ].number) || r.hyp != HypWidth'(entry.hyp) ||
          !(r.status inside {StatusFound, StatusDuplicate}))
        continue;
      if (r.payload == entry.sent && r.rnti_idx == RntiIdxWidth'(entry.sent_idx)) begin
        stress_note("sent payload found under its own entry");
        if (set.rnti[7].enable && set.rnti[7].rnti == set.rnti[entry.sent_idx].rnti && entry.sent_idx != 7)
          stress_note("sent payload found under the lower of two enabled copies");
      end else if (r.payload == entry.other && r.rnti_idx == RntiIdxWidth'(entry.other_idx)) begin
        stress_note("changed payload found under the other entry");
        if (!set.rnti[entry.sent_idx].enable)
          stress_note("changed payload found with the sent entry disabled");
      end else fail($sformatf("collision found under neither entry: %s", record_text(r)));
    end
  end
  stress_expect("sent payload found under its own entry");
  stress_expect("changed payload found under the other entry");
  stress_expect("sent payload found under the lower of two enabled copies");
  stress_expect("changed payload found with the sent entry disabled");
endfunction

// scenarios of this file
task automatic run_stress_test(input string name, inout tb_occasion plan[$]);
  int unsigned base;
  base = monitor.starts.size();
  case (name)
    "list_codes": begin
      plan_list_codes(plan);
      run_plan(plan, plan_records(plan));
      expect_list_codes();
    end
    "list_stop_range": begin
      plan_list_stop_range(plan);
      run_plan(plan, plan_records(plan));
      expect_list_stop_range(plan, base);
    end
    "list_mode_rob": test_list_mode_rob();
    "list_abort_cut": test_list_abort_cut();
    "list_cores": test_list_cores();
    "list_collide": begin
      plan_list_collide(plan);
      run_plan(plan, plan_records(plan));
      expect_list_collide(plan);
    end
    default: $fatal(1, "unknown test %s", name);
  endcase
  plan.delete();
  stress_report();
endtask
