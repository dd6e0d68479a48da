module ff_flip_props
  import ff_pkg::*;
(
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input logic                                           clear_i,
    input logic [ RetryWidth-1:0]                         depth_i,
    input logic                                           insert_i,
    input logic [BitIdxWidth-1:0]                         index_i,
    input mag_t                                           magnitude_i,
    input logic [ RetryWidth-1:0]                         select_i,
    input logic                                           select_valid_o,
    input logic [BitIdxWidth-1:0]                         select_index_o,
    input logic [ MaxRetries-1:0][BitIdxWidth+MagWidth:0] list_q
);

  localparam int unsigned CountWidth = $clog2(MaxRetries + 1);
  localparam int unsigned InsertWidth = 4;

  typedef struct packed {
    logic                   valid;
    logic [BitIdxWidth-1:0] index;
    mag_t                   magnitude;
  } entry_t;

  entry_t [MaxRetries-1:0] list;
  logic [CountWidth-1:0] count;
  entry_t last;

  assign list = list_q;

  always_comb begin
    count = '0;
    for (int p = 0; p < MaxRetries; p++) count += CountWidth'(list[p].valid);
  end

  // history since the last clear
  logic ordered_q;
  logic [BitIdxWidth-1:0] last_index_q;
  logic seen_q;
  logic stable_q;
  logic [RetryWidth-1:0] fill_depth_q;
  logic [InsertWidth-1:0] inserted_q;
  logic dropped_q;
  mag_t min_dropped_q;
  logic insert_q;
  logic [RetryWidth-1:0] depth_q;

  // entry that a full list gives up on this insert
  logic full;
  mag_t dropped;

  assign last = (depth_i == '0) ? '0 : list[depth_i-1'b1];
  assign full = stable_q && depth_i == fill_depth_q && count == CountWidth'(depth_i);
  assign dropped = (depth_i == '0 || magnitude_i >= last.magnitude) ? magnitude_i : last.magnitude;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ordered_q <= 1'b1;
      last_index_q <= '0;
      seen_q <= 1'b0;
      stable_q <= 1'b0;
      fill_depth_q <= '0;
      inserted_q <= '0;
      dropped_q <= 1'b0;
      min_dropped_q <= '0;
      insert_q <= 1'b0;
      depth_q <= '0;
    end else begin
      insert_q <= insert_i;
      depth_q  <= depth_i;
      if (clear_i) begin
        ordered_q <= 1'b1;
        seen_q <= 1'b0;
        stable_q <= 1'b1;
        fill_depth_q <= depth_i;
        inserted_q <= '0;
        dropped_q <= 1'b0;
      end else begin
        if (depth_i != fill_depth_q) stable_q <= 1'b0;
        if (insert_i) begin
          if (seen_q && index_i <= last_index_q) ordered_q <= 1'b0;
          seen_q <= 1'b1;
          last_index_q <= index_i;
          if (inserted_q != '1) inserted_q <= inserted_q + 1'b1;
          if (full && (!dropped_q || dropped < min_dropped_q)) begin
            dropped_q <= 1'b1;
            min_dropped_q <= dropped;
          end
        end
      end
    end
  end

  // decoder side
  m_depth_range :
  assume property (@(posedge clk_i) disable iff (!rst_ni) depth_i <= RetryWidth'(MaxRetries));
  m_clear_alone :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !(clear_i && insert_i));

  // sorted, ties in insertion order, never past the depth
  logic sorted;
  logic ties_ordered;
  logic kept_below_dropped;
  logic indices_seen;
  logic tie;

  always_comb begin
    sorted = 1'b1;
    ties_ordered = 1'b1;
    kept_below_dropped = 1'b1;
    indices_seen = 1'b1;
    tie = 1'b0;
    for (int p = 1; p < MaxRetries; p++) begin
      if (list[p].valid && !(list[p-1].valid && list[p-1].magnitude <= list[p].magnitude)) begin
        sorted = 1'b0;
      end
      if (list[p].valid && list[p-1].magnitude == list[p].magnitude &&
          list[p-1].index >= list[p].index) begin
        ties_ordered = 1'b0;
      end
      if (list[p].valid && list[p-1].magnitude == list[p].magnitude) tie = 1'b1;
    end
    for (int p = 0; p < MaxRetries; p++) begin
      if (list[p].valid && list[p].magnitude > min_dropped_q) kept_below_dropped = 1'b0;
      if (list[p].valid && !(seen_q && list[p].index <= last_index_q)) indices_seen = 1'b0;
    end
  end

  a_sorted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sorted);
  a_ties_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ordered_q || ties_ordered);
  a_depth_after_insert :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !insert_q || count <= CountWidth'(depth_q));
  a_fill_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !stable_q || count == ((inserted_q < InsertWidth'(fill_depth_q)) ?
      CountWidth'(inserted_q) : CountWidth'(fill_depth_q)));
  a_least_reliable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !stable_q || !dropped_q || kept_below_dropped);

  a_indices_seen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ordered_q || indices_seen);
  a_dropped_past_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !dropped_q || inserted_q > InsertWidth'(fill_depth_q));

  // retry selection reads entry select - 1
  a_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (select_i == '0 || select_i > RetryWidth'(MaxRetries)) ? !select_valid_o :
      (select_valid_o == list[select_i-1'b1].valid &&
      (!select_valid_o || select_index_o == list[select_i-1'b1].index)));


  c_full_drop :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      stable_q && dropped_q && count == CountWidth'(MaxRetries));
  c_tie :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ordered_q && stable_q && tie);

endmodule

bind ff_flip ff_flip_props u_flip_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .clear_i       (clear_i),
    .depth_i       (depth_i),
    .insert_i      (insert_i),
    .index_i       (index_i),
    .magnitude_i   (magnitude_i),
    .select_i      (select_i),
    .select_valid_o(select_valid_o),
    .select_index_o(select_index_o),
    .list_q        (list_q)
);
