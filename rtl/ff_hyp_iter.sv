module ff_hyp_iter
  import ff_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        seek_i,
    input  logic                        advance_i,
    input  ff_cand_t [     NumCand-1:0] cand_i,
    input  ff_size_t [    NumSizes-1:0] size_i,
    input  logic     [    CceWidth-1:0] num_cce_i,
    output logic                        have_o,
    output logic                        last_o,
    output logic     [SizeIdxWidth-1:0] size_idx_o,
    output ff_cand_t                    cand_o,
    output ff_size_t                    size_o,
    output logic                        invalid_o,
    output logic                        any_valid_o
);

  localparam int unsigned GroupBits = 8;
  localparam int unsigned NumGroups = NumCand / GroupBits;
  localparam int unsigned GroupIdxWidth = $clog2(GroupBits);

  function automatic logic [GroupIdxWidth-1:0] lowest_in_group(logic [GroupBits-1:0] bits);
    logic [GroupIdxWidth-1:0] index;
    index = '0;
    for (int i = GroupBits - 1; i >= 0; i--) begin
      if (bits[i]) index = GroupIdxWidth'(i);
    end
    return index;
  endfunction

  // two-level search: the lowest non-empty group of eight, then the lowest bit in it
  function automatic logic [CandIdxWidth-1:0] lowest_cand(logic [NumCand-1:0] bits);
    logic [NumGroups-1:0] group_any;
    logic [GroupIdxWidth-1:0] group;
    for (int g = 0; g < NumGroups; g++) begin
      group_any[g] = |bits[g*GroupBits+:GroupBits];
    end
    group = lowest_in_group(group_any);
    return {group, lowest_in_group(bits[group*GroupBits+:GroupBits])};
  endfunction

  // second set bit: inside the first non-empty group when it holds two, else the lowest of the next
  function automatic logic [CandIdxWidth-1:0] second_cand_of(logic [NumCand-1:0] bits);
    logic [NumGroups-1:0] group_any;
    logic [NumGroups-1:0] group_multi;
    logic [GroupIdxWidth-1:0] first_group;
    logic [GroupIdxWidth-1:0] next_group;
    logic [GroupBits-1:0] first_bits;
    for (int g = 0; g < NumGroups; g++) begin
      group_any[g]   = |bits[g*GroupBits+:GroupBits];
      group_multi[g] = |(bits[g*GroupBits+:GroupBits] & (bits[g*GroupBits+:GroupBits] - 1'b1));
    end
    first_group = lowest_in_group(group_any);
    next_group  = lowest_in_group(group_any & (group_any - 1'b1));
    first_bits  = bits[first_group*GroupBits+:GroupBits];
    if (group_multi[first_group]) begin
      return {first_group, lowest_in_group(first_bits & (first_bits - 1'b1))};
    end
    return {next_group, lowest_in_group(bits[next_group*GroupBits+:GroupBits])};
  endfunction

  function automatic logic more_than_one(logic [NumCand-1:0] bits);
    logic [NumGroups-1:0] group_any;
    logic [NumGroups-1:0] group_multi;
    for (int g = 0; g < NumGroups; g++) begin
      group_any[g]   = |bits[g*GroupBits+:GroupBits];
      group_multi[g] = |(bits[g*GroupBits+:GroupBits] & (bits[g*GroupBits+:GroupBits] - 1'b1));
    end
    return (|group_multi) || (|(group_any & (group_any - 1'b1)));
  endfunction

  function automatic logic [SizeIdxWidth-1:0] lowest_size(logic [NumSizes-1:0] bits);
    logic [SizeIdxWidth-1:0] index;
    index = '0;
    for (int i = NumSizes - 1; i >= 0; i--) begin
      if (bits[i]) index = SizeIdxWidth'(i);
    end
    return index;
  endfunction

  function automatic logic [SizeIdxWidth-1:0] second_size(logic [NumSizes-1:0] bits);
    return lowest_size(bits & (bits - 1'b1));
  endfunction

  // validity per candidate and per size, so that the current hypothesis only selects flags
  logic [NumCand-1:0] cand_any;
  logic [NumCand-1:0] cand_ok;
  logic [NumCand-1:0] cand_single;
  logic [NumCand-1:0] cand_multi;
  logic [NumCand-1:0][SizeIdxWidth-1:0] cand_low;
  logic [NumCand-1:0][SizeIdxWidth-1:0] cand_second;
  logic [NumSizes-1:0] size_ok;
  logic [NumSizes-1:0] size_long;

  always_comb begin
    for (int c = 0; c < NumCand; c++) begin
      logic [CceWidth:0] cce_end;
      cce_end = (CceWidth + 1)'(cand_i[c].start_cce) + (CceWidth + 1)'(cand_i[c].level);
      cand_any[c] = |cand_i[c].size_mask;
      cand_ok[c] = level_ok(cand_i[c].level) && (cce_end <= (CceWidth + 1)'(num_cce_i));
      cand_single[c] = cand_i[c].level == LevelWidth'(1);
      cand_multi[c] = |(cand_i[c].size_mask & (cand_i[c].size_mask - 1'b1));
      cand_low[c] = lowest_size(cand_i[c].size_mask);
      cand_second[c] = second_size(cand_i[c].size_mask);
    end

    // fewer than K positions outside the pre-frozen set only at L = 1 with K > 108
    for (int z = 0; z < NumSizes; z++) begin
      size_ok[z]   = size_i[z].valid;
      size_long[z] = (KWidth + 1)'(size_i[z].a) + (KWidth + 1)'(CrcLen) > (KWidth + 1)'(CceLlrs);
    end
  end

  // first and second set bits of the shadow set, searched side by side
  logic [CandIdxWidth-1:0] first_cand;
  logic [CandIdxWidth-1:0] second_cand;
  logic                    first_multi;

  assign first_cand  = lowest_cand(cand_any);
  assign second_cand = second_cand_of(cand_any);
  assign first_multi = cand_multi[first_cand];

  // position of the current hypothesis
  logic                        seek_q;
  logic                        have_q;
  logic     [CandIdxWidth-1:0] cand_idx_q;
  logic     [SizeIdxWidth-1:0] size_idx_q;

  // the second position and whether the first one finished in the occasion's first cycle
  logic                        skip_q;
  logic                        second_have_q;
  logic     [CandIdxWidth-1:0] second_cand_q;
  logic     [SizeIdxWidth-1:0] second_size_q;

  logic                        cur_have;
  logic     [CandIdxWidth-1:0] cur_cand_idx;
  logic     [SizeIdxWidth-1:0] cur_size_idx;
  ff_cand_t                    cur_cand;

  logic                        first_next_have;
  logic     [SizeIdxWidth-1:0] first_next_size;
  logic                        next_have;
  logic     [CandIdxWidth-1:0] next_cand_idx;
  logic     [SizeIdxWidth-1:0] next_size_idx;

  // position held in registers, which alone feeds the search for the next one
  logic                        held_have;
  logic     [CandIdxWidth-1:0] held_cand_idx;
  logic     [SizeIdxWidth-1:0] held_size_idx;

  assign held_have = skip_q ? second_have_q : have_q;
  assign held_cand_idx = skip_q ? second_cand_q : cand_idx_q;
  assign held_size_idx = skip_q ? second_size_q : size_idx_q;

  assign cur_have = seek_q ? |cand_any : held_have;
  assign cur_cand_idx = seek_q ? first_cand : held_cand_idx;
  assign cur_size_idx = seek_q ? cand_low[first_cand] : held_size_idx;

  assign cur_cand = cand_i[cur_cand_idx];

  // second set bit of the whole set, for the first cycle
  assign first_next_have = first_multi || more_than_one(cand_any);
  assign first_next_size = first_multi ? cand_second[first_cand] : cand_low[second_cand];

  // next set bit after the current position, from the second cycle on
  logic [    NumSizes-1:0] same_rest;
  logic [     NumCand-1:0] later_cands;
  logic [CandIdxWidth-1:0] later_cand;

  always_comb begin
    for (int z = 0; z < NumSizes; z++) begin
      same_rest[z] = cand_i[held_cand_idx].size_mask[z] && (SizeIdxWidth'(z) > held_size_idx);
    end
    for (int c = 0; c < NumCand; c++) begin
      later_cands[c] = cand_any[c] && (CandIdxWidth'(c) > held_cand_idx);
    end
  end

  assign later_cand = lowest_cand(later_cands);

  always_comb begin
    if (seek_q) begin
      next_have     = first_next_have;
      next_cand_idx = first_multi ? first_cand : second_cand;
      next_size_idx = first_next_size;
    end else if (|same_rest) begin
      next_have     = held_have;
      next_cand_idx = held_cand_idx;
      next_size_idx = lowest_size(same_rest);
    end else begin
      next_have     = held_have && (|later_cands);
      next_cand_idx = later_cand;
      next_size_idx = cand_low[later_cand];
    end
  end

  // an advance in the first cycle takes effect through skip_q, off the search path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seek_q        <= 1'b0;
      skip_q        <= 1'b0;
      have_q        <= 1'b0;
      cand_idx_q    <= '0;
      size_idx_q    <= '0;
      second_have_q <= 1'b0;
      second_cand_q <= '0;
      second_size_q <= '0;
    end else if (seek_i) begin
      seek_q <= 1'b1;
      skip_q <= 1'b0;
      have_q <= 1'b0;
    end else if (seek_q) begin
      seek_q        <= 1'b0;
      skip_q        <= advance_i;
      have_q        <= cur_have;
      cand_idx_q    <= cur_cand_idx;
      size_idx_q    <= cur_size_idx;
      second_have_q <= next_have;
      second_cand_q <= next_cand_idx;
      second_size_q <= next_size_idx;
    end else begin
      skip_q     <= 1'b0;
      have_q     <= advance_i ? next_have : held_have;
      cand_idx_q <= advance_i ? next_cand_idx : held_cand_idx;
      size_idx_q <= advance_i ? next_size_idx : held_size_idx;
    end
  end

  // any valid hypothesis in the whole set
  logic [NumCand-1:0] cand_valid;
  always_comb begin
    for (int c = 0; c < NumCand; c++) begin
      cand_valid[c] = 1'b0;
      for (int z = 0; z < NumSizes; z++) begin
        cand_valid[c] |= cand_i[c].size_mask[z] && cand_ok[c] && size_ok[z]
            && !(cand_single[c] && size_long[z]);
      end
    end
  end

  assign any_valid_o = |cand_valid;

  assign have_o = cur_have;
  assign last_o = !next_have;
  assign size_idx_o = cur_size_idx;
  assign cand_o = cur_cand;
  assign size_o = size_i[cur_size_idx];
  assign invalid_o   = !cand_ok[cur_cand_idx] || !size_ok[cur_size_idx]
      || (cand_single[cur_cand_idx] && size_long[cur_size_idx]);

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) advance_i |-> cur_have)
  else $error("advance without a hypothesis");

  assert property (@(posedge clk_i) disable iff (!rst_ni) cur_have |-> cur_cand.size_mask[cur_size_idx])
  else $error("current position is not a set mask bit");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cur_have && next_have |-> {next_cand_idx, next_size_idx} > {cur_cand_idx, cur_size_idx})
  else $error("iteration went backwards");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(seek_i && advance_i))
  else $error("seek and advance together");

  assert property (@(posedge clk_i) disable iff (!rst_ni) skip_q |-> $past(seek_q))
  else $error("first-cycle advance outside the second cycle");
`endif

endmodule
