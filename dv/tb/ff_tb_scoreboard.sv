module ff_tb_scoreboard
  import ff_pkg::*;
  import ff_tb_pkg::*;
  import ff_model_pkg::*;
#(
    parameter int unsigned NumCores = 1,
    parameter bit          Ring     = 1'b0,
    parameter bit          Observed = 1'b1
) (
    input logic         clk_i,
    input logic         rst_ni,
    input ff_mon_t      mon_i,
    input ff_axis_req_t axis_req_i,
    input ff_axis_rsp_t axis_rsp_i,
    input ff_apb_req_t  apb_req_i,
    input ff_apb_rsp_t  apb_rsp_i,
    input ff_axi_req_t  axi_req_i,
    input ff_axi_rsp_t  axi_rsp_i,
    input ff_stamp_t    stamp_i
);

  typedef struct {
    tb_occasion       plan;
    ff_model_occasion model;
    longint unsigned  cycle;
    int unsigned      hyps;
  } tb_started_t;

  typedef struct {
    longint unsigned cycle;
    int unsigned     occasion;
    bit              accepted;
  } tb_abort_write_t;

  int unsigned           errors;
  longint unsigned       cycle;
  bit                    quiesce;
  bit                    quiesce_next;
  longint unsigned       quiesce_cycle;

  ff_model_intake        intake;
  ff_model_sched         sched;
  ff_model_sink          sink;

  // accepted arms in order, with the cycle of the accepting edge
  tb_occasion            armed                [       $];
  longint unsigned       armed_cycle          [       $];

  tb_started_t           started              [       $];
  ff_record_t            expected             [       $];

  // ERR events as the model and the stream give them, less what a W1C write cleared
  logic            [7:0] err_expected;
  longint unsigned       err_event            [       8];
  tb_abort_write_t       abort_writes         [       $];
  bit                    abort_filling;

  // the stream and the banks as they stood when the last abort took effect
  int unsigned           abort_filling_number;
  int unsigned           abort_full;
  bit                    abort_after_release;
  int unsigned           released_count;

  // record order across occasions
  int unsigned           read_occ;
  int unsigned           read_hyp;
  int unsigned           records_read;
  int unsigned           records_found;
  int unsigned           status_count         [      16];

  // attempt bookkeeping for the invariants, per core
  bit                    attempt_open         [MaxCores];
  longint unsigned       attempt_begin        [MaxCores];
  longint unsigned       attempt_stops;
  longint unsigned       attempt_aborts;
  int                    last_retry           [  MaxHyp];
  bit                    last_failed          [  MaxHyp];

  // bank ownership as the intake rules give it, to check TREADY
  bit                    bank_busy            [NumBanks];
  longint unsigned       bank_free_from       [NumBanks];
  bit                    held;
  bit                    held_bank;
  int unsigned           holds;
  longint unsigned       quiet_until;

  // the duplicate rule applied to the records in read order, apart from the model
  ff_record_t            dup_table            [       $];

  int unsigned           lengths              [int];
  bit                    start_reported;

  // retires by the sink's rules, and cycles with all reorder slots taken
  longint unsigned       retires;
  longint unsigned       rob_full_cycles;
  string                 sink_before;

  initial begin
    errors = 0;
    cycle = 0;
    quiesce = 1'b0;
    quiesce_next = 1'b0;
    quiesce_cycle = 0;
    intake = new();
    sched = new(NumCores);
    sink = new(Ring);
    err_expected = '0;
    err_event = '{default: 0};
    read_occ = 0;
    read_hyp = 0;
    records_read = 0;
    records_found = 0;
    status_count = '{default: 0};
    attempt_open = '{default: 1'b0};
    attempt_begin = '{default: 0};
    attempt_stops = 0;
    attempt_aborts = 0;
    start_reported = 1'b0;
    released_count = 0;
    retires = 0;
    rob_full_cycles = 0;
  end

  function automatic void fail(string message);
    errors++;
    $error("%0t: %s", $time, message);
    if (errors > 50) $fatal(1, "scoreboard: too many errors");
  endfunction

  function automatic void arm(tb_occasion plan);
    armed.push_back(plan);
    armed_cycle.push_back(cycle);
  endfunction

  // every accepted arm, stream occasion and queued record is lost with the block's reset
  always @(negedge rst_ni) begin
    intake.reset();
    sched = new(NumCores);
    sink  = new(Ring);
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
    attempt_open = '{default: 1'b0};
    start_reported = 1'b0;
    dup_table.delete();
    err_expected = '0;
    err_event = '{default: 0};
  end

  // lockstep with the model, one call per cycle at the edge that ends it
  always @(posedge clk_i) begin
    if (rst_ni) begin
      step_cycle();
    end
    cycle <= cycle + 1;
  end

  function automatic bit apb_write_at(logic [11:0] addr);
    return apb_req_i.psel && apb_req_i.penable && apb_rsp_i.pready && apb_req_i.pwrite &&
        apb_req_i.paddr == addr && apb_req_i.pstrb == 4'hF;
  endfunction

  function automatic void err_event_at(int unsigned bit_index, longint unsigned at);
    err_expected[bit_index] = 1'b1;
    if (at > err_event[bit_index]) err_event[bit_index] = at;
  endfunction

  function automatic void step_cycle();
    ff_model_events ev;
    bit start_due;
    bit occ_start;

    if (cycle > quiesce_cycle) quiesce = quiesce_next;

    // occasion start, from the first cycle in which every condition holds
    start_due = armed.size() != 0 && armed_cycle[0] < cycle && intake.closed.size() != 0 &&
        sched.can_start() && !quiesce;
    occ_start = Observed ? mon_i.sched.occ_start : start_due;
    if (Observed && occ_start && !start_due) begin
      fail($sformatf(
           "occasion start seen but not due (armed %0d, full banks %0d, can start %0d)",
           armed.size(),
           intake.closed.size(),
           sched.can_start()
           ));
    end
    if (Observed && !occ_start && start_due && !start_reported) begin
      start_reported = 1'b1;
      fail($sformatf("occasion %0d due to start but not started", intake.closed[0].number));
    end
    if (occ_start && armed.size() != 0 && intake.closed.size() != 0) begin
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
      if (Observed && mon_i.sched.occasion != s.model.number) begin
        fail($sformatf(
             "occasion start: number %0d, expected %0d", mon_i.sched.occasion, s.model.number));
      end
      sched.start(s.model);
      started.push_back(s);
      start_reported = 1'b0;
      last_retry = '{default: -1};
      last_failed = '{default: 1'b0};
    end

    // register writes of this access cycle that the model or the checks need
    if (apb_write_at(RegAbort)) begin
      tb_abort_write_t a;
      a.cycle = cycle;
      a.occasion = apb_req_i.pwdata[7:0];
      a.accepted = sched.abort(apb_req_i.pwdata[7:0]);
      if (!a.accepted) err_event_at(ErrAbortIgnored, cycle);
      abort_writes.push_back(a);
    end
    if (apb_write_at(RegErr) && !apb_rsp_i.pslverr) begin
      for (int i = 0; i < 8; i++) begin
        if (apb_req_i.pwdata[i] && err_event[i] < cycle) err_expected[i] = 1'b0;
      end
    end
    if (apb_write_at(RegCtrl) && !apb_rsp_i.pslverr) begin
      quiesce_next  = apb_req_i.pwdata[1];
      quiesce_cycle = cycle;
    end

    if (mon_i.sched.occ_abort) begin
      abort_filling = intake.filling;
      abort_filling_number = intake.filling ? intake.current.number : 0;
      abort_full = intake.closed.size();
      abort_after_release = started.size() != 0 && released_count == started.size();
    end
    sink_before = sink.state();
    sink.step(sched, apb_req_i, axi_req_i, axi_rsp_i);
    check_level();
    ev = sched.ev;
    if (Observed) begin
      compare_events(ev);
      for (int c = 0; c < int'(NumCores); c++) collect(c, mon_i.core[c]);
    end
    if (ev.retire) begin
      expected.push_back(ev.retired);
      retires++;
    end
    if (sched.rob.size() >= ModelRobDepth) rob_full_cycles++;

    if (ev.bank_release && started.size() != 0) begin
      release_bank(started[$].model.number[0]);
      released_count = started.size();
    end
    check_ready();

    // stream beat of this cycle
    if (axis_req_i.tvalid && axis_rsp_i.tready) begin
      bit was_filling;
      was_filling = intake.filling;
      intake.push(axis_req_i.tdata, axis_req_i.tuser, axis_req_i.tlast, stamp_i);
      for (int i = 0; i < 4; i++) if (intake.err[i]) err_event_at(i, cycle + 1);
      track_beat(was_filling);
    end
  endfunction

  // STATUS.FIFO_LEVEL as the sink's rules give it in the setup cycle of the read
  function automatic void check_level();
    logic [5:0] level;
    if (!(apb_req_i.psel && apb_req_i.penable && apb_rsp_i.pready && !apb_req_i.pwrite &&
          apb_req_i.paddr == RegStatus && !apb_rsp_i.pslverr)) begin
      return;
    end
    level = apb_rsp_i.prdata[21:16];
    if (level !== 6'(sink.setup_level)) begin
      fail($sformatf(
           "cycle %0d: STATUS.FIFO_LEVEL reads %0d, the sink's rules give %0d",
           cycle,
           level,
           sink.setup_level
           ));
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

    if (mon_i.sched.record_write != ev.record_write ||
        (ev.record_write && mon_i.sched.record_hyp != ev.record_hyp)) begin
      fail($sformatf(
           "cycle %0d: record write %0d hyp %0d, expected %0d hyp %0d",
           ev.cycle,
           mon_i.sched.record_write,
           mon_i.sched.record_hyp,
           ev.record_write,
           ev.record_hyp
           ));
    end

    if (mon_i.sched.retire != ev.retire) begin
      fail($sformatf(
           "cycle %0d (occasion cycle %0d): retire %0d, the sink's rules give %0d (sink as the cycle began: %s)",
           cycle,
           ev.cycle,
           mon_i.sched.retire,
           ev.retire,
           sink_before
           ));
    end

    if (mon_i.sched.occ_abort != ev.occ_abort) begin
      fail($sformatf(
           "cycle %0d: occasion abort %0d, expected %0d",
           ev.cycle,
           mon_i.sched.occ_abort,
           ev.occ_abort
           ));
    end

    for (int c = 0; c < int'(NumCores); c++) compare_core(c, mon_i.core[c], ev.core[c], ev.cycle);
    for (int c = int'(NumCores); c < int'(MaxCores); c++) begin
      if (mon_i.core[c] != '0)
        fail($sformatf("cycle %0d: core %0d of no build is active", ev.cycle, c));
    end
  endfunction

  function automatic void compare_core(int c, ff_core_mon_t core, ff_model_core_events_t want,
                                       int at);
    string who;
    who = $sformatf("cycle %0d core %0d hyp %0d retry %0d", at, c, want.hyp, want.retry);

    if (core.attempt_start != want.attempt_start ||
        (want.attempt_start && (core.hyp != want.hyp || core.retry != want.retry))) begin
      fail($sformatf(
           "%s: attempt start %0d hyp %0d retry %0d, expected start %0d",
           who,
           core.attempt_start,
           core.hyp,
           core.retry,
           want.attempt_start
           ));
    end

    if (!want.decision_free) begin
      if (core.decision != want.decision) begin
        fail($sformatf(
             "%s: decision %0d (bit %0d), expected %0d (bit %0d)",
             who,
             core.decision,
             core.bit_index,
             want.decision,
             want.dec.bit_index
             ));
      end else if (want.decision && (core.bit_index != want.dec.bit_index ||
                                     core.bit_value != want.dec.bit_value ||
                                     core.bit_info != want.dec.bit_info ||
                                     core.magnitude != want.dec.magnitude)) begin
        fail($sformatf(
             "%s: decision bit %0d value %0d info %0d mag %0d, expected bit %0d value %0d info %0d mag %0d",
             who,
             core.bit_index,
             core.bit_value,
             core.bit_info,
             core.magnitude,
             want.dec.bit_index,
             want.dec.bit_value,
             want.dec.bit_info,
             want.dec.magnitude
             ));
      end
    end

    compare_list(core, want, who);

    if (core.attempt_stop != want.attempt_stop ||
        (want.attempt_stop && (core.pass != want.pass || core.stop_bit != want.stop_bit))) begin
      fail($sformatf(
           "%s: attempt stop %0d pass %0d bit %0d, expected %0d pass %0d bit %0d",
           who,
           core.attempt_stop,
           core.pass,
           core.stop_bit,
           want.attempt_stop,
           want.pass,
           want.stop_bit
           ));
    end

    if (core.attempt_abort != want.attempt_abort) begin
      fail($sformatf(
           "%s: attempt abort %0d, expected %0d", who, core.attempt_abort, want.attempt_abort));
    end

    check_attempt(c, core);
  endfunction

  function automatic bit list_occasion();
    return started.size() != 0 && started[$].model.set.mode == ModeList;
  endfunction

  // list selections slot by slot; the slot fields read zero in every other cycle, and no list field
  // is raised in an SC-flip occasion, where no selection is predicted
  function automatic void compare_list(ff_core_mon_t core, ff_model_core_events_t want, string who);
    if (list_occasion() && core.decision === 1'b1) begin
      fail($sformatf("%s: decision of bit %0d in list mode", who, core.bit_index));
    end
    if (core.list_select !== want.select) begin
      fail($sformatf(
           "%s: list select %0d (bit %0d), expected %0d (bit %0d) in %s mode",
           who,
           core.list_select,
           core.bit_index,
           want.select,
           want.sel.bit_index,
           list_occasion() ? "list" : "SC-flip"
           ));
    end else if (!want.select) begin
      if (core.slot_live !== '0 || core.slot_parent !== '0 || core.slot_bit !== '0 ||
          core.slot_flag !== '0 || core.slot_pm !== '0) begin
        fail($sformatf(
             "%s: slot fields without a selection: live %b parent %h bit %b flag %b pm %h",
             who,
             core.slot_live,
             core.slot_parent,
             core.slot_bit,
             core.slot_flag,
             core.slot_pm
             ));
      end
    end else if (core.bit_index != want.sel.bit_index || core.slot_live !== want.sel.slot_live ||
                 core.slot_parent !== want.sel.slot_parent || core.slot_bit !== want.sel.slot_bit ||
                 core.slot_flag !== want.sel.slot_flag || core.slot_pm !== want.sel.slot_pm) begin
      string slots;
      slots = "";
      for (int r = 0; r < int'(NumSlots); r++) begin
        slots = {
          slots,
          $sformatf(
              "\n  slot %0d: live %0d parent %0d bit %0d flag %0d pm %0d, expected %0d %0d %0d %0d %0d",
              r,
              core.slot_live[r],
              core.slot_parent[r],
              core.slot_bit[r],
              core.slot_flag[r],
              core.slot_pm[r],
              want.sel.slot_live[r],
              want.sel.slot_parent[r],
              want.sel.slot_bit[r],
              want.sel.slot_flag[r],
              want.sel.slot_pm[r]
          )
        };
      end
      fail($sformatf(
           "%s: list selection of bit %0d, expected bit %0d%s",
           who,
           core.bit_index,
           want.sel.bit_index,
           slots
           ));
    end
  endfunction

  // invariants of the attempts that hold whatever the model says
  function automatic void check_attempt(int c, ff_core_mon_t core);
    longint unsigned occ_cycle;
    int unsigned retries;
    if (started.size() == 0) begin
      if (core.attempt_start || core.attempt_stop || core.attempt_abort) begin
        fail($sformatf("core %0d attempt activity before any occasion", c));
      end
      return;
    end
    occ_cycle = cycle - started[$].cycle;
    retries = started[$].model.set.retries > MaxRetries ? MaxRetries : started[$].model.set.retries;

    if (core.attempt_start) begin
      int h;
      h = int'(core.hyp);
      if (attempt_open[c]) fail($sformatf("core %0d starts an attempt while one runs", c));
      if (core.retry > retries) begin
        fail($sformatf("core %0d hyp %0d: retry %0d with T = %0d", c, h, core.retry, retries));
      end
      if (list_occasion() && core.retry != 0) begin
        fail($sformatf("core %0d hyp %0d: retry %0d in list mode", c, h, core.retry));
      end
      if (core.retry == 0 && last_retry[h] >= 0) begin
        fail($sformatf("core %0d hyp %0d: a second first attempt", c, h));
      end
      if (core.retry != 0 && (int'(core.retry) != last_retry[h] + 1 || !last_failed[h])) begin
        fail($sformatf(
             "core %0d hyp %0d: retry %0d after attempt %0d (failed %0d)",
             c,
             h,
             core.retry,
             last_retry[h],
             last_failed[h]
             ));
      end
      last_retry[h] = int'(core.retry);
      last_failed[h] = 1'b0;
      attempt_open[c] = 1'b1;
      attempt_begin[c] = cycle;
    end

    if (core.attempt_abort) begin
      if (!attempt_open[c]) fail($sformatf("core %0d: abort without an attempt", c));
      if (core.attempt_stop) fail($sformatf("core %0d: an aborted attempt shows a stop", c));
      attempt_open[c] = 1'b0;
      attempt_aborts++;
    end else if (core.attempt_stop) begin
      if (!attempt_open[c]) fail($sformatf("core %0d: stop without an attempt", c));
      attempt_open[c] = 1'b0;
      attempt_stops++;
      last_failed[core.hyp] = !core.pass;
      lengths[(started.size()-1)*MaxHyp+int'(core.hyp)] = int'(cycle - attempt_begin[c] + 1);
      classify(core);
      if (occ_cycle > longint'(started[$].model.set.deadline)) begin
        fail($sformatf(
             "core %0d: attempt of hyp %0d ends in cycle %0d past the deadline %0d",
             c,
             core.hyp,
             occ_cycle,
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
  int unsigned stop_mask_retry;
  int unsigned stop_paired;

  function automatic ff_model_hyp model_hyp(int unsigned occ_index, int unsigned hyp);
    if (occ_index >= started.size()) return null;
    foreach (started[occ_index].model.hyps[i]) begin
      if (started[occ_index].model.hyps[i].index == int'(hyp)) begin
        return started[occ_index].model.hyps[i];
      end
    end
    return null;
  endfunction

  function automatic void classify(ff_core_mon_t core);
    ff_model_hyp h;
    int role;
    int first_crc;
    h = model_hyp(started.size() - 1, core.hyp);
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
    if (h.code.paired[core.stop_bit]) stop_paired++;
    if (role >= h.a + int'(CrcPlainBits)) begin
      stop_mask++;
      if (core.retry != 0) stop_mask_retry++;
    end else if (role >= h.a) stop_parity++;
    if (int'(core.stop_bit) == first_crc) stop_first_crc++;
  endfunction

  // what the passing attempt decided, for the full CRC check of its record
  typedef struct {
    int unsigned     info_count;
    logic [AMax-1:0] payload;
    logic [23:0]     crc;
  } tb_pass_t;

  tb_pass_t                    passes     [int];
  tb_decision_t                decisions  [MaxCores] [$];
  ff_core_mon_t                selections [MaxCores] [$];
  logic         [HypWidth-1:0] attempt_hyp[MaxCores];

  // the winner's bits of a list attempt, traced back from the unflagged slot with the smallest PM
  // (ties to the lowest slot) through the parents that the selections show, as decisions
  function automatic void winner_path(int c, ref tb_decision_t seen[$]);
    ff_model_hyp h;
    int slot;
    seen.delete();
    if (selections[c].size() == 0) return;
    h = model_hyp(started.size() - 1, selections[c][$].hyp);
    slot = -1;
    for (int r = 0; r < int'(NumSlots); r++) begin
      if (!selections[c][$].slot_live[r] || selections[c][$].slot_flag[r]) continue;
      if (slot < 0 || selections[c][$].slot_pm[r] < selections[c][$].slot_pm[slot]) slot = r;
    end
    if (slot < 0 || h == null) return;
    for (int k = selections[c].size() - 1; k >= 0; k--) begin
      tb_decision_t d;
      d.bit_index = selections[c][k].bit_index;
      d.bit_value = selections[c][k].slot_bit[slot];
      d.bit_info = !h.code.frozen[d.bit_index];
      d.magnitude = 0;
      d.cycle = 0;
      seen.push_front(d);
      slot = int'(selections[c][k].slot_parent[slot]);
    end
  endfunction

  function automatic void collect(int c, ff_core_mon_t core);
    if (core.attempt_start) begin
      decisions[c].delete();
      selections[c].delete();
      attempt_hyp[c] = core.hyp;
    end
    if (core.list_select && !core.attempt_abort) begin
      ff_core_mon_t shown;
      shown = core;
      shown.hyp = attempt_hyp[c];
      selections[c].push_back(shown);
    end
    if (core.decision && !core.attempt_abort) begin
      tb_decision_t d;
      d.bit_index = core.bit_index;
      d.bit_value = core.bit_value;
      d.bit_info = core.bit_info;
      d.magnitude = core.magnitude;
      d.cycle = cycle;
      decisions[c].push_back(d);
    end
    if (core.attempt_stop && !core.attempt_abort && core.pass && started.size() != 0) begin
      tb_pass_t p;
      int unsigned pi[$];
      int unsigned a;
      int unsigned k;
      ff_model_hyp h;
      tb_decision_t seen[$];
      if (list_occasion()) winner_path(c, seen);
      else seen = decisions[c];
      h = model_hyp(started.size() - 1, core.hyp);
      a = h == null ? 0 : h.a;
      k = a + CrcLen;
      dci_pi(k, pi);
      p.info_count = 0;
      p.payload = '0;
      p.crc = '0;
      foreach (seen[i]) begin
        if (seen[i].bit_info) begin
          if (p.info_count < k) begin
            int unsigned role;
            role = pi[p.info_count];
            if (role < a) p.payload[role] = seen[i].bit_value;
            else p.crc[role-a] = seen[i].bit_value;
          end
          p.info_count++;
        end
        if (seen[i].bit_index == core.stop_bit) break;
      end
      if (p.info_count != k) begin
        fail($sformatf(
             "core %0d: passing attempt of hyp %0d decided %0d information and CRC bits, K = %0d",
             c,
             core.hyp,
             p.info_count,
             k
             ));
      end
      passes[(started.size()-1)*MaxHyp+int'(core.hyp)] = p;
    end
  endfunction

  // outcomes read, for the tests that aim at one kind of result
  int unsigned found_flip;
  int unsigned found_flip_crc;
  int unsigned found_flip_last;
  bit [CrcPlainBits-1:0] found_flip_parity;
  int unsigned found_flip_paired;
  int unsigned failed_short_list;
  int unsigned retries_cut;

  function automatic void classify_record(ff_record_t r, tb_started_t s);
    ff_model_hyp h;
    int unsigned retries;
    h = model_hyp(read_occ, r.hyp);
    if (h == null || !h.valid) return;
    retries = s.model.set.retries > MaxRetries ? MaxRetries : s.model.set.retries;
    if (r.status inside {StatusFound, StatusDuplicate} && r.attempts > 1) begin
      found_flip++;
      if (h.code.role[r.flip_bit] >= h.a) found_flip_crc++;
      if (h.code.role[r.flip_bit] >= h.a && h.code.role[r.flip_bit] < h.a + int'(CrcPlainBits)) begin
        found_flip_parity[h.code.role[r.flip_bit]-h.a] = 1'b1;
      end
      if (int'(r.flip_bit) == h.code.info_bits[h.code.info_bits.size()-1]) found_flip_last++;
      if (h.code.paired[r.flip_bit]) found_flip_paired++;
    end
    if (r.status == StatusFailed && r.attempts < retries + 1) failed_short_list++;
    if (r.status == StatusRetriesCut) retries_cut++;
  endfunction

  function automatic bit same_dci(ff_record_t x, ff_record_t y);
    int x_first;
    int y_first;
    x_first = int'(x.start_cce);
    y_first = int'(y.start_cce);
    return x.size_idx == y.size_idx && x.rnti_idx == y.rnti_idx && x.payload == y.payload &&
        x.level != y.level && x_first <= y_first + int'(y.level) - 1 &&
        y_first <= x_first + int'(x.level) - 1;
  endfunction

  function automatic void check_duplicate(ff_record_t r);
    int kept_index;
    if (r.hyp == 0) dup_table.delete();
    if (!(r.status inside {StatusFound, StatusDuplicate})) begin
      if (r.unchecked || r.kept_hyp != 0) begin
        fail($sformatf("unchecked flag or kept hypothesis on a %s", record_text(r)));
      end
      return;
    end
    kept_index = -1;
    foreach (dup_table[i]) if (kept_index < 0 && same_dci(dup_table[i], r)) kept_index = i;
    if (kept_index >= 0) begin
      if (r.status != StatusDuplicate || r.kept_hyp != dup_table[kept_index].hyp || r.unchecked) begin
        fail($sformatf(
             "should be DUPLICATE of hyp %0d: %s", dup_table[kept_index].hyp, record_text(r)));
      end
      return;
    end
    if (r.status == StatusDuplicate) begin
      fail($sformatf("DUPLICATE with no matching FOUND before it: %s", record_text(r)));
    end
    if (dup_table.size() >= int'(DupEntries)) begin
      if (!r.unchecked) begin
        fail($sformatf(
             "unmatched FOUND with the duplicate table full should pass unchecked: %s",
             record_text(
                 r
             )
             ));
      end
      return;
    end
    if (r.unchecked)
      fail($sformatf("unchecked with room in the duplicate table: %s", record_text(r)));
    dup_table.push_back(r);
  endfunction

  // one record in the sink's order
  function automatic void check_record(record_bits_t bits);
    ff_record_t  r;
    ff_record_t  e;
    tb_started_t s;
    r = ff_record_t'(bits);
    records_read++;
    skip_empty();
    if ($isunknown(bits)) fail($sformatf("record with unknown bits: %064h", bits));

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
    status_count[r.status]++;
    if (r.status inside {StatusFound, StatusFailed, StatusDuplicate} &&
        r.cycle > s.model.set.deadline) begin
      fail($sformatf(
           "record completes in cycle %0d past the deadline %0d", r.cycle, s.model.set.deadline));
    end
    if (r.status inside {StatusSkipped, StatusAborted, StatusInvalid} &&
        (r.attempts != 0 || r.stop_bit != 0 || r.flip_bit != 0)) begin
      fail($sformatf("%s record with attempt fields", record_text(bits)));
    end
    if (r.status == StatusAborted && (r.rnti_idx != 0 || r.payload != '0)) begin
      fail($sformatf("ABORTED record with RNTI index or payload: %s", record_text(bits)));
    end
    check_duplicate(r);

    if (r.status inside {StatusFound, StatusDuplicate}) begin
      int key;
      records_found++;
      key = read_occ * MaxHyp + int'(r.hyp);
      if (!Observed) begin
        // the decided bits are not seen, so the record's comparison with the model stands alone
      end else if (!passes.exists(key)) begin
        fail($sformatf("%s record without a passing attempt", record_text(bits)));
      end else begin
        tb_pass_t p;
        logic [23:0] want;
        p = passes[key];
        if (p.payload != r.payload)
          fail($sformatf("payload differs from the decided bits: %s", record_text(bits)));
        if (!s.model.set.rnti[r.rnti_idx].enable) begin
          fail($sformatf("found under a disabled RNTI entry: %s", record_text(bits)));
        end
        want = crc_field(r.payload, r.a, s.model.set.rnti[r.rnti_idx].rnti);
        if (want != p.crc) begin
          fail($sformatf(
               "payload fails CRC24C under RNTI %04h: decided %06h, computed %06h: %s",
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
                 "found under RNTI %0d although entry %0d matches: %s",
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

    classify_record(r, s);
    check_plan(r, s);

    read_hyp++;
    if (read_hyp >= s.hyps) begin
      read_occ++;
      read_hyp = 0;
    end
  endfunction

  // the vector file's own expectations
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
    if (s.plan.has_peer && r.status inside {StatusFound, StatusFailed, StatusInvalid,
                                            StatusDuplicate}) begin
      int unsigned h;
      int unsigned status;
      h = r.hyp;
      status = r.status == StatusDuplicate ? StatusFound : r.status;
      if (r.status != StatusInvalid) begin
        int key;
        int seen;
        ff_model_hyp m;
        key  = read_occ * MaxHyp + int'(r.hyp);
        seen = lengths.exists(key) ? int'(lengths[key]) : -1;
        if (Observed && seen != int'(s.plan.peer_length[h])) begin
          fail($sformatf(
               "last attempt of hyp %0d took %0d cycles, the generator's schedule gives %0d",
               h,
               seen,
               s.plan.peer_length[h]
               ));
        end
        m = model_hyp(read_occ, h);
        if (m != null && m.l_full != int'(s.plan.peer_full[h])) begin
          fail($sformatf(
               "L_full of hyp %0d: model %0d, generator %0d", h, m.l_full, s.plan.peer_full[h]));
        end
      end
      if (status != s.plan.peer_status[h] ||
          (r.status != StatusInvalid && (r.stop_bit != s.plan.peer_stop[h] ||
                                         r.attempts != s.plan.peer_attempts[h] ||
                                         r.flip_bit != s.plan.peer_flip[h])) ||
          (status == StatusFound && (r.rnti_idx != s.plan.peer_rnti[h] ||
                                     r.payload != s.plan.peer_payload[h]))) begin
        fail($sformatf(
             "differs from the generator's fixed-point run (status %0d attempts %0d stop %0d flip %0d rnti %0d): %s",
             s.plan.peer_status[h],
             s.plan.peer_attempts[h],
             s.plan.peer_stop[h],
             s.plan.peer_flip[h],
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
    foreach (attempt_open[c])
    if (attempt_open[c]) fail($sformatf("core %0d attempt never ended", c));
  endfunction

endmodule
