module ff_rob
  import ff_pkg::*;
#(
    parameter ff_cfg_t Cfg = CfgUe
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        alloc_i,
    input  ff_record_t                                  alloc_record_i,
    input  logic                                        alloc_last_i,
    input  logic                                        alloc_done_i,
    output logic       [SeqWidth-1:0]                   alloc_seq_o,
    output logic                                        room_o,
    output logic                                        empty_o,
    input  logic       [MaxCores-1:0]                   result_i,
    input  logic       [MaxCores-1:0][    SeqWidth-1:0] result_seq_i,
    input  status_e    [MaxCores-1:0]                   result_status_i,
    input  logic       [MaxCores-1:0][             3:0] result_attempts_i,
    input  logic       [MaxCores-1:0][RntiIdxWidth-1:0] result_rnti_idx_i,
    input  logic       [MaxCores-1:0][ BitIdxWidth-1:0] result_stop_bit_i,
    input  logic       [MaxCores-1:0][ BitIdxWidth-1:0] result_flip_bit_i,
    input  cycle_t     [MaxCores-1:0]                   result_cycle_i,
    input  logic       [MaxCores-1:0][        AMax-1:0] result_payload_i,
    input  logic       [MaxCores-1:0]                   result_done_i,
    input  logic       [MaxCores-1:0]                   mark_i,
    input  logic       [MaxCores-1:0][    SeqWidth-1:0] mark_seq_i,
    output ff_rec_t                                     rec_o,
    output logic                                        rec_valid_o,
    input  logic                                        rec_ready_i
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

  // slot state and contents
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
    end
  end

  // the record of an allocation is written a cycle later, to keep the decision off the
  // write enables of the whole array; the head bypasses it for a retire in the next cycle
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

  // record storage needs no reset, since a slot is read only once it is done
  always_ff @(posedge clk_i) begin
    alloc_record_q <= alloc_record_i;
    if (alloc_q) begin
      record_q[alloc_slot_q] <= alloc_record_q;
    end
    for (int c = 0; c < MaxCores; c++) begin
      if (result_i[c]) begin
        record_q[result_slot[c]].status <= result_status_i[c];
        record_q[result_slot[c]].attempts <= result_attempts_i[c];
        record_q[result_slot[c]].rnti_idx <= result_rnti_idx_i[c];
        record_q[result_slot[c]].stop_bit <= result_stop_bit_i[c];
        record_q[result_slot[c]].flip_bit <= result_flip_bit_i[c];
        record_q[result_slot[c]].cycle <= result_cycle_i[c];
        record_q[result_slot[c]].payload <= result_payload_i[c] & payload_mask(
            record_q[result_slot[c]].a
        );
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> room_o)
  else $error("allocation into a full reorder buffer");

  assert property (@(posedge clk_i) disable iff (!rst_ni) used <= SeqWidth'(Depth))
  else $error("reorder buffer overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> !busy_q[tail])
  else $error("allocation of a busy slot");

  for (genvar c = 0; c < MaxCores; c++) begin : gen_port_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) result_i[c] |-> busy_q[result_slot[c]] && !done_q[result_slot[c]])
    else $error("result for a free or finished slot");

    assert property (@(posedge clk_i) disable iff (!rst_ni) mark_i[c] |-> busy_q[mark_slot[c]] && !done_q[mark_slot[c]])
    else $error("completion of a free or finished slot");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        result_i[c] |-> (result_seq_i[c] - head_q) < SeqWidth'(Depth))
    else $error("result outside the window");
  end

  for (genvar c = 0; c < MaxCores; c++) begin : gen_late_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        result_i[c] |-> !(alloc_q && alloc_slot_q == result_slot[c]))
    else $error("result in the cycle its slot's record is written");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) done_q[head] |-> busy_q[head])
  else $error("done slot not allocated");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (done_q & ~busy_q) == '0)
  else $error("done flag on a free slot");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(
      rec_o
  ))
  else $error("retiring record changed while stalled");
`endif

endmodule
