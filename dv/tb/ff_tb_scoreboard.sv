module ff_tb_scoreboard
  import ff_pkg::*;
  import ff_tb_pkg::*;
  import ff_model_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input ff_mon_t      mon_i,
    input ff_axis_req_t axis_req_i,
    input ff_axis_rsp_t axis_rsp_i,
    input ff_stamp_t    stamp_i
);

  typedef struct {
    tb_occasion       plan;
    ff_model_occasion model;
    longint unsigned  cycle;
    int unsigned      hyps;
  } tb_started_t;

  int unsigned           errors;
  longint unsigned       cycle;
  bit                    quiesce;
  bit                    quiesce_next;
  longint unsigned       quiesce_cycle;

  ff_model_intake        intake;
  ff_model_sched         sched;

  // accepted arms in order, with the cycle of the accepting edge
  tb_occasion            armed         [       $];
  longint unsigned       armed_cycle   [       $];

  tb_started_t           started       [       $];
  ff_record_t            expected      [       $];
  logic            [6:0] err_expected;

  // record order across occasions
  int unsigned           read_occ;
  int unsigned           read_hyp;
  int unsigned           records_read;
  int unsigned           records_found;

  // attempt bookkeeping for the invariants
  bit                    attempt_open;
  longint unsigned       attempt_stops;

  // bank ownership as the intake rules give it, to check TREADY
  bit                    bank_busy     [NumBanks];
  longint unsigned       bank_free_from[NumBanks];
  bit                    held;
  bit                    held_bank;
  int unsigned           holds;
  longint unsigned       quiet_until;

  longint unsigned       attempt_begin;
  int unsigned           lengths       [int];

  initial begin
    errors = 0;
    cycle = 0;
    quiesce = 1'b0;
    intake = new();
    sched = new();
    err_expected = '0;
    read_occ = 0;
    read_hyp = 0;
    records_read = 0;
    records_found = 0;
    attempt_open = 1'b0;
    attempt_stops = 0;
  end

  bit start_reported;

  function automatic void fail(string message);
    errors++;
    $error("%0t: %s", $time, message);
    if (errors > 50) $fatal(1, "scoreboard: too many errors");
  endfunction

  // QUIESCE as written by an access that ended at this edge
  function automatic void set_quiesce(bit value);
    quiesce_next  = value;
    quiesce_cycle = cycle;
  endfunction

  function automatic void arm(tb_occasion plan);
    armed.push_back(plan);
    armed_cycle.push_back(cycle);
  endfunction

  // every accepted arm, stream occasion and queued record is lost with the block's reset
  always @(negedge rst_ni) begin
    intake.reset();
    sched = new();
    armed.delete();
    armed_cycle.delete();
    quiesce = 1'b0;
    quiesce_next = 1'b0;
    bank_busy = '{default: 1'b0};
    bank_free_from = '{default: 0};
    held = 1'b0;
    quiet_until = cycle + 1;
    expected.delete();
    read_occ = started.size();
    read_hyp = 0;
    attempt_open = 1'b0;
    start_reported = 1'b0;
  end

  // lockstep with the model, one call per cycle at the edge that ends it
  always @(posedge clk_i) begin
    if (rst_ni) begin
      step_cycle();
    end
    cycle <= cycle + 1;
  end

  function automatic void step_cycle();
    ff_model_events ev;
    bit start_due;

    if (cycle > quiesce_cycle) quiesce = quiesce_next;

    // occasion start, from the first cycle in which every condition holds
    start_due = armed.size() != 0 && armed_cycle[0] < cycle && intake.closed.size() != 0 &&
        sched.can_start() && !quiesce;
    if (mon_i.sched.occ_start && !start_due) begin
      fail($sformatf(
           "occasion start seen but not due (armed %0d, full banks %0d, can start %0d)",
           armed.size(),
           intake.closed.size(),
           sched.can_start()
           ));
    end
    if (!mon_i.sched.occ_start && start_due && !start_reported) begin
      start_reported = 1'b1;
      fail($sformatf("occasion %0d due to start but not started", intake.closed[0].number));
    end
    if (mon_i.sched.occ_start && armed.size() != 0 && intake.closed.size() != 0) begin
      tb_started_t s;
      s.plan = armed.pop_front();
      void'(armed_cycle.pop_front());
      s.model = intake.closed.pop_front();
      s.model.set = s.plan.set;
      s.cycle = cycle;
      s.hyps = s.model.hyp_count();
      if (s.plan.sent && (s.plan.number != s.model.number || s.plan.num_cce != s.model.num_cce)) begin
        fail($sformatf(
             "testbench pairing: plan occasion %0d (%0d CCEs) against stream %0d (%0d)",
             s.plan.number,
             s.plan.num_cce,
             s.model.number,
             s.model.num_cce
             ));
      end
      if (mon_i.sched.occasion != s.model.number) begin
        fail($sformatf(
             "occasion start: number %0d, expected %0d", mon_i.sched.occasion, s.model.number));
      end
      sched.start(s.model);
      started.push_back(s);
      start_reported = 1'b0;
    end

    sched.step(mon_i.sched.retire);
    ev = sched.ev;
    compare_events(ev);
    collect(mon_i.core[0]);
    if (ev.retire) expected.push_back(ev.retired);

    if (ev.bank_release && started.size() != 0) release_bank(started[$].model.number[0]);
    check_ready();

    // stream beat of this cycle
    if (axis_req_i.tvalid && axis_rsp_i.tready) begin
      bit was_filling;
      was_filling = intake.filling;
      intake.push(axis_req_i.tdata, axis_req_i.tuser, axis_req_i.tlast, stamp_i);
      err_expected |= 7'(intake.err);
      track_beat(was_filling);
    end
  endfunction

  function automatic void release_bank(bit bank);
    if (held && held_bank == bank) begin
      held = 1'b0;
      quiet_until = cycle + 1;
    end else begin
      bank_busy[bank] = 1'b0;
      bank_free_from[bank] = cycle + 1;
    end
  endfunction

  function automatic void track_beat(bit was_filling);
    bit bank;
    if (!axis_req_i.tuser) begin
      if (axis_req_i.tlast || !intake.filling) quiet_until = cycle + 1;
      return;
    end
    bank = intake.current.number[0];
    quiet_until = cycle + 1;
    if (was_filling && bank_busy[bank]) begin
      holds++;
      held = 1'b1;
      held_bank = bank;
    end else begin
      if (bank_busy[bank] || bank_free_from[bank] > cycle) begin
        fail($sformatf(
             "first beat of occasion %0d accepted while bank %0d is not free",
             intake.current.number,
             bank
             ));
      end
      bank_busy[bank] = 1'b1;
    end
  endfunction

  function automatic void check_ready();
    bit bank;
    if (cycle <= quiet_until) return;
    if (held && axis_rsp_i.tready) begin
      fail($sformatf("TREADY high while a first beat waits for bank %0d", held_bank));
    end
    if (!held && intake.filling && !axis_rsp_i.tready) fail("TREADY low while an occasion fills");
    if (!held && !intake.filling && axis_rsp_i.tready) begin
      bank = intake.next_number[0];
      if (bank_busy[bank] || bank_free_from[bank] > cycle) begin
        fail($sformatf("TREADY high while bank %0d of the next occasion is not free", bank));
      end
    end
  endfunction

  function automatic void compare_events(ff_model_events ev);
    ff_core_mon_t core;
    core = mon_i.core[0];

    if (mon_i.sched.prep_start != ev.prep_start ||
        (ev.prep_start && mon_i.sched.prep_hyp != ev.prep_hyp)) begin
      fail($sformatf(
           "cycle %0d: prep start %0d hyp %0d, expected %0d hyp %0d",
           ev.cycle,
           mon_i.sched.prep_start,
           mon_i.sched.prep_hyp,
           ev.prep_start,
           ev.prep_hyp
           ));
    end

    if (mon_i.sched.record_write != (ev.writes.size() != 0)) begin
      fail($sformatf(
           "cycle %0d: record write %0d hyp %0d, expected %0d writes",
           ev.cycle,
           mon_i.sched.record_write,
           mon_i.sched.record_hyp,
           ev.writes.size()
           ));
    end else if (ev.writes.size() != 0) begin
      bit hit;
      hit = 1'b0;
      foreach (ev.writes[i]) if (ev.writes[i].hyp == mon_i.sched.record_hyp) hit = 1'b1;
      if (!hit) begin
        fail($sformatf(
             "cycle %0d: record write hyp %0d, expected hyp %0d",
             ev.cycle,
             mon_i.sched.record_hyp,
             ev.writes[0].hyp
             ));
      end
    end

    if (core.attempt_start != ev.attempt_start ||
        (ev.attempt_start && (core.hyp != ev.hyp || core.retry != 0))) begin
      fail($sformatf(
           "cycle %0d: attempt start %0d hyp %0d, expected %0d hyp %0d",
           ev.cycle,
           core.attempt_start,
           core.hyp,
           ev.attempt_start,
           ev.hyp
           ));
    end

    if (!ev.decision_free) begin
      if (core.decision != ev.decision) begin
        fail($sformatf(
             "cycle %0d hyp %0d: decision %0d (bit %0d), expected %0d (bit %0d)",
             ev.cycle,
             ev.hyp,
             core.decision,
             core.bit_index,
             ev.decision,
             ev.dec.bit_index
             ));
      end else if (ev.decision && (core.bit_index != ev.dec.bit_index ||
                                   core.bit_value != ev.dec.bit_value ||
                                   core.bit_info != ev.dec.bit_info ||
                                   core.magnitude != ev.dec.magnitude)) begin
        fail($sformatf(
             "cycle %0d hyp %0d: decision bit %0d value %0d info %0d mag %0d, expected bit %0d value %0d info %0d mag %0d",
             ev.cycle,
             ev.hyp,
             core.bit_index,
             core.bit_value,
             core.bit_info,
             core.magnitude,
             ev.dec.bit_index,
             ev.dec.bit_value,
             ev.dec.bit_info,
             ev.dec.magnitude
             ));
      end
    end

    if (core.attempt_stop != ev.attempt_stop ||
        (ev.attempt_stop && (core.pass != ev.pass || core.stop_bit != ev.stop_bit))) begin
      fail($sformatf(
           "cycle %0d hyp %0d: attempt stop %0d pass %0d bit %0d, expected %0d pass %0d bit %0d",
           ev.cycle,
           ev.hyp,
           core.attempt_stop,
           core.pass,
           core.stop_bit,
           ev.attempt_stop,
           ev.pass,
           ev.stop_bit
           ));
    end

    // invariants that hold whatever the model says
    if (core.attempt_start) attempt_begin = cycle;
    if (core.attempt_stop && started.size() != 0) begin
      lengths[(started.size()-1)*MaxHyp+int'(core.hyp)] = int'(cycle - attempt_begin + 1);
    end
    if (core.attempt_start) begin
      if (attempt_open) fail("attempt started while another one runs");
      attempt_open = 1'b1;
    end
    if (core.attempt_stop && started.size() != 0) classify(core);
    if (core.attempt_stop) begin
      if (!attempt_open) fail("attempt stopped without a start");
      attempt_open = 1'b0;
      attempt_stops++;
      if (started.size() != 0 && longint'(ev.cycle) > longint'(started[$].model.set.deadline)) begin
        fail($sformatf(
             "attempt of hyp %0d ends in cycle %0d past the deadline %0d",
             core.hyp,
             ev.cycle,
             started[$].model.set.deadline
             ));
      end
    end
  endfunction

  // how attempts ended, for the tests that aim at one kind of stop
  int unsigned stop_pass;
  int unsigned stop_parity;
  int unsigned stop_first_crc;
  int unsigned stop_mask;

  function automatic void classify(ff_core_mon_t core);
    ff_model_hyp h;
    int role;
    int first_crc;
    h = null;
    foreach (started[$].model.hyps[i]) begin
      if (started[$].model.hyps[i].index == int'(core.hyp)) h = started[$].model.hyps[i];
    end
    if (h == null || !h.valid) return;
    if (core.pass) begin
      stop_pass++;
      return;
    end
    role = h.code.role[core.stop_bit];
    first_crc = -1;
    foreach (h.code.info_bits[k]) begin
      if (first_crc < 0 && h.code.role[h.code.info_bits[k]] >= h.a) first_crc = h.code.info_bits[k];
    end
    if (role >= h.a + int'(CrcPlainBits)) stop_mask++;
    else if (role >= h.a) stop_parity++;
    if (int'(core.stop_bit) == first_crc) stop_first_crc++;
  endfunction


  // what the passing attempt decided, for the full CRC check of its record
  typedef struct {
    int unsigned     info_count;
    logic [AMax-1:0] payload;
    logic [23:0]     crc;
  } tb_pass_t;

  tb_pass_t     passes   [int];
  tb_decision_t decisions[$];

  function automatic void collect(ff_core_mon_t core);
    if (core.attempt_start) begin
      decisions.delete();
    end
    if (core.decision) begin
      tb_decision_t d;
      d.bit_index = core.bit_index;
      d.bit_value = core.bit_value;
      d.bit_info = core.bit_info;
      d.magnitude = core.magnitude;
      d.cycle = cycle;
      decisions.push_back(d);
    end
    if (core.attempt_stop && core.pass && started.size() != 0) begin
      tb_pass_t p;
      int unsigned pi[$];
      int unsigned a;
      int unsigned k;
      a = 0;
      foreach (started[$].model.hyps[i]) begin
        if (started[$].model.hyps[i].index == int'(core.hyp)) a = started[$].model.hyps[i].a;
      end
      k = a + CrcLen;
      dci_pi(k, pi);
      p.info_count = 0;
      p.payload = '0;
      p.crc = '0;
      foreach (decisions[i]) begin
        if (decisions[i].bit_info) begin
          if (p.info_count < k) begin
            int unsigned role;
            role = pi[p.info_count];
            if (role < a) p.payload[role] = decisions[i].bit_value;
            else p.crc[role-a] = decisions[i].bit_value;
          end
          p.info_count++;
        end
        if (decisions[i].bit_index == core.stop_bit) break;
      end
      if (p.info_count != k) begin
        fail($sformatf(
             "passing attempt of hyp %0d decided %0d information and CRC bits, K = %0d",
             core.hyp,
             p.info_count,
             k
             ));
      end
      passes[(started.size()-1)*MaxHyp+int'(core.hyp)] = p;
    end
  endfunction

  // one record read from the window, in FIFO order
  function automatic void check_record(record_bits_t bits);
    ff_record_t  r;
    ff_record_t  e;
    tb_started_t s;
    r = ff_record_t'(bits);
    records_read++;
    skip_empty();

    if (expected.size() == 0) begin
      fail($sformatf("record read with none retired: %s", record_text(bits)));
      return;
    end
    e = expected.pop_front();
    if (r != e) begin
      fail($sformatf(
           "record mismatch\n  seen     %s\n  expected %s\n  seen     %064h\n  expected %064h",
           record_text(
               bits
           ),
           record_text(
               e
           ),
           bits,
           e
           ));
    end

    // one record per hypothesis, in order
    if (read_occ >= started.size()) begin
      fail($sformatf("record of no started occasion: %s", record_text(bits)));
      return;
    end
    s = started[read_occ];
    if (r.occasion != s.model.number || r.hyp != read_hyp) begin
      fail($sformatf(
           "record order: occasion %0d hyp %0d, expected occasion %0d hyp %0d",
           r.occasion,
           r.hyp,
           s.model.number,
           read_hyp
           ));
    end
    if (r.status inside {StatusFound, StatusFailed} && r.cycle > s.model.set.deadline) begin
      fail($sformatf(
           "record completes in cycle %0d past the deadline %0d", r.cycle, s.model.set.deadline));
    end

    if (r.status == StatusFound) begin
      int key;
      records_found++;
      key = read_occ * MaxHyp + int'(r.hyp);
      if (!passes.exists(key)) begin
        fail($sformatf("FOUND record without a passing attempt: %s", record_text(bits)));
      end else begin
        tb_pass_t p;
        logic [23:0] want;
        p = passes[key];
        if (p.payload != r.payload)
          fail($sformatf("FOUND payload differs from the decided bits: %s", record_text(bits)));
        if (!s.model.set.rnti[r.rnti_idx].enable) begin
          fail($sformatf("FOUND under a disabled RNTI entry: %s", record_text(bits)));
        end
        want = crc_field(r.payload, r.a, s.model.set.rnti[r.rnti_idx].rnti);
        if (want != p.crc) begin
          fail($sformatf(
               "FOUND fails CRC24C under RNTI %04h: decided %06h, computed %06h: %s",
               s.model.set.rnti[r.rnti_idx].rnti,
               p.crc,
               want,
               record_text(
                   bits
               )
               ));
        end
        for (int j = 0; j < int'(r.rnti_idx); j++) begin
          if (s.model.set.rnti[j].enable && crc_field(
                  r.payload, r.a, s.model.set.rnti[j].rnti
              ) == p.crc) begin
            fail($sformatf(
                 "FOUND under RNTI %0d although entry %0d matches: %s",
                 r.rnti_idx,
                 j,
                 record_text(
                     bits
                 )
                 ));
          end
        end
      end
    end

    // the vector file's own expectations
    check_plan(r, s);

    read_hyp++;
    if (read_hyp >= s.hyps) begin
      read_occ++;
      read_hyp = 0;
    end
  endfunction

  function automatic void check_plan(ff_record_t r, tb_started_t s);
    tb_hyp_t  hyp[$];
    tb_word_t w;
    expand(s.model.set, hyp);
    if (r.hyp >= hyp.size()) return;
    w = s.plan.word[hyp[r.hyp].cand][hyp[r.hyp].size_idx];
    if (w.valid && s.plan.must_find && r.status inside {StatusFound, StatusFailed}) begin
      if (r.status != StatusFound || r.rnti_idx != w.rnti_idx || r.payload != w.payload) begin
        fail($sformatf(
             "transmitted DCI under RNTI %0d not recovered: %s", w.rnti_idx, record_text(r)));
      end
    end
    if (s.plan.has_peer && r.status inside {StatusFound, StatusFailed, StatusInvalid}) begin
      int unsigned h;
      h = r.hyp;
      if (r.status inside {StatusFound, StatusFailed}) begin
        int key;
        int seen;
        key  = read_occ * MaxHyp + int'(r.hyp);
        seen = lengths.exists(key) ? int'(lengths[key]) : -1;
        if (seen != int'(s.plan.peer_length[h])) begin
          fail($sformatf(
               "attempt of hyp %0d took %0d cycles, the generator's schedule gives %0d",
               h,
               seen,
               s.plan.peer_length[h]
               ));
        end
        foreach (s.model.hyps[i]) begin
          if (s.model.hyps[i].index == int'(h) &&
              s.model.hyps[i].code.l_full != int'(s.plan.peer_full[h])) begin
            fail($sformatf(
                 "L_full of hyp %0d: model %0d, generator %0d",
                 h,
                 s.model.hyps[i].code.l_full,
                 s.plan.peer_full[h]
                 ));
          end
        end
      end
      if (r.status != s.plan.peer_status[h] ||
          (r.status != StatusInvalid && r.stop_bit != s.plan.peer_stop[h]) ||
          (r.status == StatusFound && (r.rnti_idx != s.plan.peer_rnti[h] ||
                                       r.payload != s.plan.peer_payload[h]))) begin
        fail($sformatf(
             "differs from the floating-point peer's fixed-point run (status %0d stop %0d rnti %0d): %s",
             s.plan.peer_status[h],
             s.plan.peer_stop[h],
             s.plan.peer_rnti[h],
             record_text(
                 r
             )
             ));
      end
    end
  endfunction

  function automatic void skip_empty();
    while (read_occ < started.size() && started[read_occ].hyps == 0) read_occ++;
  endfunction

  // whatever is left at the end of a test
  function automatic void check_drained();
    skip_empty();
    if (expected.size() != 0) fail($sformatf("%0d retired records never read", expected.size()));
    if (read_occ != started.size()) begin
      fail($sformatf(
           "records of occasion %0d incomplete: %0d read of %0d",
           read_occ,
           read_hyp,
           read_occ < started.size() ? started[read_occ].hyps : 0
           ));
    end
    if (armed.size() != 0) fail($sformatf("%0d accepted arms never started", armed.size()));
    if (intake.closed.size() != 0) begin
      fail($sformatf("%0d closed occasions never started", intake.closed.size()));
    end
  endfunction

endmodule
