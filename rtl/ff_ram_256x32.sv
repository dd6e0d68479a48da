module ff_ram_256x32 (
    input  logic        clk_i,
    input  logic        req_i,
    input  logic        we_i,
    input  logic [ 7:0] addr_i,
    input  logic [31:0] wdata_i,
    output logic [31:0] rdata_o
);

  fakeram7_256x32 u_macro (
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
