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
  localparam int unsigned StepBits = 2 * MaskLanes - 2;
  localparam int unsigned CountWidth = $clog2(StepBits + 1);
  localparam int unsigned PopWidth = 8;
  localparam int unsigned PopLeaves = 128;
  localparam int unsigned Pairs7 = MaskWords / 2;
  localparam int unsigned Pairs8 = MaskWords / 4;

  // steps into the nodes of stages 0 to 5 that take a cycle of their own, once for a word whose
  // own step in is taken alone and once for one whose step in is absorbed
  typedef struct packed {
    logic                rate0_top;
    logic                rate1_top;
    logic [StepBits-1:0] steps_alone;
    logic [StepBits-1:0] steps_absorbed;
  } word_flags_t;

  function automatic word_flags_t word_flags(logic [MaskLanes-1:0] mask);
    logic [WordStages-1:0][MaskLanes-1:0] rate0;
    logic [WordStages-1:0][MaskLanes-1:0] rate1;
    logic [1:0][WordStages-1:0][MaskLanes-1:0] absorbed;
    word_flags_t flags;
    int unsigned step_index;
    rate0 = '0;
    rate1 = '0;
    absorbed = '0;
    flags = '0;
    rate0[0] = mask;
    rate1[0] = ~mask;
    for (int unsigned s = 1; s < WordStages; s++) begin
      for (int unsigned j = 0; j < (MaskLanes >> s); j++) begin
        rate0[s][j] = rate0[s-1][2*j] & rate0[s-1][2*j+1];
        rate1[s][j] = rate1[s-1][2*j] & rate1[s-1][2*j+1];
      end
    end

    // absorbed steps, from the top of each path of pair nodes
    for (int unsigned a = 0; a < 2; a++) begin
      absorbed[a][WordStages-1][0] = a != 0;
      for (int s = WordStages - 2; s >= 0; s--) begin
        for (int unsigned j = 0; j < (MaskLanes >> s); j++) begin
          logic parent_pair;
          logic first;
          parent_pair = !rate0[s+1][j>>1] && !rate1[s+1][j>>1];
          first = !rate0[s][j] && (j % 2 == 0 || rate0[s][j^1]);
          absorbed[a][s][j] = parent_pair && first && !absorbed[a][s+1][j>>1];
        end
      end
    end

    step_index = 0;
    for (int unsigned s = 0; s + 1 < WordStages; s++) begin
      for (int unsigned j = 0; j < (MaskLanes >> s); j++) begin
        flags.steps_alone[step_index] = !rate0[s][j] && !absorbed[0][s][j];
        flags.steps_absorbed[step_index] = !rate0[s][j] && !absorbed[1][s][j];
        step_index++;
      end
    end
    flags.rate0_top = rate0[WordStages-1][0];
    flags.rate1_top = rate1[WordStages-1][0];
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
  logic count_rate1_q;
  logic [CountWidth-1:0] alone_count_q;
  logic [CountWidth-1:0] absorbed_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_valid_q <= 1'b0;
      count_last_q <= 1'b0;
      count_index_q <= '0;
      count_rate0_q <= 1'b0;
      count_rate1_q <= 1'b0;
      alone_count_q <= '0;
      absorbed_count_q <= '0;
    end else begin
      count_valid_q <= flags_valid_q && !abort_i;
      count_last_q  <= flags_valid_q && flags_last_q;
      if (flags_valid_q) begin
        count_index_q <= flags_index_q;
        count_rate0_q <= flags_q.rate0_top;
        count_rate1_q <= flags_q.rate1_top;
        alone_count_q <= CountWidth'(popcount(PopLeaves'(flags_q.steps_alone)));
        absorbed_count_q <= CountWidth'(popcount(PopLeaves'(flags_q.steps_absorbed)));
      end
    end
  end

  // counts and top flags of every word
  logic [MaskWords-1:0][CountWidth-1:0] word_alone_q;
  logic [MaskWords-1:0][CountWidth-1:0] word_absorbed_q;
  logic [MaskWords-1:0] word_rate0_q;
  logic [MaskWords-1:0] word_rate1_q;
  logic sum_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_alone_q <= '0;
      word_absorbed_q <= '0;
      word_rate0_q <= '0;
      word_rate1_q <= '0;
      sum_done_q <= 1'b0;
    end else begin
      sum_done_q <= count_valid_q && count_last_q && !abort_i;
      if (start_i) begin
        word_rate0_q <= '0;
        word_rate1_q <= '0;
      end else if (count_valid_q) begin
        word_alone_q[count_index_q] <= alone_count_q;
        word_absorbed_q[count_index_q] <= absorbed_count_q;
        word_rate0_q[count_index_q] <= count_rate0_q;
        word_rate1_q[count_index_q] <= count_rate1_q;
      end
    end
  end

  // stages 6 to 8 from the word flags; a stage-7 node is a pair node below a stage-9 or
  // stage-8 root, a stage-8 node only below a stage-9 root
  logic [Pairs7-1:0] rate0_7;
  logic [Pairs7-1:0] rate1_7;
  logic [Pairs8-1:0] rate0_8;
  logic [Pairs8-1:0] rate1_8;
  logic [Pairs7-1:0] absorbed_7;
  logic [MaskWords-1:0] absorbed_6;
  logic [LenWidth-1:0] l_full;

  always_comb begin
    for (int unsigned k = 0; k < Pairs7; k++) begin
      rate0_7[k] = word_rate0_q[2*k] && word_rate0_q[2*k+1];
      rate1_7[k] = word_rate1_q[2*k] && word_rate1_q[2*k+1];
    end
    for (int unsigned q = 0; q < Pairs8; q++) begin
      rate0_8[q] = rate0_7[2*q] && rate0_7[2*q+1];
      rate1_8[q] = rate1_7[2*q] && rate1_7[2*q+1];
    end

    for (int unsigned k = 0; k < Pairs7; k++) begin
      logic first;
      first = !rate0_7[k] && (k % 2 == 0 || rate0_7[k^1]);
      absorbed_7[k] = (log_n_i >= LogNWidth'(9)) && !rate0_8[k/2] && !rate1_8[k/2] && first;
    end
    for (int unsigned w = 0; w < MaskWords; w++) begin
      logic first;
      first = !word_rate0_q[w] && (w % 2 == 0 || word_rate0_q[w^1]);
      absorbed_6[w] = (log_n_i >= LogNWidth'(8)) && !rate0_7[w/2] && !rate1_7[w/2] && first &&
          !absorbed_7[w/2];
    end

    l_full = LenWidth'(SetupCycles + DrainCycles);
    for (int unsigned w = 0; w < MaskWords; w++) begin
      if (!word_rate0_q[w]) begin
        l_full = l_full + LenWidth'(absorbed_6[w] ? word_absorbed_q[w] : word_alone_q[w]);
        l_full = l_full + LenWidth'(!absorbed_6[w]);
      end
    end
    for (int unsigned k = 0; k < Pairs7; k++) begin
      if ((log_n_i >= LogNWidth'(8)) && !rate0_7[k] && !absorbed_7[k]) begin
        l_full = l_full + LenWidth'(2);
      end
    end
    for (int unsigned q = 0; q < Pairs8; q++) begin
      if ((log_n_i >= LogNWidth'(9)) && !rate0_8[q]) begin
        l_full = l_full + LenWidth'(4);
      end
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

  root_stage_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sum_done_q |-> log_n_i >= LogNWidth'(LogNMin));
`endif

endmodule
