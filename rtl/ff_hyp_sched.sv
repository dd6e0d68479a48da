module ff_hyp_sched
  import ff_pkg::*;
#(
    parameter ff_cfg_t Cfg = CfgUe
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            armed_i,
    input  logic                            quiesce_i,
    output logic                            occ_start_o,
    input  ff_set_t                         shadow_i,
    output logic                            running_o,
    output logic                            drained_o,
    output logic             [OccWidth-1:0] occasion_o,
    output logic                            occ_empty_o,
    input  ff_occ_ref_t                     abort_req_i,
    output ff_occ_ref_t                     abortable_o,
    output logic                            abort_o,
    input  ff_bank_info_t                   bank_full_i,
    output logic                            bank_take_o,
    output ff_bank_release_t                bank_release_o,
    output ff_prep_req_t                    prep_req_o,
    input  logic                            rate_done_i,
    input  logic                            frozen_done_i,
    input  logic             [LenWidth-1:0] l_full_i,
    output ff_attempt_req_t  [MaxCores-1:0] attempt_req_o,
    input  ff_attempt_rsp_t  [MaxCores-1:0] attempt_rsp_i,
    output ff_rec_t                         rec_o,
    output logic                            rec_valid_o,
    input  logic                            rec_ready_i,
    output ff_sched_mon_t                   mon_o
);

  localparam int unsigned NumCores = Cfg.num_cores;
  localparam cycle_t CycleMax = '1;
  localparam int unsigned PrepCountWidth = 8;
  localparam int unsigned NumLevels = 1 << LevelWidth;
  localparam int unsigned FreeCountWidth = $clog2(NumSets + 1);

  typedef enum logic [1:0] {
    StageIdle,
    StageDecide,
    StagePrep,
    StageDone
  } stage_e;

  // occasion context
  logic                                                        occ_q;
  logic                                                        first_q;
  logic       [      OccWidth-1:0]                             occasion_q;
  ff_stamp_t                                                   stamp_q;
  logic                                                        bank_q;
  logic       [      CceWidth-1:0]                             num_cce_q;
  logic                                                        any_valid_q;
  logic                                                        released_q;
  cycle_t                                                      cycle_q;
  cycle_t                                                      remaining_q;

  // abort
  logic                                                        abort_hit_q;
  logic                                                        aborting_q;
  logic                                                        aborting;

  // prep stage
  stage_e                                                      stage_q;
  logic       [      HypWidth-1:0]                             hyp_q;
  logic       [PrepCountWidth-1:0]                             prep_left_q;
  logic                                                        prep_core_q;
  logic                                                        prep_set_q;
  logic                                                        rate_seen_q;
  logic                                                        frozen_seen_q;

  // per-core dispatch
  logic       [      MaxCores-1:0][ NumSets-1:0]               set_free;
  logic       [      MaxCores-1:0][ NumSets-1:0]               set_held;
  logic       [      MaxCores-1:0][ NumSets-1:0][SeqWidth-1:0] set_seq;
  logic       [      MaxCores-1:0]                             core_idle;
  logic       [      MaxCores-1:0]                             core_busy;
  logic       [      MaxCores-1:0][LenWidth-1:0]               core_left;
  logic       [      MaxCores-1:0]                             result;
  logic       [      MaxCores-1:0]                             result_done;
  logic       [      MaxCores-1:0][SeqWidth-1:0]               result_seq;
  ff_record_t [      MaxCores-1:0]                             result_record;
  logic       [      MaxCores-1:0]                             mark;
  logic       [      MaxCores-1:0][SeqWidth-1:0]               mark_seq;
  logic       [      MaxCores-1:0][HypWidth-1:0]               mark_hyp;
  logic       [      MaxCores-1:0][HypWidth-1:0]               dispatch_end_hyp;

  // hypothesis iteration
  logic                                                        iter_have;
  logic                                                        iter_last;
  logic       [  SizeIdxWidth-1:0]                             iter_size_idx;
  ff_cand_t                                                    iter_cand;
  ff_size_t                                                    iter_size;
  logic                                                        iter_invalid;
  logic                                                        iter_any_valid;
  logic                                                        finish;

  ff_hyp_iter u_iter (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .seek_i     (occ_start_o),
      .advance_i  (finish),
      .cand_i     (shadow_i.cand),
      .size_i     (shadow_i.size),
      .num_cce_i  (num_cce_q),
      .have_o     (iter_have),
      .last_o     (iter_last),
      .size_idx_o (iter_size_idx),
      .cand_o     (iter_cand),
      .size_o     (iter_size),
      .invalid_o  (iter_invalid),
      .any_valid_o(iter_any_valid)
  );

  // occasion start and finish
  logic finished;
  assign finished = occ_q && (stage_q == StageDone) && (&core_idle);

  assign occ_start_o = armed_i && bank_full_i.valid && !quiesce_i && (!occ_q || finished);
  assign bank_take_o = occ_start_o;
  assign running_o = occ_start_o || (occ_q && !finished);
  assign occasion_o = occasion_q;
  assign occ_empty_o = first_q && !iter_have;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occ_q       <= 1'b0;
      first_q     <= 1'b0;
      occasion_q  <= '0;
      stamp_q     <= '0;
      bank_q      <= 1'b0;
      num_cce_q   <= '0;
      any_valid_q <= 1'b0;
    end else begin
      first_q <= occ_start_o;
      if (occ_start_o) begin
        occ_q      <= 1'b1;
        occasion_q <= bank_full_i.occasion;
        stamp_q    <= bank_full_i.stamp;
        bank_q     <= bank_full_i.bank;
        num_cce_q  <= bank_full_i.num_cce;
      end else if (finished) begin
        occ_q <= 1'b0;
      end
      if (first_q) any_valid_q <= iter_any_valid;
    end
  end

  // occasion counter, 0 in the start cycle, and max(0, deadline - counter) from cycle 2 on,
  // which the dispatch compares with L_full in place of a 20-bit sum
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q     <= '0;
      remaining_q <= '0;
    end else begin
      if (occ_start_o) begin
        cycle_q <= cycle_t'(1);
      end else if (cycle_q != CycleMax) begin
        cycle_q <= cycle_q + 1'b1;
      end
      if (first_q) begin
        remaining_q <= (shadow_i.deadline > cycle_t'(2)) ? shadow_i.deadline - cycle_t'(2) : '0;
      end else if (remaining_q != '0) begin
        remaining_q <= remaining_q - 1'b1;
      end
    end
  end

  // an abort is matched with the running occasion in w + 1 and takes effect in w + 2, unless
  // the occasion has finished or is being aborted already
  assign abortable_o.valid    = occ_q && !finished;
  assign abortable_o.occasion = occasion_q;

  assign abort_o  = abort_hit_q && occ_q && !finished && !aborting_q;
  assign aborting = abort_o || aborting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_hit_q <= 1'b0;
      aborting_q  <= 1'b0;
    end else begin
      abort_hit_q <= abort_req_i.valid && abortable_o.valid && (abort_req_i.occasion == occasion_q);
      if (occ_start_o) begin
        aborting_q <= 1'b0;
      end else if (abort_o) begin
        aborting_q <= 1'b1;
      end
    end
  end

  // reorder buffer
  logic                                          rob_room;
  logic                                          rob_empty;
  logic       [SeqWidth-1:0]                     alloc_seq;
  ff_record_t                                    alloc_record;

  // prep decision
  logic       [MaxCores-1:0][FreeCountWidth-1:0] free_count;
  logic                                          prep_core;
  logic                                          prep_set;
  logic                                          set_ok;
  logic                                          past_deadline;
  logic                                          decide;
  logic                                          decide_prep;
  logic                                          decide_record;
  logic                                          prep_last_cycle;
  logic                                          prep_end;
  logic                                          release_bank;

  // prep cycles left after the first two, a table over the level to keep the product off the
  // decision path
  function automatic logic [NumLevels-1:0][PrepCountWidth-1:0] prep_counts();
    logic [NumLevels-1:0][PrepCountWidth-1:0] counts;
    for (int unsigned l = 0; l < NumLevels; l++) begin
      counts[l] = PrepCountWidth'(prep_cycles(LevelWidth'(l)) - 2);
    end
    return counts;
  endfunction

  localparam logic [NumLevels-1:0][PrepCountWidth-1:0] PrepCounts = prep_counts();

  function automatic logic [NumLevels-1:0][LenWidth-1:0] prep_lengths();
    logic [NumLevels-1:0][LenWidth-1:0] lengths;
    for (int unsigned l = 0; l < NumLevels; l++) begin
      lengths[l] = LenWidth'(prep_cycles(LevelWidth'(l)));
    end
    return lengths;
  endfunction

  localparam logic [NumLevels-1:0][LenWidth-1:0] PrepLengths = prep_lengths();

  // in a list occasion a core whose other set runs an attempt takes the prep only once the
  // prep's last cycle is no earlier than that attempt's latest last cycle, so that every list
  // attempt ends within L_full of its channel LLRs being ready
  logic                                    list_occ;
  logic [MaxCores-1:0]                     late_ok;
  logic [MaxCores-1:0][FreeCountWidth-1:0] usable_count;

  assign list_occ = shadow_i.mode == ModeList;

  // the prep goes to the core with more usable free sets, core 0 on a tie, and into set 0 if
  // it is free
  always_comb begin
    for (int c = 0; c < MaxCores; c++) begin
      free_count[c] = '0;
      for (int s = 0; s < NumSets; s++) begin
        free_count[c] += FreeCountWidth'(set_free[c][s]);
      end
      late_ok[c] = core_busy[c] && (PrepLengths[iter_cand.level] >= core_left[c]);
      usable_count[c] = free_count[c];
      if (list_occ && free_count[c] != FreeCountWidth'(NumSets) && !late_ok[c]) begin
        usable_count[c] = '0;
      end
    end
    prep_core = (NumCores > 1) && (usable_count[1] > usable_count[0]);
    prep_set  = !set_free[prep_core][0];
    set_ok    = |usable_count;
  end

  assign past_deadline = cycle_q > shadow_i.deadline;
  assign decide = (stage_q == StageDecide) && iter_have && rob_room
      && (aborting || iter_invalid || past_deadline || set_ok);
  assign decide_prep = decide && !aborting && !iter_invalid && !past_deadline;
  assign decide_record = decide && !decide_prep;
  assign prep_last_cycle = (stage_q == StagePrep) && (prep_left_q == '0);
  assign prep_end = (stage_q == StagePrep) && ((prep_left_q == '0) || abort_o);
  assign finish = decide_record || prep_end;

  // the bank goes back once: in cycle 1 without a valid hypothesis, when the last hypothesis
  // leaves the prep stage, or when an abort takes effect first
  assign release_bank = (!aborting_q && ((first_q && !iter_any_valid)
      || (finish && iter_last && (first_q ? iter_any_valid : any_valid_q))))
      || (abort_o && !released_q);

  assign bank_release_o.valid = release_bank;
  assign bank_release_o.bank = bank_q;
  assign bank_release_o.occasion = occasion_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q       <= StageIdle;
      hyp_q         <= '0;
      prep_left_q   <= '0;
      prep_core_q   <= 1'b0;
      prep_set_q    <= 1'b0;
      rate_seen_q   <= 1'b0;
      frozen_seen_q <= 1'b0;
      released_q    <= 1'b0;
    end else begin
      if (occ_start_o) begin
        stage_q    <= StageDecide;
        hyp_q      <= '0;
        released_q <= 1'b0;
      end else begin
        unique case (stage_q)
          StageDecide: begin
            if (!iter_have) begin
              stage_q <= StageDone;
            end else if (decide_prep) begin
              stage_q <= StagePrep;
            end else if (finish && iter_last) begin
              stage_q <= StageDone;
            end
          end
          StagePrep: begin
            if (prep_end) stage_q <= iter_last ? StageDone : StageDecide;
          end
          StageDone: begin
            if (finished) stage_q <= StageIdle;
          end
          default: ;
        endcase
        if (finish) hyp_q <= hyp_q + 1'b1;
        if (release_bank) released_q <= 1'b1;
      end

      if (decide_prep) begin
        prep_left_q   <= PrepCounts[iter_cand.level];
        prep_core_q   <= prep_core;
        prep_set_q    <= prep_set;
        rate_seen_q   <= 1'b0;
        frozen_seen_q <= 1'b0;
      end else if (stage_q == StagePrep) begin
        if (prep_left_q != '0) prep_left_q <= prep_left_q - 1'b1;
        if (rate_done_i) rate_seen_q <= 1'b1;
        if (frozen_done_i) frozen_seen_q <= 1'b1;
      end
    end
  end

  // code parameters of the prep request
  logic     [LogNWidth-1:0] prep_log_n;
  logic     [   EWidth-1:0] prep_e;
  logic     [   KWidth-1:0] prep_k;
  rm_mode_e                 prep_mode;

  // rate-matching mode by level: repetition when E >= N, else puncturing while 16 K <= 7 E,
  // with E and both bounds in tables over the level to keep the arithmetic off the request path
  localparam int unsigned KLimit = (1 << KWidth) - 1;

  function automatic logic [NumLevels-1:0] repetition_levels();
    logic [NumLevels-1:0] levels;
    for (int unsigned l = 0; l < NumLevels; l++) begin
      levels[l] = e_of_level(LevelWidth'(l)) >= (EWidth'(1) << log_n_of_level(LevelWidth'(l)));
    end
    return levels;
  endfunction

  function automatic logic [NumLevels-1:0][KWidth-1:0] puncture_limits();
    logic [NumLevels-1:0][KWidth-1:0] limits;
    for (int unsigned l = 0; l < NumLevels; l++) begin
      int unsigned limit;
      limit = (7 * int'(e_of_level(LevelWidth'(l)))) >> 4;
      limits[l] = KWidth'((limit > KLimit) ? KLimit : limit);
    end
    return limits;
  endfunction

  function automatic logic [NumLevels-1:0][EWidth-1:0] level_lengths();
    logic [NumLevels-1:0][EWidth-1:0] lengths;
    for (int unsigned l = 0; l < NumLevels; l++) begin
      lengths[l] = e_of_level(LevelWidth'(l));
    end
    return lengths;
  endfunction

  localparam logic [NumLevels-1:0][EWidth-1:0] LevelLengths = level_lengths();
  localparam logic [NumLevels-1:0] RepetitionLevels = repetition_levels();
  localparam logic [NumLevels-1:0][KWidth-1:0] PunctureLimits = puncture_limits();

  assign prep_log_n = log_n_of_level(iter_cand.level);
  assign prep_e     = LevelLengths[iter_cand.level];
  assign prep_k     = KWidth'(iter_size.a) + KWidth'(CrcLen);

  always_comb begin
    if (RepetitionLevels[iter_cand.level]) begin
      prep_mode = RmRepetition;
    end else if (prep_k <= PunctureLimits[iter_cand.level]) begin
      prep_mode = RmPuncturing;
    end else begin
      prep_mode = RmShortening;
    end
  end

  assign prep_req_o.valid     = decide_prep;
  assign prep_req_o.core      = prep_core;
  assign prep_req_o.set       = prep_set;
  assign prep_req_o.bank      = bank_q;
  assign prep_req_o.start_cce = iter_cand.start_cce;
  assign prep_req_o.level     = iter_cand.level;
  assign prep_req_o.log_n     = prep_log_n;
  assign prep_req_o.e         = prep_e;
  assign prep_req_o.k         = prep_k;
  assign prep_req_o.a         = iter_size.a;
  assign prep_req_o.mode      = prep_mode;
  assign prep_req_o.dec_mode  = shadow_i.mode;

  // record fields known at the decision
  always_comb begin
    alloc_record = '0;
    if (aborting) begin
      alloc_record.status = StatusAborted;
    end else if (iter_invalid) begin
      alloc_record.status = StatusInvalid;
    end else if (past_deadline) begin
      alloc_record.status = StatusSkipped;
    end
    alloc_record.occasion = occasion_q;
    alloc_record.hyp = hyp_q;
    alloc_record.size_idx = iter_size_idx;
    alloc_record.level = iter_cand.level;
    alloc_record.start_cce = iter_cand.start_cce;
    alloc_record.a = iter_size.a;
    alloc_record.slot = stamp_q.slot;
    alloc_record.symbol = stamp_q.symbol;
    alloc_record.cycle = cycle_q;
  end

  // one dispatch per core
  for (genvar c = 0; c < MaxCores; c++) begin : gen_core
    if (c < NumCores) begin : gen_on
      ff_dispatch u_dispatch (
          .clk_i          (clk_i),
          .rst_ni         (rst_ni),
          .cycle_i        (cycle_q),
          .remaining_i    (remaining_q),
          .retries_i      (shadow_i.retries),
          .abort_i        (abort_o),
          .fill_i         (decide_prep && prep_core == 1'(c)),
          .fill_set_i     (prep_set),
          .fill_seq_i     (alloc_seq),
          .fill_hyp_i     (hyp_q),
          .l_full_valid_i (frozen_done_i && stage_q == StagePrep && prep_core_q == 1'(c)),
          .l_full_set_i   (prep_set_q),
          .l_full_i       (l_full_i),
          .prep_done_i    (prep_last_cycle && prep_core_q == 1'(c)),
          .prep_done_set_i(prep_set_q),
          .attempt_req_o  (attempt_req_o[c]),
          .attempt_rsp_i  (attempt_rsp_i[c]),
          .free_o         (set_free[c]),
          .seq_o          (set_seq[c]),
          .idle_o         (core_idle[c]),
          .busy_o         (core_busy[c]),
          .left_o         (core_left[c]),
          .result_o       (result[c]),
          .result_done_o  (result_done[c]),
          .result_seq_o   (result_seq[c]),
          .result_record_o(result_record[c]),
          .mark_o         (mark[c]),
          .mark_seq_o     (mark_seq[c]),
          .mark_hyp_o     (mark_hyp[c]),
          .end_hyp_o      (dispatch_end_hyp[c])
      );

      assign set_held[c] = ~set_free[c];
    end else begin : gen_off
      logic unused_rsp;

      assign unused_rsp          = ^attempt_rsp_i[c];
      assign attempt_req_o[c]    = '0;
      assign set_free[c]         = '0;
      assign set_held[c]         = '0;
      assign set_seq[c]          = '0;
      assign core_idle[c]        = 1'b1;
      assign core_busy[c]        = 1'b0;
      assign core_left[c]        = '0;
      assign result[c]           = 1'b0;
      assign result_done[c]      = 1'b0;
      assign result_seq[c]       = '0;
      assign result_record[c]    = '0;
      assign mark[c]             = 1'b0;
      assign mark_seq[c]         = '0;
      assign mark_hyp[c]         = '0;
      assign dispatch_end_hyp[c] = '0;
    end
  end

  ff_rob #(
      .Cfg(Cfg)
  ) u_rob (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_i        (decide),
      .alloc_record_i (alloc_record),
      .alloc_last_i   (iter_last),
      .alloc_done_i   (decide_record),
      .alloc_seq_o    (alloc_seq),
      .room_o         (rob_room),
      .empty_o        (rob_empty),
      .result_i       (result),
      .result_seq_i   (result_seq),
      .result_record_i(result_record),
      .result_done_i  (result_done),
      .mark_i         (mark),
      .mark_seq_i     (mark_seq),
      .abort_i        (abort_o),
      .abort_held_i   (set_held),
      .abort_seq_i    (set_seq),
      .abort_cycle_i  (cycle_q),
      .rec_o          (rec_o),
      .rec_valid_o    (rec_valid_o),
      .rec_ready_i    (rec_ready_i)
  );

  assign drained_o = !running_o && rob_empty;

  // fields read by other units
  logic unused_inputs;
  assign unused_inputs = ^{shadow_i.rnti, shadow_i.list_stop, iter_cand.size_mask, iter_size.valid};

  // observation points, with one record write shown a cycle in the order verdict, dispatch end
  // and prep stage, core 0 first
  always_comb begin
    mon_o            = '0;
    mon_o.occ_start  = occ_start_o;
    mon_o.occasion   = occ_start_o ? bank_full_i.occasion : occasion_q;
    mon_o.cycle      = occ_start_o ? '0 : cycle_q;
    mon_o.prep_start = decide_prep;
    mon_o.prep_hyp   = hyp_q;
    mon_o.retire     = rec_valid_o && rec_ready_i;
    mon_o.occ_abort  = abort_o;
    if (decide_record) begin
      mon_o.record_write = 1'b1;
      mon_o.record_hyp   = hyp_q;
    end
    for (int c = MaxCores - 1; c >= 0; c--) begin
      if (result_done[c]) begin
        mon_o.record_write = 1'b1;
        mon_o.record_hyp   = dispatch_end_hyp[c];
      end
    end
    for (int c = MaxCores - 1; c >= 0; c--) begin
      if (mark[c]) begin
        mon_o.record_write = 1'b1;
        mon_o.record_hyp   = mark_hyp[c];
      end
    end
  end

`ifndef SYNTHESIS
  a_start_after_finish :
  assert property (@(posedge clk_i) disable iff (!rst_ni) occ_start_o |-> !occ_q || finished)
  else $error("occasion start before the previous one finished");

  a_rate_done_in_prep :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rate_done_i |-> stage_q == StagePrep && !rate_seen_q && !abort_o)
  else $error("rate recovery done outside a prep");

  a_frozen_done_in_prep :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      frozen_done_i |-> stage_q == StagePrep && !frozen_seen_q && !abort_o)
  else $error("frozen derivation done outside a prep");

  a_prep_units_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prep_last_cycle && !abort_o |-> (rate_seen_q || rate_done_i)
      && (frozen_seen_q || frozen_done_i))
  else $error("prep units late for the last prep cycle");

  a_bank_released_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_bank |-> !released_q)
  else $error("bank released twice");

  a_finished_released :
  assert property (@(posedge clk_i) disable iff (!rst_ni) finished |-> released_q)
  else $error("occasion finished while owning its bank");

  a_idle_stage :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_q == StageIdle |-> !occ_q || occ_start_o)
  else $error("idle prep stage inside an occasion");

  a_hyp_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni) finish |-> iter_last || hyp_q != '1)
  else $error("hypothesis index overflow");

  a_remaining :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      occ_q && !first_q && !occ_start_o |-> remaining_q == ((cycle_q > shadow_i.deadline) ? '0
      : shadow_i.deadline - cycle_q))
  else $error("remaining cycles disagree with the deadline");

  a_abort_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      abort_o |-> occ_q && !finished && !occ_start_o && occasion_q == $past(
      abort_req_i.occasion
  ) && $past(
      abort_req_i.valid
  ))
  else $error("abort of an occasion that is not running");

  a_no_attempt_after_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aborting |-> !attempt_req_o[0].valid && !attempt_req_o[1].valid && !prep_req_o.valid)
  else $error("attempt or prep start while an occasion is aborted");

  a_no_dispatch_end_after_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aborting |-> result_done == '0)
  else $error("skip or cut at dispatch while an occasion is aborted");

  a_abort_frees_sets :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_o |=> &core_idle)
  else $error("input set held after an abort");

  a_prep_into_free_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      decide_prep |-> set_free[prep_core][prep_set])
  else $error("prep into a set that is not free");

  for (genvar c = 0; c < MaxCores; c++) begin : gen_core_checks
    a_verdict_by_deadline :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        attempt_rsp_i[c].valid |-> cycle_q <= shadow_i.deadline)
    else $error("attempt ended after the deadline");

    a_list_one_attempt :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        list_occ && attempt_rsp_i[c].valid |-> !attempt_rsp_i[c].next_flip)
    else $error("retry asked for in a list occasion");

    a_no_attempt_at_start :
    assert property (@(posedge clk_i) disable iff (!rst_ni) attempt_req_o[c].valid |-> !occ_start_o)
    else $error("attempt start in an occasion start cycle");

    // a list set starts or is skipped in the cycle its prep ends
    a_list_set_taken :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        list_occ && prep_last_cycle && prep_core_q == 1'(c) && !abort_o
        |=> abort_o || attempt_req_o[c].valid || result_done[c])
    else $error("list input set left waiting after its prep");

    if (c >= NumCores) begin : gen_unused_core
      a_core_off :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !attempt_rsp_i[c].valid)
      else $error("verdict of a core outside the build");
    end
  end
`endif

endmodule
