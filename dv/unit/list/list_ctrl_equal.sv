module list_ctrl_equal
  import ff_pkg::*;
(
    input logic                              clk_i,
    input logic                              start_i,
    input logic                              set_i,
    input logic [NumSets-1:0][     NMax-1:0] sched_i,
    input logic [NumSets-1:0][LogNWidth-1:0] log_n_i,
    input logic [   NMax-1:0]                frozen_i,
    input logic                              halt_i,
    input logic                              stop_i
);

  logic first_q = 1'b1;
  logic trigger;

  // design and mutant, joined by the mutant proof, with every input free after reset
  miter u_miter (
      .in_clk_i   (clk_i),
      .in_rst_ni  (!first_q),
      .in_start_i (start_i),
      .in_set_i   (set_i),
      .in_sched_i (sched_i),
      .in_log_n_i (log_n_i),
      .in_frozen_i(frozen_i),
      .in_halt_i  (halt_i),
      .in_stop_i  (stop_i),
      .trigger    (trigger)
  );

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (!first_q) assert (!trigger);
  end

endmodule
