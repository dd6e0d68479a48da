module ff_list_crc
  import ff_pkg::*;
  import ff_tables_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          start_i,
    input  logic                                          halt_i,
    input  logic     [      KWidth-1:0]                   k_i,
    input  logic     [      AWidth-1:0]                   a_i,
    input  logic     [      CrcLen-1:0]                   crc_ones_i,
    input  logic     [        KMax-1:0][   RoleWidth-1:0] roles_i,
    input  ff_rnti_t [     NumRnti-1:0]                   rnti_i,
    input  logic                                          split_i,
    output logic     [    NumSlots-1:0][             1:0] child_fail_o,
    output logic                                          last_o,
    input  logic                                          select_i,
    input  logic     [    NumSlots-1:0][SlotIdxWidth-1:0] slot_parent_i,
    input  logic     [    NumSlots-1:0]                   slot_bit_i,
    input  logic     [SlotIdxWidth-1:0]                   winner_i,
    output logic     [RntiIdxWidth-1:0]                   rnti_idx_o,
    output logic     [        AMax-1:0]                   payload_o
);

  localparam int unsigned CrcIdxWidth = $clog2(CrcLen);
  localparam int unsigned ColumnCount = $size(FF_CRC_COL);
  localparam int unsigned ColumnIdxWidth = $clog2(ColumnCount);
  localparam int unsigned RntiTailBase = CrcLen - 1;
  localparam int unsigned RntiPosWidth = $clog2(RntiWidth);

  typedef enum logic [1:0] {
    ListCrcIdle,
    ListCrcPrime,
    ListCrcFill,
    ListCrcRun
  } list_crc_state_e;

  // a split's role after the first lookup
  typedef struct packed {
    logic                      payload;
    logic [RoleWidth-1:0]      role;
    logic                      column_valid;
    logic [ColumnIdxWidth-1:0] column_idx;
    logic                      plain;
    logic [CrcLen-1:0]         select;
    logic [NumRnti-1:0]        rnti_bits;
    logic                      last;
  } split_role_t;

  // a split's role with its generator column
  typedef struct packed {
    logic                 payload;
    logic [RoleWidth-1:0] role;
    logic [CrcLen-1:0]    column;
    logic                 plain;
    logic [CrcLen-1:0]    select;
    logic [NumRnti-1:0]   rnti_bits;
    logic                 last;
  } split_info_t;

  function automatic split_role_t role_of(input logic [RoleWidth-1:0] role,
                                          input logic [AWidth-1:0] a, input logic last,
                                          input ff_rnti_t [NumRnti-1:0] rnti);
    split_role_t result;
    logic [AWidth:0] column_idx;
    logic [RoleWidth-1:0] crc_idx;
    logic [RntiPosWidth-1:0] rnti_pos;

    result = '0;
    result.role = role;
    result.last = last;
    result.payload = role < a;

    column_idx = {1'b0, a} + (AWidth + 1)'(CrcLen - 1) - (AWidth + 1)'(role);
    result.column_valid = result.payload && (column_idx < (AWidth + 1)'(ColumnCount));
    result.column_idx = ColumnIdxWidth'(column_idx);

    crc_idx = role - a;
    if (!result.payload && (crc_idx < RoleWidth'(CrcLen))) begin
      result.select = CrcLen'(1) << CrcIdxWidth'(crc_idx);
      result.plain = crc_idx < RoleWidth'(CrcPlainBits);
      rnti_pos = RntiPosWidth'(RntiTailBase - int'(crc_idx));
      for (int r = 0; r < NumRnti; r++) begin
        result.rnti_bits[r] = rnti[r].rnti[rnti_pos];
      end
    end
    return result;
  endfunction

  function automatic split_info_t info_of(input split_role_t role);
    split_info_t info;

    info.payload = role.payload;
    info.role = role.role;
    info.column = role.column_valid ? FF_CRC_COL[role.column_idx] : '0;
    info.plain = role.plain;
    info.select = role.select;
    info.rnti_bits = role.rnti_bits;
    info.last = role.last;
    return info;
  endfunction

  list_crc_state_e state_q, state_d;

  logic [AWidth-1:0] a_q;
  logic [KWidth-1:0] k_q;
  logic [KWidth:0] fetch_idx_q;
  logic [RoleWidth-1:0] role_next_q;
  split_role_t role_q;
  split_info_t info_q;

  logic [NumSlots-1:0][CrcLen-1:0] syndrome_q;
  logic [NumSlots-1:0][NumRnti-1:0] mask_q;
  logic [NumSlots-1:0][AMax-1:0] payload_q;
  logic [NumSlots-1:0] parity_q;
  logic [SlotIdxWidth-1:0] winner_q;

  logic fold;

  assign fold = (state_q == ListCrcRun) && select_i;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      ListCrcIdle:  ;
      ListCrcPrime: state_d = ListCrcFill;
      ListCrcFill:  state_d = ListCrcRun;
      ListCrcRun:   ;
    endcase
    if (halt_i) state_d = ListCrcIdle;
    if (start_i) state_d = ListCrcPrime;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ListCrcIdle;
    end else begin
      state_q <= state_d;
    end
  end

  // role prefetch
  // the role and column tables take a cycle each, so the pipe fills in the prime and fill cycles
  // and then moves on at each selection, which has the next split's role ready in c + 3
  logic [RoleWidth-1:0] role_fetch;
  logic advance;

  always_comb begin
    role_fetch = '0;
    if (fetch_idx_q < (KWidth + 1)'(KMax)) begin
      role_fetch = roles_i[fetch_idx_q[KWidth-1:0]];
    end
  end

  assign advance = (state_q == ListCrcFill) || fold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_q <= '0;
      k_q <= '0;
      fetch_idx_q <= '0;
      role_next_q <= '0;
      role_q <= '0;
      info_q <= '0;
    end else if (state_q == ListCrcPrime) begin
      a_q <= a_i;
      k_q <= k_i;
      fetch_idx_q <= (KWidth + 1)'(2);
      role_next_q <= roles_i[1];
      role_q <= role_of(roles_i[0], a_i, k_i == KWidth'(1), rnti_i);
    end else if (advance) begin
      fetch_idx_q <= fetch_idx_q + 1'b1;
      role_next_q <= role_fetch;
      role_q <= role_of(role_next_q, a_q, fetch_idx_q == {1'b0, k_q}, rnti_i);
      info_q <= info_of(role_q);
    end
  end

  // outcomes of the split in c, from the registers alone
  logic [NumSlots-1:0] parity;

  always_comb begin
    for (int p = 0; p < NumSlots; p++) begin
      parity[p] = ^(syndrome_q[p] & info_q.select);
      for (int d = 0; d < 2; d++) begin
        logic agree;
        agree = parity[p] ^ 1'(d);
        child_fail_o[p][d] = 1'b0;
        if (!info_q.payload && info_q.plain) begin
          child_fail_o[p][d] = agree;
        end else if (!info_q.payload) begin
          child_fail_o[p][d] = (mask_q[p] & ~(info_q.rnti_bits ^{NumRnti{agree}})) == '0;
        end
      end
    end
  end

  assign last_o = (state_q == ListCrcRun) && info_q.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_q <= '0;
    end else if (split_i) begin
      parity_q <= parity;
    end
  end

  // slot r takes its parent's state with its own bit folded in
  logic [AMax-1:0] role_hit;
  logic [NumSlots-1:0][CrcLen-1:0] syndrome_d;
  logic [NumSlots-1:0][NumRnti-1:0] mask_d;
  logic [NumSlots-1:0][AMax-1:0] payload_d;

  always_comb begin
    for (int j = 0; j < AMax; j++) begin
      role_hit[j] = info_q.payload && (info_q.role == RoleWidth'(j));
    end
  end

  always_comb begin
    for (int r = 0; r < NumSlots; r++) begin
      logic [SlotIdxWidth-1:0] parent;
      logic decided;
      parent = slot_parent_i[r];
      decided = slot_bit_i[r];

      syndrome_d[r] = syndrome_q[parent];
      if (info_q.payload && decided) syndrome_d[r] = syndrome_q[parent] ^ info_q.column;

      mask_d[r] = mask_q[parent];
      if (!info_q.payload && !info_q.plain) begin
        mask_d[r] = mask_q[parent] & ~(info_q.rnti_bits ^{NumRnti{parity_q[parent] ^ decided}});
      end

      payload_d[r] = (payload_q[parent] & ~role_hit) | (role_hit & {AMax{decided}});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      syndrome_q <= '0;
      mask_q <= '0;
      payload_q <= '0;
    end else if (state_q == ListCrcPrime) begin
      for (int r = 0; r < NumSlots; r++) begin
        syndrome_q[r] <= crc_ones_i;
        for (int i = 0; i < NumRnti; i++) begin
          mask_q[r][i] <= rnti_i[i].enable;
        end
      end
      payload_q <= '0;
    end else if (fold) begin
      syndrome_q <= syndrome_d;
      mask_q <= mask_d;
      payload_q <= payload_d;
    end
  end

  // winner's verdict fields
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      winner_q <= '0;
    end else if (select_i) begin
      winner_q <= winner_i;
    end
  end

  logic [NumRnti-1:0] winner_mask;

  assign winner_mask = mask_q[winner_q];
  assign payload_o   = payload_q[winner_q];

  always_comb begin
    rnti_idx_o = '0;
    for (int i = NumRnti - 1; i >= 0; i--) begin
      if (winner_mask[i]) rnti_idx_o = RntiIdxWidth'(i);
    end
  end

`ifndef SYNTHESIS
  logic split_1_q;
  logic split_2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_1_q <= 1'b0;
      split_2_q <= 1'b0;
    end else begin
      split_1_q <= split_i;
      split_2_q <= split_1_q;
    end
  end

  a_split_in_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      split_i |-> state_q == ListCrcRun && !start_i);
  a_splits_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) split_i |-> !split_1_q && !split_2_q);
  a_select_after_split :
  assert property (@(posedge clk_i) disable iff (!rst_ni) select_i |-> split_2_q);
  a_no_split_past_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      split_i |-> fetch_idx_q <= (KWidth + 1)'(k_q) + (KWidth + 1)'(2));
  a_last_is_crc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) split_i && last_o |-> !info_q.payload);
  a_k_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == ListCrcPrime |-> k_i >= KWidth'(1) && k_i <= KWidth'(KMax));
`endif

endmodule
