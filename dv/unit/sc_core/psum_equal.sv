module psum_equal
  import ff_pkg::*;
(
    input logic                                     clk_i,
    input logic                                     start_i,
    input logic                                     decide_i,
    input logic [BitIdxWidth-1:0]                   index_i,
    input logic                                     hard_i,
    input logic                                     frozen_i,
    input logic                                     flip_en_i,
    input logic [BitIdxWidth-1:0]                   flip_index_i,
    input logic                                     leaf_valid_i,
    input logic [BitIdxWidth-1:0]                   leaf_index_i,
    input logic                                     select_i,
    input logic [   NumSlots-1:0][SlotIdxWidth-1:0] slot_parent_i,
    input logic [   NumSlots-1:0]                   slot_bit_i
);

  logic reset_q = 1'b1;
  logic trigger;
  logic gold_first;
  logic gate_first;
  logic [BitIdxWidth-1:0] gold_last;
  logic [BitIdxWidth-1:0] gate_last;

  // design and mutant, joined by the mutant proof, with every input free after reset
  miter u_miter (
      .in_clk_i           (clk_i),
      .in_rst_ni          (!reset_q),
      .in_start_i         (start_i),
      .in_decide_i        (decide_i),
      .in_index_i         (index_i),
      .in_hard_i          (hard_i),
      .in_frozen_i        (frozen_i),
      .in_flip_en_i       (flip_en_i),
      .in_flip_index_i    (flip_index_i),
      .in_leaf_valid_i    (leaf_valid_i),
      .in_leaf_index_i    (leaf_index_i),
      .in_select_i        (select_i),
      .in_slot_parent_i   (slot_parent_i),
      .in_slot_bit_i      (slot_bit_i),
      .trigger            (trigger),
      .\gold.first_q      (gold_first),
      .\gate.first_q      (gate_first),
      .\gold.last_index_q (gold_last),
      .\gate.last_index_q (gate_last)
  );

  always_ff @(posedge clk_i) begin
    reset_q <= 1'b0;
  end

  // m049 leaves last_index_q wrong only from a start to the next leaf, while first_q is high and
  // masks it. Asserting that makes the proof inductive.
  always_comb begin
    if (!reset_q) begin
      assert (!trigger);
      assert (gate_first == gold_first);
      assert (gate_last == gold_last || gold_first);
    end
  end

endmodule
