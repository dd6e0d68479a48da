module ff_sc_dp
  import ff_pkg::*;
  import ff_tables_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      next_valid_i,
    input  logic                                      next_root_i,
    input  logic [               LogNMax:1]           next_src_i,
    input  logic [$clog2(NMax/2/NumPe)-1:0]           next_chunk_i,
    input  logic                                      next_g_i,
    input  logic                                      next_beta_zero_i,
    input  logic                                      next_merge_i,
    input  logic                                      next_merge_g_i,
    input  logic                                      next_leaf_i,
    input  logic [         BitIdxWidth-1:0]           next_leaf_index_i,
    input  llr_t [             NumSets-1:0][NMax-1:0] chan_i,
    input  logic                                      set_i,
    input  logic [         LogNMax:LogNMin]           log_n_onehot_i,
    input  logic [                NMax-2:0]           beta_i,
    output logic                                      leaf_valid_o,
    output logic [         BitIdxWidth-1:0]           leaf_index_o,
    output llr_t                                      leaf_llr_o
);

  localparam int unsigned NumChunks = NMax / 2 / NumPe;
  localparam int unsigned ChunkWidth = $clog2(NumChunks);
  localparam int unsigned ChunkStage = $clog2(NumPe);
  localparam int unsigned MergeTop = 5;
  localparam int unsigned MergeWidth = 1 << (MergeTop - 1);
  localparam int unsigned MergeFirst = 1 << MergeTop;
  localparam int unsigned PairWidth = NumPe / 2;
  localparam int unsigned AlphaEntries = NMax - 2;
  localparam int unsigned SubBlocks = 32;

  // stage s holds 2^s llrs from entry 2^s - 2
  function automatic int unsigned alpha_offset(input int unsigned stage);
    return (1 << stage) - 2;
  endfunction

  function automatic int unsigned beta_offset(input int unsigned stage);
    return (1 << (stage - 1)) - 1;
  endfunction

  // index written by element p in chunk c of a step writing count llrs; past one chunk the low
  // and high halves of the elements take matching quarters, so a chunk holds whole pairs for the
  // second operation
  function automatic int unsigned element_index(input int unsigned p, input int unsigned c,
                                                input int unsigned count);
    if (count <= NumPe) begin
      return p;
    end
    if (p < PairWidth) begin
      return c * PairWidth + p;
    end
    return count / 2 + c * PairWidth + p - PairWidth;
  endfunction

  // rate-matching index n of codeword bit m, the inverse of the sub-block interleaver
  function automatic int unsigned chan_index(input int unsigned m, input int unsigned log_n);
    int unsigned block_len;
    int unsigned block;
    int unsigned index;
    block_len = 1 << (log_n - 5);
    block = m >> (log_n - 5);
    index = 0;
    for (int unsigned i = 0; i < SubBlocks; i++) begin
      if (int'(FF_SUBBLOCK_PATTERN[i]) == block) begin
        index = i * block_len + (m & (block_len - 1));
      end
    end
    return index;
  endfunction

  // step controls, decoded a cycle ahead
  logic step_valid_q;
  logic step_g_q;
  logic step_merge_q;
  logic step_merge_g_q;
  logic step_leaf_q;
  logic [BitIdxWidth-1:0] step_leaf_index_q;
  logic [LogNMax-1:1][NumChunks-1:0] read_stage_q;
  logic [LogNMax:1][NumChunks-1:0] read_beta_q;
  logic [MergeTop+1:2] read_merge_q;
  logic [MergeTop:1] read_second_q;
  logic [LogNMax-1:1][NumChunks-1:0] write_first_q;
  logic [MergeTop-1:1] write_second_q;
  logic [MergeTop:2] write_merge_q;
  logic [LogNMax-2:MergeTop][NumChunks-1:0] write_pair_q;
  logic [NumChunks-1:0] next_chunk;

  always_comb begin
    for (int unsigned c = 0; c < NumChunks; c++) begin
      next_chunk[c] = next_chunk_i == ChunkWidth'(c);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_q <= 1'b0;
      step_leaf_q <= 1'b0;
      step_g_q <= 1'b0;
      step_merge_q <= 1'b0;
      step_merge_g_q <= 1'b0;
      step_leaf_index_q <= '0;
      read_stage_q <= '0;
      read_beta_q <= '0;
      read_merge_q <= '0;
      read_second_q <= '0;
      write_first_q <= '0;
      write_second_q <= '0;
      write_merge_q <= '0;
      write_pair_q <= '0;
    end else begin
      step_valid_q <= next_valid_i;
      step_leaf_q <= next_valid_i && next_leaf_i;
      step_g_q <= next_g_i;
      step_merge_q <= next_merge_i;
      step_merge_g_q <= next_merge_g_i;
      step_leaf_index_q <= next_leaf_index_i;
      for (int unsigned s = 1; s < LogNMax; s++) begin
        for (int unsigned c = 0; c < NumChunks; c++) begin
          read_stage_q[s][c] <= !next_root_i && next_src_i[s] && next_chunk[c];
        end
      end
      for (int unsigned s = 1; s <= LogNMax; s++) begin
        for (int unsigned c = 0; c < NumChunks; c++) begin
          read_beta_q[s][c] <= !next_beta_zero_i && next_src_i[s] && next_chunk[c];
        end
      end
      for (int unsigned s = 2; s <= MergeTop + 1; s++) begin
        read_merge_q[s] <= next_merge_i && next_src_i[s];
      end
      for (int unsigned x = 1; x <= MergeTop; x++) begin
        read_second_q[x] <= next_src_i[x+1];
      end
      for (int unsigned x = 1; x < LogNMax; x++) begin
        for (int unsigned c = 0; c < NumChunks; c++) begin
          write_first_q[x][c] <= next_valid_i && next_src_i[x+1] && next_chunk[c] &&
              (!next_merge_i || x > MergeTop);
        end
      end
      for (int unsigned x = 1; x < MergeTop; x++) begin
        write_second_q[x] <= next_valid_i && next_src_i[x+2] && next_merge_i;
      end
      for (int unsigned x = 2; x <= MergeTop; x++) begin
        write_merge_q[x] <= next_valid_i && next_src_i[x+1] && next_merge_i;
      end
      for (int unsigned x = MergeTop; x <= LogNMax - 2; x++) begin
        for (int unsigned c = 0; c < NumChunks; c++) begin
          write_pair_q[x][c] <= next_valid_i && next_src_i[x+2] && next_merge_i && next_chunk[c];
        end
      end
    end
  end

  // root operands, read from the attempt's set a cycle ahead since the set is fixed
  llr_t [ NMax-1:0] chan;
  llr_t [NumPe-1:0] root_a_q;
  llr_t [NumPe-1:0] root_b_q;

  assign chan = chan_i[set_i];

  // cleared when the next step reads a stage memory, so no select gates them in the step cycle
  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < NumPe; p++) begin
      llr_t a;
      llr_t b;
      a = '0;
      b = '0;
      for (int unsigned n = LogNMin; n <= LogNMax; n++) begin
        for (int unsigned c = 0; c < (1 << (n - 1)) / NumPe; c++) begin
          a |= {LlrWidth{next_root_i && log_n_onehot_i[n] && next_chunk[c]}} & chan[chan_index(
              element_index(p, c, 1<<(n-1)), n
          )];
          b |= {LlrWidth{next_root_i && log_n_onehot_i[n] && next_chunk[c]}} & chan[chan_index(
              (1<<(n-1))+element_index(p, c, 1<<(n-1)), n
          )];
        end
      end
      root_a_q[p] <= a;
      root_b_q[p] <= b;
    end
  end

  // first operation: 64 elements
  llr_t [AlphaEntries-1:0] alpha_q;
  llr_t [NumPe-1:0] first_a;
  llr_t [NumPe-1:0] first_b;
  logic [NumPe-1:0] first_beta;

  always_comb begin
    for (int unsigned p = 0; p < NumPe; p++) begin
      first_a[p] = root_a_q[p];
      first_b[p] = root_b_q[p];
      first_beta[p] = 1'b0;

      for (int unsigned s = 1; s < LogNMax; s++) begin
        if (s > ChunkStage) begin
          for (int unsigned c = 0; c < (1 << (s - 1)) / NumPe; c++) begin
            int unsigned index;
            index = alpha_offset(s) + element_index(p, c, 1 << (s - 1));
            first_a[p] |= {LlrWidth{read_stage_q[s][c]}} & alpha_q[index];
            first_b[p] |= {LlrWidth{read_stage_q[s][c]}} & alpha_q[index+(1<<(s-1))];
          end
        end else if (p < (1 << (s - 1))) begin
          first_a[p] |= {LlrWidth{read_stage_q[s][0]}} & alpha_q[alpha_offset(s)+p];
          first_b[p] |= {LlrWidth{read_stage_q[s][0]}} & alpha_q[alpha_offset(s)+(1<<(s-1))+p];
        end
      end

      for (int unsigned s = 1; s <= LogNMax; s++) begin
        if (s > ChunkStage) begin
          for (int unsigned c = 0; c < (1 << (s - 1)) / NumPe; c++) begin
            first_beta[p] |= read_beta_q[s][c] &&
                beta_i[beta_offset(s)+element_index(p, c, 1<<(s-1))];
          end
        end else if (p < (1 << (s - 1))) begin
          first_beta[p] |= read_beta_q[s][0] && beta_i[beta_offset(s)+p];
        end
      end
    end
  end

  // elements of the first operation
  llr_t [NumPe-1:0] pe_out;

  for (genvar p = 0; p < NumPe; p++) begin : g_pe
    ff_sc_pe u_pe (
        .g_i   (step_g_q),
        .beta_i(first_beta[p]),
        .a_i   (first_a[p]),
        .b_i   (first_b[p]),
        .llr_o (pe_out[p])
    );
  end

  // merged steps read stages 2 to 6 only and get elements of their own, so that the reads of
  // the large stages never sit in front of a second operation
  llr_t [MergeFirst-1:0] merge_a;
  llr_t [MergeFirst-1:0] merge_b;
  llr_t [MergeFirst-1:0] merge_out;

  always_comb begin
    for (int unsigned p = 0; p < MergeFirst; p++) begin
      merge_a[p] = '0;
      merge_b[p] = '0;
      for (int unsigned s = 2; s <= MergeTop + 1; s++) begin
        if (p < (1 << (s - 1))) begin
          merge_a[p] |= {LlrWidth{read_merge_q[s]}} & alpha_q[alpha_offset(s)+p];
          merge_b[p] |= {LlrWidth{read_merge_q[s]}} & alpha_q[alpha_offset(s)+(1<<(s-1))+p];
        end
      end
    end
  end

  for (genvar p = 0; p < MergeFirst; p++) begin : g_merge_pe
    ff_sc_pe u_pe (
        .g_i   (step_g_q),
        .beta_i(first_beta[p]),
        .a_i   (merge_a[p]),
        .b_i   (merge_b[p]),
        .llr_o (merge_out[p])
    );
  end

  // second operation of a merged step, on 16 elements
  llr_t [MergeWidth-1:0] second_b;
  llr_t [MergeWidth-1:0] second_out;

  always_comb begin
    for (int unsigned i = 0; i < MergeWidth; i++) begin
      second_b[i] = '0;
      for (int unsigned x = 1; x <= MergeTop; x++) begin
        if (i < (1 << (x - 1))) begin
          second_b[i] |= {LlrWidth{read_second_q[x]}} & merge_out[i+(1<<(x-1))];
        end
      end
    end
  end

  for (genvar i = 0; i < MergeWidth; i++) begin : g_second_pe
    ff_sc_pe u_pe (
        .g_i   (step_merge_g_q),
        .beta_i(1'b0),
        .a_i   (merge_out[i]),
        .b_i   (second_b[i]),
        .llr_o (second_out[i])
    );
  end

  // second operation of a pair out of stages 7 to 9, on the main elements' outputs
  llr_t [PairWidth-1:0] pair_out;

  for (genvar q = 0; q < PairWidth; q++) begin : g_pair_pe
    ff_sc_pe u_pe (
        .g_i   (step_merge_g_q),
        .beta_i(1'b0),
        .a_i   (pe_out[q]),
        .b_i   (pe_out[q+PairWidth]),
        .llr_o (pair_out[q])
    );
  end

  // stage memory writes
  always_ff @(posedge clk_i) begin
    for (int unsigned x = 1; x < LogNMax; x++) begin
      if (x > ChunkStage) begin
        for (int unsigned c = 0; c < (1 << x) / NumPe; c++) begin
          if (write_first_q[x][c]) begin
            for (int unsigned p = 0; p < NumPe; p++) begin
              alpha_q[alpha_offset(x)+element_index(p, c, 1<<x)] <= pe_out[p];
            end
          end
        end
      end else if (write_first_q[x][0]) begin
        for (int unsigned p = 0; p < (1 << x); p++) begin
          alpha_q[alpha_offset(x)+p] <= pe_out[p];
        end
      end
    end
    for (int unsigned x = 2; x <= MergeTop; x++) begin
      if (write_merge_q[x]) begin
        for (int unsigned i = 0; i < (1 << x); i++) begin
          alpha_q[alpha_offset(x)+i] <= merge_out[i];
        end
      end
    end
    for (int unsigned x = 1; x < MergeTop; x++) begin
      if (write_second_q[x]) begin
        for (int unsigned i = 0; i < (1 << x); i++) begin
          alpha_q[alpha_offset(x)+i] <= second_out[i];
        end
      end
    end
    for (int unsigned x = MergeTop; x <= LogNMax - 2; x++) begin
      for (int unsigned c = 0; c < (1 << x) / PairWidth; c++) begin
        if (write_pair_q[x][c]) begin
          for (int unsigned q = 0; q < PairWidth; q++) begin
            alpha_q[alpha_offset(x)+c*PairWidth+q] <= pair_out[q];
          end
        end
      end
    end
  end

  // leaf
  assign leaf_valid_o = step_leaf_q;
  assign leaf_index_o = step_leaf_index_q;
  assign leaf_llr_o   = step_merge_q ? second_out[0] : pe_out[0];

`ifndef SYNTHESIS
  a_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_valid_i |-> $onehot(next_src_i));
  a_length_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_valid_i && next_root_i |-> $onehot(
      log_n_onehot_i
  ));
  a_merge_above_leaf :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      next_valid_i && next_merge_i |-> !next_src_i[1]);
  a_leaf_llr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      leaf_valid_o |-> leaf_llr_o != llr_t'(8'h80));
  a_pair_leaf :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_leaf_q && step_merge_q |-> read_second_q[1]);
  a_leaf_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_leaf_q |-> step_valid_q);
`endif

endmodule
