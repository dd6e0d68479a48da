module ff_list_formal
  import ff_pkg::*;
#(
    parameter int unsigned MetricWidth  = 5,
    parameter int unsigned LeafLlrWidth = 3,
    parameter int unsigned IndexWidth   = 5,
    parameter int unsigned PenaltyWidth = 5,
    parameter int unsigned ProofStep    = 9,
    parameter int unsigned FoundRank    = 0
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     start_i,
    input logic                                     halt_i,
    input logic                                     penalty_valid_i,
    input logic [   NumSlots-1:0][PenaltyWidth-1:0] penalty_i,
    input logic                                     leaf_valid_i,
    input logic                                     leaf_split_i,
    input logic                                     leaf_check_i,
    input logic                                     leaf_last_i,
    input logic [ IndexWidth-1:0]                   leaf_index_i,
    input logic [   NumSlots-1:0][LeafLlrWidth-1:0] leaf_llr_i,
    input logic [   NumSlots-1:0][             1:0] child_fail_i,
    input logic [MetricWidth-1:0]                   list_stop_i
);

  logic                                      select;
  logic [    NumSlots-1:0]                   slot_live;
  logic [    NumSlots-1:0][SlotIdxWidth-1:0] slot_parent;
  logic [    NumSlots-1:0]                   slot_bit;
  logic [    NumSlots-1:0]                   slot_flag;
  logic [    NumSlots-1:0][ MetricWidth-1:0] slot_pm;
  logic                                      stop;
  logic                                      pass;
  logic [SlotIdxWidth-1:0]                   winner;

  ff_list #(
      .MetricWidth (MetricWidth),
      .LeafLlrWidth(LeafLlrWidth),
      .IndexWidth  (IndexWidth),
      .PenaltyWidth(PenaltyWidth)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .halt_i         (halt_i),
      .penalty_valid_i(penalty_valid_i),
      .penalty_i      (penalty_i),
      .leaf_valid_i   (leaf_valid_i),
      .leaf_split_i   (leaf_split_i),
      .leaf_check_i   (leaf_check_i),
      .leaf_last_i    (leaf_last_i),
      .leaf_index_i   (leaf_index_i),
      .leaf_llr_i     (leaf_llr_i),
      .child_fail_i   (child_fail_i),
      .list_stop_i    (list_stop_i),
      .select_o       (select),
      .slot_live_o    (slot_live),
      .slot_parent_o  (slot_parent),
      .slot_bit_o     (slot_bit),
      .slot_flag_o    (slot_flag),
      .slot_pm_o      (slot_pm),
      .stop_o         (stop),
      .pass_o         (pass),
      .winner_o       (winner)
  );

  ff_list_props #(
      .MetricWidth (MetricWidth),
      .LeafLlrWidth(LeafLlrWidth),
      .IndexWidth  (IndexWidth),
      .PenaltyWidth(PenaltyWidth)
  ) u_props (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .halt_i         (halt_i),
      .penalty_valid_i(penalty_valid_i),
      .penalty_i      (penalty_i),
      .leaf_valid_i   (leaf_valid_i),
      .leaf_split_i   (leaf_split_i),
      .leaf_check_i   (leaf_check_i),
      .leaf_last_i    (leaf_last_i),
      .leaf_index_i   (leaf_index_i),
      .leaf_llr_i     (leaf_llr_i),
      .child_fail_i   (child_fail_i),
      .list_stop_i    (list_stop_i),
      .select_o       (select),
      .slot_live_o    (slot_live),
      .slot_parent_o  (slot_parent),
      .slot_bit_o     (slot_bit),
      .slot_flag_o    (slot_flag),
      .slot_pm_o      (slot_pm),
      .stop_o         (stop),
      .pass_o         (pass),
      .winner_o       (winner),
      .pm_i           (u_dut.pm_q),
      .pm_charged_i   (u_dut.pm_charged),
      .leaf_i         (u_dut.leaf_q),
      .child_pm_i     (u_dut.child_pm),
      .leaf_penalty_i (u_dut.penalty)
  );

  // start in reset
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  // proof steps
  // a solver does not find the counting arguments of the selection in one run, so the proof goes in
  // steps, each of which takes the claims of the steps that it names as given. The candidates of
  // the design match those of the property module, with their pairwise order and early-stop test
  // (step 0), and so do their ranks (step 1). In the property module, ranks rise with the order
  // and stay below the candidate count (step 2), the rank of a candidate is one more than that of
  // the candidate just ahead (step 3), the last candidate has the highest rank and the first of a
  // set is ahead of the rest (step 4). From steps 2 to 4, the first candidate and each next one
  // behind it have ranks 0, 1, 2 and so on (step 5, one task per rank, each taking the ranks below
  // as given). The unit state between leaves agrees with the property module, and the held order
  // is that of the metrics (step 6). From steps 2 and 4 to 6, the live candidates have distinct
  // ranks and take every rank below their count (step 7). Each slot takes one candidate, and the
  // selection registers hold the candidates that the model keeps (step 8). The properties take
  // steps 0 to 2 and 5 to 8 as given (step 9).
  localparam int unsigned NumChildren = 2 * NumSlots;
  localparam int unsigned ChildIdxWidth = $clog2(NumChildren);
  localparam int unsigned CountWidth = $clog2(NumChildren + 1);
  localparam int unsigned RankWidth = ChildIdxWidth + 1;
  localparam int unsigned BoundWidth = (MetricWidth > IndexWidth ? MetricWidth : IndexWidth) + 1;

  typedef logic [NumChildren-1:0][NumChildren-1:0] order_t;

  // first candidate of a set in the order, and whether the set holds one
  function automatic logic [ChildIdxWidth:0] first_of(input logic [NumChildren-1:0] set,
                                                      input order_t ahead);
    logic [NumChildren-1:0] valid;
    logic [NumChildren-1:0][ChildIdxWidth-1:0] index;

    for (int x = 0; x < NumChildren; x++) begin
      valid[x] = set[x];
      index[x] = ChildIdxWidth'(x);
    end
    for (int span = 1; span < NumChildren; span *= 2) begin
      for (int x = 0; x + span < NumChildren; x += 2 * span) begin
        if (!valid[x] || (valid[x+span] && !ahead[index[x]][index[x+span]])) begin
          index[x] = index[x+span];
        end
        valid[x] = valid[x] || valid[x+span];
      end
    end
    return {valid[0], index[0]};
  endfunction

  logic [NumChildren-1:0] live;
  order_t ahead;
  logic [NumChildren-1:0][RankWidth-1:0] rank;
  logic [CountWidth-1:0] cand_count;
  logic [NumSlots-1:0][ChildIdxWidth-1:0] nth;
  logic [NumSlots-1:0] nth_found;
  logic order_match;
  logic rank_match;
  logic ranks_rise;
  logic ranks_step;
  logic ends_hold;
  logic [NumSlots-1:0] found_at;

  assign live  = u_props.cand_live_q;
  assign ahead = u_props.cand_ahead_q;
  assign rank  = u_props.cand_rank_q;

  always_comb begin
    cand_count = '0;
    for (int x = 0; x < NumChildren; x++) begin
      cand_count += CountWidth'(live[x]);
    end

    order_match = u_dut.child_live == live;
    rank_match  = 1'b1;
    ranks_rise  = 1'b1;
    ranks_step  = 1'b1;
    ends_hold   = 1'b1;
    for (int x = 0; x < NumChildren; x++) begin
      if (live[x]) begin
        logic last;

        if (u_dut.child_pm[x] != MetricWidth'(u_props.cand_pm_q[x]) ||
            u_dut.child_flag[x] != u_props.cand_flag_q[x] ||
            u_dut.child_open[x] != (!u_props.cand_flag_q[x] &&
                                    BoundWidth'(u_props.cand_pm_q[x]) <= u_props.exp_bound_q)) begin
          order_match = 1'b0;
        end
        if (u_dut.rank[x] != rank[x]) rank_match = 1'b0;
        if (CountWidth'(rank[x]) >= cand_count) ranks_rise = 1'b0;

        last = 1'b1;
        for (int y = 0; y < NumChildren; y++) begin
          if (y != x && live[y]) begin
            logic between;

            if (u_dut.precede[x][y] != ahead[x][y]) order_match = 1'b0;
            if (ahead[x][y] && rank[x] >= rank[y]) ranks_rise = 1'b0;
            if (ahead[x][y]) last = 1'b0;

            between = 1'b0;
            for (int z = 0; z < NumChildren; z++) begin
              if (live[z] && ahead[x][z] && ahead[z][y]) between = 1'b1;
            end
            if (ahead[x][y] && !between && rank[y] != rank[x] + 1'b1) ranks_step = 1'b0;
          end
        end
        if (last && CountWidth'(rank[x]) != cand_count - 1'b1) ends_hold = 1'b0;
      end
    end

    // the candidate of rank r + 1 is the first of those behind the candidate of rank r
    {nth_found[0], nth[0]} = first_of(live, ahead);
    for (int r = 1; r < NumSlots; r++) begin
      logic found;
      {found, nth[r]} = first_of(live & ahead[nth[r-1]], ahead);
      nth_found[r] = found && nth_found[r-1];
    end

    for (int r = 0; r < NumSlots; r++) begin
      logic [NumChildren-1:0] set;
      logic found;
      logic [ChildIdxWidth-1:0] first;

      set = r == 0 ? live : live & ahead[nth[(r+NumSlots-1)%NumSlots]];
      {found, first} = first_of(set, ahead);
      if (found != (set != '0) || (found && !set[first])) ends_hold = 1'b0;
      for (int z = 0; z < NumChildren; z++) begin
        if (found && set[z] && z != int'(first) && !ahead[first][z]) ends_hold = 1'b0;
      end

      found_at[r] = nth_found[r] == (CountWidth'(r) < cand_count) &&
          (!nth_found[r] || rank[nth[r]] == RankWidth'(r));
    end
  end

  // live candidates have distinct ranks, and every rank below the candidate count is taken
  logic ranks_onto;

  always_comb begin
    ranks_onto = 1'b1;
    for (int x = 0; x < NumChildren; x++) begin
      for (int y = x + 1; y < NumChildren; y++) begin
        if (live[x] && live[y] && rank[x] == rank[y]) ranks_onto = 1'b0;
      end
    end
    for (int r = 0; r < NumSlots; r++) begin
      logic taken;

      taken = 1'b0;
      for (int x = 0; x < NumChildren; x++) begin
        if (live[x] && rank[x] == RankWidth'(r)) taken = 1'b1;
      end
      if (CountWidth'(r) < cand_count && !taken) ranks_onto = 1'b0;
    end
  end

  // every slot takes one live candidate exactly when it becomes live
  logic placed_once;

  always_comb begin
    placed_once = 1'b1;
    for (int r = 0; r < NumSlots; r++) begin
      logic [NumChildren-1:0] column;

      column = u_dut.place[r];
      if ((column & (column - 1'b1)) != '0 || (column != '0) != u_dut.live_d[r]) placed_once = 1'b0;
    end
  end

  // steps 0 to 5 and 7, checked at the leaf registers
  localparam logic [8:0] Given = ProofStep == 1 ? 9'b0_0000_0001 :
      ProofStep == 5 ? 9'b0_0001_1100 :
      ProofStep == 6 ? 9'b0_0010_0111 :
      ProofStep == 7 ? 9'b0_0111_0100 :
      ProofStep == 8 ? 9'b0_1100_0111 :
      ProofStep == 9 ? 9'b1_1110_0111 : 9'b0_0000_0000;

  logic [6:0] lemmas;

  assign lemmas = {
    ranks_onto, &found_at, ends_hold, ranks_step, ranks_rise, rank_match, order_match
  };

  for (genvar index = 0; index < 7; index++) begin : g_lemma
    localparam int unsigned Step = index < 6 ? index : 7;

    if (Step == ProofStep && Step != 5) begin : g_proved
      l_lemma :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !u_props.pending_q || lemmas[index]);
    end else if (Given[Step]) begin : g_given
      l_lemma :
      assume property (@(posedge clk_i) disable iff (!rst_ni) !u_props.pending_q || lemmas[index]);
    end
  end

  // step 5 goes rank by rank, each rank taking those below it as given
  if (ProofStep == 5) begin : g_found
    for (genvar r = 0; r < NumSlots; r++) begin : g_rank
      if (r == FoundRank) begin : g_proved
        l_found :
        assert property (@(posedge clk_i) disable iff (!rst_ni) !u_props.pending_q || found_at[r]);
      end else if (r < FoundRank) begin : g_given
        l_found :
        assume property (@(posedge clk_i) disable iff (!rst_ni) !u_props.pending_q || found_at[r]);
      end
    end
  end

  // steps 6 and 8, unit state against the property module
  localparam int unsigned MetricTop = (1 << MetricWidth) - 1;

  logic phase_match;
  logic charge_match;
  logic slots_clear;
  logic leaf_match;
  logic select_match;
  logic model_sound;

  always_comb begin
    phase_match = u_dut.leaf_q == u_props.pending_q && u_dut.select_q == u_props.showing_q &&
        u_dut.list_stop_q == u_props.stop_offset_q &&
        !((u_props.pending_q || u_props.showing_q) && u_dut.penalty_valid_q);

    // a pending penalty is that of the model, and dead slots hold nothing
    charge_match = 1'b1;
    slots_clear = u_props.live_shaped && (u_dut.penalty_live_q & ~u_dut.live_q) == '0 &&
        (u_dut.penalty_valid_q || u_dut.penalty_live_q == '0);
    for (int p = 0; p < NumSlots; p++) begin
      if ((u_dut.penalty_live_q[p] ? u_dut.penalty_q[p] : '0) != u_props.lag_q[p]) begin
        charge_match = 1'b0;
      end
      if (!u_dut.live_q[p] && (u_dut.pm_q[p] != '0 || u_dut.flag_q[p] || u_dut.bit_q[p] ||
                               u_dut.parent_q[p] != '0)) begin
        slots_clear = 1'b0;
      end
    end

    leaf_match   = u_dut.split_q == u_props.exp_split_q && u_dut.last_q == u_props.exp_last_q;

    // the selection registers hold the candidates of the model
    select_match = u_dut.live_q == u_props.exp_live;
    for (int r = 0; r < NumSlots; r++) begin
      logic [ChildIdxWidth-1:0] child;

      child = {u_dut.parent_q[r], u_dut.bit_q[r]};
      if (u_dut.live_q[r] && (u_props.exp_check_q ?
                              child != ChildIdxWidth'(2 * r + int'(u_props.exp_hard_q[r])) :
                              u_props.exp_split_q ? !live[child] || rank[child] != RankWidth'(r) :
                              child != ChildIdxWidth'(2 * r))) begin
        select_match = 1'b0;
      end
    end
    for (int x = 0; x < NumChildren; x++) begin
      if (live[x] && (u_dut.child_pm_q[x] != MetricWidth'(u_props.cand_pm_q[x]) ||
                      u_dut.child_flag_q[x] != u_props.cand_flag_q[x])) begin
        select_match = 1'b0;
      end
    end
    if (u_props.exp_split_q && u_dut.kept_open_q != u_props.exp_open) select_match = 1'b0;

    // both children of a slot are live or dead together, no live metric wraps, and the order is
    // that of the metrics and candidate indices
    model_sound = 1'b1;
    for (int p = 0; p < NumSlots; p++) begin
      if (live[2*p] != live[2*p+1]) model_sound = 1'b0;
    end
    for (int x = 0; x < NumChildren; x++) begin
      if (live[x] && u_props.cand_pm_q[x] > MetricTop) model_sound = 1'b0;
      for (int y = 0; y < NumChildren; y++) begin
        if (live[x] && live[y] && y != x &&
            ahead[x][y] != (u_props.cand_pm_q[x] < u_props.cand_pm_q[y] ||
                            (u_props.cand_pm_q[x] == u_props.cand_pm_q[y] && x < y))) begin
          model_sound = 1'b0;
        end
      end
    end
  end

  logic [6:0] claims;

  assign claims = {
    !u_props.showing_q || select_match,
    !u_props.pending_q || placed_once,
    !(u_props.pending_q || u_props.showing_q) || model_sound,
    !(u_props.pending_q || u_props.showing_q) || leaf_match,
    slots_clear,
    charge_match,
    phase_match
  };

  if (ProofStep == 6) begin : g_state
    h_phase_match :
    assert property (@(posedge clk_i) disable iff (!rst_ni) claims[0]);
    h_charge_match :
    assert property (@(posedge clk_i) disable iff (!rst_ni) claims[1]);
    h_slots_clear :
    assert property (@(posedge clk_i) disable iff (!rst_ni) claims[2]);
    h_leaf_match :
    assert property (@(posedge clk_i) disable iff (!rst_ni) claims[3]);
    h_model_sound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) claims[4]);
  end else if (Given[6]) begin : g_state_given
    h_state :
    assume property (@(posedge clk_i) disable iff (!rst_ni) claims[4:0] == '1);
  end

  if (ProofStep == 8) begin : g_select
    h_placed_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni) claims[5]);
    h_select_match :
    assert property (@(posedge clk_i) disable iff (!rst_ni) claims[6]);
  end else if (Given[8]) begin : g_select_given
    h_select :
    assume property (@(posedge clk_i) disable iff (!rst_ni) claims[6:5] == '1);
  end

  // reached cases
  // the flags of the leaf cycle are those two cycles before its selection
  logic [NumSlots-1:0] clear;
  logic [NumSlots-1:0] flag_1q;
  logic [NumSlots-1:0] flag_2q;
  logic split_select;
  logic tie_across;
  logic flag_inherited;
  logic flag_raised;
  logic end_tie;
  logic check_select;
  logic check_flag_raised;
  logic [SlotIdxWidth-1:0] first_clear;

  assign clear = slot_live & ~slot_flag;
  assign split_select = select && u_props.exp_split_q && !u_props.exp_check_q;
  assign check_select = select && u_props.exp_check_q;

  always_ff @(posedge clk_i) begin
    flag_1q <= slot_flag;
    flag_2q <= flag_1q;
  end

  always_comb begin
    tie_across = 1'b0;
    flag_inherited = 1'b0;
    flag_raised = 1'b0;
    end_tie = 1'b0;
    check_flag_raised = 1'b0;
    first_clear = '0;
    for (int r = NumSlots - 1; r >= 0; r--) begin
      if (clear[r]) first_clear = SlotIdxWidth'(r);
    end
    for (int r = 0; r < NumSlots; r++) begin
      if (r + 1 < NumSlots && slot_live[(r+1)%NumSlots] &&
          slot_pm[r] == slot_pm[(r+1)%NumSlots] &&
          slot_parent[r] != slot_parent[(r+1)%NumSlots]) begin
        tie_across = 1'b1;
      end
      if (slot_live[r] && slot_flag[r] && flag_2q[slot_parent[r]]) flag_inherited = 1'b1;
      if (slot_live[r] && slot_flag[r] && !flag_2q[slot_parent[r]]) flag_raised = 1'b1;
      if (slot_live[r] && slot_flag[r] && !flag_2q[r] && slot_bit[r]) check_flag_raised = 1'b1;
      if (clear[r] && r != int'(winner) && slot_pm[r] == slot_pm[winner]) end_tie = 1'b1;
    end
  end

  c_pass_eight :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pass && slot_live == '1);
  c_all_flagged :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stop && slot_live == '1 && clear == '0);
  c_early_stop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stop && !pass && clear != '0);
  c_last_over_bound :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      stop && !pass && clear != '0 && u_props.exp_last_q);
  c_tie_at_selection :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      split_select && slot_live == '1 && tie_across);
  c_tie_at_end :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pass && end_tie);
  c_later_winner :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pass && winner != '0);
  c_flag_inherited :
  cover property (@(posedge clk_i) disable iff (!rst_ni) split_select && flag_inherited);
  c_flag_raised :
  cover property (@(posedge clk_i) disable iff (!rst_ni) split_select && flag_raised);
  c_slot_zero_moved :
  cover property (@(posedge clk_i) disable iff (!rst_ni) split_select && slot_parent[0] != '0);
  c_frozen_leaf :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      select && !u_props.exp_split_q && slot_live == '1);
  c_check_flag_raised :
  cover property (@(posedge clk_i) disable iff (!rst_ni) check_select && check_flag_raised);
  c_check_early_stop :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      check_select && stop && !pass && clear != '0 && !u_props.exp_last_q);
  c_check_winner_unsorted :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      check_select && pass && winner != first_clear);

endmodule
