module ff_rob_formal
  import ff_pkg::*;
(
    input logic                                                  clk_i,
    input logic                                                  rst_ni,
    input logic                                                  alloc_i,
    input ff_record_t                                            alloc_record_i,
    input logic                                                  alloc_last_i,
    input logic                                                  alloc_done_i,
    input logic       [MaxCores-1:0]                             result_i,
    input logic       [MaxCores-1:0][SeqWidth-1:0]               result_seq_i,
    input ff_record_t [MaxCores-1:0]                             result_record_i,
    input logic       [MaxCores-1:0]                             result_done_i,
    input logic       [MaxCores-1:0]                             mark_i,
    input logic       [MaxCores-1:0][SeqWidth-1:0]               mark_seq_i,
    input logic                                                  abort_i,
    input logic       [MaxCores-1:0][ NumSets-1:0]               abort_held_i,
    input logic       [MaxCores-1:0][ NumSets-1:0][SeqWidth-1:0] abort_seq_i,
    input cycle_t                                                abort_cycle_i,
    input logic                                                  rec_ready_i
);

  logic    [SeqWidth-1:0] alloc_seq;
  logic                   room;
  logic                   empty;
  ff_rec_t                rec;
  logic                   rec_valid;

  ff_rob #(
      .Cfg(CfgUe2)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_i        (alloc_i),
      .alloc_record_i (alloc_record_i),
      .alloc_last_i   (alloc_last_i),
      .alloc_done_i   (alloc_done_i),
      .alloc_seq_o    (alloc_seq),
      .room_o         (room),
      .empty_o        (empty),
      .result_i       (result_i),
      .result_seq_i   (result_seq_i),
      .result_record_i(result_record_i),
      .result_done_i  (result_done_i),
      .mark_i         (mark_i),
      .mark_seq_i     (mark_seq_i),
      .abort_i        (abort_i),
      .abort_held_i   (abort_held_i),
      .abort_seq_i    (abort_seq_i),
      .abort_cycle_i  (abort_cycle_i),
      .rec_o          (rec),
      .rec_valid_o    (rec_valid),
      .rec_ready_i    (rec_ready_i)
  );

  // start in reset
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

endmodule
