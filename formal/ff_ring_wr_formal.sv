module ff_ring_wr_formal
  import ff_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input ff_rec_t      rec_i,
    input logic         rec_valid_i,
    input ff_ring_cfg_t ring_cfg_i,
    input ff_axi_rsp_t  axi_rsp_i
);

  logic            rec_ready;
  ff_ring_status_t ring_status;
  ff_axi_req_t     axi_req;
  logic            record_event;
  logic            occ_done_event;
  logic            busy;

  ff_ring_wr #(
      .Cfg(CfgUe2)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .rec_i           (rec_i),
      .rec_valid_i     (rec_valid_i),
      .rec_ready_o     (rec_ready),
      .ring_cfg_i      (ring_cfg_i),
      .ring_status_o   (ring_status),
      .axi_req_o       (axi_req),
      .axi_rsp_i       (axi_rsp_i),
      .record_event_o  (record_event),
      .occ_done_event_o(occ_done_event),
      .busy_o          (busy)
  );

  // start in reset
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

endmodule
