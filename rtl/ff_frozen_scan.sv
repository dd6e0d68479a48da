module ff_frozen_scan
  import ff_pkg::*;
  import ff_frozen_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       start_i,
    input  logic                       abort_i,
    input  logic       [LogNWidth-1:0] log_n_i,
    input  logic       [   KWidth-1:0] k_i,
    input  prefreeze_t [ ScanSets-1:0] bounds_i,
    output logic                       done_o,
    output rank_t      [ ScanSets-1:0] threshold_o,
    output logic       [ ScanSets-1:0] found_o
);

  localparam int unsigned LaneWidth = $clog2(ScanLanes);
  localparam int unsigned PrefixWidth = $clog2(ScanLanes + 1);

  // positions of the next 16 ranks, most reliable first
  logic scanning_q;
  logic [ScanCountWidth-1:0] count_q;
  logic [ScanCountWidth-1:0] last_count;
  pos_t [ScanLanes-1:0] fetch_pos;

  assign last_count = ScanCountWidth'((1 << (log_n_i - 4)) - 1);

  always_comb begin
    for (int i = 0; i < ScanLanes; i++) begin
      unique case (log_n_i)
        LogNWidth'(7): fetch_pos[i] = Order128[{~count_q[2:0], ~LaneWidth'(i)}];
        LogNWidth'(8): fetch_pos[i] = Order256[{~count_q[3:0], ~LaneWidth'(i)}];
        default: fetch_pos[i] = Order512[{~count_q, ~LaneWidth'(i)}];
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scanning_q <= 1'b0;
      count_q <= '0;
    end else if (abort_i) begin
      scanning_q <= 1'b0;
    end else if (start_i) begin
      scanning_q <= 1'b1;
      count_q <= '0;
    end else if (scanning_q) begin
      scanning_q <= (count_q != last_count);
      count_q <= count_q + 1'b1;
    end
  end

  // eligible positions lie outside the pre-frozen set
  logic fetch_valid_q;
  logic fetch_last_q;
  logic [ScanCountWidth-1:0] fetch_count_q;
  pos_t [ScanLanes-1:0] fetch_pos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q <= 1'b0;
      fetch_last_q  <= 1'b0;
      fetch_count_q <= '0;
      fetch_pos_q   <= '0;
    end else begin
      fetch_valid_q <= scanning_q && !abort_i;
      fetch_last_q  <= scanning_q && (count_q == last_count);
      if (scanning_q) begin
        fetch_count_q <= count_q;
        fetch_pos_q   <= fetch_pos;
      end
    end
  end

  logic elig_valid_q;
  logic elig_last_q;
  logic [ScanCountWidth-1:0] elig_count_q;
  logic [ScanSets-1:0][ScanLanes-1:0] elig_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elig_valid_q <= 1'b0;
      elig_last_q <= 1'b0;
      elig_count_q <= '0;
      elig_q <= '0;
    end else begin
      elig_valid_q <= fetch_valid_q && !abort_i;
      elig_last_q  <= fetch_last_q;
      if (fetch_valid_q) begin
        elig_count_q <= fetch_count_q;
        for (int s = 0; s < ScanSets; s++) begin
          for (int i = 0; i < ScanLanes; i++) begin
            elig_q[s][i] <= !prefrozen(fetch_pos_q[i], log_n_i, bounds_i[s]);
          end
        end
      end
    end
  end

  // running counts of eligible lanes
  logic count_valid_q;
  logic count_last_q;
  logic [ScanCountWidth-1:0] count_base_q;
  logic [ScanSets-1:0][ScanLanes-1:0] count_elig_q;
  logic [ScanSets-1:0][ScanLanes-1:0][PrefixWidth-1:0] prefix_q;
  logic [ScanSets-1:0][ScanLanes-1:0][PrefixWidth-1:0] prefix;

  always_comb begin
    for (int s = 0; s < ScanSets; s++) begin
      logic [PrefixWidth-1:0] running;
      running = '0;
      for (int i = 0; i < ScanLanes; i++) begin
        running = running + PrefixWidth'(elig_q[s][i]);
        prefix[s][i] = running;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_valid_q <= 1'b0;
      count_last_q <= 1'b0;
      count_base_q <= '0;
      count_elig_q <= '0;
      prefix_q <= '0;
    end else begin
      count_valid_q <= elig_valid_q && !abort_i;
      count_last_q  <= elig_last_q;
      if (elig_valid_q) begin
        count_base_q <= elig_count_q;
        count_elig_q <= elig_q;
        prefix_q <= prefix;
      end
    end
  end

  // the K-th eligible rank from the top sets the threshold
  logic [ScanSets-1:0][KWidth-1:0] remaining_q;
  logic [ScanSets-1:0] found_q;
  rank_t [ScanSets-1:0] threshold_q;
  logic done_q;

  logic [ScanSets-1:0][ScanLanes-1:0] hit;
  logic [ScanSets-1:0][LaneWidth-1:0] hit_lane;
  rank_t [ScanSets-1:0] hit_rank;

  always_comb begin
    for (int s = 0; s < ScanSets; s++) begin
      hit_lane[s] = '0;
      for (int i = 0; i < ScanLanes; i++) begin
        hit[s][i] = count_elig_q[s][i] && !found_q[s] &&
            (KWidth'(prefix_q[s][i]) == remaining_q[s]);
        hit_lane[s] = hit_lane[s] | (hit[s][i] ? LaneWidth'(i) : '0);
      end

      // rank N - 1 - 16 c - i, with the bits above log2 N cleared
      hit_rank[s] = rank_t'({~count_base_q, ~hit_lane[s]});
      unique case (log_n_i)
        LogNWidth'(7): hit_rank[s][BitIdxWidth-1:7] = '0;
        LogNWidth'(8): hit_rank[s][BitIdxWidth-1:8] = '0;
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remaining_q <= '0;
      found_q <= '0;
      threshold_q <= '0;
      done_q <= 1'b0;
    end else begin
      done_q <= count_valid_q && count_last_q && !abort_i;
      if (start_i) begin
        remaining_q <= {ScanSets{k_i}};
        found_q <= '0;
        threshold_q <= '0;
      end else if (count_valid_q) begin
        for (int s = 0; s < ScanSets; s++) begin
          if (!found_q[s]) begin
            remaining_q[s] <= remaining_q[s] - KWidth'(prefix_q[s][ScanLanes-1]);
          end
          if (|hit[s]) begin
            found_q[s] <= 1'b1;
            threshold_q[s] <= hit_rank[s];
          end
        end
      end
    end
  end

  assign done_o = done_q;
  assign threshold_o = threshold_q;
  assign found_o = found_q;

`ifndef SYNTHESIS
  start_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> !scanning_q && !fetch_valid_q && !elig_valid_q && !count_valid_q);

  size_legal_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> log_n_i inside {LogNWidth'(7), LogNWidth'(8), LogNWidth'(9)} && k_i != '0);

  hit_one_hot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) elig_valid_q |-> $onehot0(
      hit[0]
  ) && $onehot0(
      hit[1]
  ));

  enough_positions_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> &found_q);
`endif

endmodule
