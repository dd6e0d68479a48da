module ff_psum
  import ff_pkg::*;
  import ff_core_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   start_i,
    input  logic                   decide_i,
    input  logic [BitIdxWidth-1:0] index_i,
    input  logic                   hard_i,
    input  logic                   frozen_i,
    input  logic                   flip_en_i,
    input  logic [BitIdxWidth-1:0] flip_index_i,
    output logic                   bit_o,
    output logic [       NMax-2:0] beta_o
);

  localparam int unsigned HalfMax = NMax / 2;
  localparam int unsigned RowWidth = LogNMax - 1;

  // decided bit
  logic flip_hit;

  assign flip_hit = flip_en_i && (index_i == flip_index_i);
  assign bit_o = !frozen_i && (hard_i ^ flip_hit);

  // a stage opens a new node on the first decision inside it
  logic first_q;
  logic [BitIdxWidth-1:0] last_index_q;
  logic [LogNMax:1] open;

  always_comb begin
    for (int unsigned s = 1; s <= LogNMax; s++) begin
      open[s] = first_q || ((index_i >> s) != (last_index_q >> s));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
      last_index_q <= '0;
    end else if (start_i) begin
      first_q <= 1'b1;
      last_index_q <= '0;
    end else if (decide_i) begin
      first_q <= 1'b0;
      last_index_q <= index_i;
    end
  end

  // the newest bit waits a cycle and is folded in on the read side, which keeps the fan-out of
  // the decision off the step that produced it
  logic pending_q;
  logic pending_bit_q;
  logic [RowWidth-1:0] pending_index_q;
  logic [LogNMax:1] pending_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      pending_bit_q <= 1'b0;
      pending_index_q <= '0;
      pending_open_q <= '0;
    end else begin
      pending_q <= decide_i && !start_i;
      if (decide_i) begin
        pending_bit_q   <= bit_o;
        pending_index_q <= index_i[RowWidth-1:0];
        pending_open_q  <= open;
      end
    end
  end

  // rows of the generator that the pending bit adds to each stage; a bit in the right half of a
  // node also lands in its left sums, which are never read again before the node is left
  logic [HalfMax-1:0] row;

  always_comb begin
    for (int unsigned k = 0; k < HalfMax; k++) begin
      row[k] = (RowWidth'(k) & ~pending_index_q) == '0;
    end
  end

  logic [NMax-2:0] beta_q;

  always_comb begin
    beta_o = beta_q;
    if (pending_q) begin
      for (int unsigned s = 1; s <= LogNMax; s++) begin
        for (int unsigned k = 0; k < (1 << (s - 1)); k++) begin
          beta_o[beta_offset(s)+k] = (beta_q[beta_offset(s)+k] && !pending_open_q[s]) ^
              (pending_bit_q && row[k]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    beta_q <= beta_o;
  end

`ifndef SYNTHESIS
  a_no_decide_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !decide_i);
  a_bits_ascend :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      decide_i && !first_q |-> index_i > last_index_q);
  a_frozen_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) decide_i && frozen_i |-> !bit_o);
`endif

endmodule
