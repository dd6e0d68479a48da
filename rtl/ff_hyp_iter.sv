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

  // lowest set bit as a one-hot, by prefixes inside and across the groups of eight
  function automatic logic [NumCand-1:0] lowest_hot(logic [NumCand-1:0] bits);
    logic [NumGroups-1:0] group_any;
    logic [  NumCand-1:0] hot;
    for (int g = 0; g < NumGroups; g++) begin
      group_any[g] = |bits[g*GroupBits+:GroupBits];
    end
    for (int g = 0; g < NumGroups; g++) begin
      logic lower_group;
      lower_group = 1'b0;
      for (int h = 0; h < g; h++) begin
        lower_group |= group_any[h];
      end
      for (int i = 0; i < GroupBits; i++) begin
        logic lower_bit;
        lower_bit = 1'b0;
        for (int j = 0; j < i; j++) begin
          lower_bit |= bits[g*GroupBits+j];
        end
        hot[g*GroupBits+i] = bits[g*GroupBits+i] && !lower_bit && !lower_group;
      end
    end
    return hot;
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

  // the first hypothesis selected one-hot beside the index search, since its candidate, size
  // and validity feed the decision in the occasion's first cycle
  logic [NumCand-1:0] first_hot;
  logic [NumCand-1:0] cand_low_invalid;
  ff_cand_t first_cand_value;
  logic [SizeIdxWidth-1:0] first_size_idx;
  logic first_invalid;

  always_comb begin
    first_hot = '0;
    first_hot[0] = 1'b1;
    if (|cand_any) begin
      first_hot = lowest_hot(cand_any);
    end
    first_cand_value = '0;
    first_size_idx = '0;
    first_invalid = 1'b0;
    for (int c = 0; c < NumCand; c++) begin
      cand_low_invalid[c] = !cand_ok[c] || !size_ok[cand_low[c]]
          || (cand_single[c] && size_long[cand_low[c]]);
      first_cand_value |= {$bits(ff_cand_t) {first_hot[c]}} & cand_i[c];
      first_size_idx |= {SizeIdxWidth{first_hot[c]}} & cand_low[c];
      first_invalid |= first_hot[c] && cand_low_invalid[c];
    end
  end

  assign first_multi = |(first_hot & cand_multi);

  // the second set bit one-hot as well; with fewer than two bits it lands where the index
  // search does, on the only bit when that lies in the first group and else on bit 0
  logic [NumCand-1:0] first_rest;
  logic [NumCand-1:0] second_hot;
  logic [SizeIdxWidth-1:0] first_second_size;
  logic [SizeIdxWidth-1:0] second_low_size;

  always_comb begin
    first_rest = cand_any & ~first_hot;
    second_hot = '0;
    second_hot[0] = 1'b1;
    if (|first_rest) begin
      second_hot = lowest_hot(first_rest);
    end else if (|cand_any[GroupBits-1:0]) begin
      second_hot = first_hot;
    end
    first_second_size = '0;
    second_low_size   = '0;
    for (int c = 0; c < NumCand; c++) begin
      first_second_size |= {SizeIdxWidth{first_hot[c]}} & cand_second[c];
      second_low_size |= {SizeIdxWidth{second_hot[c]}} & cand_low[c];
    end
  end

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
  assign cur_size_idx = seek_q ? first_size_idx : held_size_idx;

  assign cur_cand = seek_q ? first_cand_value : cand_i[held_cand_idx];

  // second set bit of the whole set, for the first cycle
  assign first_next_have = first_multi || more_than_one(cand_any);
  assign first_next_size = first_multi ? first_second_size : second_low_size;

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

  // lowest later candidate as a one-hot, whose index and first size are read by OR
  logic [NumCand-1:0] later_hot;
  logic [SizeIdxWidth-1:0] later_size_idx;

  always_comb begin
    later_hot = '0;
    later_hot[0] = 1'b1;
    if (|later_cands) begin
      later_hot = lowest_hot(later_cands);
    end
    later_cand = '0;
    later_size_idx = '0;
    for (int c = 0; c < NumCand; c++) begin
      later_cand |= {CandIdxWidth{later_hot[c]}} & CandIdxWidth'(c);
      later_size_idx |= {SizeIdxWidth{later_hot[c]}} & cand_low[c];
    end
  end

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
      next_size_idx = later_size_idx;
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
  assign invalid_o = seek_q ? first_invalid : (!cand_ok[held_cand_idx] || !size_ok[held_size_idx]
      || (cand_single[held_cand_idx] && size_long[held_size_idx]));

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seek_q |-> cur_size_idx == cand_low[first_cand] && cur_cand == cand_i[first_cand])
  else $error("first hypothesis select disagrees with the index search");

  assert property (@(posedge clk_i) disable iff (!rst_ni) later_cand == lowest_cand(later_cands))
  else $error("later candidate select disagrees with the index search");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      first_multi == cand_multi[first_cand] && second_low_size == cand_low[second_cand])
  else $error("second hypothesis select disagrees with the index search");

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
