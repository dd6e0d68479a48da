module ff_tb_cover
  import ff_pkg::*;
  import ff_tb_pkg::*;
  import ff_model_pkg::*;
#(
    parameter int unsigned NumCores = 1
) (
    input logic        clk_i,
    input logic        rst_ni,
    input ff_apb_req_t apb_req_i,
    input ff_apb_rsp_t apb_rsp_i
);

`ifdef FF_TB_UE2
  localparam bit Ue2 = 1'b1;
`else
  localparam bit Ue2 = 1'b0;
`endif

  localparam int unsigned FifoRecords = 32;

  typedef enum int {
    DupNone,
    DupHit,
    DupMiss,
    DupFull
  } dup_kind_e;

  typedef enum int {
    StopParity,
    StopMask,
    StopPass,
    StopFail
  } stop_cause_e;

  typedef enum int {
    FlipInfo,
    FlipParity,
    FlipRnti
  } flip_kind_e;

  typedef enum int {
    SkipPrep,
    SkipDispatch,
    RetriesCut
  } deadline_kind_e;

  typedef enum int {
    AbortPrep,
    AbortAttempt,
    AbortRetry,
    AbortAttemptEnd,
    AbortVerdictEnd,
    AbortVerdictRetry,
    AbortReleased,
    AbortFilling,
    AbortStartCycle,
    AbortNotRunning,
    AbortNoEffect
  } abort_phase_e;

  typedef enum int {
    RingFull,
    RingWrap,
    RingErrorAtClear,
    RingIssueAtError
  } ring_event_e;

  // records read from the sink
  covergroup cg_record with function sample (int status, int attempt_count, int dup_kind);
    status_ue: coverpoint status iff (!Ue2) {
      bins found = {StatusFound};
      bins failed = {StatusFailed};
      bins skipped = {StatusSkipped};
      bins retries_cut = {StatusRetriesCut};
      bins aborted = {StatusAborted};
      bins invalid = {StatusInvalid};
      bins duplicate = {StatusDuplicate};
    }
    status_ue2: coverpoint status iff (Ue2) {
      bins found = {StatusFound};
      bins failed = {StatusFailed};
      bins skipped = {StatusSkipped};
      bins retries_cut = {StatusRetriesCut};
      bins aborted = {StatusAborted};
      bins invalid = {StatusInvalid};
      bins duplicate = {StatusDuplicate};
    }
    attempts: coverpoint attempt_count {
      bins a1 = {1};
      bins a2 = {2};
      bins a3 = {3};
      bins a4 = {4};
      bins a5 = {5};
      bins a6 = {6};
      bins a7 = {7};
      bins a8 = {8};
      bins a9 = {9};
    }
    duplicate: coverpoint dup_kind {
      bins hit = {DupHit}; bins miss = {DupMiss}; bins table_full = {DupFull};
    }
  endgroup

  // preps as the model predicts them
  covergroup cg_prep with function sample (int hyp_level, int code_n, int code_mode);
    level: coverpoint hyp_level {
      bins l1 = {1}; bins l2 = {2}; bins l4 = {4}; bins l8 = {8}; bins l16 = {16};
    }
    length: coverpoint code_n {bins n128 = {128}; bins n256 = {256}; bins n512 = {512};}
    rate_match: coverpoint code_mode {
      bins repetition = {RmRepetition};
      bins puncturing = {RmPuncturing};
      bins shortening = {RmShortening};
    }
    length_by_rate_match: cross length, rate_match;
  endgroup

  // attempt ends and retry flips
  covergroup cg_stop with function sample (int cause, bit retry);
    cause: coverpoint cause {
      bins parity = {StopParity};
      bins mask_empty = {StopMask};
      bins final_pass = {StopPass};
      bins final_fail = {StopFail};
    }
    attempt: coverpoint retry {bins first = {1'b0}; bins retry = {1'b1};}
    cause_by_attempt: cross cause, attempt;
  endgroup

  covergroup cg_flip with function sample (int kind, bit found);
    flipped: coverpoint kind iff (!found) {
      bins info = {FlipInfo}; bins crc_parity = {FlipParity}; bins crc_rnti = {FlipRnti};
    }
    found_by: coverpoint kind iff (found) {
      bins info = {FlipInfo}; bins crc = {FlipParity, FlipRnti};
    }
  endgroup

  // scheduler corners
  covergroup cg_deadline with function sample (int kind);
    outcome: coverpoint kind {
      bins skipped_prep = {SkipPrep};
      bins skipped_dispatch = {SkipDispatch};
      bins retries_cut = {RetriesCut};
    }
  endgroup

  covergroup cg_sets with function sample (bit same_cycle);
    both_ready: coverpoint same_cycle {bins earlier_ready = {1'b0}; bins same_cycle = {1'b1};}
  endgroup

  covergroup cg_abort with function sample (int phase);
    phase: coverpoint phase {
      bins prep = {AbortPrep};
      bins attempt = {AbortAttempt};
      bins retry = {AbortRetry};
      bins attempt_end = {AbortAttemptEnd};
      bins verdict_end = {AbortVerdictEnd};
      bins verdict_retry = {AbortVerdictRetry};
      bins released = {AbortReleased};
      bins filling = {AbortFilling};
      bins start_cycle = {AbortStartCycle};
      bins not_running = {AbortNotRunning};
      bins no_effect = {AbortNoEffect};
    }
  endgroup

  // intake
  covergroup cg_stream with function sample (int error);
    error: coverpoint error {
      bins partial = {ErrPartial};
      bins overflow = {ErrOverflow};
      bins marker = {ErrMarker};
      bins stray = {ErrStray};
    }
  endgroup

  covergroup cg_bank with function sample (bit owned);
    hold: coverpoint owned {bins other_owned = {1'b1};}
  endgroup

  // attempt timing corners
  typedef enum int {
    TimingFirstAfterBusy,
    TimingRetryAfterOwn,
    TimingRetryAfterOther,
    TimingRetryAfterSkip,
    TimingRetryAfterCut,
    TimingFirstFits,
    TimingRetryFits,
    TimingFirstShort,
    TimingRetryShort,
    TimingAbortReady,
    TimingAbortFirstStep,
    TimingAbortStopBit
  } timing_corner_e;

  covergroup cg_timing with function sample (int corner);
    attempt: coverpoint corner {
      bins first_after_busy = {TimingFirstAfterBusy};
      bins retry_after_own = {TimingRetryAfterOwn};
      bins retry_after_other = {TimingRetryAfterOther};
      bins retry_after_skip = {TimingRetryAfterSkip};
      bins retry_after_cut = {TimingRetryAfterCut};
      bins first_fits = {TimingFirstFits};
      bins retry_fits = {TimingRetryFits};
      bins first_short = {TimingFirstShort};
      bins retry_short = {TimingRetryShort};
      bins abort_ready = {TimingAbortReady};
      bins abort_first_step = {TimingAbortFirstStep};
      bins abort_stop_bit = {TimingAbortStopBit};
    }
  endgroup

  cg_record   record_cover;
  cg_prep     prep_cover;
  cg_stop     stop_cover;
  cg_flip     flip_cover;
  cg_deadline deadline_cover;
  cg_sets     sets_cover;
  cg_abort    abort_cover;
  cg_stream   stream_cover;
  cg_bank     bank_cover;
  cg_timing   timing_cover;

`ifdef FF_TB_UE2
  covergroup cg_ring with function sample (int kind);
    ring: coverpoint kind {
      bins full = {RingFull};
      bins wrap = {RingWrap};
      bins error_at_clear = {RingErrorAtClear};
      bins issue_at_error = {RingIssueAtError};
    }
  endgroup

  covergroup cg_cores with function sample (bit both);
    verdicts: coverpoint both {bins same_cycle = {1'b1};}
  endgroup

  cg_ring  ring_cover;
  cg_cores cores_cover;
`endif

  // list mode
  typedef enum int {
    ListFlagParity,
    ListFlagRnti
  } list_flag_e;

  typedef enum int {
    ListAllFlaggedParity,
    ListAllFlaggedRnti,
    ListAllFlaggedLast,
    ListRuleFirst,
    ListRuleLater,
    ListRuleCheck,
    ListRuleLast,
    ListNoStop,
    ListNoStopOnBound
  } list_stop_e;

  typedef enum int {
    ListCheckShown,
    ListWinnerNotFirst,
    ListWinnerNotLowest
  } list_check_e;

  // role of a list leaf in its hypothesis
  typedef enum int {
    LeafFrozen,
    LeafPayload,
    LeafParity,
    LeafCheck
  } leaf_kind_e;

  typedef enum int {
    ListTieCut,
    ListTiePlace,
    ListTieEnd
  } list_tie_e;

  typedef enum int {
    ModeFlipToList,
    ModeListToFlip
  } mode_change_e;

  typedef enum int {
    ListResetWalk,
    ListResetSelect
  } list_reset_e;

  covergroup cg_list_select with function sample (int live);
    live: coverpoint live {
      bins l1 = {1};
      bins l2 = {2};
      bins l3 = {3};
      bins l4 = {4};
      bins l5 = {5};
      bins l6 = {6};
      bins l7 = {7};
      bins l8 = {8};
    }
  endgroup

  covergroup cg_list_flag with function sample (int kind);
    flagged_by: coverpoint kind {bins parity = {ListFlagParity}; bins rnti_mask = {ListFlagRnti};}
  endgroup

  covergroup cg_list_stop with function sample (int kind);
    stop: coverpoint kind {
      bins all_flagged_parity = {ListAllFlaggedParity};
      bins all_flagged_rnti = {ListAllFlaggedRnti};
      bins all_flagged_last = {ListAllFlaggedLast};
      bins rule_first_split = {ListRuleFirst};
      bins rule_later_split = {ListRuleLater};
      bins rule_check = {ListRuleCheck};
      bins rule_last_check = {ListRuleLast};
      bins not_stopped = {ListNoStop};
      bins not_stopped_on_bound = {ListNoStopOnBound};
    }
  endgroup

  covergroup cg_list_check with function sample (int kind);
    check: coverpoint kind iff (kind == ListCheckShown) {bins shown = {ListCheckShown};}
    winner: coverpoint kind iff (kind != ListCheckShown) {
      bins not_slot0 = {ListWinnerNotFirst}; bins not_lowest = {ListWinnerNotLowest};
    }
  endgroup

  covergroup cg_list_tie with function sample (int kind);
    tie: coverpoint kind {
      bins at_selection = {ListTieCut};
      bins at_placement = {ListTiePlace};
      bins at_end = {ListTieEnd};
    }
  endgroup

  covergroup cg_mode with function sample (int kind);
    change: coverpoint kind {
      bins flip_to_list = {ModeFlipToList}; bins list_to_flip = {ModeListToFlip};
    }
  endgroup

  // a mode change on a set whose last attempt an abort ended
  covergroup cg_mode_abort with function sample (int kind);
    after_abort: coverpoint kind {
      bins flip_to_list = {ModeFlipToList}; bins list_to_flip = {ModeListToFlip};
    }
  endgroup

  // a mode change on a set that has changed mode before, named by the last three modes
  covergroup cg_mode_turns with function sample (int kind);
    turns: coverpoint kind {
      bins list_flip_list = {ModeFlipToList}; bins flip_list_flip = {ModeListToFlip};
    }
  endgroup

  // a reset of the block in a list attempt after its first split, in a step cycle or in either
  // selection cycle of a list leaf
  covergroup cg_list_reset with function sample (int kind);
    at: coverpoint kind {bins walk = {ListResetWalk}; bins select = {ListResetSelect};}
  endgroup

  cg_list_select list_select_cover;
  cg_list_flag   list_flag_cover;
  cg_list_stop   list_stop_cover;
  cg_list_check  list_check_cover;
  cg_list_tie    list_tie_cover;
  cg_mode        mode_cover;
  cg_mode_abort  mode_abort_cover;
  cg_mode_turns  mode_turns_cover;
  cg_list_reset  list_reset_cover;

  initial begin
    list_select_cover = new();
    list_flag_cover   = new();
    list_stop_cover   = new();
    list_check_cover  = new();
    list_tie_cover    = new();
    mode_cover        = new();
    mode_abort_cover  = new();
    mode_turns_cover  = new();
    list_reset_cover  = new();
  end

  initial begin
    record_cover   = new();
    prep_cover     = new();
    stop_cover     = new();
    flip_cover     = new();
    deadline_cover = new();
    sets_cover     = new();
    abort_cover    = new();
    stream_cover   = new();
    bank_cover     = new();
    timing_cover   = new();
`ifdef FF_TB_UE2
    ring_cover  = new();
    cores_cover = new();
`endif
  end

  // bus events
  logic apb_done;
  logic status_read;

  assign apb_done = apb_req_i.psel && apb_req_i.penable && apb_rsp_i.pready;
  assign status_read = apb_done && !apb_req_i.pwrite && apb_req_i.paddr == RegStatus &&
      !apb_rsp_i.pslverr;

`ifdef FF_TB_UE2
  logic b_done;

  assign b_done = ff_scf_ue_tb.axi_rsp.b_valid && ff_scf_ue_tb.axi_req.b_ready;

  c_ring_slverr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) b_done &&
                  ff_scf_ue_tb.axi_rsp.b_resp == 2'b10);
  c_ring_decerr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) b_done &&
                  ff_scf_ue_tb.axi_rsp.b_resp == 2'b11);
