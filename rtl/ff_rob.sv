module ff_rob
  import ff_pkg::*;
#(
    parameter ff_cfg_t Cfg = CfgUe
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic                                                  alloc_i,
    input  ff_record_t                                            alloc_record_i,
    input  logic                                                  alloc_last_i,
    input  logic                                                  alloc_done_i,
    output logic       [SeqWidth-1:0]                             alloc_seq_o,
    output logic                                                  room_o,
    output logic                                                  empty_o,
    input  logic       [MaxCores-1:0]                             result_i,
    input  logic       [MaxCores-1:0][SeqWidth-1:0]               result_seq_i,
    input  ff_record_t [MaxCores-1:0]                             result_record_i,
    input  logic       [MaxCores-1:0]                             result_done_i,
    input  logic       [MaxCores-1:0]                             mark_i,
    input  logic       [MaxCores-1:0][SeqWidth-1:0]               mark_seq_i,
    input  logic                                                  abort_i,
    input  logic       [MaxCores-1:0][ NumSets-1:0]               abort_held_i,
    input  logic       [MaxCores-1:0][ NumSets-1:0][SeqWidth-1:0] abort_seq_i,
    input  cycle_t                                                abort_cycle_i,
    output ff_rec_t                                               rec_o,
    output logic                                                  rec_valid_o,
    input  logic                                                  rec_ready_i
);

  localparam int unsigned Depth = Cfg.rob_depth;
  localparam int unsigned SlotWidth = $clog2(Depth);

  typedef logic [SlotWidth-1:0] slot_t;

  ff_record_t [   Depth-1:0] record_q;
  logic       [   Depth-1:0] last_q;
  logic       [   Depth-1:0] done_q;
  logic       [   Depth-1:0] busy_q;

  logic       [SeqWidth-1:0] head_q;
  logic       [SeqWidth-1:0] tail_q;
  logic       [SeqWidth-1:0] used;

  slot_t                     head;
  slot_t                     tail;
  slot_t      [MaxCores-1:0] result_slot;
  slot_t      [MaxCores-1:0] mark_slot;

  assign head = head_q[SlotWidth-1:0];
  assign tail = tail_q[SlotWidth-1:0];
  for (genvar c = 0; c < MaxCores; c++) begin : gen_slot
    assign result_slot[c] = result_seq_i[c][SlotWidth-1:0];
    assign mark_slot[c]   = mark_seq_i[c][SlotWidth-1:0];
  end

  // slots of the hypotheses that hold an input set when an abort takes effect
  logic [Depth-1:0] abort_slots;

  always_comb begin
    abort_slots = '0;
    for (int c = 0; c < MaxCores; c++) begin
      for (int s = 0; s < NumSets; s++) begin
        if (abort_i && abort_held_i[c][s]) begin
          abort_slots[abort_seq_i[c][s][SlotWidth-1:0]] = 1'b1;
        end
      end
    end
  end

  logic retire;
  assign retire = rec_valid_o && rec_ready_i;

  // a slot counts from its allocation to its retire cycle inclusive
  assign used    = tail_q - head_q;
  assign room_o  = used < SeqWidth'(Depth);
  assign empty_o = used == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
    end else begin
      if (alloc_i) tail_q <= tail_q + 1'b1;
      if (retire) head_q <= head_q + 1'b1;
    end
  end

  assign alloc_seq_o = tail_q;

  // payload bits at and above A stay zero
  function automatic logic [AMax-1:0] payload_mask(logic [AWidth-1:0] a);
    logic [AMax-1:0] mask;
    for (int j = 0; j < AMax; j++) begin
      mask[j] = AWidth'(j) < a;
    end
    return mask;
  endfunction

  // slot state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
      busy_q <= '0;
      last_q <= '0;
    end else begin
      if (retire) begin
        done_q[head] <= 1'b0;
        busy_q[head] <= 1'b0;
      end
      if (alloc_i) begin
        busy_q[tail] <= 1'b1;
        done_q[tail] <= alloc_done_i;
        last_q[tail] <= alloc_last_i;
      end
      for (int c = 0; c < MaxCores; c++) begin
        if (result_i[c] && result_done_i[c]) done_q[result_slot[c]] <= 1'b1;
        if (mark_i[c]) done_q[mark_slot[c]] <= 1'b1;
      end
      for (int i = 0; i < Depth; i++) begin
        if (abort_slots[i]) done_q[i] <= 1'b1;
      end
    end
  end

  // the record of an allocation is written a cycle later, to keep the decision off the write
  // enables of the whole array, and the head bypasses it for a retire in the next cycle
  logic       alloc_q;
  slot_t      alloc_slot_q;
  ff_record_t alloc_record_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q      <= 1'b0;
      alloc_slot_q <= '0;
    end else begin
      alloc_q      <= alloc_i;
      alloc_slot_q <= tail;
    end
  end

  // record storage needs no reset, since a slot is read only once it is done. An abort in the
  // cycle after an allocation comes last, so it overrides the late write of that slot's record.
  always_ff @(posedge clk_i) begin
    alloc_record_q <= alloc_record_i;
    if (alloc_q) begin
      record_q[alloc_slot_q] <= alloc_record_q;
    end
    for (int c = 0; c < MaxCores; c++) begin
      if (result_i[c]) begin
        record_q[result_slot[c]].status <= result_record_i[c].status;
        record_q[result_slot[c]].attempts <= result_record_i[c].attempts;
        record_q[result_slot[c]].rnti_idx <= result_record_i[c].rnti_idx;
        record_q[result_slot[c]].stop_bit <= result_record_i[c].stop_bit;
        record_q[result_slot[c]].flip_bit <= result_record_i[c].flip_bit;
        record_q[result_slot[c]].cycle <= result_record_i[c].cycle;
        record_q[result_slot[c]].payload <= result_record_i[c].payload & payload_mask(
            record_q[result_slot[c]].a
        );
      end
    end
    for (int i = 0; i < Depth; i++) begin
      if (abort_slots[i]) begin
        record_q[i].status   <= StatusAborted;
        record_q[i].attempts <= '0;
        record_q[i].rnti_idx <= '0;
        record_q[i].stop_bit <= '0;
        record_q[i].flip_bit <= '0;
        record_q[i].cycle    <= abort_cycle_i;
        record_q[i].payload  <= '0;
      end
    end
  end

  // retire in sequence order
  assign rec_valid_o  = done_q[head];
  assign rec_o.record = (alloc_q && alloc_slot_q == head) ? alloc_record_q : record_q[head];
  assign rec_o.last   = last_q[head];

  if (Depth != 2 ** (SeqWidth - 1)) begin : gen_depth_check
    $error("reorder depth must be half the sequence range");
  end

