module ff_dispatch_props
  import ff_pkg::*;
(
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input logic                                         abort_i,
    input logic                                         fill_i,
    input logic                                         fill_set_i,
    input logic            [SeqWidth-1:0]               fill_seq_i,
    input logic            [HypWidth-1:0]               fill_hyp_i,
    input logic                                         prep_done_i,
    input logic                                         prep_done_set_i,
    input ff_attempt_req_t                              attempt_req_o,
    input ff_attempt_rsp_t                              attempt_rsp_i,
    input logic            [ NumSets-1:0]               free_o,
    input logic            [ NumSets-1:0][SeqWidth-1:0] seq_o,
    input logic                                         idle_o,
    input logic                                         result_o,
    input logic                                         result_done_o,
    input logic            [SeqWidth-1:0]               result_seq_o,
    input ff_record_t                                   result_record_o,
    input logic                                         mark_o,
    input logic            [SeqWidth-1:0]               mark_seq_o,
    input logic            [HypWidth-1:0]               mark_hyp_o,

    // set and core state, for the inductive proof
    input logic [NumSets-1:0]                 set_ready,
    input logic [NumSets-1:0][  HypWidth-1:0] set_hyp,
    input logic [NumSets-1:0][RetryWidth-1:0] set_retry,
    input logic                               set_older,
    input logic                               core_busy,
    input logic                               core_set
);

  typedef logic [SeqWidth-1:0] seq_t;
  typedef logic [HypWidth-1:0] hyp_t;
  typedef logic [RetryWidth-1:0] retry_t;

  // every set from its fill, by the rules of input sets and dispatch
  logic [NumSets-1:0] filled_q;
  logic [NumSets-1:0][1:0] ends_q;
  logic [NumSets-1:0] prep_q;
  logic [NumSets-1:0] ready_q;
  seq_t [NumSets-1:0] seq_q;
  hyp_t [NumSets-1:0] hyp_q;
  retry_t [NumSets-1:0] retry_q;
  logic first_q;
  logic [NumSets-1:0][1:0] waits_q;
  logic running_q;
  logic run_set_q;
  logic mark_q;
  seq_t mark_seq_q;
  hyp_t mark_hyp_q;

  logic [NumSets-1:0] held;
  logic verdict;
  logic retry_next;
  logic verdict_end;
  logic consider;
  logic pick;
  logic cut;

  always_comb begin
    for (int s = 0; s < NumSets; s++) held[s] = filled_q[s] && ends_q[s] == '0;
  end

  assign verdict = attempt_rsp_i.valid && !abort_i;
  assign retry_next = verdict && !attempt_rsp_i.pass && attempt_rsp_i.next_flip;
  assign verdict_end = verdict && !retry_next;
  assign consider = (|ready_q) && !running_q && !abort_i;
  assign pick = (ready_q[0] && ready_q[1]) ? first_q : ready_q[1];
  assign cut = consider && !attempt_req_o.valid;

  // records that each set's hypothesis receives in this cycle, as seen at the ports
  logic [NumSets-1:0][1:0] ends_now;

  always_comb begin
    for (int s = 0; s < NumSets; s++) begin
      ends_now[s] = 2'(result_o && held[s] && result_seq_o == seq_q[s]) + 2'(abort_i && !free_o[s]);
    end
  end

  // sets that the core took in this cycle, by a start or a cut, as seen at the ports
  logic [NumSets-1:0] dispatched;

  always_comb begin
    for (int s = 0; s < NumSets; s++) begin
      dispatched[s] = (attempt_req_o.valid && attempt_req_o.set == 1'(s)) ||
          (result_o && result_done_o && held[s] && result_seq_o == seq_q[s]);
    end
  end

  // next state
  logic [NumSets-1:0] ready_d;
  logic [NumSets-1:0] rise;
  logic first_d;

  always_comb begin
    ready_d = ready_q;
    for (int s = 0; s < NumSets; s++) begin
      if (prep_done_i && prep_done_set_i == 1'(s)) ready_d[s] = 1'b1;
      if (dispatched[s]) ready_d[s] = 1'b0;
      if (retry_next && run_set_q == 1'(s)) ready_d[s] = 1'b1;
    end
    if (abort_i) ready_d = '0;
    rise = ready_d & ~ready_q;
    first_d = first_q;
    if (rise[0] && rise[1]) first_d = hyp_q[1] < hyp_q[0];
    else if (rise[0]) first_d = 1'b1;
    else if (rise[1]) first_d = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q <= '0;
      ends_q <= '0;
      prep_q <= '0;
      ready_q <= '0;
      seq_q <= '0;
      hyp_q <= '0;
      retry_q <= '0;
      first_q <= 1'b0;
      waits_q <= '0;
      running_q <= 1'b0;
      run_set_q <= 1'b0;
      mark_q <= 1'b0;
      mark_seq_q <= '0;
      mark_hyp_q <= '0;
    end else begin
      ready_q <= ready_d;
      first_q <= first_d;
      for (int s = 0; s < NumSets; s++) begin
        if (ends_q[s] != 2'd3) ends_q[s] <= ends_q[s] + ends_now[s];
        if (prep_done_i && prep_done_set_i == 1'(s)) prep_q[s] <= 1'b0;
        if (retry_next && run_set_q == 1'(s)) retry_q[s] <= retry_q[s] + 1'b1;
        if (fill_i && fill_set_i == 1'(s)) begin
          filled_q[s] <= 1'b1;
          ends_q[s] <= '0;
          prep_q[s] <= 1'b1;
          seq_q[s] <= fill_seq_i;
          hyp_q[s] <= fill_hyp_i;
          retry_q[s] <= '0;
        end
        if (abort_i) prep_q[s] <= 1'b0;

        // dispatches of the other set while this one is ready
        if (!(ready_q[s] && ready_d[s])) begin
          waits_q[s] <= '0;
        end else if (dispatched[!s] && waits_q[s] != 2'd3) begin
          waits_q[s] <= waits_q[s] + 1'b1;
        end
      end
      if (attempt_req_o.valid) begin
        running_q <= 1'b1;
        run_set_q <= attempt_req_o.set;
      end else if (verdict || abort_i) begin
        running_q <= 1'b0;
      end
      mark_q <= verdict_end;
      if (verdict_end) begin
        mark_seq_q <= seq_q[run_set_q];
        mark_hyp_q <= hyp_q[run_set_q];
      end
    end
  end

  // scheduler and core side: a fill goes into a free set outside ta with a sequence number that
  // no other set or pending mark uses, a prep ends only while in flight, and a verdict comes only
  // for the running attempt
  logic fill_fresh;

  always_comb begin
    fill_fresh = !held[fill_set_i] && !abort_i && !(mark_q && mark_seq_q == fill_seq_i);
    if (held[!fill_set_i] && seq_q[!fill_set_i] == fill_seq_i) fill_fresh = 1'b0;
  end

  m_fill_fresh :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !fill_i || fill_fresh);
  m_prep_done :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !prep_done_i || prep_q[prep_done_set_i]);
  m_verdict_running :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !attempt_rsp_i.valid || (running_q && attempt_rsp_i.seq == seq_q[run_set_q] &&
      attempt_rsp_i.retry == retry_q[run_set_q]));

  // one attempt at a time, and a free core dispatches a ready set at once in ready order
  a_one_attempt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !attempt_req_o.valid || !running_q);
  a_dispatch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (attempt_req_o.valid || (result_o && result_done_o)) == consider &&
      (!attempt_req_o.valid || (attempt_req_o.set == pick && attempt_req_o.seq == seq_q[pick] &&
      attempt_req_o.hyp == hyp_q[pick] && attempt_req_o.retry == retry_q[pick])));
  a_wait_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) waits_q[0] <= 2'd1 && waits_q[1] <= 2'd1);

  // one verdict or cut per hypothesis, and an abort ends exactly the held ones
  a_verdict_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !verdict_end || (result_o && !result_done_o && result_seq_o == seq_q[run_set_q] &&
      result_record_o.status == (attempt_rsp_i.pass ? StatusFound : StatusFailed) &&
      result_record_o.attempts == 4'(retry_q[run_set_q]) + 4'd1));
  a_cut_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !cut || (result_o && result_seq_o == seq_q[pick] && result_record_o.status ==
      (retry_q[pick] == '0 ? StatusSkipped : StatusRetriesCut) &&
      result_record_o.attempts == 4'(retry_q[pick])));
  a_no_other_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !result_o || verdict_end || cut);
  a_mark :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mark_o == mark_q && (!mark_q || (mark_seq_o == mark_seq_q && mark_hyp_o == mark_hyp_q)));
  a_end_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ends_q[0] <= 2'd1 && ends_q[1] <= 2'd1 && ends_now[0] <= 2'(held[0]) &&
      ends_now[1] <= 2'(held[1]));
  a_free_after_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_o == ~held && (!held[0] || seq_o[0] == seq_q[0]) && (!held[1] || seq_o[1] == seq_q[1]));
  a_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_o == (held == '0 && !mark_q));

  // set and core state against the rules, which makes the proof inductive
  logic sets_match;

  always_comb begin
    sets_match = set_ready == ready_q && core_busy == running_q &&
        (!running_q || core_set == run_set_q) && (ready_q != '1 || set_older == first_q) &&
        (ready_q & ~held) == '0 && (prep_q & ~held) == '0 && (prep_q & ready_q) == '0 &&
        (!running_q || (held[run_set_q] && !ready_q[run_set_q] && !prep_q[run_set_q]));
    for (int s = 0; s < NumSets; s++) begin
      if (held[s] && (set_hyp[s] != hyp_q[s] || set_retry[s] != retry_q[s])) sets_match = 1'b0;
      if (held[s] && mark_q && mark_seq_q == seq_q[s]) sets_match = 1'b0;
    end
    if (held == '1 && seq_q[0] == seq_q[1]) sets_match = 1'b0;
  end

  a_sets_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sets_match);

  c_alternate :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      attempt_req_o.valid && waits_q[attempt_req_o.set] == 2'd1);
  c_tie :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rise == '1);
  c_cut_retry :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cut && retry_q[pick] != '0);
  c_abort_both_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_i && free_o == '0 && running_q);
  c_mark_and_fill :
  cover property (@(posedge clk_i) disable iff (!rst_ni) mark_o && fill_i);

endmodule

bind ff_dispatch ff_dispatch_props u_dispatch_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .abort_i        (abort_i),
    .fill_i         (fill_i),
    .fill_set_i     (fill_set_i),
    .fill_seq_i     (fill_seq_i),
    .fill_hyp_i     (fill_hyp_i),
    .prep_done_i    (prep_done_i),
    .prep_done_set_i(prep_done_set_i),
    .attempt_req_o  (attempt_req_o),
    .attempt_rsp_i  (attempt_rsp_i),
    .free_o         (free_o),
    .seq_o          (seq_o),
    .idle_o         (idle_o),
    .result_o       (result_o),
    .result_done_o  (result_done_o),
    .result_seq_o   (result_seq_o),
    .result_record_o(result_record_o),
    .mark_o         (mark_o),
    .mark_seq_o     (mark_seq_o),
    .mark_hyp_o     (mark_hyp_o),
    .set_ready      (ready_q),
    .set_hyp        (hyp_q),
    .set_retry      (retry_q),
    .set_older      (older_q),
    .core_busy      (busy_q),
    .core_set       (run_set_q)
);
