module sc_core_observed
  import ff_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  ff_chan_wr_t                      chan_wr_i,
    input  ff_setup_wr_t                     setup_wr_i,
    input  ff_rnti_t        [   NumRnti-1:0] rnti_i,
    input  logic            [RetryWidth-1:0] retries_i,
    input  pm_t                              list_stop_i,
    input  ff_attempt_req_t                  attempt_req_i,
    input  logic                             abort_i,
    output ff_attempt_rsp_t                  attempt_rsp_o,
    output ff_core_mon_t                     mon_o
);

  ff_attempt_rsp_t rsp;
  ff_core_mon_t    mon;
  ff_attempt_req_t req;
  logic            busy_q;

  // the scheduler starts an attempt only while none runs on the core and never in an abort cycle
  always_comb begin
    req = attempt_req_i;
    req.valid = attempt_req_i.valid && !busy_q && !abort_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) busy_q <= 1'b0;
    else if (req.valid) busy_q <= 1'b1;
    else if (rsp.valid || abort_i) busy_q <= 1'b0;
  end

  ff_sc_core u_core (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .chan_wr_i    (chan_wr_i),
      .setup_wr_i   (setup_wr_i),
      .rnti_i       (rnti_i),
      .retries_i    (retries_i),
      .list_stop_i  (list_stop_i),
      .attempt_req_i(req),
      .abort_i      (abort_i),
      .attempt_rsp_o(rsp),
      .mon_o        (mon)
  );

  // fields count only while the flag that qualifies them is high
  always_comb begin
    attempt_rsp_o = rsp.valid ? rsp : '0;
    mon_o = '0;
    mon_o.attempt_start = mon.attempt_start;
    if (mon.attempt_start) begin
      mon_o.hyp   = mon.hyp;
      mon_o.retry = mon.retry;
    end
    mon_o.decision = mon.decision;
    if (mon.decision) begin
      mon_o.bit_index = mon.bit_index;
      mon_o.bit_value = mon.bit_value;
      mon_o.bit_info  = mon.bit_info;
      mon_o.magnitude = mon.magnitude;
    end
    mon_o.attempt_stop = mon.attempt_stop;
    if (mon.attempt_stop) begin
      mon_o.pass     = mon.pass;
      mon_o.stop_bit = mon.stop_bit;
    end
    mon_o.attempt_abort = mon.attempt_abort;
  end

endmodule
