module ff_dispatch
  import ff_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  cycle_t                                         cycle_i,
    input  cycle_t                                         remaining_i,
    input  logic            [RetryWidth-1:0]               retries_i,
    input  logic                                           abort_i,
    input  logic                                           fill_i,
    input  logic                                           fill_set_i,
    input  logic            [  SeqWidth-1:0]               fill_seq_i,
    input  logic            [  HypWidth-1:0]               fill_hyp_i,
    input  logic                                           l_full_valid_i,
    input  logic                                           l_full_set_i,
    input  logic            [  LenWidth-1:0]               l_full_i,
    input  logic                                           prep_done_i,
    input  logic                                           prep_done_set_i,
    output ff_attempt_req_t                                attempt_req_o,
    input  ff_attempt_rsp_t                                attempt_rsp_i,
    output logic            [   NumSets-1:0]               free_o,
    output logic            [   NumSets-1:0][SeqWidth-1:0] seq_o,
    output logic                                           idle_o,
    output logic                                           busy_o,
    output logic            [  LenWidth-1:0]               left_o,
    output logic                                           result_o,
    output logic                                           result_done_o,
    output logic            [  SeqWidth-1:0]               result_seq_o,
    output ff_record_t                                     result_record_o,
    output logic                                           mark_o,
    output logic            [  SeqWidth-1:0]               mark_seq_o,
    output logic            [  HypWidth-1:0]               mark_hyp_o,
    output logic            [  HypWidth-1:0]               end_hyp_o
);

  // input sets
  logic [ NumSets-1:0]                  free_q;
  logic [ NumSets-1:0]                  ready_q;
  logic [ NumSets-1:0]                  fits_q;
  logic [ NumSets-1:0][   SeqWidth-1:0] seq_q;
  logic [ NumSets-1:0][   HypWidth-1:0] hyp_q;
  logic [ NumSets-1:0][ RetryWidth-1:0] retry_q;
  logic [ NumSets-1:0][BitIdxWidth-1:0] stop_bit_q;
  logic [ NumSets-1:0][BitIdxWidth-1:0] flip_bit_q;
  logic [ NumSets-1:0][   LenWidth-1:0] l_full_q;

  // core
  logic                                 older_q;
  logic                                 busy_q;
  logic                                 run_set_q;
  logic                                 mark_q;
  logic [SeqWidth-1:0]                  mark_seq_q;
  logic [HypWidth-1:0]                  mark_hyp_q;

  // the set that became ready first is taken when both are ready
  logic                                 take;
  logic                                 consider;
  logic                                 launch;
  logic                                 cut;

  assign take     = (ready_q[0] && ready_q[1]) ? older_q : ready_q[1];
  assign consider = (|ready_q) && !busy_q && !abort_i;
  assign launch   = consider && fits_q[take];
  assign cut      = consider && !fits_q[take];

  // verdict of the running attempt, ignored in the cycle an abort takes effect
  logic verdict;
  logic retry_next;
  logic verdict_end;

  assign verdict             = attempt_rsp_i.valid && !abort_i;
  assign retry_next          = verdict && !attempt_rsp_i.pass && attempt_rsp_i.next_flip;
  assign verdict_end         = verdict && !retry_next;

  assign attempt_req_o.valid = launch;
  assign attempt_req_o.set   = take;
  assign attempt_req_o.seq   = seq_q[take];
  assign attempt_req_o.hyp   = hyp_q[take];
  assign attempt_req_o.retry = retry_q[take];

  // record of a verdict that ends the hypothesis, or of a skip or cut at dispatch
  always_comb begin
    result_record_o       = '0;
    result_record_o.cycle = cycle_i;
    if (verdict) begin
      result_record_o.status   = attempt_rsp_i.pass ? StatusFound : StatusFailed;
      result_record_o.attempts = 4'(retry_q[run_set_q]) + 4'd1;
      result_record_o.stop_bit = attempt_rsp_i.stop_bit;
      result_record_o.flip_bit = attempt_rsp_i.flip_bit;
      if (attempt_rsp_i.pass) begin
        result_record_o.rnti_idx = attempt_rsp_i.rnti_idx;
        result_record_o.payload  = attempt_rsp_i.payload;
      end
    end else begin
      result_record_o.status   = (retry_q[take] == '0) ? StatusSkipped : StatusRetriesCut;
      result_record_o.attempts = 4'(retry_q[take]);
      result_record_o.stop_bit = stop_bit_q[take];
      result_record_o.flip_bit = flip_bit_q[take];
    end
  end

  assign result_o      = verdict_end || cut;
  assign result_done_o = cut;
  assign result_seq_o  = verdict ? seq_q[run_set_q] : seq_q[take];

  // next set state
  logic [NumSets-1:0] free_d;
  logic [NumSets-1:0] ready_d;
  logic [NumSets-1:0] rise;
  logic               older_d;

  always_comb begin
    free_d  = free_q;
    ready_d = ready_q;
    for (int s = 0; s < NumSets; s++) begin
      if (fill_i && fill_set_i == 1'(s)) free_d[s] = 1'b0;
      if (prep_done_i && prep_done_set_i == 1'(s)) ready_d[s] = 1'b1;
      if ((launch || cut) && take == 1'(s)) ready_d[s] = 1'b0;
      if (cut && take == 1'(s)) free_d[s] = 1'b1;
      if (verdict && run_set_q == 1'(s)) begin
        ready_d[s] = retry_next;
        free_d[s]  = !retry_next;
      end
    end
    if (abort_i) begin
      free_d  = '1;
      ready_d = '0;
    end
    rise = ready_d & ~ready_q;

    // two sets that become ready together go in hypothesis order
    older_d = older_q;
    if (rise[0] && rise[1]) older_d = hyp_q[1] < hyp_q[0];
    else if (rise[0]) older_d = 1'b1;
    else if (rise[1]) older_d = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q  <= '1;
      ready_q <= '0;
      older_q <= 1'b0;
    end else begin
      free_q  <= free_d;
      ready_q <= ready_d;
      older_q <= older_d;
    end
  end

  // fits_q holds for the next cycle whether an attempt of the set would end by the deadline,
  // from remaining_i = max(0, deadline - cycle), so the launch reads one flop per set
  logic [NumSets-1:0][LenWidth-1:0] l_full_d;

  always_comb begin
    l_full_d = l_full_q;
    if (l_full_valid_i) l_full_d[l_full_set_i] = l_full_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fits_q   <= '0;
      l_full_q <= '0;
    end else begin
      l_full_q <= l_full_d;
      for (int s = 0; s < NumSets; s++) begin
        fits_q[s] <= CycleWidth'(l_full_d[s]) < remaining_i;
      end
    end
  end

  // cycles from now to the end of the running attempt at its full length
  logic [LenWidth-1:0] left_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q <= '0;
    end else if (launch) begin
      left_q <= l_full_q[take] - 1'b1;
    end else if (left_q != '0) begin
      left_q <= left_q - 1'b1;
    end
  end

  // hypothesis of each set and its last attempt
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q      <= '0;
      hyp_q      <= '0;
      retry_q    <= '0;
      stop_bit_q <= '0;
      flip_bit_q <= '0;
    end else begin
      for (int s = 0; s < NumSets; s++) begin
        if (fill_i && fill_set_i == 1'(s)) begin
          seq_q[s]      <= fill_seq_i;
          hyp_q[s]      <= fill_hyp_i;
          retry_q[s]    <= '0;
          stop_bit_q[s] <= '0;
          flip_bit_q[s] <= '0;
        end
        if (retry_next && run_set_q == 1'(s)) begin
          retry_q[s]    <= retry_q[s] + 1'b1;
          stop_bit_q[s] <= attempt_rsp_i.stop_bit;
          flip_bit_q[s] <= attempt_rsp_i.flip_bit;
        end
      end
    end
  end

  // running attempt and the record write one cycle after its verdict
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q     <= 1'b0;
      run_set_q  <= 1'b0;
      mark_q     <= 1'b0;
      mark_seq_q <= '0;
      mark_hyp_q <= '0;
    end else begin
      if (launch) begin
        busy_q    <= 1'b1;
        run_set_q <= take;
      end else if (verdict || abort_i) begin
        busy_q <= 1'b0;
      end
      mark_q <= verdict_end;
      if (verdict_end) begin
        mark_seq_q <= seq_q[run_set_q];
        mark_hyp_q <= hyp_q[run_set_q];
      end
    end
  end

  assign free_o     = free_q;
  assign seq_o      = seq_q;
  assign idle_o     = (&free_q) && !mark_q;
  assign busy_o     = busy_q;
  assign left_o     = left_q;
  assign mark_o     = mark_q;
  assign mark_seq_o = mark_seq_q;
  assign mark_hyp_o = mark_hyp_q;
  assign end_hyp_o  = hyp_q[take];

`ifndef SYNTHESIS
  a_free_not_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (free_q & ready_q) == '0)
  else $error("input set both free and ready");

  a_retry_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ready_q[take] && retry_q[take] != '0 |-> retry_q[take] <= retries_i)
  else $error("retry beyond the retry limit");

  a_fits_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      consider |-> fits_q[take] == (CycleWidth'(l_full_q[take]) <= remaining_i))
  else $error("launch decision disagrees with the deadline rule");

  a_launch_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      launch |-> CycleWidth'(l_full_q[take]) <= remaining_i)
  else $error("attempt launched that does not fit");

  a_no_launch_in_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_i |-> !attempt_req_o.valid)
  else $error("attempt start in the cycle an abort takes effect");

  a_verdict_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      attempt_rsp_i.valid |-> busy_q && attempt_rsp_i.seq == seq_q[run_set_q]
      && attempt_rsp_i.retry == retry_q[run_set_q])
  else $error("verdict without a matching running attempt");

  a_first_attempt_no_flip :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      attempt_rsp_i.valid && attempt_rsp_i.retry == '0 |-> attempt_rsp_i.flip_bit == '0)
  else $error("flipped bit reported for a first attempt");

  a_running_set_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy_q |-> !free_q[run_set_q] && !ready_q[run_set_q])
  else $error("running set is free or ready");

  a_fill_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_i |-> free_q[fill_set_i])
  else $error("prep into a set that is not free");

  a_prep_done_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prep_done_i |-> !free_q[prep_done_set_i] && !ready_q[prep_done_set_i]
      && !(busy_q && run_set_q == prep_done_set_i))
  else $error("prep done for a set that holds no prep");

  a_one_end_per_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(verdict && (launch || cut)))
  else $error("verdict and dispatch on one core in one cycle");

  a_abort_frees :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      abort_i |=> free_q == '1 && ready_q == '0 && !busy_q)
  else $error("set or core still held after an abort");
`endif

endmodule
