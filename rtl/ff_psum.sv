module ff_psum
  import ff_pkg::*;
  import ff_core_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     start_i,
    input  logic                                     decide_i,
    input  logic [BitIdxWidth-1:0]                   index_i,
    input  logic                                     hard_i,
    input  logic                                     frozen_i,
    input  logic                                     flip_en_i,
    input  logic [BitIdxWidth-1:0]                   flip_index_i,
    output logic                                     bit_o,
    input  logic                                     leaf_valid_i,
    input  logic [BitIdxWidth-1:0]                   leaf_index_i,
    input  logic                                     select_i,
    input  logic [   NumSlots-1:0][SlotIdxWidth-1:0] slot_parent_i,
    input  logic [   NumSlots-1:0]                   slot_bit_i,
    output logic [   NumSlots-1:0][        NMax-2:0] beta_o
);

  localparam int unsigned HalfMax = NMax / 2;
  localparam int unsigned RowWidth = LogNMax - 1;

  // decided bit
  logic flip_hit;

  assign flip_hit = flip_en_i && (index_i == flip_index_i);
  assign bit_o = !frozen_i && (hard_i ^ flip_hit);

  // a stage opens a new node on the first leaf inside it, a decision or a list leaf
  logic leaf;
  logic [BitIdxWidth-1:0] leaf_index;
  logic first_q;
  logic [BitIdxWidth-1:0] last_index_q;
  logic [LogNMax:1] open;

  assign leaf = decide_i || leaf_valid_i;
  assign leaf_index = decide_i ? index_i : leaf_index_i;

  always_comb begin
    for (int unsigned s = 1; s <= LogNMax; s++) begin
      open[s] = first_q || ((leaf_index >> s) != (last_index_q >> s));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
      last_index_q <= '0;
    end else if (start_i) begin
      first_q <= 1'b1;
      last_index_q <= '0;
    end else if (leaf) begin
      first_q <= 1'b0;
      last_index_q <= leaf_index;
    end
  end

  // the newest decided bit waits a cycle and is folded into slot 0 on the read side, which keeps
  // the fan-out of the decision off the step that produced it. A list leaf is folded at its
  // selection in c + 2 from the same stage and index registers.
  logic pending_q;
  logic pending_bit_q;
  logic [RowWidth-1:0] index_q;
  logic [LogNMax:1] open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      pending_bit_q <= 1'b0;
      index_q <= '0;
      open_q <= '0;
    end else begin
      pending_q <= decide_i && !start_i;
      if (decide_i) begin
        pending_bit_q <= bit_o;
      end
      if (leaf) begin
        index_q <= leaf_index[RowWidth-1:0];
        open_q  <= open;
      end
    end
  end

  // rows of the generator that the leaf adds to each stage; a bit in the right half of a node also
  // lands in its left sums, which are never read again before the node is left
  logic [HalfMax-1:0] row;

  always_comb begin
    for (int unsigned k = 0; k < HalfMax; k++) begin
      row[k] = (RowWidth'(k) & ~index_q) == '0;
    end
  end

  // one store, slot 0 for SC-flip and all eight slots for the list
  logic [NumSlots-1:0][NMax-2:0] beta_q;
  logic [NumSlots-1:0][NMax-2:0] beta_d;

  // read-side fold of the pending bit
  always_comb begin
    beta_o = beta_q;
    if (pending_q) begin
      for (int unsigned s = 1; s <= LogNMax; s++) begin
        for (int unsigned k = 0; k < (1 << (s - 1)); k++) begin
          beta_o[0][beta_offset(s)+k] = (beta_q[0][beta_offset(s)+k] && !open_q[s]) ^
              (pending_bit_q && row[k]);
        end
      end
    end
  end

  // selection fold: parent's sums, opened stages cleared, then the slot's own bit added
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
    if (select_i) begin
      beta_q <= beta_d;
    end else begin
      beta_q[0] <= beta_o[0];
    end
  end

`ifndef SYNTHESIS
  // fresh_q marks the entries of beta_o that belong to the running attempt: none after a start,
  // then each stage a leaf opens, in slot 0 at a decision and over the parent's at a selection
  logic [NumSlots-1:0][NMax-2:0] fresh_q;
  logic [NumSlots-1:0][NMax-2:0] parent_fresh;
  logic [NMax-2:0] decide_opened;
  logic [NMax-2:0] select_opened;

  function automatic logic [NMax-2:0] stage_mask(input logic [LogNMax:1] stages);
    logic [NMax-2:0] mask;
    for (int unsigned s = 1; s <= LogNMax; s++) begin
      for (int unsigned k = 0; k < (1 << (s - 1)); k++) begin
        mask[beta_offset(s)+k] = stages[s];
      end
    end
    return mask;
  endfunction

  assign decide_opened = stage_mask(open);
  assign select_opened = stage_mask(open_q);

  always_comb begin
    for (int r = 0; r < NumSlots; r++) begin
      parent_fresh[r] = fresh_q[slot_parent_i[r]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
    end else if (start_i) begin
      fresh_q <= '0;
    end else if (select_i) begin
      for (int r = 0; r < NumSlots; r++) begin
        fresh_q[r] <= parent_fresh[r] | select_opened;
      end
    end else if (decide_i) begin
      fresh_q[0] <= fresh_q[0] | decide_opened;
    end
  end

  a_fresh_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |=> fresh_q == '0);
  a_fresh_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !start_i && !decide_i && !select_i |=> $stable(
      fresh_q
  ));
  a_fresh_decide :
  assert property (@(posedge clk_i) disable iff (!rst_ni) decide_i |=> fresh_q[0] == $past(
      fresh_q[0] | decide_opened
  ));
  a_fresh_decide_list :
  assert property (@(posedge clk_i) disable iff (!rst_ni) decide_i |=> $stable(
      fresh_q[NumSlots-1:1]
  ));
  a_fresh_first_decide :
  assert property (@(posedge clk_i) disable iff (!rst_ni) decide_i && first_q |=> &fresh_q[0]);
  a_fresh_first_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni) select_i && open_q[LogNMax] |=> &fresh_q);
  for (genvar r = 0; r < NumSlots; r++) begin : g_fresh
    a_fresh_parent :
    assert property (@(posedge clk_i) disable iff (!rst_ni) select_i |=> fresh_q[r] == $past(
        parent_fresh[r] | select_opened
    ));
  end

  a_no_leaf_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !leaf);
  a_modes_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(decide_i && (leaf_valid_i || select_i)) && !(pending_q && select_i));
  a_leaves_ascend :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      leaf && !first_q |-> leaf_index > last_index_q);
  a_frozen_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) decide_i && frozen_i |-> !bit_o);
  a_select_two_after_leaf :
  assert property (@(posedge clk_i) disable iff (!rst_ni) select_i |-> $past(leaf_valid_i, 2));
`endif

endmodule
