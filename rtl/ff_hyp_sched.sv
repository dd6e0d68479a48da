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
  localparam logic [MaxCores-1:0] CoreMask = MaxCores'((1 << NumCores) - 1);
  localparam cycle_t CycleMax = '1;
  localparam int unsigned PrepCountWidth = 8;
  localparam int unsigned NumLevels = 1 << LevelWidth;
  localparam int unsigned LatestWidth = CycleWidth + 1;

  typedef enum logic [1:0] {
    StageIdle,
    StageDecide,
    StagePrep,
    StageDone
  } stage_e;

  // occasion context
  logic                                                          occ_q;
  logic                                                          first_q;
  logic      [      OccWidth-1:0]                                occasion_q;
  ff_stamp_t                                                     stamp_q;
  logic                                                          bank_q;
  logic      [      CceWidth-1:0]                                num_cce_q;
  logic                                                          any_valid_q;
  logic                                                          released_q;
  cycle_t                                                        cycle_q;

  // prep stage
  stage_e                                                        stage_q;
  logic      [      HypWidth-1:0]                                hyp_q;
  logic      [PrepCountWidth-1:0]                                prep_left_q;
  logic                                                          prep_core_q;
  logic                                                          prep_set_q;
  logic                                                          rate_seen_q;
  logic                                                          frozen_seen_q;

  // input sets and cores
  logic      [      MaxCores-1:0][ NumSets-1:0]                  set_free_q;
  logic      [      MaxCores-1:0][ NumSets-1:0]                  set_ready_q;
  logic      [      MaxCores-1:0][ NumSets-1:0][   SeqWidth-1:0] set_seq_q;
  logic      [      MaxCores-1:0][ NumSets-1:0][   HypWidth-1:0] set_hyp_q;
  logic      [      MaxCores-1:0][ NumSets-1:0][LatestWidth-1:0] set_latest_q;
  logic      [      MaxCores-1:0]                                fill_set_q;
  logic      [      MaxCores-1:0]                                take_set_q;
  logic      [      MaxCores-1:0]                                core_busy_q;
  logic      [      MaxCores-1:0]                                run_set_q;
  logic      [      MaxCores-1:0][SeqWidth-1:0]                  run_seq_q;
  logic      [      MaxCores-1:0][HypWidth-1:0]                  run_hyp_q;
  logic      [      MaxCores-1:0]                                mark_q;
  logic      [      MaxCores-1:0][SeqWidth-1:0]                  mark_seq_q;
  logic      [      MaxCores-1:0][HypWidth-1:0]                  mark_hyp_q;

  // hypothesis iteration
  logic                                                          iter_have;
  logic                                                          iter_last;
  logic      [  SizeIdxWidth-1:0]                                iter_size_idx;
  ff_cand_t                                                      iter_cand;
  ff_size_t                                                      iter_size;
  logic                                                          iter_invalid;
  logic                                                          iter_any_valid;
  logic                                                          finish;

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
  assign finished = occ_q && (stage_q == StageDone) && (&set_free_q) && !(|mark_q);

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

  // occasion counter, 0 in the start cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
    end else if (occ_start_o) begin
      cycle_q <= cycle_t'(1);
    end else if (cycle_q != CycleMax) begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  // reorder buffer
  logic                                        rob_room;
  logic                                        rob_empty;
  logic       [SeqWidth-1:0]                   alloc_seq;
  ff_record_t                                  alloc_record;

  logic       [MaxCores-1:0]                   result;
  logic       [MaxCores-1:0][    SeqWidth-1:0] result_seq;
  status_e    [MaxCores-1:0]                   result_status;
  logic       [MaxCores-1:0][             3:0] result_attempts;
  logic       [MaxCores-1:0][RntiIdxWidth-1:0] result_rnti_idx;
  logic       [MaxCores-1:0][ BitIdxWidth-1:0] result_stop_bit;
  logic       [MaxCores-1:0][ BitIdxWidth-1:0] result_flip_bit;
  cycle_t     [MaxCores-1:0]                   result_cycle;
  logic       [MaxCores-1:0][        AMax-1:0] result_payload;
  logic       [MaxCores-1:0]                   result_done;

  // prep decision
  logic                                        prep_core;
  logic                                        set_ok;
  logic                                        past_deadline;
  logic                                        decide;
  logic                                        decide_invalid;
  logic                                        decide_skip;
  logic                                        decide_prep;
  logic                                        prep_last_cycle;
  logic                                        release_bank;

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

  // the next prep goes to core 0 unless only core 1 has its next set free
  always_comb begin
    prep_core = 1'b0;
    if (NumCores > 1 && !set_free_q[0][fill_set_q[0]] && set_free_q[1][fill_set_q[1]]) begin
      prep_core = 1'b1;
    end
    set_ok = set_free_q[prep_core][fill_set_q[prep_core]];
  end

  assign past_deadline = cycle_q > shadow_i.deadline;
  assign decide = (stage_q == StageDecide) && iter_have && rob_room
      && (iter_invalid || past_deadline || set_ok);
  assign decide_invalid = decide && iter_invalid;
  assign decide_skip = decide && !iter_invalid && past_deadline;
  assign decide_prep = decide && !iter_invalid && !past_deadline;
  assign prep_last_cycle = (stage_q == StagePrep) && (prep_left_q == '0);
  assign finish = decide_invalid || decide_skip || prep_last_cycle;

  // an occasion without a valid hypothesis gives its bank back in cycle 1
  assign release_bank = (first_q && !iter_any_valid)
      || (finish && iter_last && (first_q ? iter_any_valid : any_valid_q));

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
            if (prep_last_cycle) stage_q <= iter_last ? StageDone : StageDecide;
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
        prep_set_q    <= fill_set_q[prep_core];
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
  assign prep_req_o.set       = fill_set_q[prep_core];
  assign prep_req_o.bank      = bank_q;
  assign prep_req_o.start_cce = iter_cand.start_cce;
  assign prep_req_o.level     = iter_cand.level;
  assign prep_req_o.log_n     = prep_log_n;
  assign prep_req_o.e         = prep_e;
  assign prep_req_o.k         = prep_k;
  assign prep_req_o.a         = iter_size.a;
  assign prep_req_o.mode      = prep_mode;

  // record fields known at the decision
  always_comb begin
    alloc_record = '0;
    alloc_record.status    = iter_invalid ? StatusInvalid : (past_deadline ? StatusSkipped : StatusNone);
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

  // dispatch, one ready set per core in prep order
  logic [MaxCores-1:0] consider;
  logic [MaxCores-1:0] fits;
  logic [MaxCores-1:0] launch;
  logic [MaxCores-1:0] skip;
  logic [MaxCores-1:0] stop;

  for (genvar c = 0; c < MaxCores; c++) begin : gen_dispatch
    logic [LatestWidth-1:0] latest;
    assign latest = set_latest_q[c][take_set_q[c]];
    assign consider[c] = CoreMask[c] && set_ready_q[c][take_set_q[c]] && !core_busy_q[c];
    assign fits[c] = !latest[CycleWidth] && (cycle_q <= latest[CycleWidth-1:0]);
    assign launch[c] = consider[c] && fits[c];
    assign skip[c] = consider[c] && !fits[c];
    assign stop[c] = CoreMask[c] && attempt_rsp_i[c].valid;

    assign attempt_req_o[c].valid = launch[c];
    assign attempt_req_o[c].set = take_set_q[c];
    assign attempt_req_o[c].seq = set_seq_q[c][take_set_q[c]];
    assign attempt_req_o[c].hyp = set_hyp_q[c][take_set_q[c]];
    assign attempt_req_o[c].retry = '0;

    // a skip at dispatch and an attempt's verdict never meet on one core
    always_comb begin
      result[c]          = stop[c] || skip[c];
      result_seq[c]      = stop[c] ? attempt_rsp_i[c].seq : set_seq_q[c][take_set_q[c]];
      result_status[c]   = StatusSkipped;
      result_attempts[c] = '0;
      result_rnti_idx[c] = '0;
      result_stop_bit[c] = '0;
      result_flip_bit[c] = '0;
      result_cycle[c]    = cycle_q;
      result_payload[c]  = '0;
      result_done[c]     = skip[c];
      if (stop[c]) begin
        result_attempts[c] = 4'd1;
        result_stop_bit[c] = attempt_rsp_i[c].stop_bit;
        if (attempt_rsp_i[c].pass) begin
          result_status[c]   = StatusFound;
          result_rnti_idx[c] = attempt_rsp_i[c].rnti_idx;
          result_payload[c]  = attempt_rsp_i[c].payload;
        end else begin
          result_status[c] = StatusFailed;
        end
      end
    end
  end

  // set accounting
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_free_q   <= '1;
      set_ready_q  <= '0;
      set_seq_q    <= '0;
      set_hyp_q    <= '0;
      set_latest_q <= '0;
      fill_set_q   <= '0;
      take_set_q   <= '0;
      core_busy_q  <= '0;
      run_set_q    <= '0;
      run_seq_q    <= '0;
      run_hyp_q    <= '0;
      mark_q       <= '0;
      mark_seq_q   <= '0;
      mark_hyp_q   <= '0;
    end else begin
      if (occ_start_o) begin
        fill_set_q <= '0;
        take_set_q <= '0;
      end

      if (decide_prep) begin
        set_free_q[prep_core][fill_set_q[prep_core]] <= 1'b0;
        set_seq_q[prep_core][fill_set_q[prep_core]]  <= alloc_seq;
        set_hyp_q[prep_core][fill_set_q[prep_core]]  <= hyp_q;
        fill_set_q[prep_core]                        <= !fill_set_q[prep_core];
      end

      if (frozen_done_i && stage_q == StagePrep) begin
        set_latest_q[prep_core_q][prep_set_q] <= {1'b0, shadow_i.deadline} - LatestWidth'(l_full_i);
      end

      if (prep_last_cycle) begin
        set_ready_q[prep_core_q][prep_set_q] <= 1'b1;
      end

      for (int c = 0; c < MaxCores; c++) begin
        mark_q[c] <= stop[c];
        if (stop[c]) begin
          core_busy_q[c]              <= 1'b0;
          set_free_q[c][run_set_q[c]] <= 1'b1;
          mark_seq_q[c]               <= attempt_rsp_i[c].seq;
          mark_hyp_q[c]               <= run_hyp_q[c];
        end
        if (launch[c]) begin
          core_busy_q[c]                <= 1'b1;
          set_ready_q[c][take_set_q[c]] <= 1'b0;
          take_set_q[c]                 <= !take_set_q[c];
          run_set_q[c]                  <= take_set_q[c];
          run_seq_q[c]                  <= set_seq_q[c][take_set_q[c]];
          run_hyp_q[c]                  <= set_hyp_q[c][take_set_q[c]];
        end
        if (skip[c]) begin
          set_ready_q[c][take_set_q[c]] <= 1'b0;
          set_free_q[c][take_set_q[c]]  <= 1'b1;
          take_set_q[c]                 <= !take_set_q[c];
        end
      end
    end
  end

  ff_rob #(
      .Cfg(Cfg)
  ) u_rob (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_i          (decide),
      .alloc_record_i   (alloc_record),
      .alloc_last_i     (iter_last),
      .alloc_done_i     (decide_invalid || decide_skip),
      .alloc_seq_o      (alloc_seq),
      .room_o           (rob_room),
      .empty_o          (rob_empty),
      .result_i         (result),
      .result_seq_i     (result_seq),
      .result_status_i  (result_status),
      .result_attempts_i(result_attempts),
      .result_rnti_idx_i(result_rnti_idx),
      .result_stop_bit_i(result_stop_bit),
      .result_flip_bit_i(result_flip_bit),
      .result_cycle_i   (result_cycle),
      .result_payload_i (result_payload),
      .result_done_i    (result_done),
      .mark_i           (mark_q),
      .mark_seq_i       (mark_seq_q),
      .rec_o            (rec_o),
      .rec_valid_o      (rec_valid_o),
      .rec_ready_i      (rec_ready_i)
  );

  assign drained_o = !running_o && rob_empty;

  // fields read by other units or kept for flip retries
  logic unused_inputs;
  assign unused_inputs = ^{
    shadow_i.rnti,
    shadow_i.retries,
    iter_cand.size_mask,
    iter_size.valid,
    attempt_rsp_i
  };

  // observation points; one record write is shown per cycle, verdicts first
  always_comb begin
    mon_o            = '0;
    mon_o.occ_start  = occ_start_o;
    mon_o.occasion   = occ_start_o ? bank_full_i.occasion : occasion_q;
    mon_o.cycle      = occ_start_o ? '0 : cycle_q;
    mon_o.prep_start = decide_prep;
    mon_o.prep_hyp   = hyp_q;
    mon_o.retire     = rec_valid_o && rec_ready_i;
    if (decide_invalid || decide_skip) begin
      mon_o.record_write = 1'b1;
      mon_o.record_hyp   = hyp_q;
    end
    for (int c = MaxCores - 1; c >= 0; c--) begin
      if (skip[c]) begin
        mon_o.record_write = 1'b1;
        mon_o.record_hyp   = set_hyp_q[c][take_set_q[c]];
      end
    end
    for (int c = MaxCores - 1; c >= 0; c--) begin
      if (mark_q[c]) begin
        mon_o.record_write = 1'b1;
        mon_o.record_hyp   = mark_hyp_q[c];
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) occ_start_o |-> !occ_q || finished)
  else $error("occasion start before the previous one finished");

  assert property (@(posedge clk_i) disable iff (!rst_ni) rate_done_i |-> stage_q == StagePrep && !rate_seen_q)
  else $error("rate recovery done outside a prep");

  assert property (@(posedge clk_i) disable iff (!rst_ni) frozen_done_i |-> stage_q == StagePrep && !frozen_seen_q)
  else $error("frozen derivation done outside a prep");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prep_last_cycle |-> (rate_seen_q || rate_done_i) && (frozen_seen_q || frozen_done_i))
  else $error("prep units late for the last prep cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) release_bank |-> !released_q)
  else $error("bank released twice");

  assert property (@(posedge clk_i) disable iff (!rst_ni) finished |-> released_q)
  else $error("occasion finished while owning its bank");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (set_free_q & set_ready_q) == '0)
  else $error("input set both free and ready");

  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_q == StageIdle |-> !occ_q || occ_start_o)
  else $error("idle prep stage inside an occasion");

  assert property (@(posedge clk_i) disable iff (!rst_ni) finish |-> iter_last || hyp_q != '1)
  else $error("hypothesis index overflow");

  for (genvar c = 0; c < MaxCores; c++) begin : gen_core_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        stop[c] |-> core_busy_q[c] && attempt_rsp_i[c].seq == run_seq_q[c])
    else $error("attempt verdict without a running attempt");

    assert property (@(posedge clk_i) disable iff (!rst_ni) stop[c] |-> cycle_q <= shadow_i.deadline)
    else $error("attempt ended after the deadline");

    assert property (@(posedge clk_i) disable iff (!rst_ni) launch[c] |-> !occ_start_o)
    else $error("attempt start in an occasion start cycle");

    if (c >= NumCores) begin : gen_unused_core
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          set_ready_q[c] == '0 && set_free_q[c] == '1 && !core_busy_q[c])
      else $error("core outside the build in use");
    end
  end
`endif

endmodule
