module ff_frozen_roles
  import ff_pkg::*;
  import ff_tables_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      start_i,
    input  logic                      abort_i,
    input  logic [        KWidth-1:0] k_i,
    output logic                      word_valid_o,
    output logic [ SetupIdxWidth-1:0] word_index_o,
    output logic [SetupDataWidth-1:0] word_o,
    output logic                      done_o
);

  localparam int unsigned FilterLanes = RolesPerWord;
  localparam int unsigned NumChunks = (KMax + FilterLanes - 1) / FilterLanes;
  localparam int unsigned ChunkWidth = $clog2(NumChunks);
  localparam int unsigned Slots = 2 * RolesPerWord;
  localparam int unsigned SlotWidth = $clog2(Slots);
  localparam int unsigned HalfWidth = $clog2(RolesPerWord);
  localparam int unsigned CountWidth = $clog2(FilterLanes + 1);
  localparam int unsigned IlvIdxWidth = $clog2(KMax + FilterLanes);

  typedef logic [RoleWidth-1:0] role_t;

  // fetch and filter 8 interleaver entries a cycle
  logic filtering_q;
  logic [ChunkWidth-1:0] chunk_q;
  logic [RoleWidth-1:0] offset_q;
  logic chunk_last;
  role_t [FilterLanes-1:0] chunk_role;
  logic [FilterLanes-1:0] chunk_keep;

  assign chunk_last = (chunk_q == ChunkWidth'(NumChunks - 1));

  always_comb begin
    for (int l = 0; l < FilterLanes; l++) begin
      logic [IlvIdxWidth-1:0] index;
      role_t entry;
      index = IlvIdxWidth'({chunk_q, HalfWidth'(l)});
      entry = (index < IlvIdxWidth'(KMax)) ? FF_DCI_ILV[index] : '0;
      chunk_keep[l] = (index < IlvIdxWidth'(KMax)) && (entry >= offset_q);
      chunk_role[l] = entry - offset_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filtering_q <= 1'b0;
      chunk_q <= '0;
      offset_q <= '0;
    end else if (abort_i) begin
      filtering_q <= 1'b0;
    end else if (start_i) begin
      filtering_q <= 1'b1;
      chunk_q <= '0;
      offset_q <= RoleWidth'(KMax) - RoleWidth'(k_i);
    end else if (filtering_q) begin
      filtering_q <= !chunk_last;
      chunk_q <= chunk_q + 1'b1;
    end
  end

  logic kept_valid_q;
  logic [FilterLanes-1:0] kept_q;
  role_t [FilterLanes-1:0] kept_role_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_valid_q <= 1'b0;
      kept_q <= '0;
      kept_role_q <= '0;
    end else begin
      kept_valid_q <= filtering_q;
      kept_q <= filtering_q ? chunk_keep : '0;
      kept_role_q <= chunk_role;
    end
  end

  // pack into a two-word ring, emitting a word once eight roles wait
  logic pending_q;
  logic [SlotWidth-1:0] write_q;
  logic read_half_q;
  role_t [Slots-1:0] slot_q;
  logic [SetupIdxWidth-1:0] word_index_q;
  logic word_valid_q;
  logic [SetupDataWidth-1:0] word_q;
  logic done_q;

  logic [FilterLanes-1:0][CountWidth-1:0] preceding;
  logic [CountWidth-1:0] kept_count;
  logic [SlotWidth-1:0] held;
  logic emit_full;
  logic emit_tail;
  logic emit;
  logic [SlotWidth-1:0] write_d;
  role_t [Slots-1:0] slot_d;

  always_comb begin
    kept_count = '0;
    for (int l = 0; l < FilterLanes; l++) begin
      preceding[l] = kept_count;
      kept_count   = kept_count + CountWidth'(kept_q[l]);
    end
    held = write_q - {read_half_q, HalfWidth'(0)};
    emit_full = held[SlotWidth-1];
    emit_tail = pending_q && !kept_valid_q && !emit_full && (held != '0);
    emit = emit_full || emit_tail;

    slot_d = slot_q;
    for (int s = 0; s < Slots; s++) begin
      if (emit && (s[SlotWidth-1] == read_half_q)) begin
        slot_d[s] = '0;
      end
    end
    for (int l = 0; l < FilterLanes; l++) begin
      if (kept_q[l]) begin
        slot_d[write_q+SlotWidth'(preceding[l])] = kept_role_q[l];
      end
    end
    write_d = write_q + SlotWidth'(kept_count);
    if (emit_tail) begin
      write_d = {~read_half_q, HalfWidth'(0)};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      write_q <= '0;
      read_half_q <= 1'b0;
      slot_q <= '0;
      word_index_q <= '0;
      word_valid_q <= 1'b0;
      word_q <= '0;
      done_q <= 1'b0;
    end else begin
      word_valid_q <= emit && !abort_i;
      done_q <= 1'b0;
      if (emit) begin
        word_q <= slot_q[{read_half_q, HalfWidth'(0)}+:RolesPerWord];
      end
      if (abort_i) begin
        pending_q <= 1'b0;
        write_q <= '0;
        read_half_q <= 1'b0;
      end else if (start_i) begin
        pending_q <= 1'b1;
        write_q <= '0;
        read_half_q <= 1'b0;
        slot_q <= '0;
        word_index_q <= '0;
      end else if (pending_q) begin
        write_q <= write_d;
        slot_q  <= slot_d;
        if (emit) begin
          read_half_q <= ~read_half_q;
        end
        if (word_valid_q) begin
          word_index_q <= word_index_q + 1'b1;
        end
        if (!kept_valid_q && !filtering_q && !emit && (held == '0)) begin
          pending_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  assign word_valid_o = word_valid_q;
  assign word_index_o = word_index_q;
  assign word_o = word_q;
  assign done_o = done_q;

`ifndef SYNTHESIS
  start_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !pending_q);

  size_legal_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> k_i >= KWidth'(AMin + CrcLen) && k_i <= KWidth'(KMax));

  ring_never_overflows_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      kept_valid_q |-> 5'(held) + 5'(kept_count) - (emit_full ? 5'd8 : 5'd0) <= 5'd15);

  words_match_k_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_o |-> 8'(word_index_q) == 8'((k_i + KWidth'(RolesPerWord - 1)) >> HalfWidth));
`endif

endmodule
