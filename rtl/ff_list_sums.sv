module ff_list_sums
  import ff_pkg::*;
  import ff_core_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     start_i,
    input  logic                                     leaf_valid_i,
    input  logic [BitIdxWidth-1:0]                   leaf_index_i,
    input  logic                                     select_i,
    input  logic [   NumSlots-1:0][SlotIdxWidth-1:0] slot_parent_i,
    input  logic [   NumSlots-1:0]                   slot_bit_i,
    output logic [   NumSlots-1:0][        NMax-2:0] beta_o
);

  localparam int unsigned HalfMax = NMax / 2;
  localparam int unsigned RowWidth = LogNMax - 1;

  // stages opened by the leaf, known from its index in c
  logic first_q;
  logic [BitIdxWidth-1:0] last_index_q;
  logic [LogNMax:1] open;
  logic [LogNMax:1] open_q;
  logic [RowWidth-1:0] index_q;

  always_comb begin
    for (int unsigned s = 1; s <= LogNMax; s++) begin
      open[s] = first_q || ((leaf_index_i >> s) != (last_index_q >> s));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
      last_index_q <= '0;
      open_q <= '0;
      index_q <= '0;
    end else if (start_i) begin
      first_q <= 1'b1;
      last_index_q <= '0;
    end else if (leaf_valid_i) begin
      first_q <= 1'b0;
      last_index_q <= leaf_index_i;
      open_q <= open;
      index_q <= leaf_index_i[RowWidth-1:0];
    end
  end

  // generator rows of the leaf
  // a bit in the right half of a node also lands in the node's left sums, which are not read
  // again before the traversal leaves the node
  logic [HalfMax-1:0] row;

  always_comb begin
    for (int unsigned k = 0; k < HalfMax; k++) begin
      row[k] = (RowWidth'(k) & ~index_q) == '0;
    end
  end

  // fold: parent's sums, opened stages cleared, then the slot's own bit added
  logic [NumSlots-1:0][NMax-2:0] beta_q;
  logic [NumSlots-1:0][NMax-2:0] beta_d;

  always_comb begin
    for (int r = 0; r < NumSlots; r++) begin
      logic [NMax-2:0] inherited;
      inherited = beta_q[slot_parent_i[r]];
      for (int unsigned s = 1; s <= LogNMax; s++) begin
        for (int unsigned k = 0; k < (1 << (s - 1)); k++) begin
          beta_d[r][beta_offset(s)+k] = (inherited[beta_offset(s)+k] && !open_q[s]) ^
              (slot_bit_i[r] && row[k]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (select_i) beta_q <= beta_d;
  end

  assign beta_o = beta_q;

`ifndef SYNTHESIS
  a_no_leaf_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !leaf_valid_i);
  a_leaves_ascend :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      leaf_valid_i && !first_q |-> leaf_index_i > last_index_q);
  a_select_two_after_leaf :
  assert property (@(posedge clk_i) disable iff (!rst_ni) select_i |-> $past(leaf_valid_i, 2));
`endif

endmodule
