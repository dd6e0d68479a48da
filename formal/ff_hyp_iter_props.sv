module ff_hyp_iter_props
  import ff_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        seek_i,
    input logic                        advance_i,
    input ff_cand_t [     NumCand-1:0] cand_i,
    input ff_size_t [    NumSizes-1:0] size_i,
    input logic     [    CceWidth-1:0] num_cce_i,
    input logic                        have_o,
    input logic                        last_o,
    input logic     [SizeIdxWidth-1:0] size_idx_o,
    input ff_cand_t                    cand_o,
    input ff_size_t                    size_o,
    input logic                        invalid_o,
    input logic                        any_valid_o,

    // position registers, for the inductive proof
    input logic                    seek_q,
    input logic                    have_q,
    input logic [CandIdxWidth-1:0] cand_idx_q,
    input logic [SizeIdxWidth-1:0] size_idx_q,
    input logic                    skip_q,
    input logic                    second_have_q,
    input logic [CandIdxWidth-1:0] second_cand_q,
    input logic [SizeIdxWidth-1:0] second_size_q
);

  // hypothesis positions, candidate-major, and whether the shadow set has each
  localparam int unsigned NumPos = NumCand * NumSizes;
  localparam int unsigned PosWidth = $clog2(NumPos);

  typedef logic [PosWidth-1:0] pos_t;

  logic [  NumPos-1:0] exists;
  logic [  NumPos-1:0] valid;
  logic [ NumCand-1:0] cand_ok;
  logic [NumSizes-1:0] size_ok;
  logic [NumSizes-1:0] size_long;

  // a hypothesis of L = 1 has too few positions outside the pre-frozen set when K > 108
  always_comb begin
    for (int z = 0; z < NumSizes; z++) begin
      size_ok[z]   = size_i[z].valid;
      size_long[z] = size_i[z].a > AWidth'(CceLlrs - CrcLen);
    end
    for (int c = 0; c < NumCand; c++) begin
      cand_ok[c] = cand_i[c].level inside {5'd1, 5'd2, 5'd4, 5'd8, 5'd16} &&
          {1'b0, cand_i[c].start_cce} + (CceWidth + 1)'(cand_i[c].level) <=
          (CceWidth + 1)'(num_cce_i);
      for (int z = 0; z < NumSizes; z++) begin
        exists[c*NumSizes+z] = cand_i[c].size_mask[z];
        valid[c*NumSizes+z] = cand_ok[c] && size_ok[z] &&
            !(cand_i[c].level == 5'd1 && size_long[z]);
      end
    end
  end

  // first position, and the next one after a given position
  logic first_have;
  pos_t first_pos;

  always_comb begin
    first_have = 1'b0;
    first_pos  = '0;
    for (int p = NumPos - 1; p >= 0; p--) begin
      if (exists[p]) begin
        first_have = 1'b1;
        first_pos  = pos_t'(p);
      end
    end
  end

  function automatic logic [PosWidth:0] next_after(pos_t from);
    logic [PosWidth:0] found;
    found = {1'b1, pos_t'(0)};
    for (int p = NumPos - 1; p >= 0; p--) begin
      if (exists[p] && pos_t'(p) > from) found = {1'b0, pos_t'(p)};
    end
    return found;
  endfunction

  // the expected position: the first one in the cycle after a seek, the next one after an advance
  logic seeked_q;
  logic fresh_q;
  logic exp_have_q;
  pos_t exp_pos_q;
  logic cur_have;
  pos_t cur_pos;
  logic [PosWidth:0] after;

  assign cur_have = fresh_q ? first_have : exp_have_q;
  assign cur_pos = fresh_q ? first_pos : exp_pos_q;
  assign after = next_after(cur_pos);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seeked_q <= 1'b0;
      fresh_q <= 1'b0;
      exp_have_q <= 1'b0;
      exp_pos_q <= '0;
    end else begin
      fresh_q <= seek_i;
      if (seek_i) begin
        seeked_q   <= 1'b1;
        exp_have_q <= 1'b0;
      end else if (advance_i) begin
        exp_have_q <= !after[PosWidth];
        exp_pos_q  <= after[PosWidth-1:0];
      end else begin
        exp_have_q <= cur_have;
        exp_pos_q  <= cur_pos;
      end
    end
  end

  // the shadow set and the bank's CCE count hold from the cycle after a seek, within the
  // register rules (A of a valid size from 12 to 140, at most 96 CCEs);
  // a seek comes only past the last position and an advance only at a position
  ff_cand_t [NumCand-1:0] cand_q;
  ff_size_t [NumSizes-1:0] size_q;
  logic [CceWidth-1:0] num_cce_q;

  always_ff @(posedge clk_i) begin
    cand_q <= cand_i;
    size_q <= size_i;
    num_cce_q <= num_cce_i;
  end

  logic inputs_ok;
  logic inputs_held;

  always_comb begin
    inputs_ok = num_cce_i <= CceWidth'(NumCce);
    for (int z = 0; z < NumSizes; z++) begin
      if (size_i[z].valid && (size_i[z].a < AWidth'(AMin) || size_i[z].a > AWidth'(AMax))) begin
        inputs_ok = 1'b0;
      end
    end
    inputs_held = !seeked_q || fresh_q ||
        (cand_i == cand_q && size_i == size_q && num_cce_i == num_cce_q);
  end

  m_inputs :
  assume property (@(posedge clk_i) disable iff (!rst_ni) inputs_ok);
  m_inputs_held :
  assume property (@(posedge clk_i) disable iff (!rst_ni) inputs_held);
  m_seek :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !seek_i || (!cur_have && !fresh_q));
  m_advance :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !advance_i || (cur_have && !seek_i));

  // outputs against the expected position
  a_have :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seek_i || have_o == cur_have);
  a_position :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seek_i || !cur_have || (cand_o == cand_i[cur_pos/NumSizes] &&
      size_idx_o == SizeIdxWidth'(cur_pos) && size_o == size_i[SizeIdxWidth'(cur_pos)]));
  a_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seek_i || !cur_have || last_o == after[PosWidth]);
  a_invalid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seek_i || !cur_have || invalid_o == !valid[cur_pos]);
  a_any_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seek_i || !seeked_q || any_valid_o == |(exists & valid));

  // the iterator's position registers against the expected position, which makes the proof
  // inductive: after an advance in the first cycle the position is the second one, if there is
  // one, otherwise the registered index
  logic state_match;

  always_comb begin
    state_match = seek_q == fresh_q &&
        (fresh_q || (have_q && (!skip_q || second_have_q)) == exp_have_q);
    if (!fresh_q && exp_have_q) begin
      if (skip_q && !(second_have_q && {second_cand_q, second_size_q} == exp_pos_q)) begin
        state_match = 1'b0;
      end
      if (!skip_q && {cand_idx_q, size_idx_q} != exp_pos_q) state_match = 1'b0;
    end
  end

  a_state_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_match);

  // count of advances in one occasion, for the cover points
  logic [PosWidth:0] issued_q;
  logic [1:0] advanced_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q   <= '0;
      advanced_q <= '0;
    end else begin
      advanced_q <= {advanced_q[0], advance_i};
      if (seek_i) issued_q <= '0;
      else if (advance_i) issued_q <= issued_q + 1'b1;
    end
  end

  c_back_to_back :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      advance_i && advanced_q == 2'b11 && !after[PosWidth]);
  c_gap :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      advance_i && !after[PosWidth] && after[PosWidth-1:0] - cur_pos > pos_t'(NumSizes * 8));
  c_all_issued :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      advance_i && after[PosWidth] && issued_q == (PosWidth + 1)'(5) && (exists & ~valid) != '0);
  c_second_occasion :
  cover property (@(posedge clk_i) disable iff (!rst_ni) seek_i && issued_q > 1);

endmodule

bind ff_hyp_iter ff_hyp_iter_props u_hyp_iter_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .seek_i       (seek_i),
    .advance_i    (advance_i),
    .cand_i       (cand_i),
    .size_i       (size_i),
    .num_cce_i    (num_cce_i),
    .have_o       (have_o),
    .last_o       (last_o),
    .size_idx_o   (size_idx_o),
    .cand_o       (cand_o),
    .size_o       (size_o),
    .invalid_o    (invalid_o),
    .any_valid_o  (any_valid_o),
    .seek_q       (seek_q),
    .have_q       (have_q),
    .cand_idx_q   (cand_idx_q),
    .size_idx_q   (size_idx_q),
    .skip_q       (skip_q),
    .second_have_q(second_have_q),
    .second_cand_q(second_cand_q),
    .second_size_q(second_size_q)
);
