module ff_tb_frame_timer (
    input  logic              clk_i,
    output ff_pkg::ff_stamp_t stamp_o
);

  int unsigned symbol_cycles = 61;
  int unsigned slots = 160;
  int unsigned count;

  initial begin
    stamp_o = '0;
    count   = 0;
  end

  always @(posedge clk_i) begin
    if (count + 1 >= symbol_cycles) begin
      count <= 0;
      if (stamp_o.symbol == 4'd13) begin
        stamp_o.symbol <= 4'd0;
        stamp_o.slot   <= (int'(stamp_o.slot) + 1 >= slots) ? 8'd0 : stamp_o.slot + 8'd1;
      end else begin
        stamp_o.symbol <= stamp_o.symbol + 4'd1;
      end
    end else begin
      count <= count + 1;
    end
  end

endmodule