`ifndef SYNTHESIS
  // slots that end in this cycle, for the one-record checks
  logic [Depth-1:0] result_ends;
  logic [$clog2(2 * MaxCores + 2):0] end_count;

  always_comb begin
    result_ends = '0;
    end_count   = '0;
    for (int c = 0; c < MaxCores; c++) begin
      if (result_i[c] && result_done_i[c]) begin
        result_ends[result_slot[c]] = 1'b1;
        end_count++;
      end
      if (mark_i[c]) begin
        result_ends[mark_slot[c]] = 1'b1;
        end_count++;
      end
    end
  end

  a_alloc_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> room_o)
  else $error("allocation into a full reorder buffer");

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used <= SeqWidth'(Depth))
  else $error("reorder buffer overflow");

  a_alloc_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> !busy_q[tail])
  else $error("allocation of a busy slot");

  for (genvar c = 0; c < MaxCores; c++) begin : gen_port_checks
    a_result_open_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        result_i[c] |-> busy_q[result_slot[c]] && !done_q[result_slot[c]])
    else $error("result for a free or finished slot");

    a_mark_open_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mark_i[c] |-> busy_q[mark_slot[c]] && !done_q[mark_slot[c]])
    else $error("completion of a free or finished slot");

    a_result_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        result_i[c] |-> (result_seq_i[c] - head_q) < SeqWidth'(Depth))
    else $error("result outside the window");

    a_result_after_alloc_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        result_i[c] |-> !(alloc_q && alloc_slot_q == result_slot[c]))
    else $error("result in the cycle its slot's record is written");

    a_result_not_aborted :
    assert property (@(posedge clk_i) disable iff (!rst_ni) result_i[c] |-> !abort_slots[result_slot[c]])
    else $error("result for a slot that an abort ends");
  end

  // no slot ends twice in one cycle or after it ended, so every allocation gets one record
  a_one_end_per_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(result_ends) == end_count)
  else $error("two records for one slot in one cycle");

  a_abort_open_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (abort_slots & (~busy_q | done_q | result_ends)) == '0)
  else $error("abort of a free, finished or ending slot");

  a_abort_held_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_i |-> $countones(
      abort_slots
  ) == $countones(
      abort_held_i
  ))
  else $error("two held sets name one slot");

  a_done_allocated :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (done_q & ~busy_q) == '0)
  else $error("done flag on a free slot");

  a_stable_while_stalled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(
      rec_o
  ))
  else $error("retiring record changed while stalled");
`endif

endmodule
