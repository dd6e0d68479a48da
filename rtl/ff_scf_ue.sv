module ff_scf_ue
  import ff_pkg::*;
#(
    parameter ff_cfg_t Cfg = CfgUe,
    parameter type axis_req_t = ff_axis_req_t,
    parameter type axis_rsp_t = ff_axis_rsp_t,
    parameter type apb_req_t = ff_apb_req_t,
    parameter type apb_rsp_t = ff_apb_rsp_t
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  axis_req_t llr_req_i,
    output axis_rsp_t llr_rsp_o,
    input  apb_req_t  apb_req_i,
    output apb_rsp_t  apb_rsp_o,
    input  ff_stamp_t stamp_i,
    output logic      irq_o
);

  // observation points for the testbench
  ff_mon_t mon;

  // registers
  logic armed;
  logic quiesce;
  logic occ_start;
  ff_set_t shadow;
  logic running;
  logic sched_drained;
  logic sink_busy;
  logic [OccWidth-1:0] occasion;
  logic occ_empty;
  ff_win_req_t win_req;
  ff_win_rsp_t win_rsp;
  logic [5:0] fifo_level;
  logic record_event;
  logic occ_done_event;

  // banks
  ff_bank_info_t bank_full;
  logic bank_take;
  ff_bank_release_t bank_release;
  ff_bank_rd_req_t bank_rd_req;
  ff_bank_rd_data_t bank_rd_data;
  logic [NumBanks-1:0][1:0] bank_state;
  logic [OccWidth-1:0] next_stream_occasion;
  logic [3:0] stream_err;

  // prep and cores
  ff_prep_req_t prep_req;
  logic rate_done;
  logic frozen_done;
  logic [LenWidth-1:0] l_full;
  ff_chan_wr_t chan_wr;
  ff_setup_wr_t setup_wr;
  ff_attempt_req_t [MaxCores-1:0] attempt_req;
  ff_attempt_rsp_t [MaxCores-1:0] attempt_rsp;

  // records
  ff_rec_t rec;
  logic rec_valid;
  logic rec_ready;

  ff_csr #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_csr (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .apb_req_i             (apb_req_i),
      .apb_rsp_o             (apb_rsp_o),
      .armed_o               (armed),
      .quiesce_o             (quiesce),
      .occ_start_i           (occ_start),
      .shadow_o              (shadow),
      .running_i             (running),
      .drained_i             (sched_drained & ~sink_busy),
      .last_occasion_i       (occasion),
      .next_stream_occasion_i(next_stream_occasion),
      .bank_state_i          (bank_state),
      .fifo_level_i          (fifo_level),
      .stream_err_i          (stream_err),
      .record_event_i        (record_event),
      .occ_done_event_i      (occ_done_event | occ_empty),
      .win_req_o             (win_req),
      .win_rsp_i             (win_rsp),
      .irq_o                 (irq_o)
  );

  ff_llr_buf #(
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t)
  ) u_llr_buf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .llr_req_i      (llr_req_i),
      .llr_rsp_o      (llr_rsp_o),
      .stamp_i        (stamp_i),
      .full_o         (bank_full),
      .take_i         (bank_take),
      .release_i      (bank_release),
      .rd_req_i       (bank_rd_req),
      .rd_data_o      (bank_rd_data),
      .bank_state_o   (bank_state),
      .next_occasion_o(next_stream_occasion),
      .err_o          (stream_err)
  );

  ff_hyp_sched #(
      .Cfg(Cfg)
  ) u_sched (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .armed_i       (armed),
      .quiesce_i     (quiesce),
      .occ_start_o   (occ_start),
      .shadow_i      (shadow),
      .running_o     (running),
      .drained_o     (sched_drained),
      .occasion_o    (occasion),
      .occ_empty_o   (occ_empty),
      .bank_full_i   (bank_full),
      .bank_take_o   (bank_take),
      .bank_release_o(bank_release),
      .prep_req_o    (prep_req),
      .rate_done_i   (rate_done),
      .frozen_done_i (frozen_done),
      .l_full_i      (l_full),
      .attempt_req_o (attempt_req),
      .attempt_rsp_i (attempt_rsp),
      .rec_o         (rec),
      .rec_valid_o   (rec_valid),
      .rec_ready_i   (rec_ready),
      .mon_o         (mon.sched)
  );

  ff_rate_rec u_rate_rec (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .prep_req_i(prep_req),
      .rd_req_o  (bank_rd_req),
      .rd_data_i (bank_rd_data),
      .chan_wr_o (chan_wr),
      .done_o    (rate_done)
  );

  ff_frozen u_frozen (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .prep_req_i(prep_req),
      .setup_wr_o(setup_wr),
      .done_o    (frozen_done),
      .l_full_o  (l_full)
  );

  for (genvar c = 0; c < MaxCores; c++) begin : g_core
    if (c < Cfg.num_cores) begin : g_on
      ff_sc_core #(
          .CoreId(c)
      ) u_core (
          .clk_i        (clk_i),
          .rst_ni       (rst_ni),
          .chan_wr_i    (chan_wr),
          .setup_wr_i   (setup_wr),
          .rnti_i       (shadow.rnti),
          .retries_i    (shadow.retries),
          .attempt_req_i(attempt_req[c]),
          .attempt_rsp_o(attempt_rsp[c]),
          .mon_o        (mon.core[c])
      );
    end else begin : g_off
      logic unused_req;

      assign unused_req = ^attempt_req[c];
      assign attempt_rsp[c] = '0;
      assign mon.core[c] = '0;
    end
  end

  ff_dci_out #(
      .Cfg(Cfg)
  ) u_dci_out (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .rec_i           (rec),
      .rec_valid_i     (rec_valid),
      .rec_ready_o     (rec_ready),
      .win_req_i       (win_req),
      .win_rsp_o       (win_rsp),
      .level_o         (fifo_level),
      .record_event_o  (record_event),
      .occ_done_event_o(occ_done_event),
      .busy_o          (sink_busy)
  );

  logic unused_mon;

  assign unused_mon = ^mon;

endmodule
