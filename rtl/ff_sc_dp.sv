module ff_sc_dp
  import ff_pkg::*;
  import ff_tables_pkg::*;
  import ff_core_pkg::*;
(
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             next_valid_i,
    input  logic                                             next_first_i,
    input  logic                                             next_set_i,
    input  logic                                             next_root_i,
    input  logic [               LogNMax:1]                  next_src_i,
    input  logic [$clog2(NMax/2/NumPe)-1:0]                  next_chunk_i,
    input  logic                                             next_g_i,
    input  logic                                             next_beta_zero_i,
    input  logic                                             next_merge_i,
    input  logic                                             next_merge_g_i,
    input  logic                                             next_leaf_i,
    input  logic [         BitIdxWidth-1:0]                  next_leaf_index_i,
    input  llr_t [             NumSets-1:0][       NMax-1:0] chan_i,
    input  logic                                             set_i,
    input  logic [         LogNMax:LogNMin]                  log_n_onehot_i,
    input  logic [             NumSets-1:0][LogNMax:LogNMin] set_log_n_onehot_i,
    input  logic [                NMax-2:0]                  beta_i,
    output logic                                             leaf_valid_o,
    output logic [         BitIdxWidth-1:0]                  leaf_index_o,
    output llr_t                                             leaf_llr_o
);

  localparam int unsigned NumChunks = NMax / 2 / NumPe;
  localparam int unsigned ChunkWidth = $clog2(NumChunks);
  localparam int unsigned ChunkStage = $clog2(NumPe);
  localparam int unsigned MergeTop = 5;
  localparam int unsigned MergeWidth = 1 << (MergeTop - 1);
  localparam int unsigned MergeFirst = 1 << MergeTop;
  localparam int unsigned AlphaEntries = NMax - 2;

  // step controls, decoded a cycle ahead
  logic step_valid_q;
  logic step_g_q;
  logic step_merge_q;
  logic step_merge_g_q;
  logic step_leaf_q;
  logic [BitIdxWidth-1:0] step_leaf_index_q;
  logic [LogNMax-1:1][NumChunks-1:0] read_stage_q;
  logic [LogNMax:1][NumChunks-1:0] read_beta_q;
  logic [MergeTop:1] read_second_q;
  logic [LogNMax-1:1][NumChunks-1:0] write_first_q;
  logic [MergeTop-1:1] write_second_q;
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
      read_second_q <= '0;
      write_first_q <= '0;
      write_second_q <= '0;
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
      for (int unsigned x = 1; x <= MergeTop; x++) begin
        read_second_q[x] <= next_src_i[x+1];
      end
      for (int unsigned x = 1; x < LogNMax; x++) begin
        for (int unsigned c = 0; c < NumChunks; c++) begin
          write_first_q[x][c] <= next_valid_i && next_src_i[x+1] && next_chunk[c];
        end
      end
      for (int unsigned x = 1; x < MergeTop; x++) begin
        write_second_q[x] <= next_valid_i && next_src_i[x+2] && next_merge_i;
      end
    end
  end

  // root operands of the first step, chunk 0 of both sets, so the set chosen late in the start
  // cycle only drives the select at the registers
  llr_t [NumSets-1:0][NumPe-1:0] first_a;
  llr_t [NumSets-1:0][NumPe-1:0] first_b;

  always_comb begin
    for (int unsigned k = 0; k < NumSets; k++) begin
      for (int unsigned p = 0; p < NumPe; p++) begin
        first_a[k][p] = '0;
        first_b[k][p] = '0;
        for (int unsigned n = LogNMin; n <= LogNMax; n++) begin
          first_a[k][p] |= {LlrWidth{set_log_n_onehot_i[k][n]}} & chan_i[k][chan_index(p, n)];
          first_b[k][p] |= {LlrWidth{set_log_n_onehot_i[k][n]}} & chan_i[k][chan_index(
              (1<<(n-1))+p, n
          )];
        end
      end
    end
  end

  // later root operands, read from the attempt's set a cycle ahead since the set is fixed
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
              c*NumPe+p, n
          )];
          b |= {LlrWidth{next_root_i && log_n_onehot_i[n] && next_chunk[c]}} & chan[chan_index(
              (1<<(n-1))+c*NumPe+p, n
          )];
        end
      end
      root_a_q[p] <= next_first_i ? first_a[next_set_i][p] : a;
      root_b_q[p] <= next_first_i ? first_b[next_set_i][p] : b;
    end
  end

  // first operation: 64 elements
  llr_t [AlphaEntries-1:0] alpha_q;
  llr_t [NumPe-1:0] op_a;
  llr_t [NumPe-1:0] op_b;
  logic [NumPe-1:0] op_beta;

  always_comb begin
    for (int unsigned p = 0; p < NumPe; p++) begin
      op_a[p] = root_a_q[p];
      op_b[p] = root_b_q[p];
      op_beta[p] = 1'b0;

      for (int unsigned s = 1; s < LogNMax; s++) begin
        if (s > ChunkStage) begin
          for (int unsigned c = 0; c < (1 << (s - 1)) / NumPe; c++) begin
            op_a[p] |= {LlrWidth{read_stage_q[s][c]}} & alpha_q[alpha_offset(s)+c*NumPe+p];
            op_b[p] |= {LlrWidth{read_stage_q[s][c]}} & alpha_q[alpha_offset(
                s
            )+(1<<(s-1))+c*NumPe+p];
          end
        end else if (p < (1 << (s - 1))) begin
          op_a[p] |= {LlrWidth{read_stage_q[s][0]}} & alpha_q[alpha_offset(s)+p];
          op_b[p] |= {LlrWidth{read_stage_q[s][0]}} & alpha_q[alpha_offset(s)+(1<<(s-1))+p];
        end
      end

      for (int unsigned s = 1; s <= LogNMax; s++) begin
        if (s > ChunkStage) begin
          for (int unsigned c = 0; c < (1 << (s - 1)) / NumPe; c++) begin
            op_beta[p] |= read_beta_q[s][c] && beta_i[beta_offset(s)+c*NumPe+p];
          end
        end else if (p < (1 << (s - 1))) begin
          op_beta[p] |= read_beta_q[s][0] && beta_i[beta_offset(s)+p];
        end
      end
    end
  end

  // outputs of elements 0 to 31, which feed the second operation of a pair on elements 32 to 47
  llr_t [MergeFirst-1:0] low_out;
  llr_t [NumPe-1:0] pe_out;
  llr_t [MergeWidth-1:0] second_b;

  always_comb begin
    for (int unsigned i = 0; i < MergeWidth; i++) begin
      second_b[i] = '0;
      for (int unsigned x = 1; x <= MergeTop; x++) begin
        if (i < (1 << (x - 1))) begin
          second_b[i] |= {LlrWidth{read_second_q[x]}} & low_out[i+(1<<(x-1))];
        end
      end
    end
  end

  // elements
  for (genvar p = 0; p < NumPe; p++) begin : g_pe
    if (p >= MergeFirst && p < MergeFirst + MergeWidth) begin : g_second
      logic g;
      logic beta;
      llr_t a;
      llr_t b;

      assign g    = step_merge_q ? step_merge_g_q : step_g_q;
      assign beta = !step_merge_q && op_beta[p];
      assign a    = step_merge_q ? low_out[p-MergeFirst] : op_a[p];
      assign b    = step_merge_q ? second_b[p-MergeFirst] : op_b[p];

      ff_sc_pe u_pe (
          .g_i   (g),
          .beta_i(beta),
          .a_i   (a),
          .b_i   (b),
          .llr_o (pe_out[p])
      );
    end else begin : g_first
      ff_sc_pe u_pe (
          .g_i   (step_g_q),
          .beta_i(op_beta[p]),
          .a_i   (op_a[p]),
          .b_i   (op_b[p]),
          .llr_o (pe_out[p])
      );
    end
  end

  assign low_out = pe_out[MergeFirst-1:0];

  // stage memory writes
  always_ff @(posedge clk_i) begin
    for (int unsigned x = 1; x < LogNMax; x++) begin
      if (x > ChunkStage) begin
        for (int unsigned c = 0; c < (1 << x) / NumPe; c++) begin
          if (write_first_q[x][c]) begin
            for (int unsigned p = 0; p < NumPe; p++) begin
              alpha_q[alpha_offset(x)+c*NumPe+p] <= pe_out[p];
            end
          end
        end
      end else if (write_first_q[x][0]) begin
        for (int unsigned p = 0; p < (1 << x); p++) begin
          alpha_q[alpha_offset(x)+p] <= pe_out[p];
        end
      end
    end
    for (int unsigned x = 1; x < MergeTop; x++) begin
      if (write_second_q[x]) begin
        for (int unsigned i = 0; i < (1 << x); i++) begin
          alpha_q[alpha_offset(x)+i] <= pe_out[MergeFirst+i];
        end
      end
    end
  end

  // leaf
  assign leaf_valid_o = step_leaf_q;
  assign leaf_index_o = step_leaf_index_q;
  assign leaf_llr_o   = step_merge_q ? pe_out[MergeFirst] : pe_out[0];

`ifndef SYNTHESIS
  a_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_valid_i |-> $onehot(next_src_i));
  a_length_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_valid_i && next_root_i |-> $onehot(
      log_n_onehot_i
  ));
  a_merge_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      next_valid_i && next_merge_i |-> !next_src_i[1] && next_src_i[LogNMax:MergeTop+2] == '0);
  a_leaf_llr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      leaf_valid_o |-> leaf_llr_o != llr_t'(8'h80));
  a_merge_not_root :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_valid_i && next_merge_i |-> !next_root_i);
  a_leaf_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_leaf_q |-> step_valid_q);
`endif

endmodule
