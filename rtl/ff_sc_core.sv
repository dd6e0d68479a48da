module ff_sc_core
  import ff_pkg::*;
#(
    parameter int unsigned CoreId = 0
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  ff_chan_wr_t                      chan_wr_i,
    input  ff_setup_wr_t                     setup_wr_i,
    input  ff_rnti_t        [   NumRnti-1:0] rnti_i,
    input  logic            [RetryWidth-1:0] retries_i,
    input  pm_t                              list_stop_i,
    input  ff_attempt_req_t                  attempt_req_i,
    input  logic                             abort_i,
    output ff_attempt_rsp_t                  attempt_rsp_o,
    output ff_core_mon_t                     mon_o
);

  localparam int unsigned ChunkWidth = $clog2(NMax / 2 / NumPe);
  localparam int unsigned ListChunkWidth = $clog2(NMax / 2 / SlotPe);
  localparam int unsigned PenaltyWidth = 10;

  typedef enum logic [1:0] {
    AttemptIdle,
    AttemptFirst,
    AttemptRun
  } attempt_state_e;

  // writes into the input sets, channel writes one cycle late for the read-add-write, with their
  // quads decoded on the way
  ff_chan_wr_t chan_wr_q;
  logic [WriteQuads-1:0][NumQuads-1:0] quad_hit_q;
  ff_setup_wr_t setup_wr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_wr_q  <= '0;
      quad_hit_q <= '0;
    end else begin
      chan_wr_q <= chan_wr_i;
      chan_wr_q.valid <= chan_wr_i.valid && (chan_wr_i.core == 1'(CoreId));
      for (int unsigned w = 0; w < WriteQuads; w++) begin
        for (int unsigned q = 0; q < NumQuads; q++) begin
          quad_hit_q[w][q] <= chan_wr_i.quad_en[w] && (chan_wr_i.quad[w] == QuadWidth'(q));
        end
      end
    end
  end

  always_comb begin
    setup_wr = setup_wr_i;
    setup_wr.valid = setup_wr_i.valid && (setup_wr_i.core == 1'(CoreId));
  end

  llr_t [NumSets-1:0][NMax-1:0] chan;
  logic [NumSets-1:0][NMax-1:0] frozen;
  logic [NumSets-1:0][NMax-1:0] sched;
  logic [NumSets-1:0][KMax-1:0][RoleWidth-1:0] roles;
  ff_setup_param_t [NumSets-1:0] param;

  for (genvar s = 0; s < NumSets; s++) begin : g_set
    ff_chan_set #(
        .SetId(s)
    ) u_set (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .chan_wr_i (chan_wr_q),
        .quad_hit_i(quad_hit_q),
        .setup_wr_i(setup_wr),
        .llr_o     (chan[s]),
        .frozen_o  (frozen[s]),
        .sched_o   (sched[s]),
        .roles_o   (roles[s]),
        .param_o   (param[s])
    );
  end

  // attempt control
  attempt_state_e state_q, state_d;
  logic start;
  logic start_list;
  logic finish;
  logic crc_stop;
  logic list_done;
  logic list_q;

  logic set_q;
  logic [SeqWidth-1:0] seq_q;
  logic [HypWidth-1:0] hyp_q;
  logic [RetryWidth-1:0] retry_q;
  logic [LogNWidth-1:0] log_n_q;

  logic running;
  logic halt;

  // an abort ends the attempt without a verdict, even in what would have been its last cycle
  assign start = attempt_req_i.valid;
  assign start_list = start && (param[attempt_req_i.set].dec_mode == ModeList);
  assign running = state_q != AttemptIdle;
  assign finish = (state_q == AttemptRun) && (list_q ? list_done : crc_stop) && !abort_i;
  assign halt = finish || abort_i;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      AttemptIdle:  if (start) state_d = AttemptFirst;
      AttemptFirst: state_d = AttemptRun;
      AttemptRun:   if (finish) state_d = AttemptIdle;
      default:      state_d = AttemptIdle;
    endcase
    if (abort_i) state_d = AttemptIdle;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= AttemptIdle;
      set_q   <= 1'b0;
      seq_q   <= '0;
      hyp_q   <= '0;
      retry_q <= '0;
      log_n_q <= LogNWidth'(LogNMax);
      list_q  <= 1'b0;
    end else begin
      state_q <= state_d;
      if (start) begin
        list_q  <= start_list;
        set_q   <= attempt_req_i.set;
        seq_q   <= attempt_req_i.seq;
        hyp_q   <= attempt_req_i.hyp;
        retry_q <= attempt_req_i.retry;
        log_n_q <= param[attempt_req_i.set].log_n;
      end
    end
  end

  logic [NumSets-1:0][  LogNWidth-1:0] set_log_n;
  logic [NumSets-1:0][LogNMax:LogNMin] set_log_n_onehot;

  always_comb begin
    for (int unsigned k = 0; k < NumSets; k++) begin
      set_log_n[k] = param[k].log_n;
      for (int unsigned n = LogNMin; n <= LogNMax; n++) begin
        set_log_n_onehot[k][n] = param[k].log_n == LogNWidth'(n);
      end
    end
  end

  logic [LogNMax:LogNMin] log_n_onehot;

  always_comb begin
    for (int unsigned n = LogNMin; n <= LogNMax; n++) begin
      log_n_onehot[n] = log_n_q == LogNWidth'(n);
    end
  end

  // step sequencer, one cycle ahead of the datapath
  // it starts with every attempt and a list attempt halts it in its first step cycle, which keeps
  // the mode decode off the start's fan-out into the walk registers
  logic walk_halt;

  assign walk_halt = halt || list_q;

  logic next_valid;
  logic next_root;
  logic [LogNMax:1] next_src;
  logic [ChunkWidth-1:0] next_chunk;
  logic next_g;
  logic next_beta_zero;
  logic next_merge;
  logic next_merge_g;
  logic next_leaf;
  logic [BitIdxWidth-1:0] next_leaf_index;
  logic walk_busy;

  ff_sc_ctrl u_ctrl (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (start),
      .set_i            (attempt_req_i.set),
      .sched_i          (sched),
      .log_n_i          (set_log_n),
      .halt_i           (walk_halt),
      .next_valid_o     (next_valid),
      .next_root_o      (next_root),
      .next_src_o       (next_src),
      .next_chunk_o     (next_chunk),
      .next_g_o         (next_g),
      .next_beta_zero_o (next_beta_zero),
      .next_merge_o     (next_merge),
      .next_merge_g_o   (next_merge_g),
      .next_leaf_o      (next_leaf),
      .next_leaf_index_o(next_leaf_index),
      .busy_o           (walk_busy)
  );

  // step of the attempt's controller into the one datapath
  // both controllers present their first step while idle and only the one of the attempt's mode
  // starts, so the select is the registered mode, which is stale in the start cycle and right from
  // the first step cycle on
  logic list_next_valid;
  logic list_next_wide;
  logic list_next_root;
  logic [LogNMax:1] list_next_src;
  logic [LogNMax:1] list_next_read_src;
  logic [ListChunkWidth-1:0] list_next_chunk;
  logic list_next_g;
  logic list_next_beta_zero;
  logic list_next_rate0;
  logic list_next_leaf;
  logic [BitIdxWidth-1:0] list_next_leaf_index;
  logic list_walk_busy;

  logic step_valid;
  logic step_first;
  logic step_wide;
  logic step_root;
  logic [LogNMax:1] step_src;
  logic [LogNMax:1] step_read_src;
  logic [ListChunkWidth-1:0] step_chunk;
  logic step_g;
  logic step_beta_zero;
  logic step_merge;
  logic step_merge_g;
  logic step_rate0;
  logic step_leaf;
  logic [BitIdxWidth-1:0] step_leaf_index;

  assign step_valid = next_valid || list_next_valid;

  always_comb begin
    if (list_q) begin
      step_first = !list_walk_busy;
      step_wide = list_next_wide;
      step_root = list_next_root;
      step_src = list_next_src;
      step_read_src = list_next_read_src;
      step_chunk = list_next_chunk;
      step_g = list_next_g;
      step_beta_zero = list_next_beta_zero;
      step_merge = 1'b0;
      step_merge_g = 1'b0;
      step_rate0 = list_next_rate0;
      step_leaf = list_next_leaf;
      step_leaf_index = list_next_leaf_index;
    end else begin
      step_first = !walk_busy;
      step_wide = 1'b1;
      step_root = next_root;
      step_src = next_src;
      step_read_src = walk_busy ? next_src : '0;
      step_chunk = ListChunkWidth'(next_chunk);
      step_g = next_g;
      step_beta_zero = next_beta_zero;
      step_merge = next_merge;
      step_merge_g = next_merge_g;
      step_rate0 = 1'b0;
      step_leaf = next_leaf;
      step_leaf_index = next_leaf_index;
    end
  end

  // datapath
  logic [NumSlots-1:0][NMax-2:0] beta;
  logic leaf_select;
  logic leaf_valid;
  logic list_leaf_valid;
  logic [BitIdxWidth-1:0] leaf_index;
  llr_t leaf_llr;
  llr_t [NumSlots-1:0] slot_leaf_llr;
  logic penalty_valid;
  logic [NumSlots-1:0][PenaltyWidth-1:0] penalty;

  assign leaf_llr = slot_leaf_llr[0];

  // decision
  logic decide;
  logic leaf_frozen;
  logic leaf_bit;
  logic flip_en_q;
  logic [BitIdxWidth-1:0] flip_index_q;

  assign decide = leaf_valid && (state_q == AttemptRun);
  assign leaf_frozen = frozen[set_q][leaf_index];

  mag_t leaf_magnitude;

  assign leaf_magnitude = leaf_llr[LlrWidth-1] ? mag_t'(-leaf_llr) : mag_t'(leaf_llr);

  // information and crc decisions: the crc takes them in the step cycle, and the flip list a
  // cycle later
  logic info_decide;
  logic info_valid_q;
  logic [BitIdxWidth-1:0] info_index_q;
  llr_t info_llr_q;
  mag_t info_magnitude;

  assign info_decide = decide && !leaf_frozen && !crc_stop && !halt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_valid_q <= 1'b0;
      info_index_q <= '0;
      info_llr_q   <= '0;
    end else begin
      info_valid_q <= info_decide;
      if (decide && !leaf_frozen) begin
        info_index_q <= leaf_index;
        info_llr_q   <= leaf_llr;
      end
    end
  end

  assign info_magnitude = info_llr_q[LlrWidth-1] ? mag_t'(-info_llr_q) : mag_t'(info_llr_q);

  // distributed crc of both modes
  logic crc_pass;
  logic [RntiIdxWidth-1:0] crc_rnti_idx;
  logic [AMax-1:0] crc_payload;
  logic list_split;
  logic [NumSlots-1:0][1:0] list_child_fail;
  logic list_check;
  logic list_last;
  logic list_crc_select;
  logic [NumSlots-1:0][SlotIdxWidth-1:0] list_parent;
  logic [NumSlots-1:0] list_bit;
  logic [SlotIdxWidth-1:0] list_winner;

  ff_crc u_crc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start),
      .list_i       (start_list),
      .halt_i       (abort_i),
      .k_i          (KWidth'(param[set_q].k)),
      .a_i          (param[set_q].a),
      .crc_ones_i   (param[set_q].crc_ones),
      .roles_i      (roles[set_q]),
      .rnti_i       (rnti_i),
      .bit_valid_i  (info_decide),
      .bit_i        (leaf_bit),
      .stop_o       (crc_stop),
      .pass_o       (crc_pass),
      .split_i      (list_split),
      .child_fail_o (list_child_fail),
      .check_o      (list_check),
      .last_o       (list_last),
      .select_i     (list_crc_select),
      .slot_parent_i(list_parent),
      .slot_bit_i   (list_bit),
      .winner_i     (list_winner),
      .rnti_idx_o   (crc_rnti_idx),
      .payload_o    (crc_payload)
  );

  // one flip list per input set, cleared and filled by the first attempt on that set only, so
  // attempts of the other set may run between a first attempt and its retries; the clear waits
  // for the first step cycle to keep it off the fan-out of the start request, and the stop bit
  // goes in during the last cycle
  logic [RetryWidth-1:0] flip_select;
  logic [NumSets-1:0] set_select_valid;
  logic [NumSets-1:0][BitIdxWidth-1:0] set_select_index;
  logic flip_select_valid;
  logic [BitIdxWidth-1:0] flip_select_index;
  logic flip_first;

  assign flip_first = (state_q == AttemptFirst) && !list_q;

  always_comb begin
    unique case (state_q)
      AttemptFirst: flip_select = retry_q;
      default:      flip_select = retry_q + 1'b1;
    endcase
  end

  for (genvar s = 0; s < NumSets; s++) begin : g_flip
    ff_flip u_flip (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .clear_i       (flip_first && (set_q == 1'(s)) && (retry_q == '0)),
        .depth_i       (retries_i),
        .insert_i      (info_valid_q && (set_q == 1'(s)) && (retry_q == '0)),
        .index_i       (info_index_q),
        .magnitude_i   (info_magnitude),
        .select_i      (flip_select),
        .select_valid_o(set_select_valid[s]),
        .select_index_o(set_select_index[s])
    );
  end

  assign flip_select_valid = set_select_valid[set_q];
  assign flip_select_index = set_select_index[set_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flip_en_q <= 1'b0;
      flip_index_q <= '0;
    end else if (start) begin
      flip_en_q <= 1'b0;
    end else if (state_q == AttemptFirst) begin
      flip_en_q <= (retry_q != '0) && flip_select_valid;
      flip_index_q <= flip_select_index;
    end
  end

  // a first attempt's stop bit enters its list at the end of the last cycle, and always gives it
  // entry 1
  logic next_flip;

  assign next_flip = (flip_select_valid || (info_valid_q && (retry_q == '0))) &&
      (retry_q < retries_i);

  // list engine
  logic list_pass;
  logic [BitIdxWidth-1:0] list_stop_bit;
  logic list_select;
  logic [BitIdxWidth-1:0] list_select_bit;
  logic [NumSlots-1:0] list_live;
  logic [NumSlots-1:0] list_flag;
  pm_t [NumSlots-1:0] list_pm;

  ff_scl u_scl (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (start_list),
      .start_set_i      (attempt_req_i.set),
      .abort_i          (abort_i),
      .frozen_i         (frozen),
      .sched_i          (sched),
      .param_i          (param),
      .list_stop_i      (list_stop_i),
      .split_o          (list_split),
      .child_fail_i     (list_child_fail),
      .leaf_check_i     (list_check),
      .leaf_last_i      (list_last),
      .crc_select_o     (list_crc_select),
      .winner_o         (list_winner),
      .stop_o           (list_done),
      .pass_o           (list_pass),
      .stop_bit_o       (list_stop_bit),
      .select_o         (list_select),
      .select_bit_o     (list_select_bit),
      .slot_live_o      (list_live),
      .slot_parent_o    (list_parent),
      .slot_bit_o       (list_bit),
      .slot_flag_o      (list_flag),
      .slot_pm_o        (list_pm),
      .next_valid_o     (list_next_valid),
      .next_wide_o      (list_next_wide),
      .next_root_o      (list_next_root),
      .next_src_o       (list_next_src),
      .next_read_src_o  (list_next_read_src),
      .next_chunk_o     (list_next_chunk),
      .next_g_o         (list_next_g),
      .next_beta_zero_o (list_next_beta_zero),
      .next_rate0_o     (list_next_rate0),
      .next_leaf_o      (list_next_leaf),
      .next_leaf_index_o(list_next_leaf_index),
      .busy_o           (list_walk_busy),
      .leaf_valid_i     (list_leaf_valid),
      .leaf_index_i     (leaf_index),
      .leaf_llr_i       (slot_leaf_llr),
      .penalty_valid_i  (penalty_valid),
      .penalty_i        (penalty),
      .leaf_select_o    (leaf_select)
  );

  // partial sums of both modes, slot 0 for SC-flip
  ff_psum u_psum (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start),
      .decide_i     (decide),
      .index_i      (leaf_index),
      .hard_i       (leaf_llr[LlrWidth-1]),
      .frozen_i     (leaf_frozen),
      .flip_en_i    (flip_en_q),
      .flip_index_i (flip_index_q),
      .bit_o        (leaf_bit),
      .leaf_valid_i (list_leaf_valid),
      .leaf_index_i (leaf_index),
      .select_i     (leaf_select),
      .slot_parent_i(list_parent),
      .slot_bit_i   (list_bit),
      .beta_o       (beta)
  );

  // one datapath for both modes, with the list engine's selection driving its pointer table
  ff_sc_dp u_dp (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (start),
      .list_i            (list_q),
      .next_valid_i      (step_valid),
      .next_first_i      (step_first),
      .next_set_i        (attempt_req_i.set),
      .next_wide_i       (step_wide),
      .next_root_i       (step_root),
      .next_src_i        (step_src),
      .next_read_src_i   (step_read_src),
      .next_chunk_i      (step_chunk),
      .next_g_i          (step_g),
      .next_beta_zero_i  (step_beta_zero),
      .next_merge_i      (step_merge),
      .next_merge_g_i    (step_merge_g),
      .next_rate0_i      (step_rate0),
      .next_leaf_i       (step_leaf),
      .next_leaf_index_i (step_leaf_index),
      .chan_i            (chan),
      .set_i             (set_q),
      .log_n_onehot_i    (log_n_onehot),
      .set_log_n_onehot_i(set_log_n_onehot),
      .beta_i            (beta),
      .select_i          (leaf_select),
      .slot_parent_i     (list_parent),
      .flip_leaf_o       (leaf_valid),
      .list_leaf_o       (list_leaf_valid),
      .leaf_index_o      (leaf_index),
      .leaf_llr_o        (slot_leaf_llr),
      .penalty_valid_o   (penalty_valid),
      .penalty_o         (penalty)
  );

  // response in the attempt's last cycle, where the stop bit is the newest information decision
  always_comb begin
    attempt_rsp_o = '0;
    attempt_rsp_o.valid = finish;
    attempt_rsp_o.seq = seq_q;
    if (list_q) begin
      attempt_rsp_o.pass = list_pass;
      attempt_rsp_o.rnti_idx = list_pass ? crc_rnti_idx : '0;
      attempt_rsp_o.stop_bit = list_stop_bit;
      attempt_rsp_o.payload = list_pass ? crc_payload : '0;
    end else begin
      attempt_rsp_o.pass = crc_pass;
      attempt_rsp_o.rnti_idx = crc_pass ? crc_rnti_idx : '0;
      attempt_rsp_o.stop_bit = info_index_q;
      attempt_rsp_o.retry = retry_q;
      attempt_rsp_o.flip_bit = flip_en_q ? flip_index_q : '0;
      attempt_rsp_o.next_flip = next_flip;
      attempt_rsp_o.payload = crc_pass ? crc_payload : '0;
    end
  end

  // observation
  logic list_shown;

  assign list_shown = list_select && !abort_i;

  always_comb begin
    mon_o = '0;
    mon_o.attempt_start = start;
    mon_o.hyp = start ? attempt_req_i.hyp : hyp_q;
    mon_o.retry = start ? attempt_req_i.retry : retry_q;
    mon_o.attempt_stop = finish;
    mon_o.attempt_abort = abort_i && running;
    if (list_q) begin
      mon_o.bit_index = list_select_bit;
      mon_o.pass = list_pass;
      mon_o.stop_bit = list_stop_bit;
      mon_o.list_select = list_shown;
      if (list_shown) begin
        mon_o.slot_live = list_live;
        mon_o.slot_parent = list_parent;
        mon_o.slot_bit = list_bit;
        mon_o.slot_flag = list_flag;
        mon_o.slot_pm = list_pm;
      end
    end else begin
      mon_o.decision = decide;
      mon_o.bit_index = leaf_index;
      mon_o.bit_value = leaf_bit;
      mon_o.bit_info = !leaf_frozen;
      mon_o.magnitude = leaf_magnitude;
      mon_o.pass = crc_pass;
      mon_o.stop_bit = info_index_q;
    end
  end

`ifndef SYNTHESIS
  // every partial sum that a step of the datapath takes belongs to the running attempt
  a_beta_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (u_dp.beta_read & ~u_psum.fresh_q) == '0);
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> state_q == AttemptIdle);
  a_no_step_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      next_valid && !start |-> state_q inside {AttemptFirst, AttemptRun});
  a_stop_only_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      attempt_rsp_o.valid |-> state_q == AttemptRun);
  a_walk_covers_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == AttemptRun && !list_q && !walk_busy && !next_valid |-> ##[0:1] crc_stop);
  a_start_set_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start && chan_wr_q.valid |-> chan_wr_q.set != attempt_req_i.set);
  a_stop_bit_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      attempt_rsp_o.valid && !list_q |-> info_valid_q);
  a_list_quiet_flip :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      list_q && running |-> !leaf_valid && (state_q == AttemptFirst || !walk_busy));
  a_list_one_attempt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_list |-> attempt_req_i.retry == '0);
  a_flip_quiet_list :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !list_q |-> !list_select && !list_done);
  a_no_decision_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == AttemptFirst |-> !leaf_valid);
  a_start_set_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start && setup_wr.valid |-> setup_wr.set != attempt_req_i.set);
  a_set_in_use_chan :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q != AttemptIdle && chan_wr_q.valid |-> chan_wr_q.set != set_q);
  a_set_in_use_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q != AttemptIdle && setup_wr.valid |-> setup_wr.set != set_q);
  a_no_start_at_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_i |-> !start);
  a_idle_after_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      abort_i |=> state_q == AttemptIdle && !leaf_valid && !info_valid_q);
  a_no_set_write_at_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      abort_i |-> !chan_wr_i.valid && !setup_wr_i.valid);
  a_retry_has_flip :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == AttemptFirst && retry_q != '0 |-> flip_select_valid);
  a_retry_within_t :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start |-> attempt_req_i.retry <= retries_i);
  a_log_n_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start |-> set_log_n[attempt_req_i.set] inside {LogNWidth'(7), LogNWidth'(8), LogNWidth'(9)});
`endif

endmodule
