module ff_dci_out
  import ff_pkg::*;
#(
    parameter ff_cfg_t Cfg = CfgUe,
    parameter type axi_req_t = ff_axi_req_t,
    parameter type axi_rsp_t = ff_axi_rsp_t
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  ff_rec_t               rec_i,
    input  logic                  rec_valid_i,
    output logic                  rec_ready_o,
    input  ff_win_req_t           win_req_i,
    output ff_win_rsp_t           win_rsp_o,
    output logic            [5:0] level_o,
    input  ff_ring_cfg_t          ring_cfg_i,
    output ff_ring_status_t       ring_status_o,
    output axi_req_t              axi_req_o,
    input  axi_rsp_t              axi_rsp_i,
    output logic                  record_event_o,
    output logic                  occ_done_event_o,
    output logic                  busy_o
);

  ff_rec_t checked;
  logic    checked_valid;
  logic    checked_ready;
  logic    dup_busy;
  logic    sink_busy;

  ff_dup #(
      .Cfg(Cfg)
  ) u_dup (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rec_i      (rec_i),
      .rec_valid_i(rec_valid_i),
      .rec_ready_o(rec_ready_o),
      .rec_o      (checked),
      .rec_valid_o(checked_valid),
      .rec_ready_i(checked_ready),
      .busy_o     (dup_busy)
  );

  if (Cfg.sink == SinkFifo) begin : gen_fifo
    ff_rec_fifo #(
        .Cfg(Cfg)
    ) u_fifo (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .rec_i           (checked),
        .rec_valid_i     (checked_valid),
        .rec_ready_o     (checked_ready),
        .win_req_i       (win_req_i),
        .win_rsp_o       (win_rsp_o),
        .level_o         (level_o),
        .record_event_o  (record_event_o),
        .occ_done_event_o(occ_done_event_o),
        .busy_o          (sink_busy)
    );

    assign ring_status_o = '0;
    assign axi_req_o = '0;

    logic unused_ring;
    assign unused_ring = ^{ring_cfg_i, axi_rsp_i};
  end else begin : gen_ring
    ff_ring_wr #(
        .Cfg      (Cfg),
        .axi_req_t(axi_req_t),
        .axi_rsp_t(axi_rsp_t)
    ) u_ring (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .rec_i           (checked),
        .rec_valid_i     (checked_valid),
        .rec_ready_o     (checked_ready),
        .ring_cfg_i      (ring_cfg_i),
        .ring_status_o   (ring_status_o),
        .axi_req_o       (axi_req_o),
        .axi_rsp_i       (axi_rsp_i),
        .record_event_o  (record_event_o),
        .occ_done_event_o(occ_done_event_o),
        .busy_o          (sink_busy)
    );

    // no record window, so every read is answered as empty
    logic window_rsp_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) window_rsp_q <= 1'b0;
      else window_rsp_q <= win_req_i.valid;
    end

    always_comb begin
      win_rsp_o = '0;
      win_rsp_o.valid = window_rsp_q;
      win_rsp_o.empty = window_rsp_q;
    end

    assign level_o = '0;

    logic unused_window;
    assign unused_window = ^win_req_i.word;
  end

  assign busy_o = dup_busy || sink_busy;

`ifndef SYNTHESIS
  a_rec_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_valid_i && !rec_ready_o |=> rec_valid_i && $stable(
      rec_i
  ));
  a_checked_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      checked_valid && !checked_ready |=> checked_valid && $stable(
      checked
  ));
  a_busy_while_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) checked_valid |-> busy_o);
  a_events_paired :
  assert property (@(posedge clk_i) disable iff (!rst_ni) occ_done_event_o |-> record_event_o);
`endif

endmodule
