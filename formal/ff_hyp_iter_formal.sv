module ff_hyp_iter_formal
  import ff_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         seek_i,
    input logic                         advance_i,
    input logic                         pick_i,
    input ff_cand_t [1:0][ NumCand-1:0] cand_i,
    input ff_size_t [1:0][NumSizes-1:0] size_i,
    input logic     [1:0][CceWidth-1:0] num_cce_i
);

  logic                                      have;
  logic                                      last;
  logic     [SizeIdxWidth-1:0]               size_idx;
  ff_cand_t                                  cand;
  ff_size_t                                  size;
  logic                                      invalid;
  logic                                      any_valid;

  // two shadow sets fixed in the first cycle, one of them chosen at each seek, so the iterator
  // sees the set change between occasions and hold within one
  logic                                      started_q = 1'b0;
  logic                                      pick_q;
  ff_cand_t [             1:0][ NumCand-1:0] cand_q;
  ff_size_t [             1:0][NumSizes-1:0] size_q;
  logic     [             1:0][CceWidth-1:0] num_cce_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    if (!started_q) begin
      cand_q <= cand_i;
      size_q <= size_i;
      num_cce_q <= num_cce_i;
    end
    if (!started_q || seek_i) pick_q <= pick_i;
  end

  always_comb if (!started_q) assume (!rst_ni);

  ff_hyp_iter u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .seek_i     (seek_i),
      .advance_i  (advance_i),
      .cand_i     (cand_q[pick_q]),
      .size_i     (size_q[pick_q]),
      .num_cce_i  (num_cce_q[pick_q]),
      .have_o     (have),
      .last_o     (last),
      .size_idx_o (size_idx),
      .cand_o     (cand),
      .size_o     (size),
      .invalid_o  (invalid),
      .any_valid_o(any_valid)
  );

endmodule
