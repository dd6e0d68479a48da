module ff_list_ctrl
  import ff_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            start_i,
    input  logic                                            set_i,
    input  logic [              NumSets-1:0][     NMax-1:0] sched_i,
    input  logic [              NumSets-1:0][LogNWidth-1:0] log_n_i,
    input  logic [                 NMax-1:0]                frozen_i,
    input  logic                                            halt_i,
    input  logic                                            stop_i,
    output logic                                            next_valid_o,
    output logic                                            next_wide_o,
    output logic                                            next_root_o,
    output logic [                LogNMax:1]                next_src_o,
    output logic [                LogNMax:1]                next_read_src_o,
    output logic [$clog2(NMax/2/SlotPe)-1:0]                next_chunk_o,
    output logic                                            next_g_o,
    output logic                                            next_beta_zero_o,
    output logic                                            next_rate0_o,
    output logic                                            next_leaf_o,
    output logic                                            next_split_o,
    output logic [          BitIdxWidth-1:0]                next_leaf_index_o,
    output logic                                            busy_o
);

  localparam int unsigned ChunkWidth = $clog2(NMax / 2 / SlotPe);
  localparam int unsigned WideStage = $clog2(NumPe);
  localparam int unsigned NarrowStage = $clog2(SlotPe);
  localparam int unsigned FlagBits = 2 * NMax - 2;
  localparam int unsigned FlagIdxWidth = $clog2(FlagBits);

  typedef logic [BitIdxWidth-1:0] pos_t;
  typedef logic [LogNMax:0] stage_hot_t;
  typedef logic [ChunkWidth-1:0] chunk_t;

  // rate-0 flags of stages 0 to 8, node j of stage s at bit flag_offset(s) + j
  function automatic int unsigned flag_offset(input int unsigned stage);
    return 2 * NMax - (2 * NMax >> stage);
  endfunction

  // last chunk of a step into a node at stage x, 64 or 8 llrs a cycle
  function automatic chunk_t last_chunk_of(input int unsigned stage, input logic wide);
    if (wide && stage > WideStage) begin
      return chunk_t'((1 << (stage - WideStage)) - 1);
    end
    if (!wide && stage > NarrowStage) begin
      return chunk_t'((1 << (stage - NarrowStage)) - 1);
    end
    return '0;
  endfunction

  // rate-0 flags of both sets, leaves past N counted as masked
  logic [NumSets-1:0][FlagBits-1:0] set_flags;

  always_comb begin
    for (int unsigned k = 0; k < NumSets; k++) begin
      for (int unsigned i = 0; i < NMax; i++) begin
        set_flags[k][i] = sched_i[k][i] || ((i >> log_n_i[k]) != 0);
      end
      for (int unsigned s = 1; s < LogNMax; s++) begin
        for (int unsigned j = 0; j < (NMax >> s); j++) begin
          set_flags[k][flag_offset(s)+j] = set_flags[k][flag_offset(s-1)+2*j] &&
              set_flags[k][flag_offset(s-1)+2*j+1];
        end
      end
    end
  end

  // the walk reads the flags of its own set, which no setup word reaches while the attempt runs
  logic set_q;
  logic [FlagBits-1:0] flags;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_q <= 1'b0;
    end else if (start_i) begin
      set_q <= set_i;
    end
  end

  assign flags = set_flags[set_q];

  // first step, f into the root's left child unless that child is rate-0
  logic [LogNWidth-1:0] first_log_n;
  logic first_left_dead;
  logic [LogNMax:1] first_src;

  assign first_log_n = log_n_i[set_i];

  always_comb begin
    first_left_dead = 1'b0;
    first_src = '0;
    for (int unsigned n = LogNMin; n <= LogNMax; n++) begin
      first_left_dead |= (first_log_n == LogNWidth'(n)) && set_flags[set_i][flag_offset(n-1)];
      first_src[n] = first_log_n == LogNWidth'(n);
    end
  end

  // current step, its chunk count and the walk mode
  logic run_q;
  logic wide_q;
  stage_hot_t stage_q;
  pos_t pos_q;
  logic g_q;
  logic beta_zero_q;
  logic rate0_q;
  logic split_q;
  chunk_t chunk_q;
  chunk_t last_q;
  logic issued_q;
  logic [1:0] gap_q;
  logic [LogNMax:1] below_root_q;
  logic [LogNMax:1] root_q;

  // flags of the two children of the stage-y node holding pos
  logic [LogNMax:1][1:0] pair;

  always_comb begin
    for (int unsigned y = 1; y <= LogNMax; y++) begin
      pair[y] = flags[FlagIdxWidth'(flag_offset(y-1))+FlagIdxWidth'({pos_q>>y, 1'b0})+:2];
    end
  end

  // frozen flags of the leaf pair holding pos, the only leaves a successor can land on
  logic [1:0] frozen_pair;

  assign frozen_pair = frozen_i[{pos_q[BitIdxWidth-1:1], 1'b0}+:2];

  // descend into the current node's left child, or its right one while the left is skipped
  logic [1:0] down_pair;
  logic skip_left;

  always_comb begin
    down_pair = '0;
    for (int unsigned y = 1; y <= LogNMax; y++) begin
      down_pair |= {2{stage_q[y]}} & pair[y];
    end
  end

  assign skip_left = wide_q && down_pair[0];

  // climb from a leaf or a rate-0 node to the first ancestor holding it in its left half
  logic at_end;
  logic [LogNMax:1] climb;
  logic [LogNMax:1] climb_first;
  logic walk_done;

  assign at_end = stage_q[0] || rate0_q;

  always_comb begin
    logic above;
    above = stage_q[0];
    for (int unsigned a = 1; a <= LogNMax; a++) begin
      climb[a] = above && below_root_q[a] && !pos_q[a-1];
      above |= stage_q[a];
    end
    for (int unsigned a = 1; a <= LogNMax; a++) begin
      climb_first[a] = climb[a];
      for (int unsigned b = 1; b < a; b++) begin
        climb_first[a] &= !climb[b];
      end
    end
  end

  assign walk_done = at_end && (climb == '0);

  // successor step
  logic succ_wide;
  stage_hot_t succ_stage;
  logic [LogNMax:1] succ_src;
  pos_t succ_pos;
  logic succ_g;
  logic succ_beta_zero;
  logic succ_rate0;
  logic succ_split;
  chunk_t succ_last;

  assign succ_wide = wide_q && !stage_q[0];

  always_comb begin
    succ_stage = '0;
    succ_src = '0;
    succ_pos = pos_q;
    succ_g = 1'b0;
    succ_beta_zero = 1'b0;
    succ_rate0 = 1'b0;
    succ_last = '0;
    if (at_end) begin
      for (int unsigned a = 1; a <= LogNMax; a++) begin
        if (climb_first[a]) begin
          succ_src[a] = 1'b1;
          succ_stage[a-1] = 1'b1;
          succ_pos = (pos_q & ~pos_t'((1 << a) - 1)) | pos_t'(1 << (a - 1));
          succ_beta_zero = pair[a][0];
          succ_rate0 = pair[a][1];
          succ_last = last_chunk_of(a - 1, succ_wide);
        end
      end
      succ_g = 1'b1;
    end else begin
      for (int unsigned y = 1; y <= LogNMax; y++) begin
        if (stage_q[y]) begin
          succ_src[y] = 1'b1;
          succ_stage[y-1] = 1'b1;
          if (skip_left) begin
            succ_pos = pos_q | pos_t'(1 << (y - 1));
          end
          succ_last = last_chunk_of(y - 1, succ_wide);
        end
      end
      succ_g = skip_left;
      succ_beta_zero = skip_left;
      succ_rate0 = skip_left ? down_pair[1] : down_pair[0];
    end
    succ_split = !frozen_pair[succ_pos[0]];
  end

  // issue the current step's next chunk or the successor's first one, and hold the walk for the
  // two selection cycles after a list leaf
  logic issue;
  logic take_succ;
  logic list_leaf;

  assign take_succ = issued_q;
  assign issue = run_q && (gap_q == '0) && !stop_i && !halt_i && !(take_succ && walk_done);
  assign list_leaf = take_succ ? (succ_stage[0] && !succ_rate0) : (stage_q[0] && !rate0_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      wide_q <= 1'b0;
      stage_q <= '0;
      pos_q <= '0;
      g_q <= 1'b0;
      beta_zero_q <= 1'b0;
      rate0_q <= 1'b0;
      split_q <= 1'b0;
      chunk_q <= '0;
      last_q <= '0;
      issued_q <= 1'b0;
      gap_q <= '0;
      below_root_q <= '0;
      root_q <= '0;
    end else if (start_i) begin
      run_q <= 1'b1;
      wide_q <= 1'b1;
      stage_q <= '0;
      stage_q[first_log_n-1] <= 1'b1;
      pos_q <= first_left_dead ? pos_t'(1 << (first_log_n - 1)) : '0;
      g_q <= first_left_dead;
      beta_zero_q <= first_left_dead;
      rate0_q <= 1'b0;
      split_q <= 1'b0;
      chunk_q <= chunk_t'(1);
      last_q <= '0;
      issued_q <= 1'b1;
      for (int unsigned n = LogNMin; n <= LogNMax; n++) begin
        if (first_log_n == LogNWidth'(n)) begin
          last_q   <= last_chunk_of(n - 1, 1'b1);
          issued_q <= last_chunk_of(n - 1, 1'b1) == '0;
        end
      end
      gap_q <= '0;
      for (int unsigned s = 1; s <= LogNMax; s++) begin
        below_root_q[s] <= (LogNWidth'(s) <= first_log_n);
        root_q[s] <= LogNWidth'(s) == first_log_n;
      end
    end else if (halt_i || stop_i || (take_succ && walk_done && gap_q == '0)) begin
      run_q <= 1'b0;
      gap_q <= '0;
    end else if (gap_q != '0) begin
      gap_q <= gap_q - 1'b1;
    end else if (issue) begin
      if (take_succ) begin
        wide_q <= succ_wide;
        stage_q <= succ_stage;
        pos_q <= succ_pos;
        g_q <= succ_g;
        beta_zero_q <= succ_beta_zero;
        rate0_q <= succ_rate0;
        split_q <= succ_split;
        chunk_q <= chunk_t'(1);
        last_q <= succ_last;
        issued_q <= succ_last == '0;
      end else begin
        chunk_q  <= chunk_q + 1'b1;
        issued_q <= chunk_q == last_q;
      end
      if (list_leaf) begin
        gap_q <= 2'(SelectCycles);
      end
    end
  end

  // step of the next cycle, registered by the datapath
  // while the walk is idle the outputs carry the first step of the requested set, so only
  // next_valid waits for the start, and the stage read comes from the walk state alone
  logic [LogNMax:1] cur_src;

  assign cur_src = stage_q[LogNMax-1:0];

  always_comb begin
    next_valid_o = issue || start_i;
    next_wide_o = 1'b1;
    next_root_o = 1'b1;
    next_src_o = first_src;
    next_chunk_o = '0;
    next_g_o = first_left_dead;
    next_beta_zero_o = 1'b1;
    next_rate0_o = 1'b0;
    next_leaf_o = 1'b0;
    next_split_o = 1'b0;
    next_leaf_index_o = '0;
    if (run_q) begin
      if (take_succ) begin
        next_wide_o = succ_wide;
        next_src_o = succ_src;
        next_g_o = succ_g;
        next_beta_zero_o = succ_beta_zero;
        next_rate0_o = succ_rate0;
        next_leaf_o = succ_stage[0] && !succ_rate0;
        next_split_o = succ_split;
        next_leaf_index_o = succ_pos;
      end else begin
        next_wide_o = wide_q;
        next_src_o = cur_src;
        next_chunk_o = chunk_q;
        next_g_o = g_q;
        next_beta_zero_o = beta_zero_q;
        next_rate0_o = rate0_q;
        next_leaf_o = stage_q[0] && !rate0_q;
        next_split_o = split_q;
        next_leaf_index_o = pos_q;
      end
      next_root_o = (next_src_o & root_q) != '0;
    end
  end

  assign next_read_src_o = run_q ? next_src_o : '0;

  assign busy_o = run_q;

`ifndef SYNTHESIS
  logic leaf_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) leaf_seen_q <= 1'b0;
    else if (start_i) leaf_seen_q <= 1'b0;
    else if (issue && list_leaf) leaf_seen_q <= 1'b1;
  end

  // wide steps up to and including the first list leaf, narrow after it
  a_wide_until_first_leaf :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> next_wide_o == !leaf_seen_q)
  else $error("step width does not follow the first list leaf");

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !run_q);
  a_stage_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_q |-> $onehot(stage_q));
  a_src_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_valid_o |-> $onehot(next_src_o));
  a_src_in_tree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue |-> (next_src_o & ~below_root_q) == '0);
  a_no_step_in_selection :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gap_q != '0 |-> !next_valid_o);
  a_leaf_then_selection :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue && list_leaf |=> !next_valid_o ##1 (!next_valid_o || $past(
      halt_i
  )));
  a_leaf_one_chunk :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue && list_leaf |-> next_chunk_o == '0);
  a_wide_no_rate0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_valid_o && next_wide_o |-> !next_rate0_o);
  a_wide_no_beta :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      next_valid_o && next_wide_o && next_g_o |-> next_beta_zero_o);
  a_stop_at_leaf_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop_i |-> run_q && gap_q == '0);
  a_walk_outlives_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      run_q && take_succ && walk_done && gap_q == '0 |-> stop_i || halt_i);
`endif

endmodule
