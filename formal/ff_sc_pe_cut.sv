(* blackbox *)
module ff_sc_pe
  import ff_pkg::*;
(
    input  logic g_i,
    input  logic beta_i,
    input  llr_t a_i,
    input  llr_t b_i,
    output llr_t llr_o
);
endmodule
