module ff_flip
  import ff_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   clear_i,
    input  logic [ RetryWidth-1:0] depth_i,
    input  logic                   insert_i,
    input  logic [BitIdxWidth-1:0] index_i,
    input  mag_t                   magnitude_i,
    input  logic [ RetryWidth-1:0] select_i,
    output logic                   select_valid_o,
    output logic [BitIdxWidth-1:0] select_index_o
);

  typedef struct packed {
    logic                   valid;
    logic [BitIdxWidth-1:0] index;
    mag_t                   magnitude;
  } entry_t;

  entry_t [MaxRetries-1:0] list_q;
  entry_t [MaxRetries-1:0] list_d;
  logic   [MaxRetries-1:0] goes_before;
  entry_t                  fresh;

  assign fresh = '{valid: 1'b1, index: index_i, magnitude: magnitude_i};

  // position compare, ties after existing entries
  always_comb begin
    for (int p = 0; p < MaxRetries; p++) begin
      goes_before[p] = !list_q[p].valid || (magnitude_i < list_q[p].magnitude);
    end
  end

  // shift the tail down by one
  always_comb begin
    list_d = list_q;
    if (insert_i) begin
      for (int p = 0; p < MaxRetries; p++) begin
        if (p > 0 && goes_before[p-1]) begin
          list_d[p] = list_q[p-1];
        end else if (goes_before[p]) begin
          list_d[p] = fresh;
        end
        if (RetryWidth'(p) >= depth_i) begin
          list_d[p] = '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_q <= '0;
    end else if (clear_i) begin
      list_q <= '0;
    end else begin
      list_q <= list_d;
    end
  end

  // retry selection
  localparam int unsigned EntryIdxWidth = $clog2(MaxRetries);

  logic [EntryIdxWidth-1:0] select_pos;

  assign select_pos = EntryIdxWidth'(select_i - 1'b1);

  always_comb begin
    select_valid_o = 1'b0;
    select_index_o = '0;
    if (select_i != '0 && select_i <= RetryWidth'(MaxRetries)) begin
      select_valid_o = list_q[select_pos].valid;
      select_index_o = list_q[select_pos].index;
    end
  end

`ifndef SYNTHESIS
  for (genvar p = 1; p < MaxRetries; p++) begin : g_sorted
    a_sorted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        list_q[p].valid |-> list_q[p-1].valid && list_q[p-1].magnitude <= list_q[p].magnitude);
  end
  a_depth_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) depth_i <= RetryWidth'(MaxRetries));
  a_no_insert_on_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |-> !insert_i);
`endif

endmodule
