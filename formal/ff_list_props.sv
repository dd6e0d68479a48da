module ff_list_props
  import ff_pkg::*;
#(
    parameter int unsigned MetricWidth  = PmWidth,
    parameter int unsigned LeafLlrWidth = LlrWidth,
    parameter int unsigned IndexWidth   = BitIdxWidth,
    parameter int unsigned PenaltyWidth = 10
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      start_i,
    input logic                                      halt_i,
    input logic                                      penalty_valid_i,
    input logic [    NumSlots-1:0][PenaltyWidth-1:0] penalty_i,
    input logic                                      leaf_valid_i,
    input logic                                      leaf_split_i,
    input logic                                      leaf_check_i,
    input logic                                      leaf_last_i,
    input logic [  IndexWidth-1:0]                   leaf_index_i,
    input logic [    NumSlots-1:0][LeafLlrWidth-1:0] leaf_llr_i,
    input logic [    NumSlots-1:0][             1:0] child_fail_i,
    input logic [ MetricWidth-1:0]                   list_stop_i,
    input logic                                      select_o,
    input logic [    NumSlots-1:0]                   slot_live_o,
    input logic [    NumSlots-1:0][SlotIdxWidth-1:0] slot_parent_o,
    input logic [    NumSlots-1:0]                   slot_bit_o,
    input logic [    NumSlots-1:0]                   slot_flag_o,
    input logic [    NumSlots-1:0][ MetricWidth-1:0] slot_pm_o,
    input logic                                      stop_o,
    input logic                                      pass_o,
    input logic [SlotIdxWidth-1:0]                   winner_o,
    // registers and sums inside the unit
    input logic [    NumSlots-1:0][ MetricWidth-1:0] pm_i,
    input logic [    NumSlots-1:0][ MetricWidth-1:0] pm_charged_i,
    input logic                                      leaf_i,
    input logic [  2*NumSlots-1:0][ MetricWidth-1:0] child_pm_i,
    input logic [  2*NumSlots-1:0][LeafLlrWidth-1:0] leaf_penalty_i
);

  localparam int unsigned NumChildren = 2 * NumSlots;
  localparam int unsigned ChildIdxWidth = $clog2(NumChildren);
  localparam int unsigned RankWidth = ChildIdxWidth + 1;
  localparam int unsigned CountWidth = $clog2(NumSlots + 1);
  localparam int unsigned SumWidth = (MetricWidth > PenaltyWidth ? MetricWidth : PenaltyWidth) + 1;
  localparam int unsigned BoundWidth = (MetricWidth > IndexWidth ? MetricWidth : IndexWidth) + 1;
  localparam int unsigned MetricTop = (1 << MetricWidth) - 1;
  localparam int unsigned LeafPenaltyTop = 1 << (LeafLlrWidth - 1);

  typedef logic [MetricWidth-1:0] metric_t;
  typedef logic [SumWidth-1:0] sum_t;
  typedef logic [BoundWidth-1:0] bound_t;
  typedef logic [RankWidth-1:0] rank_t;
  typedef logic [ChildIdxWidth-1:0] child_t;
  typedef logic signed [LeafLlrWidth-1:0] leaf_llr_t;

  // attempt and selection phases
  // a leaf in c is selected in c + 1 and c + 2 and shown in c + 2
  logic running_q;
  logic pending_q;
  logic showing_q;
  logic started_q;
  logic selecting;
  logic stopping;

  assign selecting = showing_q && !halt_i;

  // shown slot state of the previous cycle, and the penalty that the shown metrics take one cycle
  // later
  logic [NumSlots-1:0] live_q;
  sum_t [NumSlots-1:0] base_q;
  logic [NumSlots-1:0] flag_q;
  logic [NumSlots-1:0][PenaltyWidth-1:0] lag_q;
  logic [MetricWidth-1:0] stop_offset_q;

  // slot state that a leaf in this cycle starts from
  sum_t [NumSlots-1:0] base_pm;

  always_comb begin
    for (int p = 0; p < NumSlots; p++) begin
      base_pm[p] = sum_t'(slot_pm_o[p]) + sum_t'(lag_q[p]);
    end
  end

  // candidates of the leaf, by the decoding rule
  sum_t [NumChildren-1:0] cand_pm;
  logic [NumChildren-1:0] cand_live;
  logic [NumChildren-1:0] cand_flag;
  logic [NumChildren-1:0][NumChildren-1:0] cand_ahead;
  rank_t [NumChildren-1:0] cand_rank;
  logic [NumSlots-1:0] hard;
  logic [NumSlots-1:0] penalty_fits;
  logic [NumSlots-1:0] leaf_fits;
  bound_t bound;

  assign bound = bound_t'(leaf_index_i) + bound_t'(list_stop_i);

  always_comb begin
    for (int p = 0; p < NumSlots; p++) begin
      leaf_llr_t llr;
      sum_t cost;

      llr = leaf_llr_t'(leaf_llr_i[p]);
      hard[p] = llr < 0;
      for (int d = 0; d < 2; d++) begin
        if (d == 0) cost = llr < 0 ? sum_t'(-int'(llr)) : '0;
        else cost = llr > 0 ? sum_t'(int'(llr)) : '0;
        cand_pm[2*p+d]   = base_pm[p] + cost;
        cand_live[2*p+d] = slot_live_o[p];
        cand_flag[2*p+d] = slot_flag_o[p] || (leaf_split_i && child_fail_i[p][d]);
      end
      penalty_fits[p] = !slot_live_o[p] || base_pm[p] + sum_t'(penalty_i[p]) <= sum_t'(MetricTop);
      leaf_fits[p] = !slot_live_o[p] ||
          (cand_pm[2*p] <= sum_t'(MetricTop) && cand_pm[2*p+1] <= sum_t'(MetricTop));
    end

    // rank by counting the candidates ahead
    for (int c = 0; c < NumChildren; c++) begin
      cand_rank[c] = '0;
      for (int other = 0; other < NumChildren; other++) begin
        cand_ahead[other][c] = cand_pm[other] < cand_pm[c] ||
            (cand_pm[other] == cand_pm[c] && other < c);
        if (cand_live[other] && cand_ahead[other][c]) cand_rank[c] += 1'b1;
      end
    end
  end

  // candidates of the leaf, held for its selection
  logic exp_split_q;
  logic exp_check_q;
  logic [NumSlots-1:0] exp_hard_q;
  logic exp_last_q;
  bound_t exp_bound_q;
  sum_t [NumChildren-1:0] cand_pm_q;
  logic [NumChildren-1:0] cand_live_q;
  logic [NumChildren-1:0] cand_flag_q;
  logic [NumChildren-1:0][NumChildren-1:0] cand_ahead_q;
  rank_t [NumChildren-1:0] cand_rank_q;
  logic leaf_taken;

  assign leaf_taken = leaf_valid_i && !halt_i && !start_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      pending_q <= 1'b0;
      showing_q <= 1'b0;
      started_q <= 1'b0;
      live_q <= '0;
      base_q <= '0;
      flag_q <= '0;
      lag_q <= '0;
      stop_offset_q <= '0;
    end else begin
      pending_q <= leaf_taken;
      showing_q <= pending_q && !halt_i && !start_i;
      started_q <= start_i;
      if (start_i) running_q <= 1'b1;
      else if (halt_i || stopping) running_q <= 1'b0;
      live_q <= slot_live_o;
      base_q <= base_pm;
      flag_q <= slot_flag_o;
      stop_offset_q <= list_stop_i;
      for (int p = 0; p < NumSlots; p++) begin
        lag_q[p] <= penalty_valid_i && running_q && !start_i && slot_live_o[p] ? penalty_i[p] : '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exp_split_q <= 1'b0;
      exp_check_q <= 1'b0;
      exp_hard_q <= '0;
      exp_last_q <= 1'b0;
      exp_bound_q <= '0;
      cand_pm_q <= '0;
      cand_live_q <= '0;
      cand_flag_q <= '0;
      cand_ahead_q <= '0;
      cand_rank_q <= '0;
    end else if (leaf_taken) begin
      exp_split_q <= leaf_split_i;
      exp_check_q <= leaf_check_i;
      exp_hard_q <= hard;
      exp_last_q <= leaf_last_i;
      exp_bound_q <= bound;
      cand_pm_q <= cand_pm;
      cand_live_q <= cand_live;
      cand_flag_q <= cand_flag;
      cand_ahead_q <= cand_ahead;
      cand_rank_q <= cand_rank;
    end
  end

  // expected slots, from the held candidates
  // at a split the candidate of rank r becomes slot r, at a check slot p keeps the child of its hard
  // decision, and the stop looks at the kept candidates
  logic [CountWidth-1:0] parent_count;
  logic [NumSlots-1:0] exp_live;
  logic [NumChildren-1:0] exp_kept;
  logic [NumChildren-1:0] exp_open;
  logic exp_clear;
  logic exp_any_open;

  always_comb begin
    parent_count = '0;
    for (int p = 0; p < NumSlots; p++) begin
      parent_count += CountWidth'(cand_live_q[2*p]);
    end

    for (int r = 0; r < NumSlots; r++) begin
      exp_live[r] = exp_split_q && !exp_check_q ? r < 2 * int'(parent_count) : cand_live_q[2*r];
    end

    exp_clear = 1'b0;
    exp_any_open = 1'b0;
    for (int c = 0; c < NumChildren; c++) begin
      if (exp_check_q) exp_kept[c] = cand_live_q[c] && c % 2 == int'(exp_hard_q[c/2]);
      else if (exp_split_q) exp_kept[c] = cand_live_q[c] && cand_rank_q[c] < rank_t'(NumSlots);
      else exp_kept[c] = cand_live_q[c] && c % 2 == 0;
      exp_open[c] = exp_kept[c] && !cand_flag_q[c] && bound_t'(cand_pm_q[c]) <= exp_bound_q;
      if (exp_kept[c] && !cand_flag_q[c]) exp_clear = 1'b1;
      if (exp_open[c]) exp_any_open = 1'b1;
    end
  end

  assign stopping = selecting && exp_split_q && (exp_last_q || !exp_any_open);

  // decoder side
  m_leaf_in_attempt :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !leaf_valid_i || (running_q && !start_i && !pending_q && !showing_q));
  m_penalty_in_attempt :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !penalty_valid_i || (running_q && !start_i && !leaf_valid_i && !pending_q && !showing_q));
  m_start_between_leaves :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !start_i || halt_i || !(pending_q || showing_q));
  m_last_is_split :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !(leaf_valid_i && leaf_last_i) || leaf_split_i);
  m_check_is_split :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !(leaf_valid_i && leaf_check_i) || leaf_split_i);
  m_stop_offset_held :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !leaf_valid_i || list_stop_i == stop_offset_q);
  m_penalty_fits :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !penalty_valid_i || penalty_fits == '1);
  m_leaf_fits :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !leaf_valid_i || leaf_fits == '1);

  // candidates that the shown slots name
  child_t [NumSlots-1:0] shown_cand;
  logic [NumChildren-1:0] kept;
  logic [CountWidth-1:0] kept_count;
  logic [CountWidth-1:0] shown_count;
  logic ties_ordered;
  logic sorted;
  logic placed;
  logic check_placed;
  logic flags_inherited;
  logic metrics_kept;
  logic [SlotIdxWidth-1:0] first_clear;
  logic winner_smallest;

  always_comb begin
    shown_count = '0;
    for (int r = 0; r < NumSlots; r++) begin
      shown_cand[r] = {slot_parent_o[r], slot_bit_o[r]};
      shown_count += CountWidth'(slot_live_o[r]);
    end
    kept_count = '0;
    for (int c = 0; c < NumChildren; c++) begin
      kept[c] = 1'b0;
      for (int r = 0; r < NumSlots; r++) begin
        if (slot_live_o[r] && shown_cand[r] == child_t'(c)) kept[c] = 1'b1;
      end
      kept_count += CountWidth'(kept[c]);
    end

    ties_ordered = 1'b1;
    sorted = 1'b1;
    placed = 1'b1;
    check_placed = 1'b1;
    flags_inherited = 1'b1;
    metrics_kept = 1'b1;
    for (int r = 0; r < NumSlots; r++) begin
      if (slot_live_o[r]) begin
        if (exp_check_q ? shown_cand[r] != child_t'(2 * r + int'(exp_hard_q[r])) :
            exp_split_q ? !cand_live_q[shown_cand[r]] || cand_rank_q[shown_cand[r]] != rank_t'(r) :
            shown_cand[r] != child_t'(2 * r)) begin
          placed = 1'b0;
        end
        if (slot_parent_o[r] != SlotIdxWidth'(r) || slot_bit_o[r] != exp_hard_q[r]) begin
          check_placed = 1'b0;
        end
        if (slot_flag_o[r] != cand_flag_q[shown_cand[r]]) flags_inherited = 1'b0;
        if (sum_t'(slot_pm_o[r]) != cand_pm_q[shown_cand[r]]) metrics_kept = 1'b0;
        if (r + 1 < NumSlots && slot_live_o[(r+1)%NumSlots]) begin
          if (slot_pm_o[r] > slot_pm_o[(r+1)%NumSlots]) sorted = 1'b0;
          if (slot_pm_o[r] == slot_pm_o[(r+1)%NumSlots] &&
              shown_cand[r] >= shown_cand[(r+1)%NumSlots]) begin
            ties_ordered = 1'b0;
          end
        end
      end
    end

    first_clear = '0;
    for (int r = NumSlots - 1; r >= 0; r--) begin
      if (slot_live_o[r] && !slot_flag_o[r]) first_clear = SlotIdxWidth'(r);
    end

    // the winner is the unflagged path of the smallest metric, ties to the earlier candidate
    winner_smallest = slot_live_o[winner_o] && !slot_flag_o[winner_o];
    for (int r = 0; r < NumSlots; r++) begin
      if (slot_live_o[r] && !slot_flag_o[r] &&
          (slot_pm_o[r] < slot_pm_o[winner_o] ||
           (slot_pm_o[r] == slot_pm_o[winner_o] && shown_cand[r] < shown_cand[winner_o]))) begin
        winner_smallest = 1'b0;
      end
    end
  end

  // slot state between selections
  logic live_shaped;
  logic metrics_held;
  logic flags_held;
  logic start_state;

  always_comb begin
    live_shaped = 1'b0;
    for (int n = 1; n <= NumSlots; n *= 2) begin
      if (slot_live_o == NumSlots'((1 << n) - 1)) live_shaped = 1'b1;
    end
    metrics_held = 1'b1;
    flags_held   = 1'b1;
    for (int r = 0; r < NumSlots; r++) begin
      if (live_q[r]) begin
        if (sum_t'(slot_pm_o[r]) != base_q[r]) metrics_held = 1'b0;
        if (slot_flag_o[r] != flag_q[r]) flags_held = 1'b0;
      end
    end
    start_state = slot_live_o == NumSlots'(1) && !slot_flag_o[0] && slot_pm_o[0] == '0;
  end

  // selection
  a_select_timing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) select_o == selecting);
  a_live_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !selecting || slot_live_o == exp_live);
  a_kept_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !selecting || !exp_split_q || (kept == exp_kept && kept_count == shown_count));
  a_kept_metrics :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !selecting || metrics_kept);
  a_kept_sorted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !selecting || !exp_split_q || exp_check_q || sorted);
  a_tie_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !selecting || !exp_split_q || exp_check_q || ties_ordered);
  a_flag_inherited :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !selecting || flags_inherited);
  a_slot_placement :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !selecting || placed);
  a_check_placement :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !selecting || !exp_check_q || check_placed);
  a_check_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !selecting || !exp_check_q || slot_live_o == live_q);

  // stop and verdict
  a_all_flagged_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !selecting || !exp_split_q || exp_clear || (stop_o && !pass_o));
  a_early_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop_o == stopping);
  a_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_o == (selecting && exp_split_q && exp_last_q && exp_any_open));
  a_winner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !pass_o || exp_check_q || winner_o == first_clear);
  a_winner_smallest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pass_o || winner_smallest);
  a_winner_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !pass_o || bound_t'(slot_pm_o[winner_o]) <= exp_bound_q);

  // no metric of the unit wraps
  // the model sums in one more bit, so a wrap fails a_kept_metrics as well, but only at the next
  // selection and without naming the adder
  logic charge_rises;
  logic children_rise;
  logic penalties_bounded;

  always_comb begin
    charge_rises = 1'b1;
    children_rise = 1'b1;
    penalties_bounded = 1'b1;
    for (int p = 0; p < NumSlots; p++) begin
      if (pm_charged_i[p] < pm_i[p]) charge_rises = 1'b0;
      for (int d = 0; d < 2; d++) begin
        if (slot_live_o[p] && child_pm_i[2*p+d] < pm_i[p]) children_rise = 1'b0;
        if (leaf_penalty_i[2*p+d] > LeafLlrWidth'(LeafPenaltyTop)) penalties_bounded = 1'b0;
      end
    end
  end

  a_charge_no_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) charge_rises);
  a_child_no_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !leaf_i || children_rise);
  a_leaf_penalty_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) penalties_bounded);

  // between selections
  a_start_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !started_q || start_state);
  a_live_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !running_q || live_shaped);
  a_live_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !running_q || started_q || showing_q || slot_live_o == live_q);
  a_metrics_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !running_q || started_q || showing_q || metrics_held);
  a_flags_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !running_q || started_q || showing_q || flags_held);

endmodule
