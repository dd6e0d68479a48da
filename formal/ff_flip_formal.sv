module ff_flip_formal
  import ff_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   clear_i,
    input logic [ RetryWidth-1:0] depth_i,
    input logic                   insert_i,
    input logic [BitIdxWidth-1:0] index_i,
    input mag_t                   magnitude_i,
    input logic [ RetryWidth-1:0] select_i
);

  logic                   select_valid;
  logic [BitIdxWidth-1:0] select_index;

  ff_flip u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .depth_i       (depth_i),
      .insert_i      (insert_i),
      .index_i       (index_i),
      .magnitude_i   (magnitude_i),
      .select_i      (select_i),
      .select_valid_o(select_valid),
      .select_index_o(select_index)
  );

  // start in reset
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

endmodule
