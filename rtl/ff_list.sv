module ff_list
  import ff_pkg::*;
#(
    // narrower widths than the package values serve the proofs only
    parameter int unsigned MetricWidth  = PmWidth,
    parameter int unsigned LeafLlrWidth = LlrWidth,
    parameter int unsigned IndexWidth   = BitIdxWidth,
    parameter int unsigned PenaltyWidth = 10
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      start_i,
    input  logic                                      halt_i,
    input  logic                                      penalty_valid_i,
    input  logic [    NumSlots-1:0][PenaltyWidth-1:0] penalty_i,
    input  logic                                      leaf_valid_i,
    input  logic                                      leaf_split_i,
    input  logic                                      leaf_check_i,
    input  logic                                      leaf_last_i,
    input  logic [  IndexWidth-1:0]                   leaf_index_i,
    input  logic [    NumSlots-1:0][LeafLlrWidth-1:0] leaf_llr_i,
    input  logic [    NumSlots-1:0][             1:0] child_fail_i,
    input  logic [ MetricWidth-1:0]                   list_stop_i,
    output logic                                      select_o,
    output logic [    NumSlots-1:0]                   slot_live_o,
    output logic [    NumSlots-1:0][SlotIdxWidth-1:0] slot_parent_o,
    output logic [    NumSlots-1:0]                   slot_bit_o,
    output logic [    NumSlots-1:0]                   slot_flag_o,
    output logic [    NumSlots-1:0][ MetricWidth-1:0] slot_pm_o,
    output logic                                      stop_o,
    output logic                                      pass_o,
    output logic [SlotIdxWidth-1:0]                   winner_o
);

  localparam int unsigned LeafMagWidth = LeafLlrWidth - 1;
  localparam int unsigned NumChildren = 2 * NumSlots;
  localparam int unsigned ChildIdxWidth = $clog2(NumChildren);
  localparam int unsigned RankWidth = ChildIdxWidth + 1;
  localparam int unsigned NumPairs = NumSlots * (NumSlots - 1) / 2;
  localparam int unsigned DiffWidth = MetricWidth + 2;
  localparam int unsigned BoundWidth = MetricWidth + 1;
  localparam int unsigned SlackWidth = LeafMagWidth + 2;

  typedef logic [MetricWidth-1:0] metric_t;
  typedef logic signed [LeafLlrWidth-1:0] leaf_llr_t;
  typedef logic [LeafMagWidth:0] penalty_t;
  typedef logic [DiffWidth-1:0] diff_t;
  typedef logic [RankWidth-1:0] rank_t;
  typedef logic [BoundWidth-1:0] bound_t;
  typedef logic [SlackWidth-1:0] slack_t;
  typedef logic [SlackWidth:0] room_t;

  // population count as an adder tree
  function automatic rank_t count_ones(input logic [NumChildren-1:0] votes);
    logic [NumChildren/2-1:0][1:0] sum2;
    logic [NumChildren/4-1:0][2:0] sum4;
    logic [NumChildren/8-1:0][3:0] sum8;

    for (int i = 0; i < NumChildren / 2; i++) begin
      sum2[i] = {1'b0, votes[2*i]} + {1'b0, votes[2*i+1]};
    end
    for (int i = 0; i < NumChildren / 4; i++) begin
      sum4[i] = {1'b0, sum2[2*i]} + {1'b0, sum2[2*i+1]};
    end
    for (int i = 0; i < NumChildren / 8; i++) begin
      sum8[i] = {1'b0, sum4[2*i]} + {1'b0, sum4[2*i+1]};
    end
    return {1'b0, sum8[0]} + {1'b0, sum8[1]};
  endfunction

  // slot state
  logic [NumSlots-1:0] live_q;
  logic [NumSlots-1:0] flag_q;
  metric_t [NumSlots-1:0] pm_q;
  logic [NumSlots-1:0][SlotIdxWidth-1:0] parent_q;
  logic [NumSlots-1:0] bit_q;

  // leaf registers, cycle c + 1
  logic leaf_q;
  logic split_q;
  logic check_q;
  logic last_q;
  leaf_llr_t [NumSlots-1:0] llr_q;
  logic [NumSlots-1:0][1:0] fail_q;
  diff_t [NumPairs-1:0] diff_q;
  slack_t [NumSlots-1:0] slack_q;

  // penalties of rate-0 steps
  // a penalty is registered as it arrives and added a cycle later, which keeps the adder off the
  // late penalty sum, and a leaf in the next cycle sees it through pm_charged
  // the live mask is taken in with the penalty, because live_q fans out too widely to gate the
  // adders of the leaf cycle
  logic penalty_valid_q;
  logic [NumSlots-1:0] penalty_live_q;
  logic [NumSlots-1:0][PenaltyWidth-1:0] penalty_q;
  metric_t [NumSlots-1:0] pm_charged;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      penalty_valid_q <= 1'b0;
      penalty_live_q <= '0;
      penalty_q <= '0;
    end else begin
      penalty_valid_q <= penalty_valid_i && !start_i;
      penalty_live_q  <= {NumSlots{penalty_valid_i && !start_i}} & live_q;
      if (penalty_valid_i) penalty_q <= penalty_i;
    end
  end

  always_comb begin
    for (int r = 0; r < NumSlots; r++) begin
      logic [PenaltyWidth-1:0] charge;

      charge = penalty_live_q[r] ? penalty_q[r] : '0;
      pm_charged[r] = pm_q[r] + metric_t'(charge);
    end
  end

  // path metric differences of every slot pair, taken in the leaf cycle so that the compare
  // in c + 1 is a single carry chain
  diff_t [NumPairs-1:0] diff_d;

  always_comb begin
    int pair;
    pair = 0;
    for (int p = 0; p < NumSlots; p++) begin
      for (int q = p + 1; q < NumSlots; q++) begin
        diff_d[pair] = {2'b00, pm_charged[q]} - {2'b00, pm_charged[p]};
        pair++;
      end
    end
  end

  // slack of each slot under the early-stop bound b + LIST_STOP
  // a leaf penalty is at most 128, so the slack is clamped to -1 to 255 to keep the compare in
  // c + 1 short
  // the offset is held for an attempt, so it is registered to start the bound from a flop
  metric_t list_stop_q;
  bound_t bound;
  slack_t [NumSlots-1:0] slack_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_stop_q <= '0;
    end else begin
      list_stop_q <= list_stop_i;
    end
  end

  assign bound = bound_t'(leaf_index_i) + bound_t'(list_stop_q);

  always_comb begin
    for (int p = 0; p < NumSlots; p++) begin
      diff_t slack;

      slack = diff_t'(bound) - diff_t'(pm_charged[p]);
      if (slack[DiffWidth-1]) begin
        slack_d[p] = '1;
      end else if (|slack[DiffWidth-2:SlackWidth-1]) begin
        slack_d[p] = {1'b0, {(SlackWidth - 1) {1'b1}}};
      end else begin
        slack_d[p] = slack_t'(slack);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leaf_q  <= 1'b0;
      split_q <= 1'b0;
      check_q <= 1'b0;
      last_q  <= 1'b0;
      llr_q   <= '0;
      fail_q  <= '0;
      diff_q  <= '0;
      slack_q <= '0;
    end else begin
      leaf_q <= leaf_valid_i && !halt_i && !start_i;
      if (leaf_valid_i) begin
        split_q <= leaf_split_i;
        check_q <= leaf_check_i;
        last_q  <= leaf_last_i;
        llr_q   <= leaf_llr_i;
        fail_q  <= child_fail_i;
        diff_q  <= diff_d;
        slack_q <= slack_d;
      end
    end
  end

  // child penalties and metrics
  // a check keeps the hard decision of every slot, which costs no penalty
  logic [NumSlots-1:0] hard;
  penalty_t [NumSlots-1:0][1:0] penalty;
  metric_t [NumChildren-1:0] child_pm;
  logic [NumChildren-1:0] child_flag;
  logic [NumChildren-1:0] child_live;
  logic [NumChildren-1:0] child_open;

  always_comb begin
    for (int p = 0; p < NumSlots; p++) begin
      hard[p] = llr_q[p][LeafLlrWidth-1];
      if (llr_q[p][LeafLlrWidth-1]) begin
        penalty[p][0] = penalty_t'(-llr_q[p]);
        penalty[p][1] = '0;
      end else begin
        penalty[p][0] = '0;
        penalty[p][1] = penalty_t'(llr_q[p]);
      end
      for (int d = 0; d < 2; d++) begin
        room_t room;

        room = {slack_q[p][SlackWidth-1], slack_q[p]} - room_t'(penalty[p][d]);

        child_pm[2*p+d] = pm_q[p] + metric_t'(penalty[p][d]);
        child_flag[2*p+d] = flag_q[p] || (split_q && fail_q[p][d]);
        child_live[2*p+d] = live_q[p];
        child_open[2*p+d] = !child_flag[2*p+d] && !room[SlackWidth];
      end
    end
  end

  // pairwise order of candidates 2p + d, by path metric and then by index
  // precede[x][y] is set when candidate x ranks ahead of candidate y
  logic [NumChildren-1:0][NumChildren-1:0] precede;

  always_comb begin
    int pair;
    diff_t total;
    precede = '0;
    pair = 0;
    for (int p = 0; p < NumSlots; p++) begin
      precede[2*p][2*p+1] = !llr_q[p][LeafLlrWidth-1];
      precede[2*p+1][2*p] = llr_q[p][LeafLlrWidth-1];
      for (int q = p + 1; q < NumSlots; q++) begin
        for (int d = 0; d < 2; d++) begin
          for (int e = 0; e < 2; e++) begin
            total = diff_q[pair] + diff_t'(penalty[q][e]) - diff_t'(penalty[p][d]);
            precede[2*p+d][2*q+e] = !total[DiffWidth-1];
            precede[2*q+e][2*p+d] = total[DiffWidth-1];
          end
        end
        pair++;
      end
    end
  end

  // rank and placement
  rank_t [NumChildren-1:0] rank;
  logic [NumSlots-1:0][NumChildren-1:0] place;

  always_comb begin
    for (int y = 0; y < NumChildren; y++) begin
      logic [NumChildren-1:0] votes;
      for (int x = 0; x < NumChildren; x++) begin
        votes[x] = child_live[x] && precede[x][y];
      end
      rank[y] = count_ones(votes);
    end
    for (int r = 0; r < NumSlots; r++) begin
      for (int x = 0; x < NumChildren; x++) begin
        if (check_q) begin
          place[r][x] = child_live[x] && (x == 2 * r + int'(hard[r]));
        end else if (split_q) begin
          place[r][x] = child_live[x] && (rank[x] == rank_t'(r));
        end else begin
          place[r][x] = child_live[x] && (x == 2 * r);
        end
      end
    end
  end

  // placement, kept candidates and their metrics
  // only the placement is resolved in c + 1, and the metric and flag of each slot are picked from
  // the registered candidates in c + 2, which keeps the wide mux off the rank adders
  logic [NumSlots-1:0] live_d;
  logic [NumSlots-1:0][SlotIdxWidth-1:0] parent_d;
  logic [NumSlots-1:0] bit_d;
  logic [NumChildren-1:0] kept;
  logic [NumChildren-1:0] kept_open;

  always_comb begin
    for (int r = 0; r < NumSlots; r++) begin
      live_d[r] = (split_q && !check_q) ? live_q[r/2] : live_q[r];
      parent_d[r] = '0;
      bit_d[r] = 1'b0;
      for (int x = 0; x < NumChildren; x++) begin
        parent_d[r] = parent_d[r] | ({SlotIdxWidth{place[r][x]}} & SlotIdxWidth'(x >> 1));
        bit_d[r] = bit_d[r] | (place[r][x] & x[0]);
      end
    end
    for (int x = 0; x < NumChildren; x++) begin
      kept[x] = child_live[x] && (check_q ? (x[0] == hard[x>>1]) : (rank[x] < rank_t'(NumSlots)));
      kept_open[x] = kept[x] && child_open[x];
    end
  end

  // winner of a check, the unflagged kept candidate that no other one precedes
  // the slots of a check keep their order, which penalties since the last split may have broken
  logic [NumChildren-1:0] kept_clear;
  logic [NumSlots-1:0] check_win;

  always_comb begin
    for (int x = 0; x < NumChildren; x++) begin
      kept_clear[x] = kept[x] && !child_flag[x];
    end
    for (int r = 0; r < NumSlots; r++) begin
      logic [NumChildren-1:0] beaten;
      for (int y = 0; y < NumChildren; y++) begin
        beaten[y] = kept_clear[y] && precede[y][2*r+int'(hard[r])];
      end
      check_win[r] = kept_clear[2*r+int'(hard[r])] && (beaten == '0);
    end
  end

  // placement at the end of c + 1
  logic commit;
  logic select_q;
  metric_t [NumChildren-1:0] child_pm_q;
  logic [NumChildren-1:0] child_flag_q;
  logic [NumChildren-1:0] kept_open_q;
  logic [NumSlots-1:0] check_win_q;

  assign commit = leaf_q && !halt_i && !start_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= NumSlots'(1);
      parent_q <= '0;
      bit_q <= '0;
    end else if (start_i) begin
      live_q <= NumSlots'(1);
      parent_q <= '0;
      bit_q <= '0;
    end else if (commit) begin
      live_q <= live_d;
      parent_q <= parent_d;
      bit_q <= bit_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q <= 1'b0;
      child_pm_q <= '0;
      child_flag_q <= '0;
      kept_open_q <= '0;
      check_win_q <= '0;
    end else begin
      select_q <= commit;
      if (commit) begin
        child_pm_q   <= child_pm;
        child_flag_q <= child_flag;
        kept_open_q  <= kept_open;
        check_win_q  <= check_q ? check_win : '0;
      end
    end
  end

  // slot metrics and flags in c + 2
  // parent and bit of a slot name its candidate, also at a frozen leaf
  metric_t [NumSlots-1:0] pm_shown;
  logic [NumSlots-1:0] flag_shown;

  always_comb begin
    for (int r = 0; r < NumSlots; r++) begin
      logic [ChildIdxWidth-1:0] child;

      child = {parent_q[r], bit_q[r]};
      pm_shown[r] = live_q[r] ? child_pm_q[child] : '0;
      flag_shown[r] = live_q[r] && child_flag_q[child];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_q <= '0;
      pm_q   <= '0;
    end else if (start_i) begin
      flag_q <= '0;
      pm_q   <= '0;
    end else if (select_q) begin
      flag_q <= flag_shown;
      pm_q   <= pm_shown;
    end else if (penalty_valid_q) begin
      pm_q <= pm_charged;
    end
  end

  // stop and winner
  // a slot above the bound counts as flagged for the stop only, and the winner is still the
  // unflagged slot of smallest metric, so it is within the bound whenever any slot is; after a split
  // that is the lowest unflagged slot
  logic [NumSlots-1:0] clear;
  logic any_open;

  assign clear = live_q & ~flag_shown;
  assign any_open = kept_open_q != '0;

  always_comb begin
    winner_o = '0;
    for (int r = NumSlots - 1; r >= 0; r--) begin
      if (check_q ? check_win_q[r] : clear[r]) winner_o = SlotIdxWidth'(r);
    end
  end

  // a halt in the second selection cycle still drops the selection
  assign select_o = select_q && !halt_i;
  assign stop_o = select_o && split_q && (last_q || !any_open);
  assign pass_o = stop_o && last_q && any_open;
  assign slot_live_o = live_q;
  assign slot_parent_o = parent_q;
  assign slot_bit_o = bit_q;
  assign slot_flag_o = select_q ? flag_shown : flag_q;
  assign slot_pm_o = select_q ? pm_shown : pm_q;

  // the bound sums an index and an offset in one bit more than a metric, and the slack clamp
  // needs a metric wider than a leaf penalty
  if (IndexWidth > MetricWidth || LeafLlrWidth > MetricWidth) begin : g_width_check
    $error("ff_list: IndexWidth and LeafLlrWidth must not exceed MetricWidth");
  end

`ifndef SYNTHESIS
  logic [NumSlots-1:0] live_placed;
  logic [NumSlots-1:0][NumChildren-1:0] place_check;

  always_comb begin
    place_check = '0;
    for (int r = 0; r < NumSlots; r++) begin
      live_placed[r] = |place[r];
      place_check[r][2*r+int'(hard[r])] = live_q[r];
    end
  end

  a_live_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni) live_q[0] && $onehot(
      {1'b0, live_q} + 1'b1
  ));
  a_dead_slots_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((~live_q & (flag_q | bit_q)) == '0));
  a_no_leaf_in_selection :
  assert property (@(posedge clk_i) disable iff (!rst_ni) leaf_q || select_q |-> !leaf_valid_i);
  a_no_penalty_near_leaf :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      leaf_valid_i || leaf_q || select_q |-> !penalty_valid_i);
  a_no_penalty_at_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit || select_q |-> !penalty_valid_q);
  a_stop_offset_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) leaf_valid_i |-> list_stop_q == list_stop_i);
  a_last_is_split :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      leaf_valid_i && leaf_last_i |-> leaf_split_i);
  a_select_two_after_leaf :
  assert property (@(posedge clk_i) disable iff (!rst_ni) select_o |-> $past(leaf_valid_i, 2));
  a_live_placed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit |-> live_d == live_placed);
  a_winner_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_o |-> slot_live_o[winner_o] && !slot_flag_o[winner_o]);

  // early-stop bound of the leaf, held for the selection
  bound_t check_bound_q;
  logic [NumSlots-1:0] check_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_bound_q <= '0;
    end else if (leaf_valid_i) begin
      check_bound_q <= bound_t'(leaf_index_i) + bound_t'(list_stop_i);
    end
  end

  always_comb begin
    for (int r = 0; r < NumSlots; r++) begin
      check_open[r] = slot_live_o[r] && !slot_flag_o[r] && (bound_t'(slot_pm_o[r]) <= check_bound_q);
    end
  end

  a_winner_within_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_o |-> check_open[winner_o]);
  a_stop_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      select_o && split_q |-> stop_o == (last_q || (check_open == '0)));
  a_pass_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stop_o |-> pass_o == (split_q && last_q && (check_open != '0)));
  a_no_stop_at_frozen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) select_o && !split_q |-> !stop_o);
  a_check_is_split :
  assert property (@(posedge clk_i) disable iff (!rst_ni) leaf_valid_i && leaf_check_i |-> leaf_split_i);
  a_check_keeps_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit && check_q |-> live_d == live_q && place == place_check);
  // no unflagged slot ranks ahead of the winner
  logic [NumSlots-1:0] ahead_of_winner;

  always_comb begin
    for (int r = 0; r < NumSlots; r++) begin
      ahead_of_winner[r] = clear[r] && ((slot_pm_o[r] < slot_pm_o[winner_o]) ||
          ((slot_pm_o[r] == slot_pm_o[winner_o]) && (SlotIdxWidth'(r) < winner_o)));
    end
  end

  a_winner_smallest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_o |-> ahead_of_winner == '0);

  // every slot takes at most one candidate and every candidate goes to at most one slot
  for (genvar r = 0; r < NumSlots; r++) begin : g_slot_checks
    logic [NumChildren-1:0] column;
    assign column = place[r];
    a_check_keeps_metric :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        select_q && check_q && live_q[r] |-> pm_shown[r] == $past(
        pm_charged[r], 2
    ));
    a_slot_takes_one :
    assert property (@(posedge clk_i) disable iff (!rst_ni) leaf_q |-> $onehot0(column));
    if (r + 1 < NumSlots) begin : g_sorted
      a_kept_sorted :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          select_q && split_q && !check_q && live_q[r+1] |-> pm_shown[r] <= pm_shown[r+1]);
    end
  end

  // live candidates have distinct ranks, which makes the ranks a permutation of 0 to 2n - 1
  for (genvar x = 0; x < NumChildren; x++) begin : g_cand_checks
    logic [NumSlots-1:0] row;
    for (genvar r = 0; r < NumSlots; r++) begin : g_row
      assign row[r] = place[r][x];
    end
    a_cand_placed_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni) leaf_q |-> $onehot0(row));
    for (genvar y = x + 1; y < NumChildren; y++) begin : g_pair
      a_ranks_distinct :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          leaf_q && split_q && child_live[x] && child_live[y] |-> rank[x] != rank[y]);
    end
  end
`endif

endmodule
