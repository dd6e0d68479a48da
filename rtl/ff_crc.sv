module ff_crc
  import ff_pkg::*;
  import ff_tables_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          start_i,
    input  logic                                          list_i,
    input  logic                                          halt_i,
    input  logic     [      KWidth-1:0]                   k_i,
    input  logic     [      AWidth-1:0]                   a_i,
    input  logic     [      CrcLen-1:0]                   crc_ones_i,
    input  logic     [        KMax-1:0][   RoleWidth-1:0] roles_i,
    input  ff_rnti_t [     NumRnti-1:0]                   rnti_i,
    input  logic                                          bit_valid_i,
    input  logic                                          bit_i,
    output logic                                          stop_o,
    output logic                                          pass_o,
    input  logic                                          split_i,
    output logic     [    NumSlots-1:0][             1:0] child_fail_o,
    output logic                                          check_o,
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

  typedef enum logic [2:0] {
    CrcIdle,
    CrcPrime,
    CrcFill,
    CrcRun,
    CrcStopped,
    CrcListRun
  } crc_state_e;

  // role of one information bit, decoded a cycle before its column lookup
  typedef struct packed {
    logic                      payload;
    logic [RoleWidth-1:0]      role;
    logic                      column_valid;
    logic [ColumnIdxWidth-1:0] column_idx;
    logic                      plain;
    logic [CrcLen-1:0]         select;
    logic [NumRnti-1:0]        rnti_bits;
    logic                      last;
  } bit_role_t;

  // role of one information bit, with everything the decision cycle needs
  typedef struct packed {
    logic                 payload;
    logic [RoleWidth-1:0] role;
    logic [CrcLen-1:0]    column;
    logic                 plain;
    logic [CrcLen-1:0]    select;
    logic [NumRnti-1:0]   rnti_bits;
    logic                 last;
  } bit_info_t;

  crc_state_e state_q, state_d;
  logic list_q;

  logic [AWidth-1:0] a_q;
  logic [KWidth-1:0] k_q;
  logic [KWidth:0] fetch_idx_q;
  logic [RoleWidth-1:0] role_next_q;
  bit_role_t decode_q;
  bit_info_t info_q;

  logic [NumSlots-1:0][CrcLen-1:0] syndrome_q;
  logic [NumSlots-1:0][NumRnti-1:0] mask_q;
  logic [NumSlots-1:0][AMax-1:0] payload_q;
  logic [NumSlots-1:0] parity_q;
  logic [SlotIdxWidth-1:0] winner_q;
  logic pass_q;

  // role decode and column index
  function automatic bit_role_t decode_of(input logic [RoleWidth-1:0] role,
                                          input logic [AWidth-1:0] a, input logic last,
                                          input ff_rnti_t [NumRnti-1:0] rnti);
    bit_role_t decode;
    logic [AWidth:0] column_idx;
    logic [RoleWidth-1:0] crc_idx;
    logic [CrcIdxWidth-1:0] crc_bit;
    logic [RntiPosWidth-1:0] rnti_pos;

    decode = '0;
    decode.role = role;
    decode.last = last;
    decode.payload = role < a;

    column_idx = {1'b0, a} + (AWidth + 1)'(CrcLen - 1) - (AWidth + 1)'(role);
    decode.column_valid = decode.payload && (column_idx < (AWidth + 1)'(ColumnCount));
    decode.column_idx = ColumnIdxWidth'(column_idx);

    crc_idx = role - a;
    crc_bit = CrcIdxWidth'(crc_idx);
    if (!decode.payload && (crc_idx < RoleWidth'(CrcLen))) begin
      decode.select = CrcLen'(1) << crc_bit;
      decode.plain = crc_idx < RoleWidth'(CrcPlainBits);
      rnti_pos = RntiPosWidth'(RntiTailBase - int'(crc_bit));
      for (int r = 0; r < NumRnti; r++) begin
        decode.rnti_bits[r] = rnti[r].rnti[rnti_pos];
      end
    end
    return decode;
  endfunction

  // column lookup
  function automatic bit_info_t info_of(input bit_role_t decode);
    bit_info_t info;

    info.payload = decode.payload;
    info.role = decode.role;
    info.column = decode.column_valid ? FF_CRC_COL[decode.column_idx] : '0;
    info.plain = decode.plain;
    info.select = decode.select;
    info.rnti_bits = decode.rnti_bits;
    info.last = decode.last;
    return info;
  endfunction

  // sc-flip decisions go to slot 0, list selections to every slot
  logic decide;
  logic fold;
  logic [NumSlots-1:0] parity;

  assign decide = (state_q == CrcRun) && bit_valid_i;
  assign fold   = (state_q == CrcListRun) && select_i;

  always_comb begin
    for (int p = 0; p < NumSlots; p++) begin
      parity[p] = ^(syndrome_q[p] & info_q.select);
    end
  end

  // sc-flip decision: both outcomes are worked out from the registers, and the bit, which arrives
  // late in its step cycle, only picks one
  logic [1:0] plain_fail;
  logic [1:0][NumRnti-1:0] mask_next;
  logic [1:0] stop_next;
  logic [1:0] pass_next;
  logic [1:0][CrcLen-1:0] syndrome_next;
  logic stop_now;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      plain_fail[b] = !info_q.payload && info_q.plain && (parity[0] ^ 1'(b));
      mask_next[b]  = mask_q[0];
      if (!info_q.payload && !info_q.plain) begin
        mask_next[b] = mask_q[0] & ~(info_q.rnti_bits ^{NumRnti{parity[0] ^ 1'(b)}});
      end
      stop_next[b] = plain_fail[b] || (!info_q.payload && (mask_next[b] == '0)) || info_q.last;
      pass_next[b] = info_q.last && !plain_fail[b] && (mask_next[b] != '0);
      syndrome_next[b] = (info_q.payload && (b == 1)) ? syndrome_q[0] ^ info_q.column
                                                      : syndrome_q[0];
    end
  end

  assign stop_now = stop_next[bit_i];

  // list split: both children of every slot, from the registers alone
  always_comb begin
    for (int p = 0; p < NumSlots; p++) begin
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

  // rnti-scrambled crc bits are checked in every slot, not split
  assign check_o = (state_q == CrcListRun) && !info_q.payload && !info_q.plain;
  assign last_o  = (state_q == CrcListRun) && info_q.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_q <= '0;
    end else if (split_i) begin
      parity_q <= parity;
    end
  end

  // state
  // an sc-flip attempt is not halted here, because the core stops its bits on an abort, and its
  // verdict registers then hold until the next start
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      CrcIdle: ;
      CrcPrime: state_d = CrcFill;
      CrcFill: state_d = list_q ? CrcListRun : CrcRun;
      CrcRun: if (decide && stop_now) state_d = CrcStopped;
      CrcStopped: ;
      CrcListRun: ;
      default: state_d = CrcIdle;
    endcase
    if (halt_i && list_q) state_d = CrcIdle;
    if (start_i) state_d = CrcPrime;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CrcIdle;
      list_q  <= 1'b0;
    end else begin
      state_q <= state_d;
      if (start_i) list_q <= list_i;
    end
  end

  // role prefetch, three bits ahead
  // index and table lookup take a cycle each, so the pipe fills in the prime and fill cycles
  // and then moves one bit per decision or list selection
  logic [RoleWidth-1:0] role_fetch;
  logic advance;

  always_comb begin
    role_fetch = '0;
    if (fetch_idx_q < (KWidth + 1)'(KMax)) begin
      role_fetch = roles_i[fetch_idx_q[KWidth-1:0]];
    end
  end

  assign advance = (state_q == CrcFill) || decide || fold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_q <= '0;
      k_q <= '0;
      fetch_idx_q <= '0;
      role_next_q <= '0;
      decode_q <= '0;
      info_q <= '0;
    end else if (state_q == CrcPrime) begin
      a_q <= a_i;
      k_q <= k_i;
      fetch_idx_q <= (KWidth + 1)'(2);
      role_next_q <= roles_i[1];
      decode_q <= decode_of(roles_i[0], a_i, k_i == KWidth'(1), rnti_i);
    end else if (advance) begin
      fetch_idx_q <= fetch_idx_q + 1'b1;
      role_next_q <= role_fetch;
      decode_q <= decode_of(role_next_q, a_q, fetch_idx_q == {1'b0, k_q}, rnti_i);
      info_q <= info_of(decode_q);
    end
  end

  // slot r of a list selection takes its parent's state with its own bit folded in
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

  // syndromes and masks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      syndrome_q <= '0;
      mask_q <= '0;
    end else if (state_q == CrcPrime) begin
      for (int r = 0; r < NumSlots; r++) begin
        syndrome_q[r] <= crc_ones_i;
        for (int i = 0; i < NumRnti; i++) begin
          mask_q[r][i] <= rnti_i[i].enable;
        end
      end
    end else if (decide) begin
      syndrome_q[0] <= syndrome_next[bit_i];
      mask_q[0] <= mask_next[bit_i];
    end else if (fold) begin
      syndrome_q <= syndrome_d;
      mask_q <= mask_d;
    end
  end

  // sc-flip verdict
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_q <= 1'b0;
    end else if (start_i) begin
      pass_q <= 1'b0;
    end else if (decide) begin
      pass_q <= pass_next[bit_i];
    end
  end

  // sc-flip payload bits are written a cycle after their decision, which keeps the late bit off
  // the payload's fan-out; the last bit is a crc bit, so the payload is complete at the verdict
  logic payload_write_q;
  logic [RoleWidth-1:0] payload_role_q;
  logic payload_bit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      payload_write_q <= 1'b0;
      payload_role_q  <= '0;
      payload_bit_q   <= 1'b0;
    end else begin
      payload_write_q <= decide && info_q.payload && (info_q.role < RoleWidth'(AMax));
      if (decide) begin
        payload_role_q <= info_q.role;
        payload_bit_q  <= bit_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      payload_q <= '0;
    end else if (state_q == CrcPrime) begin
      payload_q <= '0;
    end else if (fold) begin
      payload_q <= payload_d;
    end else if (payload_write_q) begin
      payload_q[0][payload_role_q] <= payload_bit_q;
    end
  end

  // winner, slot 0 in sc-flip mode
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      winner_q <= '0;
    end else if (start_i) begin
      winner_q <= '0;
    end else if (fold) begin
      winner_q <= winner_i;
    end
  end

  // lowest index left
  logic [NumRnti-1:0] winner_mask;

  assign winner_mask = mask_q[winner_q];

  always_comb begin
    rnti_idx_o = '0;
    for (int r = NumRnti - 1; r >= 0; r--) begin
      if (winner_mask[r]) rnti_idx_o = RntiIdxWidth'(r);
    end
  end

  assign stop_o = state_q == CrcStopped;
  assign pass_o = pass_q;
  assign payload_o = payload_q[winner_q];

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

  a_no_bit_early :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q inside {CrcPrime, CrcFill} |-> !bit_valid_i);
  a_no_bit_in_list :
  assert property (@(posedge clk_i) disable iff (!rst_ni) list_q |-> !bit_valid_i);
  a_run_of_mode :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q inside {CrcRun, CrcStopped, CrcListRun} |-> list_q == (state_q == CrcListRun));
  a_pass_has_rnti :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_q |-> mask_q[0] != '0);
  a_pass_only_stopped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_q |-> state_q == CrcStopped);
  a_fetch_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance |-> fetch_idx_q <= (KWidth + 1)'(KMax + 2));
  a_last_is_crc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) decide && info_q.last |-> !info_q.payload);
  a_k_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == CrcPrime |-> k_i >= KWidth'(1) && k_i <= KWidth'(KMax));
  a_split_in_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      split_i |-> state_q == CrcListRun && !start_i);
  a_splits_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) split_i |-> !split_1_q && !split_2_q);
  a_select_after_split :
  assert property (@(posedge clk_i) disable iff (!rst_ni) select_i |-> split_2_q);
  a_no_split_past_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      split_i |-> fetch_idx_q <= (KWidth + 1)'(k_q) + (KWidth + 1)'(2));
  a_last_split_is_crc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) split_i && last_o |-> !info_q.payload);
`endif

endmodule
