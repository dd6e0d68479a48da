module ff_frozen_mask
  import ff_pkg::*;
  import ff_frozen_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              start_i,
    input  logic                              abort_i,
    input  logic         [     LogNWidth-1:0] log_n_i,
    input  prefreeze_t   [      ScanSets-1:0] bounds_i,
    input  rank_t        [      ScanSets-1:0] threshold_i,
    input  logic                              joint_i,
    output logic                              word_valid_o,
    output setup_field_e                      word_field_o,
    output logic         [ SetupIdxWidth-1:0] word_index_o,
    output logic         [SetupDataWidth-1:0] word_o,
    output logic                              done_o
);

  localparam int unsigned LaneWidth = $clog2(MaskLanes);
  localparam int unsigned PassWidth = MaskWordWidth + 1;

  // pass order: schedule words 0 to 7, then frozen words 0 to 7
  logic running_q;
  logic [PassWidth-1:0] pass_q;
  logic [MaskWordWidth-1:0] word;
  logic [ScanSets-1:0][MaskLanes-1:0] info;

  assign word = pass_q[MaskWordWidth-1:0];

  logic [ SizeSelWidth-1:0] size_sel;
  logic [MaskWordWidth-1:0] words_in_code;

  assign size_sel = SizeSelWidth'(log_n_i - LogNWidth'(7));
  assign words_in_code = MaskWordWidth'((1 << (log_n_i - LogNWidth'(6))) - 1);

  always_comb begin
    for (int j = 0; j < MaskLanes; j++) begin
      pos_t m;
      lane_entry_t entry;
      logic in_range;
      m = {word, LaneWidth'(j)};
      entry = MaskRom[j][{size_sel, word}];
      in_range = (word <= words_in_code);
      for (int s = 0; s < ScanSets; s++) begin
        info[s][j] = in_range && !prefrozen_at(m, entry.n, bounds_i[s]) &&
            (entry.rank >= threshold_i[s]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      pass_q <= '0;
    end else if (abort_i) begin
      running_q <= 1'b0;
    end else if (start_i) begin
      running_q <= 1'b1;
      pass_q <= '0;
    end else if (running_q) begin
      running_q <= (pass_q != '1);
      pass_q <= pass_q + 1'b1;
    end
  end

  // word assembly
  logic info_valid_q;
  logic info_last_q;
  logic [PassWidth-1:0] info_pass_q;
  logic [ScanSets-1:0][MaskLanes-1:0] info_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_valid_q <= 1'b0;
      info_last_q <= 1'b0;
      info_pass_q <= '0;
      info_q <= '0;
    end else begin
      info_valid_q <= running_q && !abort_i;
      info_last_q  <= running_q && (pass_q == '1);
      if (running_q) begin
        info_pass_q <= pass_q;
        info_q <= info;
      end
    end
  end

  logic word_valid_q;
  setup_field_e word_field_q;
  logic [SetupIdxWidth-1:0] word_index_q;
  logic [SetupDataWidth-1:0] word_q;
  logic done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
      word_field_q <= SetupFrozen;
      word_index_q <= '0;
      word_q <= '0;
      done_q <= 1'b0;
    end else begin
      word_valid_q <= info_valid_q && !abort_i;
      done_q <= info_valid_q && info_last_q && !abort_i;
      if (info_valid_q) begin
        word_index_q <= SetupIdxWidth'(info_pass_q[MaskWordWidth-1:0]);
        if (info_pass_q[PassWidth-1]) begin
          word_field_q <= SetupFrozen;
          word_q <= ~info_q[0];
        end else begin
          word_field_q <= SetupSched;
          word_q <= joint_i ? ~(info_q[0] | info_q[1]) : ~info_q[0];
        end
      end
    end
  end

  assign word_valid_o = word_valid_q;
  assign word_field_o = word_field_q;
  assign word_index_o = word_index_q;
  assign word_o = word_q;
  assign done_o = done_q;

`ifndef SYNTHESIS
  start_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !running_q && !info_valid_q);

  outside_code_frozen_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_valid_o && ((32'(word_index_o) << LaneWidth) >= (32'd1 << log_n_i)) |-> word_o == '1);

  pass_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_valid_o && word_field_o == SetupSched && word_index_o == SetupIdxWidth'(MaskWords - 1) &&
      !abort_i |=> word_valid_o && word_field_o == SetupFrozen && word_index_o == '0);
`endif

endmodule