`else
  c_fifo_full_stopped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) status_read &&
                  apb_rsp_i.prdata[21:16] == 6'(FifoRecords) && ff_scf_ue_tb.stopped);
`endif

  // the testbench's own state is read at the falling edge, after the scoreboard has stepped the
  // model for the cycle that ended at the rising edge
  ff_model_sched   last_sched;
  longint          last_now;
  int unsigned     records_done;
  int unsigned     abort_writes_done;
  longint unsigned stream_events     [4];
  bit              held_before;
  longint unsigned pending_aborts    [$];
`ifdef FF_TB_UE2
  int unsigned ring_full_before;
  int unsigned ring_wraps_before;
  int unsigned clears_before;
  int unsigned issues_before;
`endif

  // per core, what a reset first low two cycles after the model's last cycle would cut, else -1
  int              list_reset_kind     [MaxCores];
  ff_model_attempt list_reset_at       [MaxCores];
  int              list_reset_next     [MaxCores];
  bit              list_reset_split    [MaxCores];
  bit              rst_before;

  // per core, the cycle of the last attempt end and of the last skip or cut at dispatch
  int              last_stop           [MaxCores];
  int              last_dispatch       [MaxCores];
  status_e         last_dispatch_status[MaxCores];

  initial begin
    last_sched = null;
    last_now = -1;
    records_done = 0;
    abort_writes_done = 0;
    stream_events = '{default: 0};
    held_before = 1'b0;
    list_reset_kind = '{default: -1};
    list_reset_at = '{default: null};
    list_reset_next = '{default: 0};
    list_reset_split = '{default: 1'b0};
    rst_before = 1'b0;
