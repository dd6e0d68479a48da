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

  ff_axi_req_t axi_req;
  logic unused_outputs;

  ff_scf #(
      .Cfg       (Cfg),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t),
      .apb_req_t (apb_req_t),
      .apb_rsp_t (apb_rsp_t)
  ) u_scf (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .llr_req_i(llr_req_i),
      .llr_rsp_o(llr_rsp_o),
      .apb_req_i(apb_req_i),
      .apb_rsp_o(apb_rsp_o),
      .stamp_i  (stamp_i),
      .irq_o    (irq_o),
      .axi_req_o(axi_req),
      .axi_rsp_i('0),
      .mon_o    (mon)
  );

  assign unused_outputs = ^{mon, axi_req};

endmodule
