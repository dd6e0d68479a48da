package ff_core_pkg;
  import ff_pkg::*;
  import ff_tables_pkg::*;

  localparam int unsigned SubBlocks = 32;

  // stage s of the stage memory holds 2^s llrs from entry 2^s - 2
  function automatic int unsigned alpha_offset(input int unsigned stage);
    return (1 << stage) - 2;
  endfunction

  // stage s keeps the partial sums of the left child of its open node, 2^(s-1) bits from
  // entry 2^(s-1) - 1
  function automatic int unsigned beta_offset(input int unsigned stage);
    return (1 << (stage - 1)) - 1;
  endfunction

  // rate-matching index n of codeword bit m, the inverse of the sub-block interleaver
  function automatic int unsigned chan_index(input int unsigned m, input int unsigned log_n);
    int unsigned block_len;
    int unsigned block;
    int unsigned index;
    block_len = 1 << (log_n - 5);
    block = m >> (log_n - 5);
    index = 0;
    for (int unsigned i = 0; i < SubBlocks; i++) begin
      if (int'(FF_SUBBLOCK_PATTERN[i]) == block) begin
        index = i * block_len + (m & (block_len - 1));
      end
    end
    return index;
  endfunction

endpackage
