module list_sums_equal
  import ff_pkg::*;
(
    input logic                                     clk_i,
    input logic                                     start_i,
    input logic                                     leaf_valid_i,
    input logic [BitIdxWidth-1:0]                   leaf_index_i,
    input logic                                     select_i,
    input logic [   NumSlots-1:0][SlotIdxWidth-1:0] slot_parent_i,
    input logic [   NumSlots-1:0]                   slot_bit_i
);

  logic first_q = 1'b1;
  logic trigger;

  // design and mutant, joined by the mutant proof, with every input free after reset
  miter u_miter (
      .in_clk_i        (clk_i),
      .in_rst_ni       (!first_q),
      .in_start_i      (start_i),
      .in_leaf_valid_i (leaf_valid_i),
      .in_leaf_index_i (leaf_index_i),
      .in_select_i     (select_i),
      .in_slot_parent_i(slot_parent_i),
      .in_slot_bit_i   (slot_bit_i),
      .trigger         (trigger)
  );

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (!first_q) assert (!trigger);
  end

endmodule
