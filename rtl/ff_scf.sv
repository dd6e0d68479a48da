module ff_scf
  import ff_pkg::*;
#(
    parameter ff_cfg_t Cfg = CfgUe,
    parameter type axis_req_t = ff_axis_req_t,
    parameter type axis_rsp_t = ff_axis_rsp_t,
    parameter type apb_req_t = ff_apb_req_t,
    parameter type apb_rsp_t = ff_apb_rsp_t,
    parameter type axi_req_t = ff_axi_req_t,
    parameter type axi_rsp_t = ff_axi_rsp_t
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  axis_req_t llr_req_i,
    output axis_rsp_t llr_rsp_o,
    input  apb_req_t  apb_req_i,
    output apb_rsp_t  apb_rsp_o,
    input  ff_stamp_t stamp_i,
    output logic      irq_o,
    output axi_req_t  axi_req_o,
    input  axi_rsp_t  axi_rsp_i,
    output ff_mon_t   mon_o
);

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
  ff_ring_cfg_t ring_cfg;
  ff_ring_status_t ring_status;

  // abort
  ff_occ_ref_t abort_req;
  ff_occ_ref_t abortable;
  logic abort;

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
      .abortable_i           (abortable),
      .abort_o               (abort_req),
      .ring_cfg_o            (ring_cfg),
      .ring_status_i         (ring_status),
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
      .abort_req_i   (abort_req),
      .abortable_o   (abortable),
      .abort_o       (abort),
      .rec_o         (rec),
      .rec_valid_o   (rec_valid),
      .rec_ready_i   (rec_ready),
      .mon_o         (mon_o.sched)
  );

  ff_rate_rec u_rate_rec (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .prep_req_i(prep_req),
      .abort_i   (abort),
      .rd_req_o  (bank_rd_req),
      .rd_data_i (bank_rd_data),
      .chan_wr_o (chan_wr),
      .done_o    (rate_done)
  );

  ff_frozen u_frozen (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .prep_req_i(prep_req),
      .abort_i   (abort),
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
          .list_stop_i  (shadow.list_stop),
          .attempt_req_i(attempt_req[c]),
          .abort_i      (abort),
          .attempt_rsp_o(attempt_rsp[c]),
          .mon_o        (mon_o.core[c])
      );
    end else begin : g_off
      logic unused_req;

      assign unused_req = ^attempt_req[c];
      assign attempt_rsp[c] = '0;
      assign mon_o.core[c] = '0;
    end
  end

  ff_dci_out #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_dci_out (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .rec_i           (rec),
      .rec_valid_i     (rec_valid),
      .rec_ready_o     (rec_ready),
      .win_req_i       (win_req),
      .win_rsp_o       (win_rsp),
      .level_o         (fifo_level),
      .ring_cfg_i      (ring_cfg),
      .ring_status_o   (ring_status),
      .axi_req_o       (axi_req_o),
      .axi_rsp_i       (axi_rsp_i),
      .record_event_o  (record_event),
      .occ_done_event_o(occ_done_event),
      .busy_o          (sink_busy)
  );

