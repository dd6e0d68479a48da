module ff_dispatch_formal
  import ff_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input cycle_t                           cycle_i,
    input cycle_t                           remaining_i,
    input logic            [RetryWidth-1:0] retries_i,
    input logic                             abort_i,
    input logic                             fill_i,
    input logic                             fill_set_i,
    input logic            [  SeqWidth-1:0] fill_seq_i,
    input logic            [  HypWidth-1:0] fill_hyp_i,
    input logic                             l_full_valid_i,
    input logic                             l_full_set_i,
    input logic            [  LenWidth-1:0] l_full_i,
    input logic                             prep_done_i,
    input logic                             prep_done_set_i,
    input ff_attempt_rsp_t                  attempt_rsp_i
);

  ff_attempt_req_t                              attempt_req;
  logic            [ NumSets-1:0]               free;
  logic            [ NumSets-1:0][SeqWidth-1:0] seq;
  logic                                         idle;
  logic                                         result;
  logic                                         result_done;
  logic            [SeqWidth-1:0]               result_seq;
  ff_record_t                                   result_record;
  logic                                         mark;
  logic            [SeqWidth-1:0]               mark_seq;
  logic            [HypWidth-1:0]               mark_hyp;
  logic            [HypWidth-1:0]               end_hyp;

  ff_dispatch u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cycle_i        (cycle_i),
      .remaining_i    (remaining_i),
      .retries_i      (retries_i),
      .abort_i        (abort_i),
      .fill_i         (fill_i),
      .fill_set_i     (fill_set_i),
      .fill_seq_i     (fill_seq_i),
      .fill_hyp_i     (fill_hyp_i),
      .l_full_valid_i (l_full_valid_i),
      .l_full_set_i   (l_full_set_i),
      .l_full_i       (l_full_i),
      .prep_done_i    (prep_done_i),
      .prep_done_set_i(prep_done_set_i),
      .attempt_req_o  (attempt_req),
      .attempt_rsp_i  (attempt_rsp_i),
      .free_o         (free),
      .seq_o          (seq),
      .idle_o         (idle),
      .result_o       (result),
      .result_done_o  (result_done),
      .result_seq_o   (result_seq),
      .result_record_o(result_record),
      .mark_o         (mark),
      .mark_seq_o     (mark_seq),
      .mark_hyp_o     (mark_hyp),
      .end_hyp_o      (end_hyp)
  );

  // start in reset
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

endmodule