`ifdef FF_TB_UE2
    ring_full_before = 0;
    ring_wraps_before = 0;
    clears_before = 0;
    issues_before = 0;
`endif
    timing_reset();
  end

  function automatic dup_kind_e dup_kind(ff_record_t r);
    if (r.status == StatusDuplicate) return DupHit;
    if (r.status != StatusFound) return DupNone;
    return r.unchecked ? DupFull : DupMiss;
  endfunction

  function automatic flip_kind_e flip_kind(ff_model_hyp h, int bit_index);
    int role;
    role = h.code.role[bit_index];
    if (role < h.a) return FlipInfo;
    if (role < h.a + int'(CrcPlainBits)) return FlipParity;
    return FlipRnti;
  endfunction

  function automatic stop_cause_e stop_cause(ff_model_hyp h, ff_model_attempt at);
    if (at.pass) return StopPass;
    if (at.stop_bit == h.code.info_bits[h.code.info_bits.size()-1]) return StopFail;
    if (h.code.role[at.stop_bit] < h.a + int'(CrcPlainBits)) return StopParity;
    return StopMask;
  endfunction

  function automatic void sample_records();
    while (records_done < ff_scf_ue_tb.records_seen.size()) begin
      ff_record_t r;
      r = ff_scf_ue_tb.records_seen[records_done];
      records_done++;
      record_cover.sample(int'(r.status), int'(r.attempts), int'(dup_kind(r)));
    end
  endfunction

  function automatic void sample_core(ff_model_sched sched, int c, int x);
    ff_model_core_events_t ev;
    ff_model_hyp h;
    ff_model_attempt at;
    ev = sched.ev.core[c];
    h  = sched.current[c];
    at = sched.running[c];
    if (h == null || at == null) return;

    if (ev.attempt_start) begin
      ff_model_hyp other;
      if (at.retry != 0) flip_cover.sample(int'(flip_kind(h, at.flip_bit)), 1'b0);

      // the other set of the core held an attempt that was ready too
      other = sched.holder[c][1-h.set];
      if (other != null && other != h && other.pending_ready >= 0 && other.pending_ready <= x) begin
        sets_cover.sample(other.pending_ready == at.ready_cycle);
      end
    end

    if (ev.attempt_stop && !ev.attempt_abort && at.mode != ModeList) begin
      stop_cover.sample(int'(stop_cause(h, at)), at.retry != 0);
      if (at.pass && at.retry != 0) flip_cover.sample(int'(flip_kind(h, at.flip_bit)), 1'b1);
    end
  endfunction

  // the model's last cycle is x, and the reset seen at the next falling edge is low from x + 2; the
  // selections of each core's attempt are walked once, up to the first one shown from that cycle on
  function automatic void watch_list_reset(ff_model_sched sched, int x);
    for (int c = 0; c < int'(NumCores); c++) begin
      ff_model_attempt at;
      int cut;
      int k;
      at  = sched.running[c];
      cut = x + 2;
      if (!sched.core_busy[c] || at == null || at.mode != ModeList || cut >= at.last_cycle)
        continue;
      if (at != list_reset_at[c]) begin
        list_reset_at[c] = at;
        list_reset_next[c] = 0;
        list_reset_split[c] = 1'b0;
      end
      k = list_reset_next[c];
      while (k < at.selects.size() && at.decision_cycle(
          at.selects[k].step
      ) < cut) begin
        if (at.selects[k].split) list_reset_split[c] = 1'b1;
        k++;
      end
      list_reset_next[c] = k;
      if (!list_reset_split[c]) continue;
      if (k < at.selects.size() && at.decision_cycle(at.selects[k].step) <= cut + 1) begin
        list_reset_kind[c] = ListResetSelect;
      end else begin
        list_reset_kind[c] = ListResetWalk;
      end
    end
  endfunction

  // what was under way in ta, from the model's state after that cycle
  function automatic void sample_abort(ff_model_sched sched, int x);
    foreach (sched.hyps[i]) begin
      ff_model_hyp h;
      h = sched.hyps[i];
      if (h.prep_start >= 0 && h.prep_start < x && h.ready > x) abort_cover.sample(AbortPrep);
      foreach (h.attempts[j]) begin
        ff_model_attempt at;
        at = h.attempts[j];
        if (at.start_cycle < 0 || at.aborted || at.last_cycle != x - 1) continue;
        if (at.pass || j == h.attempts.size() - 1) abort_cover.sample(AbortVerdictEnd);
        else abort_cover.sample(AbortVerdictRetry);
      end
    end
    for (int c = 0; c < int'(NumCores); c++) begin
      ff_model_attempt at;
      at = sched.running[c];
      if (!sched.ev.core[c].attempt_abort || at == null) continue;
      abort_cover.sample(at.retry == 0 ? AbortAttempt : AbortRetry);
      if (at.start_cycle + at.length - 1 == x) abort_cover.sample(AbortAttemptEnd);
    end
    if (ff_scf_ue_tb.scoreboard.abort_after_release) abort_cover.sample(AbortReleased);
    if (ff_scf_ue_tb.scoreboard.abort_filling) abort_cover.sample(AbortFilling);
  endfunction

  function automatic void timing_reset();
    foreach (last_stop[c]) begin
      last_stop[c] = -2;
      last_dispatch[c] = -2;
      last_dispatch_status[c] = StatusNone;
    end
  endfunction

  function automatic void sample_timing(ff_model_sched sched, int c, int x);
    ff_model_core_events_t ev;
    ff_model_hyp h;
    ff_model_attempt at;
    ev = sched.ev.core[c];
    h  = sched.current[c];
    at = sched.running[c];
    if (ev.attempt_start && h != null && at != null) begin
      if (last_stop[c] == x - 1 && at.retry == 0 && at.ready_cycle < x) begin
        timing_cover.sample(TimingFirstAfterBusy);
      end
      if (last_stop[c] == x - 1 && at.retry != 0) begin
        timing_cover.sample(at.ready_cycle == x ? TimingRetryAfterOwn : TimingRetryAfterOther);
      end
      if (last_dispatch[c] == x - 1 && at.retry != 0 && at.ready_cycle < x) begin
        timing_cover.sample(
            last_dispatch_status[c] == StatusSkipped ? TimingRetryAfterSkip : TimingRetryAfterCut);
      end
      if (longint'(x) + longint'(h.code.l_full) == longint'(sched.deadline)) begin
        timing_cover.sample(at.retry == 0 ? TimingFirstFits : TimingRetryFits);
      end
    end
    if (ev.attempt_stop || ev.attempt_abort) last_stop[c] = x;
  endfunction

  function automatic void sample_dispatch_timing(ff_model_sched sched, int x);
    foreach (sched.dispatch_writes[i]) begin
      ff_record_t  r;
      ff_model_hyp h;
      r = sched.dispatch_writes[i];
      h = sched.hyps[r.hyp];
      last_dispatch[h.core] = x;
      last_dispatch_status[h.core] = status_e'(r.status);
      if (longint'(x) + longint'(h.code.l_full) == longint'(sched.deadline) + 1) begin
        timing_cover.sample(r.status == StatusSkipped ? TimingFirstShort : TimingRetryShort);
      end
    end
  endfunction

  // in ta, an attempt in its first step cycle or in the cycle of its stop bit, or a free core
  // with a set ready, which starts nothing
  function automatic void sample_abort_timing(ff_model_sched sched, int x);
    for (int c = 0; c < int'(NumCores); c++) begin
      ff_model_attempt at;
      at = sched.running[c];
      if (!sched.ev.core[c].attempt_abort || at == null) continue;
      if (x == at.start_cycle + ModelSetup) timing_cover.sample(TimingAbortFirstStep);
      if (x == at.start_cycle + ModelSetup + at.steps - 1) timing_cover.sample(TimingAbortStopBit);
    end
    foreach (sched.hyps[i]) begin
      ff_model_hyp h;
      bit ready;
      h = sched.hyps[i];
      if (h.prep_start < 0 || !h.written || h.record.status != StatusAborted ||
          h.write_cycle != x || sched.ev.core[h.core].attempt_abort)
        continue;
      if (h.made == 0) ready = h.ready <= x;
      else ready = !h.attempts[h.made-1].aborted && h.attempts[h.made-1].last_cycle < x;
      if (ready) timing_cover.sample(TimingAbortReady);
    end
  endfunction

  function automatic void sample_model(longint unsigned cycle);
    ff_model_sched sched;
    int x;
    sched = ff_scf_ue_tb.scoreboard.sched;
    if (sched == null || sched == last_sched && sched.now == last_now) return;
    if (sched != last_sched) timing_reset();
    last_sched = sched;
    last_now   = sched.now;

    // an accepted ABORT that did not take effect two cycles after its write
    while (pending_aborts.size() != 0 && pending_aborts[0] + AbortLatency <= cycle) begin
      if (pending_aborts[0] + AbortLatency == cycle && !sched.ev.occ_abort) begin
        abort_cover.sample(AbortNoEffect);
      end
      void'(pending_aborts.pop_front());
    end

    list_reset_kind = '{default: -1};
    if (!sched.active) return;
    x = int'(sched.now - 1 - sched.start_time);
    watch_list_reset(sched, x);
    if (sched.ev.occ_start) timing_reset();

    if (sched.ev.prep_start && sched.ev.prep_hyp < sched.hyps.size()) begin
      ff_model_hyp h;
      h = sched.hyps[sched.ev.prep_hyp];
      prep_cover.sample(h.level, h.code.n, int'(h.code.mode));
    end
    for (int c = 0; c < int'(NumCores); c++) sample_core(sched, c, x);
    if (sched.ev.occ_abort) sample_abort(sched, x);
    for (int c = 0; c < int'(NumCores); c++) sample_timing(sched, c, x);
    sample_dispatch_timing(sched, x);
    if (sched.ev.occ_abort) sample_abort_timing(sched, x);

    foreach (sched.prep_writes[i]) begin
      if (sched.prep_writes[i].status == StatusSkipped) deadline_cover.sample(SkipPrep);
    end
    foreach (sched.dispatch_writes[i]) begin
      if (sched.dispatch_writes[i].status == StatusSkipped) deadline_cover.sample(SkipDispatch);
      if (sched.dispatch_writes[i].status == StatusRetriesCut) deadline_cover.sample(RetriesCut);
    end
`ifdef FF_TB_UE2
    if (sched.attempt_writes.size() > 1) cores_cover.sample(1'b1);
`endif
  endfunction

`ifndef FF_TB_GATE
  // list mode, from the list engine and the observation port of each core
  // read at the falling edge: ranks and candidate metrics in the commit cycle of a selection, the
  // slots in the cycle after it, when the selection is shown, and the verdict in the last cycle
  for (genvar c = 0; c < NumCores; c++) begin : g_list
    localparam int unsigned NumChildren = 2 * NumSlots;

    logic                                      start;
    logic                                      start_list;
    logic                                      set;
    logic                                      commit;
    logic                                      split;
    logic [ NumChildren-1:0]                   child_live;
    pm_t  [ NumChildren-1:0]                   child_pm;
    logic [ NumChildren-1:0][             4:0] rank;
    ff_core_mon_t                              shown;

    assign start = ff_scf_ue_tb.dut.u_scf.g_core[c].g_on.u_core.start;
    assign start_list = ff_scf_ue_tb.dut.u_scf.g_core[c].g_on.u_core.start_list;
    assign set = ff_scf_ue_tb.dut.u_scf.g_core[c].g_on.u_core.attempt_req_i.set;
    assign commit = ff_scf_ue_tb.dut.u_scf.g_core[c].g_on.u_core.u_scl.u_list.commit;
    assign split = ff_scf_ue_tb.dut.u_scf.g_core[c].g_on.u_core.u_scl.u_list.split_q;
    assign child_live = ff_scf_ue_tb.dut.u_scf.g_core[c].g_on.u_core.u_scl.u_list.child_live;
    assign child_pm = ff_scf_ue_tb.dut.u_scf.g_core[c].g_on.u_core.u_scl.u_list.child_pm;
    assign rank = ff_scf_ue_tb.dut.u_scf.g_core[c].g_on.u_core.u_scl.u_list.rank;
    assign shown = ff_scf_ue_tb.observed.core[c];

    // a design started from a random state may show a selection at a falling clock edge before its
    // first reset, so nothing is sampled until a reset has been seen
    bit reset_seen = 1'b0;

    // mode and set of the last attempt started on the core, and splits shown since it started
    bit started;
    bit last_list;
    bit last_set;
    int splits;

    // the last selection shown in the running list attempt, its leaf and its bound
    bit                last_open;
    leaf_kind_e        last_kind;
    bit                last_leaf;
    bit                last_first;
    int                last_bound;
    bit [NumSlots-1:0] last_live;
    bit [NumSlots-1:0] last_flag;
    pm_t               last_pm     [NumSlots];

    // ties of the last commit, sampled when its leaf turns out to be a split
    bit tie_cut;
    bit tie_place;

    // per set: mode of its last attempt, whether an abort ended it, and mode changes since reset
    bit set_used[NumSets];
    bit set_list[NumSets];
    bit set_aborted[NumSets];
    int set_turns[NumSets];
    logic attempt_abort;

    assign attempt_abort = ff_scf_ue_tb.observed.core[c].attempt_abort;

    // two live candidates of different parents with equal metrics, so that their order came from
    // the metric compare, at the cut (one kept, one dropped) or both kept
    function automatic void note_commit();
      tie_cut   = 1'b0;
      tie_place = 1'b0;
      for (int x = 0; x < NumChildren; x++) begin
        if (!child_live[x]) continue;
        for (int y = x + 1; y < NumChildren; y++) begin
          if (!child_live[y] || x / 2 == y / 2 || child_pm[x] != child_pm[y]) continue;
          if ((rank[x] < NumSlots) != (rank[y] < NumSlots)) tie_cut = 1'b1;
          else if (rank[x] < NumSlots) tie_place = 1'b1;
        end
      end
    endfunction

    function automatic leaf_kind_e leaf_kind(ff_model_hyp h, int bit_index);
      int role;
      role = h.code.role[bit_index];
      if (role < 0) return LeafFrozen;
      if (role < h.a) return LeafPayload;
      if (role < h.a + int'(CrcPlainBits)) return LeafParity;
      return LeafCheck;
    endfunction

    // the slots of a shown selection, with the slots that it flagged on an unflagged parent
    function automatic void sample_shown();
      ff_model_sched   sched;
      ff_model_hyp     h;
      ff_model_attempt at;
      bit [NumSlots-1:0] flag_before;
      list_select_cover.sample($countones(shown.slot_live));
      sched = ff_scf_ue_tb.scoreboard.sched;
      if (sched == null) return;
      h  = sched.current[c];
      at = sched.running[c];
      if (h == null || at == null || at.mode != ModeList) return;
      flag_before = last_open ? last_flag : '0;
      last_open = 1'b1;
      last_kind = leaf_kind(h, int'(shown.bit_index));
      last_leaf = int'(shown.bit_index) == h.code.info_bits[h.code.info_bits.size()-1];
      last_first = 1'b0;
      last_bound = int'(shown.bit_index) + int'(at.list_stop);
      last_live = shown.slot_live;
      last_flag = shown.slot_flag;
      foreach (last_pm[r]) last_pm[r] = shown.slot_pm[r];
      if (last_kind inside {LeafPayload, LeafParity}) begin
        splits++;
        last_first = splits == 1;
        if (tie_cut) list_tie_cover.sample(ListTieCut);
        if (tie_place) list_tie_cover.sample(ListTiePlace);
      end
      tie_cut   = 1'b0;
      tie_place = 1'b0;
      if (last_kind == LeafCheck) list_check_cover.sample(ListCheckShown);
      for (int r = 0; r < NumSlots; r++) begin
        if (!shown.slot_live[r] || !shown.slot_flag[r] || flag_before[shown.slot_parent[r]]) continue;
        if (last_kind == LeafParity) list_flag_cover.sample(ListFlagParity);
        if (last_kind == LeafCheck) list_flag_cover.sample(ListFlagRnti);
      end
    endfunction

    // the verdict against the last selection shown: the winner is the unflagged slot with the
    // smallest PM, ties to the lowest slot
    function automatic void sample_verdict(bit pass);
      int winner;
      int lowest;
      if (!last_open) return;
      last_open = 1'b0;
      winner = -1;
      lowest = -1;
      for (int r = 0; r < NumSlots; r++) begin
        if (!last_live[r] || last_flag[r]) continue;
        if (lowest < 0) lowest = r;
        if (winner < 0 || last_pm[r] < last_pm[winner]) winner = r;
      end
      if (!pass) begin
        if (winner < 0 && last_leaf) list_stop_cover.sample(ListAllFlaggedLast);
        else if (winner < 0 && last_kind == LeafParity) list_stop_cover.sample(ListAllFlaggedParity);
        else if (winner < 0 && last_kind == LeafCheck) list_stop_cover.sample(ListAllFlaggedRnti);
        else if (winner >= 0 && last_first) list_stop_cover.sample(ListRuleFirst);
        else if (winner >= 0 && last_leaf) list_stop_cover.sample(ListRuleLast);
        else if (winner >= 0 && last_kind == LeafCheck) list_stop_cover.sample(ListRuleCheck);
        else if (winner >= 0) list_stop_cover.sample(ListRuleLater);
        return;
      end
      if (winner < 0) return;
      list_stop_cover.sample(ListNoStop);
      if (int'(last_pm[winner]) == last_bound) list_stop_cover.sample(ListNoStopOnBound);
      if (winner != 0) list_check_cover.sample(ListWinnerNotFirst);
      if (winner != lowest) list_check_cover.sample(ListWinnerNotLowest);
      for (int r = 0; r < NumSlots; r++) begin
        if (r != winner && last_live[r] && !last_flag[r] && last_pm[r] == last_pm[winner]) begin
          list_tie_cover.sample(ListTieEnd);
        end
      end
    endfunction

    always @(negedge clk_i) begin
      if (!rst_ni) begin
        reset_seen = 1'b1;
        started = 1'b0;
        last_list = 1'b0;
        last_set = 1'b0;
        splits = 0;
        last_open = 1'b0;
        tie_cut = 1'b0;
        tie_place = 1'b0;
        set_used = '{default: 1'b0};
        set_list = '{default: 1'b0};
        set_aborted = '{default: 1'b0};
        set_turns = '{default: 0};
      end else if (reset_seen) begin
        if (commit && split) note_commit();
        if (shown.list_select && !attempt_abort) sample_shown();
        if (attempt_abort) last_open = 1'b0;
        else if (shown.attempt_stop) sample_verdict(shown.pass);
        if (attempt_abort && started) set_aborted[last_set] = 1'b1;
        if (start) begin
          if (set_used[set] && set_list[set] != start_list) begin
            if (set_aborted[set]) begin
              mode_abort_cover.sample(start_list ? ModeFlipToList : ModeListToFlip);
            end
            set_turns[set]++;
            if (set_turns[set] >= 2) begin
              mode_turns_cover.sample(start_list ? ModeFlipToList : ModeListToFlip);
            end
          end
          set_used[set] = 1'b1;
          set_list[set] = start_list;
          set_aborted[set] = 1'b0;
          if (started && last_set == set && last_list != start_list) begin
            mode_cover.sample(start_list ? ModeFlipToList : ModeListToFlip);
          end
          started = 1'b1;
          last_list = start_list;
          last_set = set;
          splits = 0;
          last_open = 1'b0;
        end
      end
    end
  end
`endif

  // ABORT writes as the scoreboard handed them to the model
  function automatic void sample_abort_writes();
    while (abort_writes_done < ff_scf_ue_tb.scoreboard.abort_writes.size()) begin
      longint unsigned at;
      int unsigned occasion;
      bit in_start;
      at = ff_scf_ue_tb.scoreboard.abort_writes[abort_writes_done].cycle;
      occasion = ff_scf_ue_tb.scoreboard.abort_writes[abort_writes_done].occasion;
      if (ff_scf_ue_tb.scoreboard.abort_writes[abort_writes_done].accepted) begin
        pending_aborts.push_back(at);
      end else begin
        in_start = 1'b0;
        foreach (ff_scf_ue_tb.monitor.starts[i]) begin
          if (ff_scf_ue_tb.monitor.starts[i].cycle == at &&
              ff_scf_ue_tb.monitor.starts[i].occasion == occasion)
            in_start = 1'b1;
        end
        abort_cover.sample(in_start ? AbortStartCycle : AbortNotRunning);
      end
      abort_writes_done++;
    end
  endfunction

  function automatic void sample_intake();
    bit held;
    for (int i = 0; i < 4; i++) begin
      longint unsigned at;
      at = ff_scf_ue_tb.scoreboard.err_event[i];
      if (at != stream_events[i] && at != 0) stream_cover.sample(i);
      stream_events[i] = at;
    end

    // a held first beat waits for the bank that the running occasion owns
    held = ff_scf_ue_tb.scoreboard.held;
    if (held && !held_before && ff_scf_ue_tb.scoreboard.started.size() != 0 &&
        ff_scf_ue_tb.scoreboard.released_count < ff_scf_ue_tb.scoreboard.started.size()) begin
      bank_cover.sample(
          ff_scf_ue_tb.scoreboard.started[$].model.number[0] == ff_scf_ue_tb.scoreboard.held_bank);
    end
    held_before = held;
  endfunction

`ifdef FF_TB_UE2
  function automatic void sample_ring();
    if (ff_scf_ue_tb.ring_full_seen != ring_full_before) ring_cover.sample(RingFull);
    if (ff_scf_ue_tb.ring_wraps != ring_wraps_before) ring_cover.sample(RingWrap);
    if (ff_scf_ue_tb.mem.coincident_clears != clears_before) ring_cover.sample(RingErrorAtClear);
    if (ff_scf_ue_tb.mem.issues_at_error != issues_before) ring_cover.sample(RingIssueAtError);
    ring_full_before = ff_scf_ue_tb.ring_full_seen;
    ring_wraps_before = ff_scf_ue_tb.ring_wraps;
    clears_before = ff_scf_ue_tb.mem.coincident_clears;
    issues_before = ff_scf_ue_tb.mem.issues_at_error;
  endfunction
`endif

  always @(negedge clk_i) begin
    if (!rst_ni && rst_before) begin
      foreach (list_reset_kind[c]) begin
        if (list_reset_kind[c] >= 0) list_reset_cover.sample(list_reset_kind[c]);
      end
      list_reset_kind = '{default: -1};
    end
    rst_before = rst_ni;
    if (rst_ni) begin
      sample_abort_writes();
      sample_model(ff_scf_ue_tb.scoreboard.cycle - 1);
    end
    sample_records();
    sample_intake();
`ifdef FF_TB_UE2
    sample_ring();
`endif
  end

endmodule
