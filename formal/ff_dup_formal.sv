module ff_dup_formal
  import ff_pkg::*;
#(
    parameter int unsigned Entries = 16
) (
    input logic    clk_i,
    input logic    rst_ni,
    input ff_rec_t rec_i,
    input logic    rec_valid_i,
    input logic    rec_ready_i
);

  localparam ff_cfg_t Cfg = '{
      num_cores: CfgUe2.num_cores,
      sink: CfgUe2.sink,
      fifo_records: CfgUe2.fifo_records,
      rob_depth: CfgUe2.rob_depth,
      ring_outstanding: CfgUe2.ring_outstanding,
      dup_entries: Entries
  };

  logic    rec_ready;
  ff_rec_t rec;
  logic    rec_valid;
  logic    busy;

  ff_dup #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rec_i      (rec_i),
      .rec_valid_i(rec_valid_i),
      .rec_ready_o(rec_ready),
      .rec_o      (rec),
      .rec_valid_o(rec_valid),
      .rec_ready_i(rec_ready_i),
      .busy_o     (busy)
  );

  // start in reset
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

endmodule
