module frozen_roles_equal
  import ff_pkg::*;
(
    input logic              clk_i,
    input logic              start_i,
    input logic              abort_i,
    input logic [KWidth-1:0] k_i
);

  logic first_q = 1'b1;
  logic busy_q = 1'b0;
  logic start;
  logic done;
  logic trigger;

  // ff_frozen starts the filter again only after done or an abort
  assign start = start_i && !busy_q;

  // design and mutant, joined by the mutant proof
  miter u_miter (
      .in_clk_i   (clk_i),
      .in_rst_ni  (!first_q),
      .in_start_i (start),
      .in_abort_i (abort_i),
      .in_k_i     (k_i),
      .gold_done_o(done),
      .trigger    (trigger)
  );

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    if (first_q || abort_i || done) busy_q <= 1'b0;
    else if (start) busy_q <= 1'b1;
  end

  always_comb begin
    if (!first_q) assert (!trigger);
  end

endmodule
