module ff_frozen_len
  import ff_pkg::*;
  import ff_frozen_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      start_i,
    input  logic                      abort_i,
    input  logic [     LogNWidth-1:0] log_n_i,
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

  // node flags of one word
  logic flags_valid_q;
  logic flags_last_q;
  logic [MaskWordWidth-1:0] flags_index_q;
  word_flags_t flags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_valid_q <= 1'b0;
      flags_last_q <= 1'b0;
      flags_index_q <= '0;
      flags_q <= '0;
    end else begin
      flags_valid_q <= word_valid_i && !abort_i;
      flags_last_q  <= word_valid_i && (word_index_i == '1);
      if (word_valid_i) begin
        flags_index_q <= word_index_i;
        flags_q <= word_flags(word_i);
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_valid_q <= 1'b0;
      count_last_q  <= 1'b0;
      count_index_q <= '0;
      count_rate0_q <= 1'b0;
      live_count_q  <= '0;
      merge_count_q <= '0;
    end else begin
      count_valid_q <= flags_valid_q && !abort_i;
      count_last_q  <= flags_valid_q && flags_last_q;
      if (flags_valid_q) begin
        count_index_q <= flags_index_q;
        count_rate0_q <= flags_q.rate0_top;
        live_count_q  <= LiveCountWidth'(popcount(PopLeaves'(flags_q.live)));
        merge_count_q <= MergeCountWidth'(popcount(PopLeaves'(flags_q.merged)));
      end
    end
  end

  // accumulation over the words
  logic [LenWidth-1:0] step_sum_q;
  logic [MaskWords-1:0] word_rate0_q;
  logic sum_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_sum_q   <= '0;
      word_rate0_q <= '0;
      sum_done_q   <= 1'b0;
    end else begin
      sum_done_q <= count_valid_q && count_last_q && !abort_i;
      if (start_i) begin
        step_sum_q   <= '0;
        word_rate0_q <= '0;
      end else if (count_valid_q) begin
        step_sum_q <= step_sum_q + LenWidth'(live_count_q) - LenWidth'(merge_count_q);
        word_rate0_q[count_index_q] <= count_rate0_q;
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

  logic valid_q;
  logic [LenWidth-1:0] l_full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= 1'b0;
      l_full_q <= '0;
    end else begin
      valid_q <= sum_done_q && !abort_i;
      if (sum_done_q) begin
        l_full_q <= l_full;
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
