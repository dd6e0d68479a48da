module ff_sc_ctrl
  import ff_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           start_i,
    input  logic                                           set_i,
    input  logic [             NumSets-1:0][     NMax-1:0] sched_i,
    input  logic [             NumSets-1:0][LogNWidth-1:0] log_n_i,
    input  logic                                           halt_i,
    output logic                                           next_valid_o,
    output logic                                           next_root_o,
    output logic [               LogNMax:1]                next_src_o,
    output logic [$clog2(NMax/2/NumPe)-1:0]                next_chunk_o,
    output logic                                           next_g_o,
    output logic                                           next_beta_zero_o,
    output logic                                           next_merge_o,
    output logic                                           next_merge_g_o,
    output logic                                           next_leaf_o,
    output logic [         BitIdxWidth-1:0]                next_leaf_index_o,
    output logic                                           busy_o
);

  localparam int unsigned ChunkWidth = $clog2(NMax / 2 / NumPe);
  localparam int unsigned MergeTop = 5;
  localparam int unsigned ChunkStage = $clog2(NumPe);

  typedef logic [BitIdxWidth-1:0] pos_t;
  typedef logic [LogNMax:0] stage_hot_t;

  // a step out of stage s writes 2^(s-1) llrs, 64 a cycle
  function automatic logic [ChunkWidth-1:0] last_chunk_of(input int unsigned stage);
    if (stage - 1 > ChunkStage) begin
      return ChunkWidth'((1 << (stage - 1 - ChunkStage)) - 1);
    end
    return '0;
  endfunction

  localparam int unsigned FlagBits = 2 * NMax - 2;
  localparam int unsigned FlagIdxWidth = $clog2(FlagBits);
  localparam int unsigned FullBits = NMax - 2;
  localparam int unsigned FullIdxWidth = $clog2(FullBits);

  // rate-0 flags of stages 0 to 8, node j of stage s at bit flag_offset(s) + j
  function automatic int unsigned flag_offset(input int unsigned stage);
    return 2 * NMax - (2 * NMax >> stage);
  endfunction

  // rate-1 flags of stages 1 to 8, node j of stage s at bit full_offset(s) + j
  function automatic int unsigned full_offset(input int unsigned stage);
    return NMax - (2 * NMax >> stage);
  endfunction

  // flags of both sets, leaves past N skipped; the set is picked after the trees to keep the
  // request off them
  logic [NumSets-1:0][FlagBits-1:0] set_flags;
  logic [NumSets-1:0][FullBits-1:0] set_full;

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

      for (int unsigned j = 0; j < NMax / 2; j++) begin
        set_full[k][full_offset(1)+j] = !set_flags[k][2*j] && !set_flags[k][2*j+1];
      end
      for (int unsigned s = 2; s < LogNMax; s++) begin
        for (int unsigned j = 0; j < (NMax >> s); j++) begin
          set_full[k][full_offset(s)+j] = set_full[k][full_offset(s-1)+2*j] &&
              set_full[k][full_offset(s-1)+2*j+1];
        end
      end
    end
  end

  // left child of each set's root, rate-0 when the first step must be a g step
  logic [NumSets-1:0] set_left_dead;

  always_comb begin
    for (int unsigned k = 0; k < NumSets; k++) begin
      set_left_dead[k] = 1'b0;
      for (int unsigned n = LogNMin; n <= LogNMax; n++) begin
        set_left_dead[k] |= (log_n_i[k] == LogNWidth'(n)) && set_flags[k][flag_offset(n-1)];
      end
    end
  end

  // the walk reads the trees of its own set rather than a copy taken at start, because no setup
  // word reaches a set while an attempt on it runs
  logic set_q;
  logic [FlagBits-1:0] flags;
  logic [FullBits-1:0] full_flags;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_q <= 1'b0;
    end else if (start_i) begin
      set_q <= set_i;
    end
  end

  assign flags = set_flags[set_q];
  assign full_flags = set_full[set_q];

  // walk state: the node the last step landed in, its stage one-hot
  logic run_q;
  stage_hot_t stage_q;
  pos_t pos_q;
  logic [ChunkWidth-1:0] chunk_q;
  logic [LogNMax:1] below_root_q;
  logic [LogNMax:1] root_q;

  // four grandchildren of the stage s+2 node holding pos, the two leaves of its pair, and the
  // rate-1 flags of the two children of the stage s+1 node holding pos
  logic [LogNMax-1:0][3:0] quad;
  logic [1:0] pair;
  logic [LogNMax-1:1][1:0] full;

  always_comb begin
    quad = '0;
    for (int unsigned s = 0; s + 2 <= LogNMax; s++) begin
      quad[s] = flags[FlagIdxWidth'(flag_offset(s))+FlagIdxWidth'({pos_q>>(s+2), 2'b00})+:4];
    end
    pair = flags[FlagIdxWidth'({pos_q[BitIdxWidth-1:1], 1'b0})+:2];
    for (int unsigned s = 1; s < LogNMax; s++) begin
      full[s] = full_flags[FullIdxWidth'(full_offset(s))+FullIdxWidth'({pos_q>>(s+1), 1'b0})+:2];
    end
  end

  // climb from a leaf to the first ancestor whose right child is live
  logic at_leaf;
  logic [LogNMax:1] climb;
  logic [LogNMax:1] climb_first;
  logic done;

  assign at_leaf = stage_q[0];

  always_comb begin
    for (int unsigned a = 1; a <= LogNMax; a++) begin
      logic right_dead;
      right_dead = (a == 1) ? pair[1] : (quad[a-2][2] && quad[a-2][3]);
      climb[a]   = below_root_q[a] && !pos_q[a-1] && !right_dead;
    end
    for (int unsigned a = 1; a <= LogNMax; a++) begin
      climb_first[a] = climb[a];
      for (int unsigned b = 1; b < a; b++) begin
        climb_first[a] &= !climb[b];
      end
    end
  end

  assign done = at_leaf && (climb == '0);

  // the step out of each stage, worked out for every stage at once; it pairs with the first step
  // out of the node it lands in when that node is at stage 5 or below and not rate-1
  logic [LogNMax:1] go_right;
  logic [LogNMax:1] merge;
  logic [LogNMax:1] merge_right;
  pos_t [LogNMax:1] land_pos;
  logic [LogNMax:1] land_leaf;
  stage_hot_t [LogNMax:1] land_stage;

  always_comb begin
    for (int unsigned s = 1; s <= LogNMax; s++) begin
      pos_t base;
      logic left_dead;
      logic land_full;
      base = pos_q & ~pos_t'((1 << s) - 1);
      if (s == 1) begin
        go_right[s] = at_leaf || pair[0];
        left_dead   = 1'b0;
        land_full   = 1'b1;
      end else begin
        go_right[s] = at_leaf || (quad[s-2][0] && quad[s-2][1]);
        left_dead   = go_right[s] ? quad[s-2][2] : quad[s-2][0];
        land_full   = go_right[s] ? full[s-1][1] : full[s-1][0];
      end
      merge[s] = (s <= MergeTop + 1) && !land_full;
      merge_right[s] = left_dead;
      land_pos[s] = base | (go_right[s] ? pos_t'(1 << (s - 1)) : '0);
      land_stage[s] = '0;
      land_stage[s][s-1] = !merge[s];
      if (s >= 2) begin
        land_pos[s] |= (merge[s] && merge_right[s]) ? pos_t'(1 << (s - 2)) : '0;
        land_stage[s][s-2] = merge[s];
      end
      land_leaf[s] = land_stage[s][0];
    end
  end

  // select the step of the source stage
  logic [LogNMax:1] source;
  logic [ChunkWidth-1:0] last_chunk;
  pos_t next_pos;
  stage_hot_t next_stage;
  logic last;

  assign source = at_leaf ? climb_first : stage_q[LogNMax:1];

  logic next_g;
  logic next_merge;
  logic next_merge_g;
  logic next_leaf;

  always_comb begin
    last_chunk = '0;
    next_pos = '0;
    next_stage = '0;
    next_g = 1'b0;
    next_merge = 1'b0;
    next_merge_g = 1'b0;
    next_leaf = 1'b0;
    for (int unsigned s = 1; s <= LogNMax; s++) begin
      if (source[s]) begin
        last_chunk |= last_chunk_of(s);
        next_pos |= land_pos[s];
        next_stage |= land_stage[s];
        next_g |= go_right[s];
        next_merge |= merge[s];
        next_merge_g |= merge_right[s];
        next_leaf |= land_leaf[s];
      end
    end
  end

  assign last = chunk_q == last_chunk;

  // first step, chunk 0 out of the root, issued in the start cycle; while the walk is idle the
  // outputs carry it for the requested set, so only next_valid waits for the late start
  logic first;
  logic first_left_dead;
  logic [LogNWidth-1:0] first_log_n;
  logic first_long;

  assign first = !run_q;
  assign first_left_dead = set_left_dead[set_i];
  assign first_log_n = log_n_i[set_i];
  assign first_long = first_log_n > LogNWidth'(ChunkStage + 1);

  // walk
  logic issue;

  assign issue = run_q && !done && !halt_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      stage_q <= '0;
      pos_q <= '0;
      chunk_q <= '0;
      below_root_q <= '0;
      root_q <= '0;
    end else if (start_i) begin
      run_q   <= 1'b1;
      stage_q <= '0;
      pos_q   <= '0;
      chunk_q <= '0;
      if (first_long) begin
        stage_q[first_log_n] <= 1'b1;
        chunk_q <= ChunkWidth'(1);
      end else begin
        stage_q[first_log_n-1] <= 1'b1;
        pos_q <= first_left_dead ? pos_t'(1 << (first_log_n - 1)) : '0;
      end
      for (int unsigned s = 1; s <= LogNMax; s++) begin
        below_root_q[s] <= LogNWidth'(s) <= log_n_i[set_i];
        root_q[s] <= LogNWidth'(s) == log_n_i[set_i];
      end
    end else if (halt_i || done) begin
      run_q <= 1'b0;
    end else if (issue) begin
      if (last) begin
        chunk_q <= '0;
        stage_q <= next_stage;
        pos_q   <= next_pos;
      end else begin
        chunk_q <= chunk_q + 1'b1;
      end
    end
  end

  // step of the next cycle, registered by the datapath
  logic [LogNMax:1] first_source;

  always_comb begin
    for (int unsigned s = 1; s <= LogNMax; s++) begin
      first_source[s] = first_log_n == LogNWidth'(s);
    end
  end

  assign next_valid_o = issue || start_i;
  assign next_root_o = first || ((source & root_q) != '0);
  assign next_src_o = first ? first_source : source;
  assign next_chunk_o = first ? '0 : chunk_q;
  assign next_g_o = first ? first_left_dead : next_g;
  assign next_beta_zero_o = first ? first_left_dead : (next_g && !at_leaf);
  assign next_merge_o = !first && next_merge;
  assign next_merge_g_o = !first && next_merge_g;
  assign next_leaf_o = !first && next_leaf;
  assign next_leaf_index_o = first ? '0 : next_pos;
  assign busy_o = run_q;

`ifndef SYNTHESIS
  a_stage_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_q |-> $onehot(stage_q));
  a_source_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> $onehot(source));
  a_source_in_tree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> (source & ~below_root_q) == '0);
  a_live_target :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue && !at_leaf && stage_q[1] |-> !(pair[0] && pair[1]));
  a_merge_short :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue && next_merge_o |-> last_chunk == '0);
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !run_q);
  a_first_not_merged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> first_log_n > LogNWidth'(MergeTop + 1));
`endif

endmodule
