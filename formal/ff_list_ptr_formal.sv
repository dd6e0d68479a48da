module ff_list_ptr_formal
  import ff_pkg::*;
#(
    localparam int unsigned StoredStages = LogNMax - 1,
    localparam int unsigned NarrowChunkWidth = $clog2(NMax / 2 / SlotPe),
    localparam int unsigned EntryWidth = $clog2(NMax - 2)
) (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic                                          start_i,
    input logic                                          next_valid_i,
    input logic                                          next_first_i,
    input logic                                          next_set_i,
    input logic                                          next_wide_i,
    input logic                                          next_root_i,
    input logic [           LogNMax:1]                   next_src_i,
    input logic [           LogNMax:1]                   next_read_src_i,
    input logic [NarrowChunkWidth-1:0]                   next_chunk_i,
    input logic                                          next_g_i,
    input logic                                          next_beta_zero_i,
    input logic                                          next_rate0_i,
    input logic                                          next_leaf_i,
    input logic [     BitIdxWidth-1:0]                   next_leaf_index_i,
    input llr_t [         NumSets-1:0][        NMax-1:0] chan_i,
    input logic                                          set_i,
    input logic [     LogNMax:LogNMin]                   log_n_onehot_i,
    input logic [         NumSets-1:0][ LogNMax:LogNMin] set_log_n_onehot_i,
    input logic [        NumSlots-1:0][        NMax-2:0] beta_i,
    input logic                                          select_i,
    input logic [        NumSlots-1:0][SlotIdxWidth-1:0] slot_parent_i,
    input logic [      EntryWidth-1:0]                   watch_i
);

  // the elements are cut, so every llr they produce is free, and the datapath outputs stay open,
  // so synthesis keeps the step decode, the pointer table and bit 0 of every slice entry; the
  // datapath runs list attempts only, which take no pairs
  ff_sc_dp u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (start_i),
      .list_i            (1'b1),
      .next_valid_i      (next_valid_i),
      .next_first_i      (next_first_i),
      .next_set_i        (next_set_i),
      .next_wide_i       (next_wide_i),
      .next_root_i       (next_root_i),
      .next_src_i        (next_src_i),
      .next_read_src_i   (next_read_src_i),
      .next_chunk_i      (next_chunk_i),
      .next_g_i          (next_g_i),
      .next_beta_zero_i  (next_beta_zero_i),
      .next_merge_i      (1'b0),
      .next_merge_g_i    (1'b0),
      .next_rate0_i      (next_rate0_i),
      .next_leaf_i       (next_leaf_i),
      .next_leaf_index_i (next_leaf_index_i),
      .chan_i            (chan_i),
      .set_i             (set_i),
      .log_n_onehot_i    (log_n_onehot_i),
      .set_log_n_onehot_i(set_log_n_onehot_i),
      .beta_i            (beta_i),
      .select_i          (select_i),
      .slot_parent_i     (slot_parent_i),
      .flip_leaf_o       (),
      .list_leaf_o       (),
      .leaf_index_o      (),
      .leaf_llr_o        (),
      .penalty_valid_o   (),
      .penalty_o         ()
  );

  // one stage memory entry of every slice, chosen freely in the first cycle
  logic [EntryWidth-1:0] watch;
  logic [NumSlots-1:0] stored;
  logic [NumPe-1:0] produced;

  always_comb begin
    for (int unsigned k = 0; k < NumSlots; k++) begin
      stored[k] = u_dut.slice_q[k][watch][0];
    end
    for (int unsigned i = 0; i < NumPe; i++) begin
      produced[i] = u_dut.pe_out[i][0];
    end
  end

  ff_list_ptr_props #(
      .Watched  (1),
      .DataWidth(1)
  ) u_props (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .select_i       (select_i),
      .next_valid_i   (next_valid_i),
      .next_wide_i    (next_wide_i),
      .next_root_i    (next_root_i),
      .next_src_i     (next_src_i),
      .next_read_src_i(next_read_src_i),
      .next_chunk_i   (next_chunk_i),
      .slot_parent_i  (slot_parent_i),
      .read_narrow_i  (u_dut.read_narrow),
      .read_wide_i    (u_dut.read_wide),
      .write_narrow_i (u_dut.write_narrow_q),
      .write_wide_i   (u_dut.write_wide_q),
      .pointer_i      (u_dut.pointer_q),
      .watch_i        (watch),
      .stored_i       (stored),
      .pe_i           (produced)
  );

  // start in reset
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_ff @(posedge clk_i) watch <= started_q ? watch : watch_i;
  always_comb if (!started_q) assume (!rst_ni);
  always_comb assume (watch < EntryWidth'(NMax - 2));

endmodule
