module ff_frozen_len
  import ff_pkg::*;
  import ff_frozen_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      start_i,
    input  logic                      abort_i,
    input  logic [     LogNWidth-1:0] log_n_i,
    input  logic                      list_i,
    input  logic                      word_valid_i,
    input  logic [ MaskWordWidth-1:0] word_index_i,
    input  logic [SetupDataWidth-1:0] word_i,
    output logic                      valid_o,
    output logic [      LenWidth-1:0] l_full_o
);

  // one 64-leaf word holds whole nodes of stages 0 to 6
  localparam int unsigned WordStages = $clog2(MaskLanes) + 1;
  localparam int unsigned LiveBits = 2 * MaskLanes - 1;
  localparam int unsigned MergeFirst = 1;
  localparam int unsigned MergeLast = 5;
  localparam int unsigned MergeBits = (MaskLanes >> (MergeFirst - 1)) - (MaskLanes >> MergeLast);
  localparam int unsigned LiveCountWidth = $clog2(LiveBits + 1);
  localparam int unsigned MergeCountWidth = $clog2(MergeBits + 1);
  localparam int unsigned PopWidth = 8;
  localparam int unsigned PopLeaves = 128;

  typedef struct packed {
    logic                 rate0_top;
    logic [MergeBits-1:0] merged;
    logic [LiveBits-1:0]  live;
  } word_flags_t;

  function automatic word_flags_t word_flags(logic [MaskLanes-1:0] mask);
    logic [WordStages-1:0][MaskLanes-1:0] rate0;
    logic [WordStages-1:0][MaskLanes-1:0] rate1;
    logic [WordStages-1:0][MaskLanes-1:0] taken;
    word_flags_t flags;
    int unsigned live_index;
    int unsigned merge_index;
    rate0 = '0;
    rate1 = '0;
    taken = '0;
    flags = '0;
    rate0[0] = mask;
    rate1[0] = ~mask;
    for (int unsigned s = 1; s < WordStages; s++) begin
      for (int unsigned j = 0; j < (MaskLanes >> s); j++) begin
        rate0[s][j] = rate0[s-1][2*j] & rate0[s-1][2*j+1];
        rate1[s][j] = rate1[s-1][2*j] & rate1[s-1][2*j+1];
      end
    end

    // a pair node takes its first step out along with the step into it, unless that step was
    // itself taken along by the parent; pairs therefore pair up from the top of each path
    for (int unsigned s = MergeLast; s >= MergeFirst; s--) begin
      for (int unsigned j = 0; j < (MaskLanes >> s); j++) begin
        logic first;
        first = j % 2 == 0 ? !rate0[s][j] : rate0[s][j^1];
        taken[s][j] = !rate0[s][j] && !rate1[s][j] && !(taken[s+1][j>>1] && first);
      end
    end

    live_index = 0;
    for (int unsigned s = 0; s < WordStages; s++) begin
      for (int unsigned j = 0; j < (MaskLanes >> s); j++) begin
        flags.live[live_index] = !rate0[s][j];
        live_index++;
      end
    end
    merge_index = 0;
    for (int unsigned s = MergeFirst; s <= MergeLast; s++) begin
      for (int unsigned j = 0; j < (MaskLanes >> s); j++) begin
        flags.merged[merge_index] = taken[s][j];
        merge_index++;
      end
    end
    flags.rate0_top = rate0[WordStages-1][0];
    return flags;
  endfunction

  function automatic logic [PopWidth-1:0] popcount(logic [PopLeaves-1:0] bits);
    logic [PopLeaves-1:0][PopWidth-1:0] sum;
    for (int unsigned i = 0; i < PopLeaves; i++) begin
      sum[i] = PopWidth'(bits[i]);
    end
    for (int unsigned width = PopLeaves >> 1; width >= 1; width = width >> 1) begin
      for (int unsigned i = 0; i < width; i++) begin
        sum[i] = sum[2*i] + sum[2*i+1];
      end
    end
    return sum[0];
  endfunction

  // list mode: a leaf at i weighs its selection cycles when it is outside the schedule mask, plus
  // the steps into the nodes of the word that start at i and whose parent is not Rate-0
  localparam int unsigned WeightWidth = 4;
  localparam int unsigned GroupLeaves = 8;
  localparam int unsigned NumGroups = MaskLanes / GroupLeaves;
  localparam int unsigned GroupWidth = 7;
  localparam int unsigned WordSumWidth = 10;

  // sums of a word over every leaf, the leaves after its first list leaf, the leaves up to its
  // last list leaf, and both bounds together
  localparam int unsigned SumAll = 0;
  localparam int unsigned SumAfter = 1;
  localparam int unsigned SumUpTo = 2;
  localparam int unsigned SumBetween = 3;
  localparam int unsigned NumSums = 4;

  typedef logic [NumSums-1:0][NumGroups-1:0][GroupWidth-1:0] list_groups_t;
  typedef logic [NumSums-1:0][WordSumWidth-1:0] list_sums_t;

  function automatic int unsigned slot_step_cycles(int unsigned stage);
    return ((1 << stage) + SlotPe - 1) / SlotPe;
  endfunction

  function automatic logic [GroupWidth-1:0] group_sum(
      logic [GroupLeaves-1:0][WeightWidth-1:0] weights);
    logic [GroupLeaves-1:0][GroupWidth-1:0] sum;
    for (int unsigned i = 0; i < GroupLeaves; i++) begin
      sum[i] = GroupWidth'(weights[i]);
    end
    for (int unsigned width = GroupLeaves >> 1; width >= 1; width = width >> 1) begin
      for (int unsigned i = 0; i < width; i++) begin
        sum[i] = sum[2*i] + sum[2*i+1];
      end
    end
    return sum[0];
  endfunction

  function automatic logic [WordSumWidth-1:0] word_sum(
      logic [NumGroups-1:0][GroupWidth-1:0] groups);
    logic [NumGroups-1:0][WordSumWidth-1:0] sum;
    for (int unsigned i = 0; i < NumGroups; i++) begin
      sum[i] = WordSumWidth'(groups[i]);
    end
    for (int unsigned width = NumGroups >> 1; width >= 1; width = width >> 1) begin
      for (int unsigned i = 0; i < width; i++) begin
        sum[i] = sum[2*i] + sum[2*i+1];
      end
    end
    return sum[0];
  endfunction

  function automatic list_groups_t list_groups(logic [MaskLanes-1:0] mask);
    logic [WordStages-1:0][MaskLanes-1:0] rate0;
    logic [MaskLanes-1:0][WeightWidth-1:0] weight;
    logic [MaskLanes-1:0] seen_below;
    logic [MaskLanes-1:0] seen_above;
    logic [NumSums-1:0][MaskLanes-1:0] take;
    list_groups_t groups;
    rate0 = '0;
    rate0[0] = mask;
    for (int unsigned s = 1; s < WordStages; s++) begin
      for (int unsigned j = 0; j < (MaskLanes >> s); j++) begin
        rate0[s][j] = rate0[s-1][2*j] & rate0[s-1][2*j+1];
      end
    end

    for (int unsigned i = 0; i < MaskLanes; i++) begin
      weight[i] = mask[i] ? '0 : WeightWidth'(SelectCycles);
      for (int unsigned s = 0; s + 1 < WordStages; s++) begin
        if (i % (1 << s) == 0 && !rate0[s+1][i>>(s+1)]) begin
          weight[i] = weight[i] + WeightWidth'(slot_step_cycles(s));
        end
      end
    end

    // list leaves at or below and at or above each lane, as log-depth prefix ORs
    seen_below = ~mask;
    seen_above = ~mask;
    for (int unsigned d = 1; d < MaskLanes; d = d << 1) begin
      seen_below = seen_below | (seen_below << d);
      seen_above = seen_above | (seen_above >> d);
    end
    take[SumAll] = '1;
    take[SumAfter] = seen_below << 1;
    take[SumUpTo] = seen_above;
    take[SumBetween] = (seen_below << 1) & seen_above;

    for (int unsigned v = 0; v < NumSums; v++) begin
      for (int unsigned g = 0; g < NumGroups; g++) begin
        logic [GroupLeaves-1:0][WeightWidth-1:0] taken;
        for (int unsigned i = 0; i < GroupLeaves; i++) begin
          taken[i] = take[v][GroupLeaves*g+i] ? weight[GroupLeaves*g+i] : '0;
        end
        groups[v][g] = group_sum(taken);
      end
    end
    return groups;
  endfunction

  // node flags of one word
  logic flags_valid_q;
  logic flags_last_q;
  logic [MaskWordWidth-1:0] flags_index_q;
  word_flags_t flags_q;
  list_groups_t list_groups_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_valid_q <= 1'b0;
      flags_last_q <= 1'b0;
      flags_index_q <= '0;
      flags_q <= '0;
      list_groups_q <= '0;
    end else begin
      flags_valid_q <= word_valid_i && !abort_i;
      flags_last_q  <= word_valid_i && (word_index_i == '1);
      if (word_valid_i) begin
        flags_index_q <= word_index_i;
        flags_q <= word_flags(word_i);
        list_groups_q <= list_groups(word_i);
      end
    end
  end

  // population counts
  logic count_valid_q;
  logic count_last_q;
  logic [MaskWordWidth-1:0] count_index_q;
  logic count_rate0_q;
  logic [LiveCountWidth-1:0] live_count_q;
  logic [MergeCountWidth-1:0] merge_count_q;
  list_sums_t list_sums_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_valid_q <= 1'b0;
      count_last_q  <= 1'b0;
      count_index_q <= '0;
      count_rate0_q <= 1'b0;
      live_count_q  <= '0;
      merge_count_q <= '0;
      list_sums_q   <= '0;
    end else begin
      count_valid_q <= flags_valid_q && !abort_i;
      count_last_q  <= flags_valid_q && flags_last_q;
      if (flags_valid_q) begin
        count_index_q <= flags_index_q;
        count_rate0_q <= flags_q.rate0_top;
        live_count_q  <= LiveCountWidth'(popcount(PopLeaves'(flags_q.live)));
        merge_count_q <= MergeCountWidth'(popcount(PopLeaves'(flags_q.merged)));
        for (int v = 0; v < NumSums; v++) begin
          list_sums_q[v] <= word_sum(list_groups_q[v]);
        end
      end
    end
  end

  // accumulation over the words
  logic [LenWidth-1:0] step_sum_q;
  logic [MaskWords-1:0] word_rate0_q;
  logic sum_done_q;

  // list mode: the sum over the leaves after the first list leaf, and the length up to the last
  // list leaf seen so far. The last list leaf is the last information or CRC bit, since the mask
  // is the frozen set below N = 512 and leaf 511 is never pre-frozen at N = 512.
  logic list_seen_q;
  logic [LenWidth-1:0] list_sum_q;
  logic [LenWidth-1:0] list_end_q;
  logic [WordSumWidth-1:0] list_word;
  logic [WordSumWidth-1:0] list_part;

  assign list_word = list_seen_q ? list_sums_q[SumAll] : list_sums_q[SumAfter];
  assign list_part = list_seen_q ? list_sums_q[SumUpTo] : list_sums_q[SumBetween];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_sum_q   <= '0;
      word_rate0_q <= '0;
      sum_done_q   <= 1'b0;
      list_seen_q  <= 1'b0;
      list_sum_q   <= '0;
      list_end_q   <= '0;
    end else begin
      sum_done_q <= count_valid_q && count_last_q && !abort_i;
      if (start_i) begin
        step_sum_q   <= '0;
        word_rate0_q <= '0;
        list_seen_q  <= 1'b0;
        list_sum_q   <= '0;
        list_end_q   <= '0;
      end else if (count_valid_q) begin
        step_sum_q <= step_sum_q + LenWidth'(live_count_q) - LenWidth'(merge_count_q);
        word_rate0_q[count_index_q] <= count_rate0_q;
        if (!count_rate0_q) begin
          list_seen_q <= 1'b1;
          list_sum_q  <= list_sum_q + LenWidth'(list_word);
          list_end_q  <= list_sum_q + LenWidth'(list_part);
        end
      end
    end
  end

  // stages 7 and 8 take two and four cycles a step
  logic [2:0] live7;
  logic [1:0] live8;
  logic [LenWidth-1:0] l_full;

  always_comb begin
    live7 = '0;
    live8 = '0;
    for (int i = 0; i < MaskWords / 2; i++) begin
      live7 = live7 + 3'(!(&word_rate0_q[2*i+:2]));
    end
    for (int i = 0; i < MaskWords / 4; i++) begin
      live8 = live8 + 2'(!(&word_rate0_q[4*i+:4]));
    end
    l_full = LenWidth'(SetupCycles + DrainCycles) + step_sum_q;
    if (log_n_i >= LogNWidth'(8)) begin
      l_full = l_full + (LenWidth'(live7) << 1);
    end
    if (log_n_i >= LogNWidth'(9)) begin
      l_full = l_full + (LenWidth'(live8) << 2);
    end
  end

  // list mode: steps along the path to the first list leaf at 64 elements, setup, drain and the
  // selection of the first list leaf
  function automatic logic [(1<<LogNWidth)-1:0][LenWidth-1:0] path_cycles();
    logic [(1<<LogNWidth)-1:0][LenWidth-1:0] cycles;
    for (int unsigned n = 0; n < (1 << LogNWidth); n++) begin
      int unsigned sum;
      sum = SetupCycles + DrainCycles + SelectCycles;
      for (int unsigned s = 0; s < n; s++) begin
        sum += ((1 << s) + NumPe - 1) / NumPe;
      end
      cycles[n] = LenWidth'(sum);
    end
    return cycles;
  endfunction

  localparam logic [(1<<LogNWidth)-1:0][LenWidth-1:0] PathCycles = path_cycles();

  // steps into the nodes of stages 6 to 8, which start at a word: counted for a word after the
  // first and up to the last word that holds a list leaf, when the node's parent is not Rate-0
  function automatic logic [LenWidth-1:0] cross_cycles(logic [MaskWords-1:0] word_rate0);
    logic [LenWidth-1:0] cycles;
    cycles = '0;
    for (int unsigned k = 1; k < MaskWords; k++) begin
      logic [MaskWords-1:0] below;
      below = MaskWords'((1 << k) - 1);
      if ((|(~word_rate0 & below)) && (|(~word_rate0 & ~below))) begin
        for (int unsigned s = WordStages - 1; s < LogNMax; s++) begin
          int unsigned span;
          logic [MaskWords-1:0] parent;
          span   = 1 << (s + 2 - WordStages);
          parent = MaskWords'(((1 << span) - 1) << ((k / span) * span));
          if (k % (span / 2) == 0 && (|(~word_rate0 & parent))) begin
            cycles = cycles + LenWidth'(slot_step_cycles(s));
          end
        end
      end
    end
    return cycles;
  endfunction

  logic [LenWidth-1:0] l_list;

  assign l_list = PathCycles[log_n_i] + list_end_q + cross_cycles(word_rate0_q);

  logic valid_q;
  logic [LenWidth-1:0] l_full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= 1'b0;
      l_full_q <= '0;
    end else begin
      valid_q <= sum_done_q && !abort_i;
      if (sum_done_q) begin
        l_full_q <= list_i ? l_list : l_full;
      end
    end
  end

  assign valid_o  = valid_q;
  assign l_full_o = l_full_q;

`ifndef SYNTHESIS
  start_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> !flags_valid_q && !count_valid_q && !sum_done_q);

  words_in_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_valid_i && word_index_i != '1 && !abort_i |=> word_valid_i && word_index_i == $past(
      word_index_i
  ) + 1'b1);

  length_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o |-> l_full_o <= LenWidth'(SetupCycles + DrainCycles + 1032));
`endif

endmodule
