module ff_sc_root
  import ff_pkg::*;
  import ff_core_pkg::*;
#(
    parameter  int unsigned Lanes  = NumPe,
    localparam int unsigned Chunks = NMax / 2 / Lanes
) (
    input  llr_t [       NMax-1:0] chan_i,
    input  logic [LogNMax:LogNMin] log_n_onehot_i,
    input  logic [     Chunks-1:0] chunk_i,
    output llr_t [      Lanes-1:0] a_o,
    output llr_t [      Lanes-1:0] b_o
);

  // lane e of chunk c reads codeword bits c * Lanes + e of both halves through the interleaver
  always_comb begin
    for (int unsigned e = 0; e < Lanes; e++) begin
      a_o[e] = '0;
      b_o[e] = '0;
      for (int unsigned n = LogNMin; n <= LogNMax; n++) begin
        for (int unsigned c = 0; c < (1 << (n - 1)) / Lanes; c++) begin
          a_o[e] |= {LlrWidth{log_n_onehot_i[n] && chunk_i[c]}} & chan_i[chan_index(c*Lanes+e, n)];
          b_o[e] |= {LlrWidth{log_n_onehot_i[n] && chunk_i[c]}} & chan_i[chan_index(
              (1<<(n-1))+c*Lanes+e, n
          )];
        end
      end
    end
  end

`ifndef SYNTHESIS
  logic selects_known;

  assign selects_known = !$isunknown({log_n_onehot_i, chunk_i});

  a_selects_onehot :
  assert final (!selects_known || $onehot0(log_n_onehot_i) && $onehot0(chunk_i));
`endif

endmodule
