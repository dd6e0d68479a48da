module ff_hyp_sched_props
  import ff_pkg::*;
#(
    parameter int unsigned NumCores = 1
) (
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input logic                                         occ_start_o,
    input logic                                         running_o,
    input ff_bank_info_t                                bank_full_i,
    input ff_bank_release_t                             bank_release_o,
    input logic                                         abort_o,
    input logic             [MaxCores-1:0]              result,
    input logic             [MaxCores-1:0]              result_done,
    input logic             [MaxCores-1:0]              mark,
    input logic             [MaxCores-1:0][NumSets-1:0] set_held,
    input logic             [MaxCores-1:0][NumSets-1:0] abort_held,

    // hypothesis iteration and the prep stage
    input logic                  iter_have,
    input logic                  iter_last,
    input logic                  iter_invalid,
    input logic                  iter_any_valid,
    input logic [LevelWidth-1:0] iter_level,
    input logic                  advance,
    input logic                  alloc,
    input logic                  alloc_done,
    input logic [  HypWidth-1:0] alloc_hyp,
    input logic [           1:0] stage,
    input logic                  prep_core,
    input logic                  prep_set,
    input logic                  stage_released,
    input logic                  occ_bank,
    input logic [  OccWidth-1:0] occ_number,
    input logic                  occ_any_valid,
    input logic                  occ_aborting,
    input logic                  occ_open,
    input logic                  occ_first
);

  localparam int unsigned NumSeq = 2 ** SeqWidth;
  localparam int unsigned CountWidth = SeqWidth + 1;

  // codes of the prep stage and of the reorder buffer's sequence history
  localparam logic [1:0] StageIdle = 2'd0;
  localparam logic [1:0] StageDecide = 2'd1;
  localparam logic [1:0] StagePrep = 2'd2;
  localparam logic [1:0] StageDone = 2'd3;
  localparam logic [1:0] SeqOpen = 2'd1;
  localparam logic [1:0] SeqWritten = 2'd2;

  typedef logic [SeqWidth-1:0] seq_t;
  typedef logic [CountWidth-1:0] count_t;

  // history of the iterator outputs
  logic seeked_q;
  logic seek_q;
  logic advance_q;
  logic have_q;
  logic last_q;
  logic invalid_q;
  logic any_valid_q;
  logic [LevelWidth-1:0] level_q;
  logic [HypWidth-1:0] position_q;
  logic allocated_q;

  // history of the occasion
  logic open_q;
  logic released_q;
  logic taken_bank_q;
  logic [OccWidth-1:0] taken_occ_q;
  count_t open_count_q;

  logic close;
  count_t ends;

  assign close = open_q && (occ_start_o || !running_o);

  always_comb begin
    ends = '0;
    for (int c = 0; c < MaxCores; c++) begin
      ends += count_t'(result[c] && result_done[c]) + count_t'(mark[c]);
      for (int s = 0; s < NumSets; s++) ends += count_t'(abort_o && abort_held[c][s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seeked_q <= 1'b0;
      seek_q <= 1'b0;
      advance_q <= 1'b0;
      have_q <= 1'b0;
      last_q <= 1'b0;
      invalid_q <= 1'b0;
      any_valid_q <= 1'b0;
      level_q <= '0;
      position_q <= '0;
      allocated_q <= 1'b0;
      open_q <= 1'b0;
      released_q <= 1'b0;
      taken_bank_q <= 1'b0;
      taken_occ_q <= '0;
      open_count_q <= '0;
    end else begin
      seek_q <= occ_start_o;
      advance_q <= advance;
      have_q <= iter_have;
      last_q <= iter_last;
      invalid_q <= iter_invalid;
      any_valid_q <= iter_any_valid;
      level_q <= iter_level;
      open_count_q <= open_count_q + count_t'(alloc && !alloc_done) - ends;
      if (occ_start_o) begin
        seeked_q <= 1'b1;
        position_q <= '0;
        allocated_q <= 1'b0;
        open_q <= 1'b1;
        released_q <= 1'b0;
        taken_bank_q <= bank_full_i.bank;
        taken_occ_q <= bank_full_i.occasion;
      end else begin
        if (close) open_q <= 1'b0;
        if (bank_release_o.valid) released_q <= 1'b1;
        if (advance) begin
          position_q  <= position_q + 1'b1;
          allocated_q <= 1'b0;
        end else if (alloc) begin
          allocated_q <= 1'b1;
        end
      end
    end
  end

  // iterator side: the position holds until an advance, an advance from the last position
  // leaves none until the next occasion, a valid hypothesis exists exactly when the set has one,
  // and an occasion has at most 64 hypotheses
  logic iter_rules;

  always_comb begin
    iter_rules = seeked_q || !iter_have;
    if (!seek_q && !advance_q && (iter_have != have_q || (iter_have && (iter_last != last_q ||
        iter_invalid != invalid_q || iter_level != level_q)))) begin
      iter_rules = 1'b0;
    end
    if (!seek_q && iter_have && (!have_q || (advance_q && last_q))) iter_rules = 1'b0;
    if (!seek_q && advance_q && !last_q && !iter_have) iter_rules = 1'b0;
    if (!seek_q && iter_any_valid != any_valid_q) iter_rules = 1'b0;
    if (iter_have && !iter_any_valid && !iter_invalid) iter_rules = 1'b0;
    if (seek_q && iter_any_valid && !iter_have) iter_rules = 1'b0;
    if (iter_have && position_q == '1 && !iter_last) iter_rules = 1'b0;
  end

  m_iter_rules :
  assume property (@(posedge clk_i) disable iff (!rst_ni) iter_rules);

  // one record slot per hypothesis, taken in order before the iterator moves on
  a_alloc_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !alloc || (iter_have && !allocated_q && alloc_hyp == position_q));
  a_advance_after_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !advance || allocated_q || alloc);

  // one release per occasion, of its own bank, and an occasion finishes only with its bank
  // released, every hypothesis allocated and every record written
  a_release_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !bank_release_o.valid || (open_q && !occ_start_o && !released_q &&
      bank_release_o.bank == taken_bank_q && bank_release_o.occasion == taken_occ_q));
  a_finish_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !close || (released_q && open_count_q == '0 && !iter_have));

  // state of the reorder buffer's and the dispatch units' property modules
  logic [NumSeq-1:0][1:0] seq_state;
  logic [MaxCores-1:0][NumSets-1:0] core_held;
  logic [MaxCores-1:0][NumSets-1:0] core_prep;
  logic [MaxCores-1:0][NumSets-1:0][SeqWidth-1:0] core_seq;
  logic [MaxCores-1:0] core_mark;
  logic [MaxCores-1:0][SeqWidth-1:0] core_mark_seq;

  assign seq_state = u_rob.u_rob_props.state_q;

  for (genvar c = 0; c < MaxCores; c++) begin : g_core
    if (c < NumCores) begin : g_on
      assign core_held[c] = gen_core[c].gen_on.u_dispatch.u_dispatch_props.held;
      assign core_prep[c] = gen_core[c].gen_on.u_dispatch.u_dispatch_props.prep_q;
      assign core_seq[c] = gen_core[c].gen_on.u_dispatch.u_dispatch_props.seq_q;
      assign core_mark[c] = gen_core[c].gen_on.u_dispatch.u_dispatch_props.mark_q;
      assign core_mark_seq[c] = gen_core[c].gen_on.u_dispatch.u_dispatch_props.mark_seq_q;
    end else begin : g_off
      assign core_held[c] = '0;
      assign core_prep[c] = '0;
      assign core_seq[c] = '0;
      assign core_mark[c] = 1'b0;
      assign core_mark_seq[c] = '0;
    end
  end

  // records not yet written are held by an input set or wait for their mark, as the dispatch
  // units see it, while the records' ends are counted at the reorder buffer's ports
  count_t holders;

  always_comb begin
    holders = '0;
    for (int c = 0; c < MaxCores; c++) begin
      holders += count_t'(core_mark[c]);
      for (int s = 0; s < NumSets; s++) holders += count_t'(set_held[c][s]);
    end
  end

  a_open_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_count_q == holders);

  // occasion, prep stage and iterator position against the history
  logic stage_match;

  always_comb begin
    stage_match = open_q == occ_open && open_q == (stage != StageIdle) && occ_first == seek_q;
    if (open_q) begin
      if (released_q != stage_released || taken_bank_q != occ_bank || taken_occ_q != occ_number ||
          alloc_hyp != position_q) begin
        stage_match = 1'b0;
      end
      if (!seek_q && (occ_any_valid != iter_any_valid || (!occ_any_valid && !released_q))) begin
        stage_match = 1'b0;
      end
    end
    if (occ_aborting && (!released_q || seek_q)) stage_match = 1'b0;
    if (seek_q && stage != StageDecide) stage_match = 1'b0;
    unique case (stage)
      StageDecide: begin
        if (allocated_q || (!seek_q && released_q && !occ_aborting && occ_any_valid)) begin
          stage_match = 1'b0;
        end
      end
      StagePrep: begin
        if (!allocated_q || !iter_have || (released_q && !occ_aborting && occ_any_valid)) begin
          stage_match = 1'b0;
        end
      end
      StageDone: if (!released_q || iter_have) stage_match = 1'b0;
      default:   ;
    endcase
  end

  a_stage_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_match);

  // every open sequence number has exactly one holder, and the prep in flight is the stage's
  logic links_match;

  always_comb begin
    links_match = 1'b1;
    for (int x = 0; x < NumSeq; x++) begin
      int unsigned owners;
      int unsigned markers;
      owners  = 0;
      markers = 0;
      for (int c = 0; c < MaxCores; c++) begin
        if (core_mark[c] && core_mark_seq[c] == seq_t'(x)) markers++;
        for (int s = 0; s < NumSets; s++) begin
          if (core_held[c][s] && core_seq[c][s] == seq_t'(x)) owners++;
        end
      end
      if (owners != ((seq_state[x] == SeqOpen) ? 1 : 0)) links_match = 1'b0;
      if (markers != ((seq_state[x] == SeqWritten) ? 1 : 0)) links_match = 1'b0;
    end
    for (int c = 0; c < MaxCores; c++) begin
      for (int s = 0; s < NumSets; s++) begin
        if (core_prep[c][s] != (stage == StagePrep && prep_core == 1'(c) && prep_set == 1'(s))) begin
          links_match = 1'b0;
        end
      end
    end
  end

  a_links_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) links_match);

  logic aborted_q;
  logic marked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aborted_q <= 1'b0;
      marked_q  <= 1'b0;
    end else if (occ_start_o) begin
      aborted_q <= 1'b0;
      marked_q  <= 1'b0;
    end else begin
      if (abort_o && holders != '0) aborted_q <= 1'b1;
      if (|mark) marked_q <= 1'b1;
    end
  end

  c_close_after_verdict :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      close && marked_q && position_q > 6'd1 && !aborted_q);
  c_close_aborted :
  cover property (@(posedge clk_i) disable iff (!rst_ni) close && aborted_q);
  c_two_marks :
  cover property (@(posedge clk_i) disable iff (!rst_ni) &mark);

endmodule

bind ff_hyp_sched ff_hyp_sched_props #(
    .NumCores(NumCores)
) u_hyp_sched_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .occ_start_o   (occ_start_o),
    .running_o     (running_o),
    .bank_full_i   (bank_full_i),
    .bank_release_o(bank_release_o),
    .abort_o       (u_rob.abort_i),
    .result        (u_rob.result_i),
    .result_done   (u_rob.result_done_i),
    .mark          (u_rob.mark_i),
    .set_held      (set_held),
    .abort_held    (u_rob.abort_held_i),
    .iter_have     (iter_have),
    .iter_last     (iter_last),
    .iter_invalid  (iter_invalid),
    .iter_any_valid(iter_any_valid),
    .iter_level    (iter_cand.level),
    .advance       (finish),
    .alloc         (decide),
    .alloc_done    (decide_record),
    .alloc_hyp     (hyp_q),
    .stage         (stage_q),
    .prep_core     (prep_core_q),
    .prep_set      (prep_set_q),
    .stage_released(released_q),
    .occ_bank      (bank_q),
    .occ_number    (occasion_q),
    .occ_any_valid (any_valid_q),
    .occ_aborting  (aborting_q),
    .occ_open      (occ_q),
    .occ_first     (first_q)
);