`ifndef SYNTHESIS
  // reset and the APB completer
  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !llr_rsp_o.tready && !apb_rsp_o.pready && !irq_o)
  else $error("TREADY, PREADY or the interrupt high in reset");
  a_pready_in_access :
  assert property (@(posedge clk_i) apb_rsp_o.pready |-> apb_req_i.psel && apb_req_i.penable)
  else $error("PREADY outside an access phase");
  a_pslverr_with_pready :
  assert property (@(posedge clk_i) apb_rsp_o.pslverr |-> apb_rsp_o.pready)
  else $error("PSLVERR without PREADY");

  // abort reaches the datapath a fixed time after the ABORT write
  a_abort_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort |-> $past(
      abort_req.valid, AbortLatency - 1
  ))
  else $error("abort without an accepted ABORT write");

  if (Cfg.sink == SinkRing) begin : g_axi_check
    localparam int unsigned BeatCountWidth = $clog2(2 * RecordBeats + 1);
    localparam int unsigned BurstCountWidth = $clog2(Cfg.ring_outstanding + 2);

    logic settled_q;
    logic aw_handshake;
    logic w_handshake;
    logic b_handshake;
    logic aw_stall;
    logic w_stall;
    logic [BeatCountWidth-1:0] beats_due;
    logic [BurstCountWidth-1:0] bursts_open;
    logic [RingPtrWidth:0] ring_unread;
    logic [RingPtrWidth:0] ring_slots;
    logic [$bits(axi_req_o)-1:0] aw_payload;
    logic [$bits(axi_req_o)-1:0] w_payload;

    assign aw_handshake = axi_req_o.aw_valid & axi_rsp_i.aw_ready;
    assign w_handshake = axi_req_o.w_valid & axi_rsp_i.w_ready;
    assign b_handshake = axi_req_o.b_ready & axi_rsp_i.b_valid;
    assign aw_stall = axi_req_o.aw_valid & ~axi_rsp_i.aw_ready;
    assign w_stall = axi_req_o.w_valid & ~axi_rsp_i.w_ready;
    assign ring_unread = {1'b0, RingPtrWidth'(ring_status.wr_ptr - ring_cfg.rd_ptr)};
    assign ring_slots = (RingPtrWidth + 1)'(1) << ring_cfg.log_size;

    assign aw_payload = $bits(
            axi_req_o
        )'({
          axi_req_o.aw_id,
          axi_req_o.aw_addr,
          axi_req_o.aw_len,
          axi_req_o.aw_size,
          axi_req_o.aw_burst,
          axi_req_o.aw_cache,
          axi_req_o.aw_prot
        });
    assign w_payload = $bits(axi_req_o)'({axi_req_o.w_data, axi_req_o.w_strb, axi_req_o.w_last});

    // W beats that the AW handshakes so far allow, and bursts awaiting a response
    // low in reset and in the first cycle after it
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        settled_q <= 1'b0;
      end else begin
        settled_q <= 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        beats_due   <= '0;
        bursts_open <= '0;
      end else begin
        beats_due <= beats_due + (aw_handshake ? BeatCountWidth'(RecordBeats) : '0)
            - BeatCountWidth'(w_handshake);
        bursts_open <= bursts_open + BurstCountWidth'(aw_handshake) - BurstCountWidth'(b_handshake);
      end
    end

    a_axi_quiet_after_reset :
    assert property (@(posedge clk_i) !settled_q |-> !axi_req_o.aw_valid && !axi_req_o.w_valid)
    else $error("AWVALID or WVALID in reset or in the first cycle after it");
    a_bready :
    assert property (@(posedge clk_i) axi_req_o.b_ready == settled_q)
    else $error("BREADY high in reset or in the first cycle after it, or low later");
    a_aw_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rst_ni & aw_stall |=> axi_req_o.aw_valid && aw_payload == $past(
        aw_payload
    ))
    else $error("AW dropped or changed before AWREADY");
    a_w_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rst_ni & w_stall |=> axi_req_o.w_valid && w_payload == $past(
        w_payload
    ))
    else $error("W dropped or changed before WREADY");
    a_w_after_aw :
    assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req_o.w_valid |-> beats_due != '0)
    else $error("W beat before its burst was issued");
    a_aw_after_w :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        beats_due <= BeatCountWidth'(RecordBeats))
    else $error("burst issued before the W beats of the previous one");
    a_outstanding :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        bursts_open <= BurstCountWidth'(Cfg.ring_outstanding))
    else $error("more bursts outstanding than allowed");
    a_ring_slots :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ring_unread <= ring_slots)
    else $error("ring holds more records than it has slots");
  end else begin : g_no_axi_check
    a_no_ring :
    assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req_o == '0 && ring_status == '0)
    else $error("ring writer active in a build without the ring");
  end
`endif

endmodule
