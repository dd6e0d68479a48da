module frozen_roles_equal
  import ff_pkg::*;
(
    input logic              clk_i,
    input logic              start_i,
    input logic              abort_i,
    input logic [KWidth-1:0] k_i
);

  localparam int unsigned Lanes = RolesPerWord;
  localparam int unsigned NumChunks = (KMax + Lanes - 1) / Lanes;
  localparam int unsigned ChunkWidth = $clog2(NumChunks);
  localparam int unsigned Slots = 2 * RolesPerWord;
  localparam int unsigned SlotWidth = $clog2(Slots);
  localparam int unsigned HalfWidth = $clog2(RolesPerWord);
  localparam int unsigned TailLane = KMax % Lanes;

  typedef logic [RoleWidth-1:0] role_t;

  logic first_q = 1'b1;
  logic busy_q = 1'b0;
  logic start;
  logic done;
  logic trigger;

  // ff_frozen starts the filter again only after done or an abort
  assign start = start_i && !busy_q;

  // registers of both copies
  logic gold_filtering;
  logic gate_filtering;
  logic [ChunkWidth-1:0] gold_chunk;
  logic [ChunkWidth-1:0] gate_chunk;
  role_t gold_offset;
  role_t gate_offset;
  logic gold_kept_valid;
  logic gate_kept_valid;
  logic [Lanes-1:0] gold_kept;
  logic [Lanes-1:0] gate_kept;
  role_t [Lanes-1:0] gold_kept_role;
  role_t [Lanes-1:0] gate_kept_role;
  logic gold_pending;
  logic gate_pending;
  logic [SlotWidth-1:0] gold_write;
  logic [SlotWidth-1:0] gate_write;
  logic gold_read_half;
  logic gate_read_half;
  role_t [Slots-1:0] gold_slot;
  role_t [Slots-1:0] gate_slot;
  logic [SetupIdxWidth-1:0] gold_word_index;
  logic [SetupIdxWidth-1:0] gate_word_index;
  logic gold_word_valid;
  logic gate_word_valid;
  logic [SetupDataWidth-1:0] gold_word;
  logic [SetupDataWidth-1:0] gate_word;
  logic gold_done;
  logic gate_done;

  // design and mutant, joined by the mutant proof
  miter u_miter (
      .in_clk_i           (clk_i),
      .in_rst_ni          (!first_q),
      .in_start_i         (start),
      .in_abort_i         (abort_i),
      .in_k_i             (k_i),
      .gold_done_o        (done),
      .trigger            (trigger),
      .\gold.filtering_q  (gold_filtering),
      .\gate.filtering_q  (gate_filtering),
      .\gold.chunk_q      (gold_chunk),
      .\gate.chunk_q      (gate_chunk),
      .\gold.offset_q     (gold_offset),
      .\gate.offset_q     (gate_offset),
      .\gold.kept_valid_q (gold_kept_valid),
      .\gate.kept_valid_q (gate_kept_valid),
      .\gold.kept_q       (gold_kept),
      .\gate.kept_q       (gate_kept),
      .\gold.kept_role_q  (gold_kept_role),
      .\gate.kept_role_q  (gate_kept_role),
      .\gold.pending_q    (gold_pending),
      .\gate.pending_q    (gate_pending),
      .\gold.write_q      (gold_write),
      .\gate.write_q      (gate_write),
      .\gold.read_half_q  (gold_read_half),
      .\gate.read_half_q  (gate_read_half),
      .\gold.slot_q       (gold_slot),
      .\gate.slot_q       (gate_slot),
      .\gold.word_index_q (gold_word_index),
      .\gate.word_index_q (gate_word_index),
      .\gold.word_valid_q (gold_word_valid),
      .\gate.word_valid_q (gate_word_valid),
      .\gold.word_q       (gold_word),
      .\gate.word_q       (gate_word),
      .\gold.done_q       (gold_done),
      .\gate.done_q       (gate_done)
  );

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    if (first_q || abort_i || done) busy_q <= 1'b0;
    else if (start) busy_q <= 1'b1;
  end

  // The mutant also keeps lane TailLane of the last chunk, and only when K = KMax, with role 0.
  // That role lands on a free slot of the ring, which holds 0 already, and the tail word leaves
  // both copies in the next cycle. The assertions below make this inductive, so the proof closes
  // in its first frames instead of searching the depth of a whole run.
  logic [SlotWidth-1:0] held;
  logic extra_lane;
  logic extra_role;

  assign held = gold_write - {gold_read_half, HalfWidth'(0)};
  assign extra_lane = gate_kept != gold_kept;
  assign extra_role = gate_write != gold_write;

  always_comb begin
    if (!first_q) begin
      assert (!trigger);
      assert ({gate_filtering, gate_chunk, gate_offset, gate_kept_valid, gate_kept_role} ==
              {gold_filtering, gold_chunk, gold_offset, gold_kept_valid, gold_kept_role});
      assert ({gate_pending, gate_read_half, gate_slot} == {gold_pending, gold_read_half, gold_slot});
      assert ({gate_word_index, gate_word_valid, gate_word, gate_done} ==
              {gold_word_index, gold_word_valid, gold_word, gold_done});

      // runs as the harness starts them
      assert (!gold_filtering || gold_pending);
      assert (!gold_pending || busy_q);
      assert (!gold_done || (busy_q && !gold_pending));
      assert (!gold_filtering || gold_chunk <= ChunkWidth'(NumChunks - 1));
      assert (gold_kept_valid || (gold_kept == '0 && gate_kept == '0));

      // free slots hold 0
      for (int s = 0; s < Slots; s++) begin
        if (gold_pending && SlotWidth'(SlotWidth'(s) - {gold_read_half, HalfWidth'(0)}) >= held) begin
          assert (gold_slot[s] == '0);
        end
      end

      // at K = KMax every chunk before the last keeps all its lanes
      if (gold_pending && gold_offset == '0 && gold_kept_valid && gold_filtering) begin
        assert (gold_kept == '1);
      end
      if (gold_pending && gold_offset == '0 && (gold_kept_valid || gold_filtering)) begin
        assert (held[HalfWidth-1:0] == '0);
      end

      // extra lane of the mutant
      if (extra_lane) begin
        assert (gold_kept == Lanes'((1 << TailLane) - 1));
        assert (gate_kept == Lanes'((2 << TailLane) - 1));
        assert (gold_kept_role[TailLane] == '0);
        assert (gold_kept_valid && !gold_filtering);
        assert (!gold_pending || gold_offset == '0);
        assert (!extra_role);
      end

      // its extra role in the ring, for one cycle
      if (extra_role) begin
        assert (gate_write == gold_write + 1'b1);
        assert (gold_pending && !gold_kept_valid && !gold_filtering);
        assert (held == SlotWidth'(TailLane));
      end
    end
  end

endmodule
