(* blackbox *)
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
endmodule
