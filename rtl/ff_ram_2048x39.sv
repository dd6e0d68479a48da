module ff_ram_2048x39 (
    input  logic        clk_i,
    input  logic        req_i,
    input  logic        we_i,
    input  logic [10:0] addr_i,
    input  logic [38:0] wdata_i,
    output logic [38:0] rdata_o
);

  fakeram7_2048x39 u_macro (
      .clk    (clk_i),
      .ce_in  (req_i),
      .we_in  (we_i),
      .addr_in(addr_i),
      .wd_in  (wdata_i),
      .rd_out (rdata_o)
  );

`ifndef SYNTHESIS
  a_request_known :
  assert property (@(posedge clk_i) !$isunknown(req_i));
  a_access_known :
  assert property (@(posedge clk_i) req_i |-> !$isunknown({we_i, addr_i}));
`endif

endmodule
