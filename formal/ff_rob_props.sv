module ff_rob_props
  import ff_pkg::*;
#(
    parameter int unsigned Depth = 8
) (
    input logic                                                  clk_i,
    input logic                                                  rst_ni,
    input logic                                                  alloc_i,
    input ff_record_t                                            alloc_record_i,
    input logic                                                  alloc_last_i,
    input logic                                                  alloc_done_i,
    input logic       [SeqWidth-1:0]                             alloc_seq_o,
    input logic                                                  room_o,
    input logic                                                  empty_o,
    input logic       [MaxCores-1:0]                             result_i,
    input logic       [MaxCores-1:0][SeqWidth-1:0]               result_seq_i,
    input ff_record_t [MaxCores-1:0]                             result_record_i,
    input logic       [MaxCores-1:0]                             result_done_i,
    input logic       [MaxCores-1:0]                             mark_i,
    input logic       [MaxCores-1:0][SeqWidth-1:0]               mark_seq_i,
    input logic                                                  abort_i,
    input logic       [MaxCores-1:0][ NumSets-1:0]               abort_held_i,
    input logic       [MaxCores-1:0][ NumSets-1:0][SeqWidth-1:0] abort_seq_i,
    input ff_rec_t                                               rec_o,
    input logic                                                  rec_valid_o,
    input logic                                                  rec_ready_i,

    // slot state, for the inductive proof
    input logic       [     SeqWidth-1:0] slot_head,
    input logic       [     SeqWidth-1:0] slot_tail,
    input logic       [        Depth-1:0] slot_busy,
    input logic       [        Depth-1:0] slot_done,
    input logic       [        Depth-1:0] slot_last,
    input ff_record_t [        Depth-1:0] slot_record,
    input logic                           late_write,
    input logic       [$clog2(Depth)-1:0] late_slot,
    input ff_record_t                     late_record
);

  localparam int unsigned NumSeq = 2 ** SeqWidth;
  localparam int unsigned SlotWidth = $clog2(Depth);
  localparam int unsigned NumNames = 2 * MaxCores + MaxCores * NumSets;

  typedef logic [SeqWidth-1:0] seq_t;

  typedef enum logic [1:0] {
    SeqFree,
    SeqOpen,
    SeqWritten,
    SeqEnded
  } seq_state_e;

  // the record that each sequence number must retire with
  typedef struct packed {
    logic [HypWidth-1:0]    hyp;
    status_e                status;
    logic [BitIdxWidth-1:0] stop_bit;
    logic [BitIdxWidth-1:0] flip_bit;
    logic                   last;
  } expect_t;

  seq_state_e [NumSeq-1:0] state_q;
  expect_t [NumSeq-1:0] expect_q;
  seq_t head_q;
  seq_t tail_q;
  logic alloc_q;
  seq_t alloc_seq_q;

  logic retire;
  seq_t used;

  assign retire = rec_valid_o && rec_ready_i;
  assign used   = tail_q - head_q;

  // sequence numbers named in this cycle, which must be distinct
  logic [NumNames-1:0] name_valid;
  seq_t [NumNames-1:0] name_seq;
  logic names_distinct;
  logic names_open;
  logic result_early;

  always_comb begin
    for (int c = 0; c < MaxCores; c++) begin
      name_valid[c] = result_i[c];
      name_seq[c] = result_seq_i[c];
      name_valid[MaxCores+c] = mark_i[c];
      name_seq[MaxCores+c] = mark_seq_i[c];
      for (int s = 0; s < NumSets; s++) begin
        name_valid[2*MaxCores+c*NumSets+s] = abort_i && abort_held_i[c][s];
        name_seq[2*MaxCores+c*NumSets+s]   = abort_seq_i[c][s];
      end
    end
    names_distinct = 1'b1;
    names_open = 1'b1;
    result_early = 1'b0;
    for (int c = 0; c < MaxCores; c++) begin
      if (alloc_q && result_i[c] && result_seq_i[c] == alloc_seq_q) result_early = 1'b1;
    end
    for (int i = 0; i < NumNames; i++) begin
      if (name_valid[i] && !(state_q[name_seq[i]] inside {SeqOpen, SeqWritten})) names_open = 1'b0;
      for (int j = i + 1; j < NumNames; j++) begin
        if (name_valid[i] && name_valid[j] && name_seq[i] == name_seq[j]) names_distinct = 1'b0;
      end
    end
  end

  // history of every sequence number
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '{default: SeqFree};
      head_q <= '0;
      tail_q <= '0;
      alloc_q <= 1'b0;
      alloc_seq_q <= '0;
    end else begin
      alloc_q <= alloc_i;
      alloc_seq_q <= tail_q;
      if (alloc_i) begin
        tail_q <= tail_q + 1'b1;
        state_q[tail_q] <= alloc_done_i ? SeqEnded : SeqOpen;
      end
      if (retire) begin
        head_q <= head_q + 1'b1;
        state_q[head_q] <= SeqFree;
      end
      for (int c = 0; c < MaxCores; c++) begin
        if (result_i[c]) state_q[result_seq_i[c]] <= result_done_i[c] ? SeqEnded : SeqWritten;
        if (mark_i[c]) state_q[mark_seq_i[c]] <= SeqEnded;
        for (int s = 0; s < NumSets; s++) begin
          if (abort_i && abort_held_i[c][s]) state_q[abort_seq_i[c][s]] <= SeqEnded;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      expect_q[tail_q] <= '{
          hyp: alloc_record_i.hyp,
          status: alloc_record_i.status,
          stop_bit: alloc_record_i.stop_bit,
          flip_bit: alloc_record_i.flip_bit,
          last: alloc_last_i
      };
    end
    for (int c = 0; c < MaxCores; c++) begin
      if (result_i[c]) begin
        expect_q[result_seq_i[c]].status   <= result_record_i[c].status;
        expect_q[result_seq_i[c]].stop_bit <= result_record_i[c].stop_bit;
        expect_q[result_seq_i[c]].flip_bit <= result_record_i[c].flip_bit;
      end
      for (int s = 0; s < NumSets; s++) begin
        if (abort_i && abort_held_i[c][s]) begin
          expect_q[abort_seq_i[c][s]].status   <= StatusAborted;
          expect_q[abort_seq_i[c][s]].stop_bit <= '0;
          expect_q[abort_seq_i[c][s]].flip_bit <= '0;
        end
      end
    end
  end

  // scheduler side: room before an allocation, one end per hypothesis, and a result no earlier
  // than the second cycle after its allocation
  m_alloc_room :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !alloc_i || used < seq_t'(Depth));
  m_names :
  assume property (@(posedge clk_i) disable iff (!rst_ni) names_distinct && names_open);
  m_result_late :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !result_early);

  // allocation
  a_alloc_ports :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_seq_o == tail_q && room_o == (used < seq_t'(Depth)) && empty_o == (used == '0));

  // retire in sequence order, exactly once, with the record of the last write
  a_retire_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_valid_o == (used != '0 && state_q[head_q] == SeqEnded));
  a_retire_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !rec_valid_o || (rec_o.record.hyp == expect_q[head_q].hyp &&
      rec_o.record.status == expect_q[head_q].status &&
      rec_o.record.stop_bit == expect_q[head_q].stop_bit &&
      rec_o.record.flip_bit == expect_q[head_q].flip_bit && rec_o.last == expect_q[head_q].last));

  // results and aborts land on open slots only
  logic results_open;
  logic aborts_open;

  always_comb begin
    results_open = 1'b1;
    aborts_open  = 1'b1;
    for (int c = 0; c < MaxCores; c++) begin
      if (result_i[c] && !(slot_busy[result_seq_i[c][SlotWidth-1:0]] &&
          !slot_done[result_seq_i[c][SlotWidth-1:0]])) begin
        results_open = 1'b0;
      end
      for (int s = 0; s < NumSets; s++) begin
        if (abort_i && abort_held_i[c][s] && slot_done[abort_seq_i[c][s][SlotWidth-1:0]]) begin
          aborts_open = 1'b0;
        end
      end
    end
  end

  a_result_open_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) results_open);
  a_abort_not_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aborts_open);

  // slot state against the history, which makes the proof inductive
  logic slots_match;

  always_comb begin
    slots_match = slot_head == head_q && slot_tail == tail_q && alloc_q == late_write &&
        (!alloc_q || late_slot == alloc_seq_q[SlotWidth-1:0]);
    for (int s = 0; s < NumSeq; s++) begin
      if (seq_t'(s - head_q) >= used && state_q[s] != SeqFree) slots_match = 1'b0;
    end
    for (int i = 0; i < Depth; i++) begin
      logic [SlotWidth-1:0] offset;
      seq_t seq;
      ff_record_t record;
      offset = SlotWidth'(i) - head_q[SlotWidth-1:0];
      seq = head_q + seq_t'(offset);
      record = (late_write && late_slot == SlotWidth'(i)) ? late_record : slot_record[i];
      if (seq_t'(offset) < used) begin
        if (!slot_busy[i] || slot_done[i] != (state_q[seq] == SeqEnded) ||
            state_q[seq] == SeqFree || slot_last[i] != expect_q[seq].last ||
            record.hyp != expect_q[seq].hyp || record.status != expect_q[seq].status ||
            record.stop_bit != expect_q[seq].stop_bit ||
            record.flip_bit != expect_q[seq].flip_bit) begin
          slots_match = 1'b0;
        end
      end else if (slot_busy[i] || slot_done[i]) begin
        slots_match = 1'b0;
      end
    end
  end

  a_slots_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slots_match && used <= seq_t'(Depth));

  logic abort_after_alloc;

  always_comb begin
    abort_after_alloc = 1'b0;
    for (int c = 0; c < MaxCores; c++) begin
      for (int s = 0; s < NumSets; s++) begin
        if (alloc_q && abort_i && abort_held_i[c][s] && abort_seq_i[c][s] == alloc_seq_q) begin
          abort_after_alloc = 1'b1;
        end
      end
    end
  end

  c_full_retire :
  cover property (@(posedge clk_i) disable iff (!rst_ni) retire && used == seq_t'(Depth));
  c_two_results :
  cover property (@(posedge clk_i) disable iff (!rst_ni) &result_i);
  c_abort_two_cores :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      abort_i && abort_held_i[0][1] && abort_held_i[MaxCores-1][0]);
  c_abort_after_alloc :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_after_alloc);

endmodule

bind ff_rob ff_rob_props #(
    .Depth(Depth)
) u_rob_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .alloc_i        (alloc_i),
    .alloc_record_i (alloc_record_i),
    .alloc_last_i   (alloc_last_i),
    .alloc_done_i   (alloc_done_i),
    .alloc_seq_o    (alloc_seq_o),
    .room_o         (room_o),
    .empty_o        (empty_o),
    .result_i       (result_i),
    .result_seq_i   (result_seq_i),
    .result_record_i(result_record_i),
    .result_done_i  (result_done_i),
    .mark_i         (mark_i),
    .mark_seq_i     (mark_seq_i),
    .abort_i        (abort_i),
    .abort_held_i   (abort_held_i),
    .abort_seq_i    (abort_seq_i),
    .rec_o          (rec_o),
    .rec_valid_o    (rec_valid_o),
    .rec_ready_i    (rec_ready_i),
    .slot_head      (head_q),
    .slot_tail      (tail_q),
    .slot_busy      (busy_q),
    .slot_done      (done_q),
    .slot_last      (last_q),
    .slot_record    (record_q),
    .late_write     (alloc_q),
    .late_slot      (alloc_slot_q),
    .late_record    (alloc_record_q)
);
