module ff_hyp_sched_formal
  import ff_pkg::*;
#(
    parameter int unsigned Cores = 2
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           armed_i,
    input logic                           quiesce_i,
    input ff_set_t                        shadow_i,
    input ff_occ_ref_t                    abort_req_i,
    input ff_bank_info_t                  bank_full_i,
    input logic                           rate_done_i,
    input logic                           frozen_done_i,
    input logic            [LenWidth-1:0] l_full_i,
    input ff_attempt_rsp_t [MaxCores-1:0] attempt_rsp_i,
    input logic                           rec_ready_i
);

  logic                            occ_start;
  logic                            running;
  logic                            drained;
  logic             [OccWidth-1:0] occasion;
  logic                            occ_empty;
  ff_occ_ref_t                     abortable;
  logic                            abort;
  logic                            bank_take;
  ff_bank_release_t                bank_release;
  ff_prep_req_t                    prep_req;
  ff_attempt_req_t  [MaxCores-1:0] attempt_req;
  ff_rec_t                         rec;
  logic                            rec_valid;
  ff_sched_mon_t                   mon;

  ff_hyp_sched #(
      .Cfg(Cores == 1 ? CfgUe : CfgUe2)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .armed_i       (armed_i),
      .quiesce_i     (quiesce_i),
      .occ_start_o   (occ_start),
      .shadow_i      (shadow_i),
      .running_o     (running),
      .drained_o     (drained),
      .occasion_o    (occasion),
      .occ_empty_o   (occ_empty),
      .abort_req_i   (abort_req_i),
      .abortable_o   (abortable),
      .abort_o       (abort),
      .bank_full_i   (bank_full_i),
      .bank_take_o   (bank_take),
      .bank_release_o(bank_release),
      .prep_req_o    (prep_req),
      .rate_done_i   (rate_done_i),
      .frozen_done_i (frozen_done_i),
      .l_full_i      (l_full_i),
      .attempt_req_o (attempt_req),
      .attempt_rsp_i (attempt_rsp_i),
      .rec_o         (rec),
      .rec_valid_o   (rec_valid),
      .rec_ready_i   (rec_ready_i),
      .mon_o         (mon)
  );

  // start in reset
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

endmodule
