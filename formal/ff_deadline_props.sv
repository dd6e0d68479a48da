module ff_deadline_props
  import ff_pkg::*;
#(
    parameter int unsigned NumCores = 1
) (
    input logic                                                       clk_i,
    input logic                                                       rst_ni,
    input logic                                                       occ_start_o,
    input logic                                                       running_o,
    input cycle_t                                                     deadline,
    input ff_prep_req_t                                               prep_req_o,
    input logic                                                       prep_end,
    input logic                                                       frozen_done_i,
    input logic            [LenWidth-1:0]                             l_full_i,
    input logic                                                       abort_o,
    input ff_attempt_req_t [MaxCores-1:0]                             attempt_req_o,
    input logic            [MaxCores-1:0]                             result,
    input logic            [MaxCores-1:0]                             result_done,
    input logic            [MaxCores-1:0][SeqWidth-1:0]               result_seq,
    input ff_record_t      [MaxCores-1:0]                             result_record,
    input logic            [MaxCores-1:0][ NumSets-1:0]               set_free,
    input logic            [MaxCores-1:0][ NumSets-1:0][SeqWidth-1:0] set_seq,

    // counter, deadline and prep state, for the inductive proof
    input cycle_t cycle_q,
    input cycle_t remaining_q,
    input logic   stage_prep,
    input logic   stage_core,
    input logic   stage_set
);

  typedef logic [LenWidth-1:0] len_t;
  typedef logic [RetryWidth-1:0] tries_t;

  // occasion counter: 0 in the start cycle, saturating at its maximum
  cycle_t count_q;
  cycle_t now;
  logic   started_q;

  assign now = occ_start_o ? '0 : count_q;

  // prep in flight, from the cycle after its first cycle to its last, and the L_full it delivered
  logic prep_q;
  logic prep_core_q;
  logic prep_set_q;
  logic frozen_seen_q;
  logic start_next_q;
  logic past_q;
  cycle_t deadline_q;

  // per input set: the hypothesis's L_full, whether it has arrived, and the attempts started
  len_t [MaxCores-1:0][NumSets-1:0] l_full_q;
  logic [MaxCores-1:0][NumSets-1:0] known_q;
  tries_t [MaxCores-1:0][NumSets-1:0] tries_q;

  // per core: start cycle and L_full of the attempt started last
  cycle_t [MaxCores-1:0] run_start_q;
  len_t [MaxCores-1:0] run_full_q;

  logic frozen_take;

  assign frozen_take = frozen_done_i && prep_q && !frozen_seen_q && !abort_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      started_q <= 1'b0;
      prep_q <= 1'b0;
      prep_core_q <= 1'b0;
      prep_set_q <= 1'b0;
      frozen_seen_q <= 1'b0;
      start_next_q <= 1'b0;
      past_q <= 1'b0;
      deadline_q <= '0;
      l_full_q <= '0;
      known_q <= '0;
      tries_q <= '0;
      run_start_q <= '0;
      run_full_q <= '0;
    end else begin
      start_next_q <= occ_start_o;
      past_q <= 1'b1;
      deadline_q <= deadline;
      if (occ_start_o) begin
        count_q   <= cycle_t'(1);
        started_q <= 1'b1;
      end else if (count_q != '1) begin
        count_q <= count_q + 1'b1;
      end

      if (frozen_take) begin
        l_full_q[prep_core_q][prep_set_q] <= l_full_i;
        known_q[prep_core_q][prep_set_q] <= 1'b1;
        frozen_seen_q <= 1'b1;
      end
      for (int c = 0; c < MaxCores; c++) begin
        if (attempt_req_o[c].valid) begin
          tries_q[c][attempt_req_o[c].set] <= tries_q[c][attempt_req_o[c].set] + 1'b1;
          run_start_q[c] <= now;
          run_full_q[c] <= l_full_q[c][attempt_req_o[c].set];
        end
      end
      if (prep_end || abort_o) prep_q <= 1'b0;
      if (prep_req_o.valid) begin
        prep_q <= 1'b1;
        prep_core_q <= prep_req_o.core;
        prep_set_q <= prep_req_o.set;
        frozen_seen_q <= 1'b0;
        known_q[prep_req_o.core][prep_req_o.set] <= 1'b0;
        tries_q[prep_req_o.core][prep_req_o.set] <= '0;
      end
    end
  end

  // the shadow set changes only in the cycle after occasion start, and the prep units deliver a
  // nonzero L_full once for each prep, after its first cycle and no later than its last
  m_deadline_held :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !past_q || start_next_q || deadline == deadline_q);
  m_l_full_positive :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !(frozen_done_i && prep_q) || l_full_i != '0);
  m_frozen_once :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !(frozen_done_i && prep_q && frozen_seen_q));
  m_frozen_in_prep :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !prep_end || abort_o || (prep_q && (frozen_seen_q || frozen_done_i)));

  // the deadline rule of dispatch, t + L_full <= DEADLINE without wrap-around
  function automatic logic fits(cycle_t t, len_t length);
    return {1'b0, t} + (CycleWidth + 1)'(length) <= {1'b0, deadline};
  endfunction

  logic [MaxCores-1:0] start_ok;
  logic [MaxCores-1:0] cut_ok;

  always_comb begin
    for (int c = 0; c < MaxCores; c++) begin
      ff_attempt_req_t req;
      logic cut_set;
      req = attempt_req_o[c];
      start_ok[c] = !req.valid || (known_q[c][req.set] && fits(now, l_full_q[c][req.set]));

      // the set whose hypothesis a cut ends is the held one with the result's sequence number
      cut_set = !set_free[c][1] && set_seq[c][1] == result_seq[c];
      cut_ok[c] = 1'b1;
      if (result[c] && result_done[c]) begin
        cut_ok[c] = known_q[c][cut_set] && !fits(now, l_full_q[c][cut_set]) &&
            !set_free[c][cut_set] && set_seq[c][cut_set] == result_seq[c] && result_record[
            c].status == (tries_q[c][cut_set] == '0 ? StatusSkipped : StatusRetriesCut) &&
            result_record[c].attempts == 4'(tries_q[c][cut_set]);
      end
    end
  end

  a_start_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_ok == '1);
  a_cut_late :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cut_ok == '1);

  // list occasions: a prep goes into a core whose other set is held only when that set runs an
  // attempt that started before this cycle and whose latest last cycle is no later than the
  // prep's last cycle
  logic [MaxCores-1:0] late_ok;
  logic [MaxCores-1:0] left_match;

  for (genvar c = 0; c < MaxCores; c++) begin : g_late
    if (c < NumCores) begin : g_on
      logic busy;
      logic other_held;
      logic other_running;
      logic [CycleWidth:0] prep_end;
      logic [CycleWidth:0] attempt_end;

      assign busy = gen_core[c].gen_on.u_dispatch.busy_q;
      assign other_held = !set_free[c][!prep_req_o.set];
      assign other_running = busy && gen_core[c].gen_on.u_dispatch.run_set_q == !prep_req_o.set;
      assign prep_end = {1'b0, now} + (CycleWidth + 1)'(prep_cycles(prep_req_o.level));
      assign attempt_end = {1'b0, run_start_q[c]} + (CycleWidth + 1)'(run_full_q[c]);
      assign late_ok[c] = !(prep_req_o.valid && prep_req_o.core == 1'(c) &&
          prep_req_o.dec_mode == ModeList && other_held) ||
          (other_running && run_start_q[c] < now && prep_end >= attempt_end);

      // the dispatch unit's count of cycles left to the running attempt's full length
      assign left_match[c] = !busy || (run_start_q[c] < count_q && !occ_start_o &&
          attempt_end <= {1'b0, deadline} &&
          {1'b0, gen_core[c].gen_on.u_dispatch.left_q} == ((attempt_end > {1'b0, count_q}) ?
          attempt_end - {1'b0, count_q} : '0));
    end else begin : g_off
      assign late_ok[c] = 1'b1;
      assign left_match[c] = 1'b1;
    end
  end

  a_list_prep_late :
  assert property (@(posedge clk_i) disable iff (!rst_ni) late_ok == '1);
  a_left_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) left_match == '1);

  // counter, remaining cycles, L_full and attempts of each set against the design's registers,
  // which makes the proof inductive
  logic [MaxCores-1:0] core_match;

  for (genvar c = 0; c < MaxCores; c++) begin : g_core
    if (c < NumCores) begin : g_on
      always_comb begin
        core_match[c] = 1'b1;
        for (int s = 0; s < NumSets; s++) begin
          logic in_prep;
          logic held;
          logic running;
          in_prep = prep_q && prep_core_q == 1'(c) && prep_set_q == 1'(s);
          held = !gen_core[c].gen_on.u_dispatch.free_q[s];
          running = gen_core[c].gen_on.u_dispatch.busy_q &&
              gen_core[c].gen_on.u_dispatch.run_set_q == 1'(s);
          if (held && (!started_q || occ_start_o || !running_o)) core_match[c] = 1'b0;
          if (held && !in_prep && (!known_q[c][s] || count_q < cycle_t'(3) ||
              !(gen_core[c].gen_on.u_dispatch.ready_q[s] || running))) begin
            core_match[c] = 1'b0;
          end
          if (held && known_q[c][s] && (l_full_q[c][s] == '0 ||
              gen_core[c].gen_on.u_dispatch.l_full_q[s] != l_full_q[c][s])) begin
            core_match[c] = 1'b0;
          end
          if (held && known_q[c][s] && started_q && count_q > cycle_t'(2) &&
              gen_core[c].gen_on.u_dispatch.fits_q[s] != fits(
                  count_q, l_full_q[c][s]
              )) begin
            core_match[c] = 1'b0;
          end
          if (held && gen_core[c].gen_on.u_dispatch.retry_q[s] + tries_t'(running) != tries_q[c][s]) begin
            core_match[c] = 1'b0;
          end
        end
      end
    end else begin : g_off
      assign core_match[c] = 1'b1;
    end
  end

  logic counter_match;
  logic prep_match;

  always_comb begin
    counter_match = cycle_q == count_q;
    if (started_q && count_q > cycle_t'(1) &&
        remaining_q != (count_q <= deadline ? deadline - count_q : '0)) begin
      counter_match = 1'b0;
    end
    prep_match = prep_q == stage_prep && (started_q || (!prep_q && (!running_o || occ_start_o))) &&
        (past_q || !started_q) &&
        (!prep_q || (!occ_start_o && count_q > cycle_t'(1))) &&
        (!prep_q || (prep_core_q == stage_core && prep_set_q == stage_set)) &&
        (!prep_q || known_q[prep_core_q][prep_set_q] == frozen_seen_q);
  end

  a_counter_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) counter_match);
  a_prep_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prep_match);
  a_sets_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_match == '1);

  c_start_edge :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      attempt_req_o[0].valid &&
      {1'b0, now} + (CycleWidth + 1)'(l_full_q[0][attempt_req_o[0].set]) == {1'b0, deadline});
  c_list_prep_late :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      prep_req_o.valid && prep_req_o.dec_mode == ModeList &&
      !set_free[prep_req_o.core][!prep_req_o.set]);
  c_cut_first :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      result[0] && result_done[0] && result_record[0].status == StatusSkipped);
  c_cut_retry :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      result[NumCores-1] && result_done[NumCores-1] &&
      result_record[NumCores-1].status == StatusRetriesCut);

endmodule
