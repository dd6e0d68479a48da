module dp_equal
  import ff_pkg::*;
(
    input logic                                               clk_i,
    input logic                                               start_i,
    input logic                                               list_i,
    input logic                                               next_valid_i,
    input logic                                               next_first_i,
    input logic                                               next_set_i,
    input logic                                               next_wide_i,
    input logic                                               next_root_i,
    input logic [                LogNMax:1]                   next_src_i,
    input logic [                LogNMax:1]                   next_read_src_i,
    input logic [$clog2(NMax/2/SlotPe)-1:0]                   next_chunk_i,
    input logic                                               next_g_i,
    input logic                                               next_beta_zero_i,
    input logic                                               next_merge_i,
    input logic                                               next_merge_g_i,
    input logic                                               next_rate0_i,
    input logic                                               next_leaf_i,
    input logic [          BitIdxWidth-1:0]                   next_leaf_index_i,
    input llr_t [              NumSets-1:0][        NMax-1:0] chan_i,
    input logic                                               set_i,
    input logic [          LogNMax:LogNMin]                   log_n_onehot_i,
    input logic [              NumSets-1:0][ LogNMax:LogNMin] set_log_n_onehot_i,
    input logic [             NumSlots-1:0][        NMax-2:0] beta_i,
    input logic                                               select_i,
    input logic [             NumSlots-1:0][SlotIdxWidth-1:0] slot_parent_i
);

  logic reset_q = 1'b1;
  logic trigger;

  // design and mutant, joined by the mutant proof, with every input free after reset
  miter u_miter (
      .in_clk_i(clk_i),
      .in_rst_ni(!reset_q),
      .in_start_i(start_i),
      .in_list_i(list_i),
      .in_next_valid_i(next_valid_i),
      .in_next_first_i(next_first_i),
      .in_next_set_i(next_set_i),
      .in_next_wide_i(next_wide_i),
      .in_next_root_i(next_root_i),
      .in_next_src_i(next_src_i),
      .in_next_read_src_i(next_read_src_i),
      .in_next_chunk_i(next_chunk_i),
      .in_next_g_i(next_g_i),
      .in_next_beta_zero_i(next_beta_zero_i),
      .in_next_merge_i(next_merge_i),
      .in_next_merge_g_i(next_merge_g_i),
      .in_next_rate0_i(next_rate0_i),
      .in_next_leaf_i(next_leaf_i),
      .in_next_leaf_index_i(next_leaf_index_i),
      .in_chan_i(chan_i),
      .in_set_i(set_i),
      .in_log_n_onehot_i(log_n_onehot_i),
      .in_set_log_n_onehot_i(set_log_n_onehot_i),
      .in_beta_i(beta_i),
      .in_select_i(select_i),
      .in_slot_parent_i(slot_parent_i),
      .trigger(trigger)
  );

  always_ff @(posedge clk_i) begin
    reset_q <= 1'b0;
  end

  always_comb begin
    if (!reset_q) assert (!trigger);
  end

endmodule
