module ff_sc_pe
  import ff_pkg::*;
(
    input  logic g_i,
    input  logic beta_i,
    input  llr_t a_i,
    input  llr_t b_i,
    output llr_t llr_o
);

  localparam int unsigned SumWidth = LlrWidth + 1;

  typedef logic signed [SumWidth-1:0] sum_t;

  // clamp to +/-127 from the top bits, since inputs lie in -127 to +127
  function automatic llr_t saturate(input sum_t value);
    logic high;
    logic low;
    high = !value[SumWidth-1] && value[LlrWidth-1];
    low  = value[SumWidth-1] && (!value[LlrWidth-1] || (value[LlrWidth-2:0] == '0));
    if (high) begin
      return llr_t'(LlrMax);
    end
    if (low) begin
      return -llr_t'(LlrMax);
    end
    return value[LlrWidth-1:0];
  endfunction

  sum_t sum;
  sum_t diff;
  llr_t a_neg;
  llr_t b_neg;

  assign sum   = sum_t'(b_i) + sum_t'(a_i);
  assign diff  = sum_t'(b_i) - sum_t'(a_i);
  assign a_neg = -a_i;
  assign b_neg = -b_i;

  // f by sign compares: the smaller magnitude is read off the sign of the sum or difference,
  // and a tie gives the same value either way
  logic a_sign;
  logic b_sign;
  logic a_smaller;
  llr_t f_value;

  assign a_sign = a_i[LlrWidth-1];
  assign b_sign = b_i[LlrWidth-1];

  always_comb begin
    unique case ({
      a_sign, b_sign
    })
      2'b00:   a_smaller = !diff[SumWidth-1];
      2'b01:   a_smaller = sum[SumWidth-1];
      2'b10:   a_smaller = !sum[SumWidth-1];
      default: a_smaller = diff[SumWidth-1];
    endcase
  end

  always_comb begin
    unique case ({
      a_smaller, a_sign, b_sign
    })
      3'b100, 3'b110: f_value = a_i;
      3'b101, 3'b111: f_value = a_neg;
      3'b000, 3'b001: f_value = b_i;
      default:        f_value = b_neg;
    endcase
  end

  // g with the partial sum selecting last
  llr_t g_plus;
  llr_t g_minus;

  assign g_plus  = saturate(sum);
  assign g_minus = saturate(diff);

  assign llr_o   = !g_i ? f_value : (beta_i ? g_minus : g_plus);

`ifndef SYNTHESIS
  a_no_minimum :
  assert final ($isunknown({g_i, beta_i, a_i, b_i}) || (llr_o != llr_t'(8'h80)));
`endif

endmodule
