// every verdict of a core comes within the L_full of its attempt, in both modes
module ff_tb_full_check
  import ff_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                verdict_i,
    input logic                abort_i,
    input logic [LenWidth-1:0] left_i
);

  a_verdict_within_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) verdict_i && !abort_i |-> left_i != '0)
  else $error("attempt ended after its L_full");

endmodule

// top-level RTL runs only: the scheduler's unit test drives verdicts past L_full on purpose
`ifndef FF_TB_GATE
bind ff_dispatch ff_tb_full_check u_full_check (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .verdict_i(attempt_rsp_i.valid),
    .abort_i  (abort_i),
    .left_i   (left_q)
);
`endif
