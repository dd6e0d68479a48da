module ff_llr_buf_formal
  import ff_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input ff_axis_req_t     llr_req_i,
    input ff_stamp_t        stamp_i,
    input logic             take_i,
    input ff_bank_release_t release_i,
    input ff_bank_rd_req_t  rd_req_i
);

  ff_axis_rsp_t                         llr_rsp;
  ff_bank_info_t                        full;
  ff_bank_rd_data_t                     rd_data;
  logic             [NumBanks-1:0][1:0] bank_state;
  logic             [OccWidth-1:0]      next_occasion;
  logic             [         3:0]      err;

  ff_llr_buf u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .llr_req_i      (llr_req_i),
      .llr_rsp_o      (llr_rsp),
      .stamp_i        (stamp_i),
      .full_o         (full),
      .take_i         (take_i),
      .release_i      (release_i),
      .rd_req_i       (rd_req_i),
      .rd_data_o      (rd_data),
      .bank_state_o   (bank_state),
      .next_occasion_o(next_occasion),
      .err_o          (err)
  );

  // start in reset
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

endmodule
