module ff_sc_dp
  import ff_pkg::*;
  import ff_core_pkg::*;
#(
    localparam int unsigned PenaltyWidth = 10
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               start_i,
    input  logic                                               list_i,
    input  logic                                               next_valid_i,
    input  logic                                               next_first_i,
    input  logic                                               next_set_i,
    input  logic                                               next_wide_i,
    input  logic                                               next_root_i,
    input  logic [                LogNMax:1]                   next_src_i,
    input  logic [                LogNMax:1]                   next_read_src_i,
    input  logic [$clog2(NMax/2/SlotPe)-1:0]                   next_chunk_i,
    input  logic                                               next_g_i,
    input  logic                                               next_beta_zero_i,
    input  logic                                               next_merge_i,
    input  logic                                               next_merge_g_i,
    input  logic                                               next_rate0_i,
    input  logic                                               next_leaf_i,
    input  logic [          BitIdxWidth-1:0]                   next_leaf_index_i,
    input  llr_t [              NumSets-1:0][        NMax-1:0] chan_i,
    input  logic                                               set_i,
    input  logic [          LogNMax:LogNMin]                   log_n_onehot_i,
    input  logic [              NumSets-1:0][ LogNMax:LogNMin] set_log_n_onehot_i,
    input  logic [             NumSlots-1:0][        NMax-2:0] beta_i,
    input  logic                                               select_i,
    input  logic [             NumSlots-1:0][SlotIdxWidth-1:0] slot_parent_i,
    output logic                                               flip_leaf_o,
    output logic                                               list_leaf_o,
    output logic [          BitIdxWidth-1:0]                   leaf_index_o,
    output llr_t [             NumSlots-1:0]                   leaf_llr_o,
    output logic                                               penalty_valid_o,
    output logic [             NumSlots-1:0][PenaltyWidth-1:0] penalty_o
);

  localparam int unsigned WideChunks = NMax / 2 / NumPe;
  localparam int unsigned NarrowChunks = NMax / 2 / SlotPe;
  localparam int unsigned ChunkWidth = $clog2(NarrowChunks);
  localparam int unsigned WideStage = $clog2(NumPe);
  localparam int unsigned NarrowStage = $clog2(SlotPe);
  localparam int unsigned AlphaEntries = NMax - 2;
  localparam int unsigned StoredStages = LogNMax - 1;
  localparam int unsigned MergeTop = 5;
  localparam int unsigned MergeWidth = 1 << (MergeTop - 1);
  localparam int unsigned MergeFirst = 1 << MergeTop;

  typedef logic [SlotIdxWidth-1:0] slot_t;
  typedef logic [PenaltyWidth-1:0] penalty_t;

  // chunks of a step out of stage s, 64 or 8 llrs a cycle
  function automatic int unsigned wide_chunks(input int unsigned stage);
    return stage - 1 > WideStage ? 1 << (stage - 1 - WideStage) : 1;
  endfunction

  function automatic int unsigned narrow_chunks(input int unsigned stage);
    return stage - 1 > NarrowStage ? 1 << (stage - 1 - NarrowStage) : 1;
  endfunction

  // llrs per chunk of a step out of stage s
  function automatic int unsigned wide_lanes(input int unsigned stage);
    return stage - 1 > WideStage ? NumPe : 1 << (stage - 1);
  endfunction

  function automatic int unsigned narrow_lanes(input int unsigned stage);
    return stage - 1 > NarrowStage ? SlotPe : 1 << (stage - 1);
  endfunction

  // max(0, -alpha) of one rate-0 llr from the element's operands, with f decided by the same sign
  // compares as in the element and the negated sums of g formed directly
  function automatic mag_t rate0_penalty(input logic g, input logic beta, input llr_t a,
                                         input llr_t b);
    logic signed [LlrWidth:0] a_wide;
    logic signed [LlrWidth:0] b_wide;
    logic signed [LlrWidth:0] sum;
    logic signed [LlrWidth:0] diff;
    logic signed [LlrWidth:0] value;
    logic a_sign;
    logic b_sign;
    logic a_smaller;
    mag_t a_mag;
    mag_t b_mag;

    a_wide = (LlrWidth + 1)'(a);
    b_wide = (LlrWidth + 1)'(b);
    a_sign = a[LlrWidth-1];
    b_sign = b[LlrWidth-1];
    sum = b_wide + a_wide;
    diff = b_wide - a_wide;
    a_mag = a_sign ? mag_t'(-a) : mag_t'(a);
    b_mag = b_sign ? mag_t'(-b) : mag_t'(b);
    unique case ({
      a_sign, b_sign
    })
      2'b00:   a_smaller = !diff[LlrWidth];
      2'b01:   a_smaller = sum[LlrWidth];
      2'b10:   a_smaller = !sum[LlrWidth];
      default: a_smaller = diff[LlrWidth];
    endcase

    if (!g) begin
      if (a_sign == b_sign) begin
        return '0;
      end
      return a_smaller ? a_mag : b_mag;
    end

    value = beta ? a_wide - b_wide : -a_wide - b_wide;
    if (value[LlrWidth]) begin
      return '0;
    end
    if (value[LlrWidth-1]) begin
      return mag_t'(LlrMax);
    end
    return value[MagWidth-1:0];
  endfunction

  // step controls, decoded a cycle ahead
  logic step_valid_q;
  logic step_g_q;
  logic step_merge_q;
  logic step_merge_g_q;
  logic step_rate0_q;
  logic flip_leaf_q;
  logic list_leaf_q;
  logic [BitIdxWidth-1:0] step_leaf_index_q;
  logic [LogNMax:1][WideChunks-1:0] read_beta_wide_q;
  logic [LogNMax:1][NarrowChunks-1:0] read_beta_q;
  logic [MergeTop:1] read_second_q;
  logic [StoredStages:1][NarrowChunks-1:0] write_narrow_q;
  logic [StoredStages:1][WideChunks-1:0] write_wide_q;
  logic [MergeTop-1:1] write_second_q;
  logic [StoredStages:1] write_stage_q;
  logic [NarrowChunks-1:0] next_chunk;

  // reads of the next step, whose operands are fetched in this cycle
  logic [StoredStages:1][NarrowChunks-1:0] read_narrow;
  logic [StoredStages:1][WideChunks-1:0] read_wide;

  always_comb begin
    for (int unsigned c = 0; c < NarrowChunks; c++) begin
      next_chunk[c] = next_chunk_i == ChunkWidth'(c);
    end
    for (int unsigned s = 1; s <= StoredStages; s++) begin
      for (int unsigned c = 0; c < NarrowChunks; c++) begin
        read_narrow[s][c] = !next_root_i && !next_wide_i && next_read_src_i[s] && next_chunk[c];
      end
      for (int unsigned c = 0; c < WideChunks; c++) begin
        read_wide[s][c] = !next_root_i && next_wide_i && next_read_src_i[s] && next_chunk[c];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_q <= 1'b0;
      step_g_q <= 1'b0;
      step_merge_q <= 1'b0;
      step_merge_g_q <= 1'b0;
      step_rate0_q <= 1'b0;
      flip_leaf_q <= 1'b0;
      list_leaf_q <= 1'b0;
      step_leaf_index_q <= '0;
      read_beta_wide_q <= '0;
      read_beta_q <= '0;
      read_second_q <= '0;
      write_narrow_q <= '0;
      write_wide_q <= '0;
      write_second_q <= '0;
      write_stage_q <= '0;
    end else begin
      step_valid_q <= next_valid_i;
      step_g_q <= next_g_i;
      step_merge_q <= next_merge_i;
      step_merge_g_q <= next_merge_g_i;
      step_rate0_q <= next_valid_i && next_rate0_i;
      flip_leaf_q <= next_valid_i && next_leaf_i && !list_i;
      list_leaf_q <= next_valid_i && next_leaf_i && list_i;
      step_leaf_index_q <= next_leaf_index_i;
      for (int unsigned s = 1; s <= StoredStages; s++) begin
        for (int unsigned c = 0; c < NarrowChunks; c++) begin
          write_narrow_q[s][c] <= next_valid_i && !next_wide_i && next_src_i[s+1] && next_chunk[c];
        end
        for (int unsigned c = 0; c < WideChunks; c++) begin
          write_wide_q[s][c] <= next_valid_i && next_wide_i && next_src_i[s+1] && next_chunk[c];
        end
        write_stage_q[s] <= next_valid_i && next_src_i[s+1];
      end
      for (int unsigned s = 1; s <= LogNMax; s++) begin
        for (int unsigned c = 0; c < WideChunks; c++) begin
          read_beta_wide_q[s][c] <= !next_beta_zero_i && next_wide_i && next_src_i[s] &&
              next_chunk[c];
        end
        for (int unsigned c = 0; c < NarrowChunks; c++) begin
          read_beta_q[s][c] <= !next_beta_zero_i && !next_wide_i && next_src_i[s] && next_chunk[c];
        end
      end
      for (int unsigned x = 1; x <= MergeTop; x++) begin
        read_second_q[x] <= next_src_i[x+1];
      end
      for (int unsigned x = 1; x < MergeTop; x++) begin
        write_second_q[x] <= next_valid_i && next_src_i[x+2] && next_merge_i;
      end
    end
  end

  // root operands of the first step, chunk 0 of both sets, so the set chosen late in the start
  // cycle only drives the select at the registers
  llr_t [NumSets-1:0][NumPe-1:0] first_a;
  llr_t [NumSets-1:0][NumPe-1:0] first_b;

  for (genvar k = 0; k < NumSets; k++) begin : g_first_set
    ff_sc_root #(
        .Lanes(NumPe)
    ) u_first (
        .chan_i        (chan_i[k]),
        .log_n_onehot_i(set_log_n_onehot_i[k]),
        .chunk_i       (WideChunks'(1)),
        .a_o           (first_a[k]),
        .b_o           (first_b[k])
    );
  end

  // later root operands from the attempt's set; a narrow step gives every slot the same eight
  llr_t [  NMax-1:0] chan;
  llr_t [ NumPe-1:0] wide_a;
  llr_t [ NumPe-1:0] wide_b;
  llr_t [SlotPe-1:0] narrow_a;
  llr_t [SlotPe-1:0] narrow_b;

  assign chan = chan_i[set_i];

  ff_sc_root #(
      .Lanes(NumPe)
  ) u_wide_root (
      .chan_i        (chan),
      .log_n_onehot_i(log_n_onehot_i),
      .chunk_i       (next_chunk[WideChunks-1:0]),
      .a_o           (wide_a),
      .b_o           (wide_b)
  );

  ff_sc_root #(
      .Lanes(SlotPe)
  ) u_narrow_root (
      .chan_i        (chan),
      .log_n_onehot_i(log_n_onehot_i),
      .chunk_i       (next_chunk),
      .a_o           (narrow_a),
      .b_o           (narrow_b)
  );

  // stage slices and the pointer table
  // slot q writes only slice q and reads stage s from the slice that its stage-s pointer names,
  // so no llr is ever copied; wide steps and pairs use slice 0 alone
  llr_t [NumSlots-1:0][AlphaEntries-1:0] slice_q;
  slot_t [NumSlots-1:0][StoredStages:1] pointer_q;

  // narrow operands: (stage, chunk) picked inside each slice, then each slot picks its slice
  llr_t [NumSlots-1:0][SlotPe-1:0] slice_a;
  llr_t [NumSlots-1:0][SlotPe-1:0] slice_b;

  always_comb begin
    for (int unsigned k = 0; k < NumSlots; k++) begin
      for (int unsigned e = 0; e < SlotPe; e++) begin
        slice_a[k][e] = '0;
        slice_b[k][e] = '0;
        for (int unsigned s = 1; s <= StoredStages; s++) begin
          if (e < narrow_lanes(s)) begin
            for (int unsigned c = 0; c < narrow_chunks(s); c++) begin
              slice_a[k][e] |= {LlrWidth{read_narrow[s][c]}} & slice_q[k][alpha_offset(
                  s
              )+c*SlotPe+e];
              slice_b[k][e] |= {LlrWidth{read_narrow[s][c]}} & slice_q[k][alpha_offset(
                  s
              )+(1<<(s-1))+c*SlotPe+e];
            end
          end
        end
      end
    end
  end

  // each slot's source slice, from the pointer table as the next step finds it
  slot_t [NumSlots-1:0][StoredStages:1] pointer_d;
  slot_t [NumSlots-1:0] source_slice;
  llr_t [NumSlots-1:0][SlotPe-1:0] slot_a;
  llr_t [NumSlots-1:0][SlotPe-1:0] slot_b;

  // the start's reset of the rows is left out, since the first step reads the channel
  slot_t [NumSlots-1:0][StoredStages:1] pointer_next;

  always_comb begin
    pointer_next = pointer_q;
    if (select_i) begin
      for (int unsigned r = 0; r < NumSlots; r++) begin
        pointer_next[r] = pointer_q[slot_parent_i[r]];
      end
    end else begin
      for (int unsigned x = 1; x <= StoredStages; x++) begin
        if (write_stage_q[x]) begin
          for (int unsigned q = 0; q < NumSlots; q++) begin
            pointer_next[q][x] = slot_t'(q);
          end
        end
      end
    end
    for (int unsigned p = 0; p < NumSlots; p++) begin
      source_slice[p] = '0;
      for (int unsigned s = 1; s <= StoredStages; s++) begin
        source_slice[p] |= {SlotIdxWidth{next_read_src_i[s]}} & pointer_next[p][s];
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NumSlots; p++) begin
      for (int unsigned e = 0; e < SlotPe; e++) begin
        slot_a[p][e] = '0;
        slot_b[p][e] = '0;
        for (int unsigned k = 0; k < NumSlots; k++) begin
          slot_a[p][e] |= {LlrWidth{source_slice[p] == slot_t'(k)}} & slice_a[k][e];
          slot_b[p][e] |= {LlrWidth{source_slice[p] == slot_t'(k)}} & slice_b[k][e];
        end
      end
    end
  end

  // wide operands, slot 0 alone in slice 0
  llr_t [NumPe-1:0] lone_a;
  llr_t [NumPe-1:0] lone_b;

  always_comb begin
    for (int unsigned i = 0; i < NumPe; i++) begin
      lone_a[i] = '0;
      lone_b[i] = '0;
      for (int unsigned s = 1; s <= StoredStages; s++) begin
        if (i < wide_lanes(s)) begin
          for (int unsigned c = 0; c < wide_chunks(s); c++) begin
            lone_a[i] |= {LlrWidth{read_wide[s][c]}} & slice_q[0][alpha_offset(s)+c*NumPe+i];
            lone_b[i] |= {LlrWidth{read_wide[s][c]}} & slice_q[0][alpha_offset(
                s
            )+(1<<(s-1))+c*NumPe+i];
          end
        end
      end
    end
  end

  // partial sums, of slot 0 on all 64 lanes in a wide step and of every slot in a narrow one
  logic [NumPe-1:0] wide_beta;
  logic [NumSlots-1:0][SlotPe-1:0] slot_beta;

  always_comb begin
    for (int unsigned i = 0; i < NumPe; i++) begin
      wide_beta[i] = 1'b0;
      for (int unsigned s = 1; s <= LogNMax; s++) begin
        if (i < wide_lanes(s)) begin
          for (int unsigned c = 0; c < wide_chunks(s); c++) begin
            wide_beta[i] |= read_beta_wide_q[s][c] && beta_i[0][beta_offset(s)+c*NumPe+i];
          end
        end
      end
    end
    for (int unsigned p = 0; p < NumSlots; p++) begin
      for (int unsigned e = 0; e < SlotPe; e++) begin
        slot_beta[p][e] = 1'b0;
        for (int unsigned s = 1; s <= LogNMax; s++) begin
          if (e < narrow_lanes(s)) begin
            for (int unsigned c = 0; c < narrow_chunks(s); c++) begin
              slot_beta[p][e] |= read_beta_q[s][c] && beta_i[p][beta_offset(s)+c*SlotPe+e];
            end
          end
        end
      end
    end
  end

  // elements, group p on slot p in a narrow step
  llr_t [ NumPe-1:0] pe_out;
  mag_t [ NumPe-1:0] pe_penalty;

  // operands that this step writes and the next step reads come from the elements, which only
  // happens for the first chunk of a step out of the node just stepped into, or out of the node
  // that a pair lands in, whose llrs leave elements 32 to 47
  logic [SlotPe-1:0] forward_narrow_a;
  logic [SlotPe-1:0] forward_narrow_b;
  logic [ NumPe-1:0] forward_wide_a;
  logic [ NumPe-1:0] forward_wide_b;
  logic [ NumPe-1:0] forward_second;
  llr_t [ NumPe-1:0] forward_b;
  llr_t [ NumPe-1:0] second_a;
  llr_t [ NumPe-1:0] second_b;

  always_comb begin
    forward_narrow_a = '0;
    forward_narrow_b = '0;
    forward_wide_a   = '0;
    forward_wide_b   = '0;
    forward_second   = '0;
    second_a         = '0;
    second_b         = '0;
    for (int unsigned s = 1; s <= StoredStages; s++) begin
      for (int unsigned c = 0; c < narrow_chunks(s); c++) begin
        for (int unsigned e = 0; e < narrow_lanes(s); e++) begin
          forward_narrow_a[e] |= write_narrow_q[s][c] && read_narrow[s][c];
          if ((1 << (s - 1)) >= SlotPe) begin
            forward_narrow_b[e] |= write_narrow_q[s][(1<<(s-1))/SlotPe+c] && read_narrow[s][c];
          end else begin
            forward_narrow_b[e] |= write_narrow_q[s][0] && read_narrow[s][0];
          end
        end
      end
      for (int unsigned c = 0; c < wide_chunks(s); c++) begin
        for (int unsigned i = 0; i < wide_lanes(s); i++) begin
          forward_wide_a[i] |= write_wide_q[s][c] && read_wide[s][c];
          if ((1 << (s - 1)) >= NumPe) begin
            forward_wide_b[i] |= write_wide_q[s][(1<<(s-1))/NumPe+c] && read_wide[s][c];
          end else begin
            forward_wide_b[i] |= write_wide_q[s][0] && read_wide[s][0];
          end
        end
      end
    end
    for (int unsigned i = 0; i < (1 << (MergeTop - 2)); i++) begin
      second_a[i] = pe_out[MergeFirst+i];
    end
    for (int unsigned x = 1; x < MergeTop; x++) begin
      for (int unsigned i = 0; i < (1 << (x - 1)); i++) begin
        forward_second[i] |= write_second_q[x] && read_wide[x][0];
        second_b[i] |= {LlrWidth{write_second_q[x] && read_wide[x][0]}} &
            pe_out[MergeFirst+(1<<(x-1))+i];
      end
    end

    // below a full chunk the b half sits in the upper lanes of the same group
    for (int unsigned p = 0; p < NumSlots; p++) begin
      for (int unsigned e = 0; e < SlotPe; e++) begin
        forward_b[p*SlotPe+e] = pe_out[p*SlotPe+e];
        for (int unsigned s = 1; s <= StoredStages; s++) begin
          if (next_wide_i && (1 << (s - 1)) < NumPe && p * SlotPe + e < (1 << (s - 1))) begin
            if (next_read_src_i[s]) forward_b[p*SlotPe+e] = pe_out[(1<<(s-1))+p*SlotPe+e];
          end
          if (!next_wide_i && (1 << (s - 1)) < SlotPe && e < (1 << (s - 1))) begin
            if (next_read_src_i[s]) forward_b[p*SlotPe+e] = pe_out[p*SlotPe+(1<<(s-1))+e];
          end
        end
      end
    end
  end

  // operand registers, loaded in the cycle before their step
  llr_t [NumPe-1:0] operand_a_q;
  llr_t [NumPe-1:0] operand_b_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < NumSlots; p++) begin
      for (int unsigned e = 0; e < SlotPe; e++) begin
        if (next_first_i) begin
          operand_a_q[p*SlotPe+e] <= first_a[next_set_i][p*SlotPe+e];
          operand_b_q[p*SlotPe+e] <= first_b[next_set_i][p*SlotPe+e];
        end else if (next_root_i) begin
          operand_a_q[p*SlotPe+e] <= next_wide_i ? wide_a[p*SlotPe+e] : narrow_a[e];
          operand_b_q[p*SlotPe+e] <= next_wide_i ? wide_b[p*SlotPe+e] : narrow_b[e];
        end else if (next_wide_i) begin
          if (forward_second[p*SlotPe+e]) begin
            operand_a_q[p*SlotPe+e] <= second_a[p*SlotPe+e];
            operand_b_q[p*SlotPe+e] <= second_b[p*SlotPe+e];
          end else begin
            operand_a_q[p*SlotPe+e] <= forward_wide_a[p*SlotPe+e] ? pe_out[p*SlotPe+e] :
                lone_a[p*SlotPe+e];
            operand_b_q[p*SlotPe+e] <= forward_wide_b[p*SlotPe+e] ? forward_b[p*SlotPe+e] :
                lone_b[p*SlotPe+e];
          end
        end else begin
          operand_a_q[p*SlotPe+e] <= forward_narrow_a[e] ? pe_out[p*SlotPe+e] : slot_a[p][e];
          operand_b_q[p*SlotPe+e] <= forward_narrow_b[e] ? forward_b[p*SlotPe+e] : slot_b[p][e];
        end
      end
    end
  end

  // in a paired cycle elements 32 to 47 take the second operation on the outputs of elements 0
  // to 31, which is always f or a g next to a rate-0 sibling, so its partial sums are zero
  llr_t [MergeWidth-1:0] pair_b;

  always_comb begin
    for (int unsigned i = 0; i < MergeWidth; i++) begin
      pair_b[i] = '0;
      for (int unsigned x = 1; x <= MergeTop; x++) begin
        if (i < (1 << (x - 1))) begin
          pair_b[i] |= {LlrWidth{read_second_q[x]}} & pe_out[i+(1<<(x-1))];
        end
      end
    end
  end

  for (genvar p = 0; p < NumSlots; p++) begin : g_group
    for (genvar e = 0; e < SlotPe; e++) begin : g_pe
      localparam int unsigned Index = p * SlotPe + e;

      logic g;
      logic beta;
      llr_t a;
      llr_t b;

      if (Index >= MergeFirst && Index < MergeFirst + MergeWidth) begin : g_second
        assign g    = step_merge_q ? step_merge_g_q : step_g_q;
        assign beta = !step_merge_q && (wide_beta[Index] || slot_beta[p][e]);
        assign a    = step_merge_q ? pe_out[Index-MergeFirst] : operand_a_q[Index];
        assign b    = step_merge_q ? pair_b[Index-MergeFirst] : operand_b_q[Index];
      end else begin : g_first
        assign g    = step_g_q;
        assign beta = wide_beta[Index] || slot_beta[p][e];
        assign a    = operand_a_q[Index];
        assign b    = operand_b_q[Index];
      end

      ff_sc_pe u_pe (
          .g_i   (g),
          .beta_i(beta),
          .a_i   (a),
          .b_i   (b),
          .llr_o (pe_out[Index])
      );

      // formed beside the element so that the penalty sum waits neither for the element's
      // output nor for the buffers of its fan-out into the slices; no pair is taken in list mode
      assign pe_penalty[Index] = rate0_penalty(
          step_g_q, slot_beta[p][e], operand_a_q[Index], operand_b_q[Index]
      );
    end
  end

  // slice writes: a narrow step writes every slice, a wide step and the second operation of a
  // pair slice 0 alone
  logic [NumSlots-1:0][AlphaEntries-1:0] slice_write;
  llr_t [NumSlots-1:0][AlphaEntries-1:0] slice_data;

  // entry o of stage x takes lane o of its chunk; the enables are one-hot, so the data is an
  // and-or of the element outputs
  for (genvar k = 0; k < NumSlots; k++) begin : g_slice
    for (genvar x = 1; x <= StoredStages; x++) begin : g_stage
      for (genvar o = 0; o < (1 << x); o++) begin : g_entry
        localparam int unsigned Entry = alpha_offset(x) + o;

        logic narrow;
        logic wide;
        logic second;

        assign narrow = write_narrow_q[x][o/SlotPe];
        if (k == 0) begin : g_lone
          assign wide = write_wide_q[x][o/NumPe];
        end else begin : g_shared
          assign wide = 1'b0;
        end
        if (k == 0 && x < MergeTop) begin : g_pair
          assign second = write_second_q[x];
        end else begin : g_single
          assign second = 1'b0;
        end

        assign slice_write[k][Entry] = narrow || wide || second;
        assign slice_data[k][Entry] = {LlrWidth{narrow}} & pe_out[k*SlotPe+o%SlotPe] |
            {LlrWidth{wide}} & pe_out[o%NumPe] | {LlrWidth{second}} & pe_out[MergeFirst+o%MergeWidth];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < NumSlots; k++) begin
      for (int unsigned j = 0; j < AlphaEntries; j++) begin
        if (slice_write[k][j]) begin
          slice_q[k][j] <= slice_data[k][j];
        end
      end
    end
  end

  // a slot points each stage it writes at its own slice, and takes its parent's row at selection
  always_comb begin
    pointer_d = pointer_next;
    if (start_i) begin
      for (int unsigned q = 0; q < NumSlots; q++) begin
        pointer_d[q] = {StoredStages{slot_t'(q)}};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned q = 0; q < NumSlots; q++) begin
        pointer_q[q] <= {StoredStages{slot_t'(q)}};
      end
    end else begin
      pointer_q <= pointer_d;
    end
  end

  // leaf llrs and rate-0 penalties, each from element 0 of a group and the group's eight; the
  // leaf of a pair leaves element 32
  always_comb begin
    for (int unsigned p = 0; p < NumSlots; p++) begin
      leaf_llr_o[p] = pe_out[p*SlotPe];
      penalty_o[p]  = '0;
      for (int unsigned e = 0; e < SlotPe; e++) begin
        penalty_o[p] += penalty_t'(pe_penalty[p*SlotPe+e]);
      end
    end
    if (step_merge_q) begin
      leaf_llr_o[0] = pe_out[MergeFirst];
    end
  end

  assign flip_leaf_o = flip_leaf_q;
  assign list_leaf_o = list_leaf_q;
  assign leaf_index_o = step_leaf_index_q;
  assign penalty_valid_o = step_rate0_q;

`ifndef SYNTHESIS
  a_src_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_valid_i |-> $onehot(next_src_i));
  a_length_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_valid_i && next_root_i |-> $onehot(
      log_n_onehot_i
  ) || next_first_i);
  a_merge_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      next_valid_i && next_merge_i |-> !next_src_i[1] && next_src_i[LogNMax:MergeTop+2] == '0);
  a_merge_wide :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      next_valid_i && next_merge_i |-> next_wide_i && !next_root_i && !next_rate0_i && !list_i);
  a_no_step_at_selection :
  assert property (@(posedge clk_i) disable iff (!rst_ni) select_i |-> !step_valid_q);
  a_wide_writes_slice_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_wide_q != '0 || write_second_q != '0 |-> write_narrow_q == '0 && !step_rate0_q);
  a_one_stage_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(write_stage_q));
  for (genvar x = 1; x <= StoredStages; x++) begin : g_check_stage
    a_own_slice_written :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        write_stage_q[x] && !start_i |=> pointer_q[NumSlots-1][x] == slot_t'(NumSlots - 1));
  end

  // entries written since the attempt's start, per slice; every entry a step reads must be one,
  // so no llr of an earlier attempt or of the other mode is ever used
  logic [NumSlots-1:0][AlphaEntries-1:0] fresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
    end else if (start_i) begin
      fresh_q <= '0;
    end else begin
      fresh_q <= fresh_q | slice_write;
    end
  end

  // the operands of a step equal what its slices hold by then, so the forwarding is checked
  // against a plain read
  logic [StoredStages:1][NarrowChunks-1:0] check_narrow_q;
  logic [StoredStages:1][  WideChunks-1:0] check_wide_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_narrow_q <= '0;
      check_wide_q   <= '0;
    end else begin
      check_narrow_q <= next_valid_i ? read_narrow : '0;
      check_wide_q   <= next_valid_i ? read_wide : '0;
    end
  end

  for (genvar i = 0; i < NumPe; i++) begin : g_check_wide
    llr_t plain_a;
    llr_t plain_b;
    logic stale;

    always_comb begin
      int unsigned entry;
      entry   = 0;
      plain_a = '0;
      plain_b = '0;
      stale   = 1'b0;
      for (int unsigned s = 1; s <= StoredStages; s++) begin
        if (i < wide_lanes(s)) begin
          for (int unsigned c = 0; c < wide_chunks(s); c++) begin
            plain_a |= {LlrWidth{check_wide_q[s][c]}} & slice_q[0][alpha_offset(s)+c*NumPe+i];
            plain_b |= {LlrWidth{check_wide_q[s][c]}} & slice_q[0][alpha_offset(
                s
            )+(1<<(s-1))+c*NumPe+i];
            entry = alpha_offset(s) + c * NumPe + i;
            stale |= check_wide_q[s][c] && !(fresh_q[0][entry] && fresh_q[0][entry+(1<<(s-1))]);
          end
        end
      end
    end

    a_wide_operands :
    assert property (@(posedge clk_i) disable iff (!rst_ni) check_wide_q != '0 && !$isunknown(
        plain_a
    ) |-> operand_a_q[i] == plain_a && operand_b_q[i] == plain_b);
    a_wide_fresh :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !stale);
  end

  for (genvar r = 0; r < NumSlots; r++) begin : g_check_slot
    slot_t [StoredStages:1] parent_row;
    slot_t [StoredStages:1] parent_row_q;
    llr_t [SlotPe-1:0] plain_a;
    llr_t [SlotPe-1:0] plain_b;
    logic [SlotPe-1:0] stale;

    // the expected row is kept in a register rather than read through $past, which one simulator
    // samples wrongly for this indexed read
    assign parent_row = pointer_q[slot_parent_i[r]];

    always_ff @(posedge clk_i) begin
      parent_row_q <= parent_row;
    end

    always_comb begin
      int unsigned entry;
      entry = 0;
      for (int unsigned e = 0; e < SlotPe; e++) begin
        plain_a[e] = '0;
        plain_b[e] = '0;
        stale[e]   = 1'b0;
        for (int unsigned s = 1; s <= StoredStages; s++) begin
          if (e < narrow_lanes(s)) begin
            for (int unsigned c = 0; c < narrow_chunks(s); c++) begin
              plain_a[e] |= {LlrWidth{check_narrow_q[s][c]}} &
                  slice_q[pointer_q[r][s]][alpha_offset(
                  s
              )+c*SlotPe+e];
              plain_b[e] |= {LlrWidth{check_narrow_q[s][c]}} &
                  slice_q[pointer_q[r][s]][alpha_offset(
                  s
              )+(1<<(s-1))+c*SlotPe+e];
              entry = alpha_offset(s) + c * SlotPe + e;
              stale[e] |= check_narrow_q[s][c] && !(fresh_q[pointer_q[r][s]][entry] &&
                  fresh_q[pointer_q[r][s]][entry+(1<<(s-1))]);
            end
          end
        end
      end
    end

    a_narrow_operands :
    assert property (@(posedge clk_i) disable iff (!rst_ni) check_narrow_q != '0 && !$isunknown(
        plain_a
    ) |-> operand_a_q[r*SlotPe+:SlotPe] == plain_a && operand_b_q[r*SlotPe+:SlotPe] == plain_b);
    a_narrow_fresh :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stale == '0);

    a_row_copied :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        select_i && !start_i |=> pointer_q[r] == parent_row_q);
  end

  // partial sums that a g step takes in this cycle, per slot, which the core checks against the
  // freshness of the partial-sum store
  logic [NumSlots-1:0][NMax-2:0] beta_read;

  always_comb begin
    beta_read = '0;
    for (int unsigned s = 1; s <= LogNMax; s++) begin
      for (int unsigned i = 0; i < wide_lanes(s); i++) begin
        for (int unsigned c = 0; c < wide_chunks(s); c++) begin
          if (step_valid_q && step_g_q && read_beta_wide_q[s][c]) begin
            beta_read[0][beta_offset(s)+c*NumPe+i] = 1'b1;
          end
        end
      end
      for (int unsigned p = 0; p < NumSlots; p++) begin
        for (int unsigned e = 0; e < narrow_lanes(s); e++) begin
          for (int unsigned c = 0; c < narrow_chunks(s); c++) begin
            if (step_valid_q && step_g_q && read_beta_q[s][c]) begin
              beta_read[p][beta_offset(s)+c*SlotPe+e] = 1'b1;
            end
          end
        end
      end
    end
  end

  for (genvar i = 0; i < NumPe; i++) begin : g_check_pe
    a_penalty_of_output :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        step_rate0_q |-> pe_penalty[i] == (pe_out[i][LlrWidth-1] ? mag_t'(-pe_out[i]) : '0));
  end

  a_leaf_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flip_leaf_q || list_leaf_q |-> step_valid_q);
  a_leaf_llr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flip_leaf_q || list_leaf_q |-> leaf_llr_o[0] != llr_t'(8'h80));
`endif

endmodule
