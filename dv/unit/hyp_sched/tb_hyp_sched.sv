`timescale 1ns / 1ps

module tb_hyp_sched;

  import ff_pkg::*;
  import ff_model_pkg::*;

  localparam ff_cfg_t Cfg = CfgUe;
  localparam int WatchdogCycles = 1_500_000;
  localparam int NoCycle = -1;
  localparam int CycleMax = (1 << CycleWidth) - 1;

  // per-hypothesis behaviour of the prep and core stand-ins
  class hyp_plan;
    int l_full[MaxHyp];
    int length[MaxHyp];
    bit pass[MaxHyp];
    int rnti_idx[MaxHyp];
    int stop_bit[MaxHyp];
    bit [AMax-1:0] payload[MaxHyp];

    function new();
      for (int h = 0; h < MaxHyp; h++) begin
        l_full[h] = 100;
        length[h] = 100;
        pass[h] = 1'b0;
        rnti_idx[h] = 0;
        stop_bit[h] = 0;
        payload[h] = '0;
      end
    endfunction

    function void set_hyp(int h, int full, int len, bit found);
      l_full[h] = full;
      length[h] = len;
      pass[h] = found;
      stop_bit[h] = (7 * h + len) & 9'h1ff;
      rnti_idx[h] = found ? (h % NumRnti) : 0;
      for (int j = 0; j < AMax; j++) payload[h][j] = ((j * 5 + h) % 3) == 0;
    endfunction
  endclass

  logic clk_i;
  logic rst_ni;

  logic armed;
  logic quiesce;
  logic occ_start;
  ff_set_t working;
  ff_set_t shadow;
  logic running;
  logic drained;
  logic [OccWidth-1:0] occasion;
  logic occ_empty;
  ff_bank_info_t bank_full;
  logic bank_take;
  ff_bank_release_t bank_release;
  ff_prep_req_t prep_req;
  logic rate_done;
  logic frozen_done;
  logic [LenWidth-1:0] l_full;
  ff_attempt_req_t [MaxCores-1:0] attempt_req;
  ff_attempt_rsp_t [MaxCores-1:0] attempt_rsp;
  ff_rec_t rec;
  logic rec_valid;
  logic rec_ready;
  ff_sched_mon_t mon;

  ff_hyp_sched #(
      .Cfg(Cfg)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .armed_i       (armed),
      .quiesce_i     (quiesce),
      .occ_start_o   (occ_start),
      .shadow_i      (shadow),
      .running_o     (running),
      .drained_o     (drained),
      .occasion_o    (occasion),
      .occ_empty_o   (occ_empty),
      .bank_full_i   (bank_full),
      .bank_take_o   (bank_take),
      .bank_release_o(bank_release),
      .prep_req_o    (prep_req),
      .rate_done_i   (rate_done),
      .frozen_done_i (frozen_done),
      .l_full_i      (l_full),
      .attempt_req_o (attempt_req),
      .attempt_rsp_i (attempt_rsp),
      .rec_o         (rec),
      .rec_valid_o   (rec_valid),
      .rec_ready_i   (rec_ready),
      .mon_o         (mon)
  );

  initial clk_i = 1'b0;
  always #1 clk_i = !clk_i;

  int errors = 0;
  int checks = 0;
  int now = 0;
  string test_name;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", now, what);
    end
  endfunction

  always @(posedge clk_i) now <= now + 1;

  // register file stand-in: shadow set latched at occasion start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) shadow <= '0;
    else if (occ_start) shadow <= working;
  end

  // inputs for the next cycle, computed at the falling edge
  logic armed_next;
  logic quiesce_next;
  logic rec_ready_next;
  logic rate_done_next;
  logic frozen_done_next;
  logic [LenWidth-1:0] l_full_next;
  ff_attempt_rsp_t rsp_next;
  ff_bank_info_t bank_full_next;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed <= 1'b0;
      quiesce <= 1'b0;
      rec_ready <= 1'b0;
      rate_done <= 1'b0;
      frozen_done <= 1'b0;
      l_full <= '0;
      attempt_rsp <= '0;
      bank_full <= '0;
    end else begin
      bank_full <= bank_full_next;
      armed <= armed_next;
      quiesce <= quiesce_next;
      rec_ready <= rec_ready_next;
      rate_done <= rate_done_next;
      frozen_done <= frozen_done_next;
      l_full <= l_full_next;
      attempt_rsp[0] <= rsp_next;
    end
  end

  // test controls
  bit arm_request = 1'b0;
  bit quiesce_request = 1'b0;
  int sink_mode = 0;  // 0 always ready, 1 random, 2 only in occasion cycles 50 mod 100
  int sink_percent = 100;
  int sink_hold = 0;
  bit prep_random = 1'b0;

  // stream stand-in: occasions waiting for their bank
  ff_model_occasion pending[$];
  hyp_plan plans[$];
  hyp_plan running_plan;
  logic [OccWidth-1:0] next_number = '0;
  bit [NumBanks-1:0] bank_owned = '0;
  logic [OccWidth-1:0] bank_owner[NumBanks];
  int occ_hyps[256];
  bit occ_released[256];

  function automatic ff_bank_info_t next_full();
    ff_bank_info_t info;
    info = '0;
    if (pending.size() > 0 && !bank_owned[pending[0].number[0]]) begin
      info.valid = 1'b1;
      info.bank = pending[0].number[0];
      info.occasion = pending[0].number;
      info.num_cce = CceWidth'(pending[0].num_cce);
      info.stamp = pending[0].stamp;
    end
    return info;
  endfunction

  // events seen, reported at the end
  int seen_dispatch_skip = 0;
  int seen_decision_skip = 0;
  int seen_rob_stall = 0;
  int seen_double_write = 0;
  int seen_found = 0;
  int seen_sink_stall = 0;

  // reference model in lockstep
  ff_model_sched model = new();

  // prep and core stand-ins
  int rate_at = NoCycle;
  int frozen_at = NoCycle;
  int prep_l_full = 0;
  int core_end = NoCycle;
  ff_attempt_rsp_t core_rsp;

  // cycle log per occasion (number mod LogOccasions), in occasion cycles
  localparam int LogOccasions = 8;
  int log_prep[LogOccasions][MaxHyp];
  int log_attempt[LogOccasions][MaxHyp];
  int log_write[LogOccasions][MaxHyp];
  int log_retire[LogOccasions][MaxHyp];
  ff_record_t log_record[LogOccasions][MaxHyp];
  int log_release[LogOccasions];
  int log_start[LogOccasions];
  int log_empty[LogOccasions];
  int log_finish[LogOccasions];

  function automatic int log_index(logic [OccWidth-1:0] number);
    return int'(number) % LogOccasions;
  endfunction

  function automatic void clear_log(int o);
    for (int h = 0; h < MaxHyp; h++) begin
      log_prep[o][h] = NoCycle;
      log_attempt[o][h] = NoCycle;
      log_write[o][h] = NoCycle;
      log_retire[o][h] = NoCycle;
      log_record[o][h] = '0;
    end
    log_release[o] = NoCycle;
    log_start[o]   = NoCycle;
    log_empty[o]   = NoCycle;
    log_finish[o]  = NoCycle;
  endfunction

  function automatic void apply_plan(hyp_plan plan);
    foreach (model.hyps[i]) begin
      ff_model_hyp h;
      h = model.hyps[i];
      if (!h.valid) continue;
      h.code.l_full = plan.l_full[i];
      h.first.length = plan.length[i];
      h.first.steps = plan.length[i] - SetupCycles - DrainCycles;
      h.first.pass = plan.pass[i];
      h.first.rnti_idx = plan.rnti_idx[i];
      h.first.stop_bit = plan.stop_bit[i];
      h.first.payload = plan.payload[i];
      h.first.decisions.delete();
    end
  endfunction

  function automatic int occ_cycle();
    return int'(mon.cycle);
  endfunction

  always @(negedge clk_i) begin
    if (rst_ni) begin
      bit expect_start;
      bit retire;
      int rob_held;
      bit [MaxHyp-1:0] dut_mask;
      bit [MaxHyp-1:0] model_mask;

      // occasion start in the first allowed cycle
      expect_start = armed && bank_full.valid && !quiesce && model.can_start();
      check(occ_start == expect_start, $sformatf(
            "occasion start %0b, expected %0b", occ_start, expect_start));
      check(bank_take == occ_start, "bank take differs from occasion start");
      if (occ_start && pending.size() > 0) begin
        ff_model_occasion o;
        o = pending.pop_front();
        o.set = working;
        running_plan = plans.pop_front();
        if (model.active && log_finish[log_index(model.occ.number)] == NoCycle) begin
          log_finish[log_index(model.occ.number)] = model.occasion_cycle();
        end
        model.start(o);
        apply_plan(running_plan);
        occ_hyps[o.number] = model.hyps.size();
        if ($test$plusargs("trace"))
          $display(
              "cycle %0d: occasion %0d starts with %0d hypotheses", now, o.number, model.hyps.size()
          );
        occ_released[o.number]  = 1'b0;
        bank_owned[o.number[0]] = 1'b1;
        bank_owner[o.number[0]] = o.number;
        clear_log(log_index(o.number));
        log_start[log_index(o.number)] = now;
      end

      retire   = rec_valid && rec_ready;
      rob_held = model.rob.size();
      model.step(retire);

      // occasion state
      check(running == model.ev.running, $sformatf(
            "running %0b, expected %0b", running, model.ev.running));
      check(drained == (!model.ev.running && rob_held == 0), "drained flag");
      if (model.ev.running) begin
        check(mon.cycle == cycle_t'(model.ev.cycle), $sformatf(
              "occasion cycle %0d, expected %0d", mon.cycle, model.ev.cycle));
        check(mon.occasion == model.ev.occasion, "occasion number");
      end
      check(mon.occ_start == model.ev.occ_start, "monitor occasion start");
      check(occ_empty == (model.ev.running && model.ev.cycle == 1 && model.hyps.size() == 0),
            "empty occasion pulse");
      if (model.ev.finished) log_finish[log_index(model.occ.number)] = model.ev.cycle;

      // prep requests
      check(prep_req.valid == model.ev.prep_start, $sformatf(
            "prep start %0b, expected %0b", prep_req.valid, model.ev.prep_start));
      check(mon.prep_start == prep_req.valid, "monitor prep start");
      if (prep_req.valid && model.ev.prep_start) begin
        ff_model_code code;
        check(mon.prep_hyp == HypWidth'(model.ev.prep_hyp), $sformatf(
              "prep of hypothesis %0d, expected %0d", mon.prep_hyp, model.ev.prep_hyp));
        code = model.hyps[model.ev.prep_hyp].code;
        check(
            prep_req.level == LevelWidth'(code.level) && prep_req.e == EWidth'(code.e)
              && prep_req.k == KWidth'(code.k) && prep_req.a == AWidth'(code.a)
              && prep_req.log_n == LogNWidth'(code.log_n) && prep_req.mode == code.mode,
            $sformatf("prep code parameters of hypothesis %0d", model.ev.prep_hyp));
        check(prep_req.start_cce == CceWidth'(model.hyps[model.ev.prep_hyp].start_cce),
              "prep start CCE");
        check(prep_req.bank == model.occ.number[0] && prep_req.core == 1'b0, "prep bank or core");
        log_prep[log_index(model.occ.number)][model.ev.prep_hyp] = model.ev.cycle;
      end

      // attempts
      check(attempt_req[0].valid == model.ev.attempt_start, $sformatf(
            "attempt start %0b, expected %0b", attempt_req[0].valid, model.ev.attempt_start));
      check(attempt_req[1].valid == 1'b0, "attempt on a core outside the build");
      if (attempt_req[0].valid && model.ev.attempt_start) begin
        check(attempt_req[0].hyp == HypWidth'(model.ev.hyp), $sformatf(
              "attempt of hypothesis %0d, expected %0d", attempt_req[0].hyp, model.ev.hyp));
        check(attempt_req[0].retry == '0, "first attempt with a retry number");
        check(int'(mon.cycle) + model.hyps[model.ev.hyp].code.l_full <= int'(shadow.deadline),
              "attempt does not fit the deadline");
        log_attempt[log_index(model.occ.number)][model.ev.hyp] = model.ev.cycle;
      end
      check(attempt_rsp[0].valid == model.ev.attempt_stop, "attempt stop of the core stand-in");

      // records written into the reorder buffer
      dut_mask   = '0;
      model_mask = '0;
      if (dut.decide_invalid || dut.decide_skip) dut_mask[dut.hyp_q] = 1'b1;
      if (dut.skip[0]) dut_mask[dut.set_hyp_q[0][dut.take_set_q[0]]] = 1'b1;
      if (dut.mark_q[0]) dut_mask[dut.mark_hyp_q[0]] = 1'b1;
      foreach (model.ev.writes[i]) begin
        model_mask[model.ev.writes[i].hyp] = 1'b1;
        log_write[log_index(model.occ.number)][model.ev.writes[i].hyp] = model.ev.cycle;
      end
      if ($countones(dut_mask) > 1) seen_double_write++;
      if (dut.skip[0]) seen_dispatch_skip++;
      if (dut.decide_skip) seen_decision_skip++;
      if (dut.stage_q == 2'd1 && dut.iter_have && !dut.rob_room) seen_rob_stall++;
      if (rec_valid && !rec_ready) seen_sink_stall++;
      if (retire && rec.record.status == StatusFound) seen_found++;
      check(dut_mask == model_mask, $sformatf(
            "records written for %h, expected %h", dut_mask, model_mask));
      check(mon.record_write == (model.ev.writes.size() > 0), "monitor record write");

      // bank release
      check(bank_release.valid == model.ev.bank_release, $sformatf(
            "bank release %0b, expected %0b", bank_release.valid, model.ev.bank_release));
      if (bank_release.valid) begin
        check(
            bank_owned[bank_release.bank] && bank_owner[bank_release.bank] == bank_release.occasion,
            "release of a bank the occasion does not own");
        check(!occ_released[bank_release.occasion], "second release by one occasion");
        occ_released[bank_release.occasion] = 1'b1;
        log_release[log_index(bank_release.occasion)] = occ_cycle();
      end

      // retire into the sink
      check(mon.retire == retire, "monitor retire");
      check(retire == model.ev.retire, "retire differs from the model");
      if (retire && model.ev.retire) begin
        check(rec.record == model.ev.retired, $sformatf(
              "record of hypothesis %0d: %h, expected %h",
              model.ev.retired.hyp,
              rec.record,
              model.ev.retired
              ));
        check(rec.last == (int'(rec.record.hyp) == occ_hyps[rec.record.occasion] - 1),
              "last flag of the record");
        log_retire[log_index(rec.record.occasion)][rec.record.hyp] = now;
        log_record[log_index(rec.record.occasion)][rec.record.hyp] = rec.record;
      end
      if (occ_empty) log_empty[log_index(model.occ.number)] = model.ev.cycle;

      // stand-ins for the next cycle
      armed_next   = (armed && !occ_start) || arm_request;
      arm_request  = 1'b0;
      quiesce_next = quiesce_request;

      if (bank_release.valid) bank_owned[bank_release.bank] = 1'b0;
      bank_full_next = next_full();

      case (sink_mode)
        0: rec_ready_next = 1'b1;
        1: rec_ready_next = $urandom_range(99) < sink_percent;
        2: rec_ready_next = model.active && (model.occasion_cycle() % 100 == 50);
        default: rec_ready_next = model.occasion_cycle() >= sink_hold;
      endcase

      if (prep_req.valid) begin
        int p;
        p = prep_cycles(prep_req.level);
        rate_at = now +
            (prep_random ? $urandom_range(p - 1, 1) : CcePairs * int'(prep_req.level) + 2);
        frozen_at = now + (prep_random ? $urandom_range(p - 1, 1) : p - 1);
        prep_l_full = running_plan.l_full[mon.prep_hyp];
      end
      rate_done_next = now + 1 == rate_at;
      frozen_done_next = now + 1 == frozen_at;
      l_full_next = frozen_done_next ? LenWidth'(prep_l_full) : LenWidth'($urandom);

      if (attempt_req[0].valid) begin
        int h;
        h = int'(attempt_req[0].hyp);
        core_end = now + running_plan.length[h] - 1;
        core_rsp = '0;
        core_rsp.seq = attempt_req[0].seq;
        core_rsp.pass = running_plan.pass[h];
        core_rsp.rnti_idx = RntiIdxWidth'(running_plan.rnti_idx[h]);
        core_rsp.stop_bit = BitIdxWidth'(running_plan.stop_bit[h]);
        core_rsp.payload = running_plan.payload[h];
      end
      rsp_next = '0;
      if (now + 1 == core_end) begin
        rsp_next = core_rsp;
        rsp_next.valid = 1'b1;
      end
    end
  end

  // watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk_i);
    $error("watchdog: no end after %0d cycles", WatchdogCycles);
    $finish;
  end

  // test steps
  task automatic reset_dut();
    rst_ni = 1'b0;
    working = '0;
    armed_next = 1'b0;
    quiesce_next = 1'b0;
    rec_ready_next = 1'b0;
    rate_done_next = 1'b0;
    frozen_done_next = 1'b0;
    l_full_next = '0;
    rsp_next = '0;
    bank_full_next = '0;
    repeat (3) @(posedge clk_i);
    #0.5 rst_ni = 1'b1;
  endtask

  task automatic queue_occasion(int num_cce, ff_stamp_t stamp);
    ff_model_occasion o;
    o = new();
    o.number = next_number;
    o.num_cce = num_cce;
    o.stamp = stamp;
    next_number++;
    pending.push_back(o);
  endtask

  // the working set changes only while nothing is armed, as the register file enforces
  task automatic arm(ff_set_t set, hyp_plan plan);
    do @(negedge clk_i); while (armed || arm_request);
    working = set;
    plans.push_back(plan);
    arm_request = 1'b1;
  endtask

  task automatic wait_drained(int limit = 1_000_000);
    int waited;
    waited = 0;
    do begin
      @(posedge clk_i);
      waited++;
    end while (!(drained && !armed && pending.size() == 0 && plans.size() == 0) && waited < limit);
    check(waited < limit, "occasions did not drain");
    repeat (4) @(posedge clk_i);
  endtask

  function automatic ff_set_t empty_set();
    ff_set_t s;
    s = '0;
    s.deadline = '1;
    s.rnti[0] = '{enable: 1'b1, rnti: 16'h1234};
    return s;
  endfunction

  function automatic void set_cand(ref ff_set_t s, input int c, input int level, input int start,
                                   input logic [NumSizes-1:0] mask);
    s.cand[c].level = LevelWidth'(level);
    s.cand[c].start_cce = CceWidth'(start);
    s.cand[c].size_mask = mask;
  endfunction

  function automatic void set_size(ref ff_set_t s, input int z, input bit valid, input int a);
    s.size[z].valid = valid;
    s.size[z].a = AWidth'(a);
  endfunction

  // mixed set of the directed tests: h3, h4, h6 and h7 are invalid
  function automatic ff_set_t mixed_set(int deadline);
    ff_set_t s;
    s = empty_set();
    s.deadline = cycle_t'(deadline);
    set_size(s, 0, 1'b1, 40);
    set_size(s, 1, 1'b1, 100);
    set_size(s, 2, 1'b0, 64);
    set_size(s, 3, 1'b1, 20);
    set_cand(s, 0, 1, 0, 4'b0001);
    set_cand(s, 1, 2, 2, 4'b0011);
    set_cand(s, 2, 1, 5, 4'b0010);
    set_cand(s, 3, 3, 0, 4'b0001);
    set_cand(s, 4, 8, 8, 4'b0101);
    set_cand(s, 5, 16, 90, 4'b1000);
    set_cand(s, 6, 16, 16, 4'b1000);
    return s;
  endfunction

  function automatic hyp_plan mixed_plan();
    hyp_plan p;
    p = new();
    p.set_hyp(0, 100, 100, 1'b1);
    p.set_hyp(1, 60, 50, 1'b0);
    p.set_hyp(2, 80, 80, 1'b1);
    p.set_hyp(5, 200, 200, 1'b0);
    p.set_hyp(8, 30, 30, 1'b1);
    return p;
  endfunction

  // expected outcome of one hypothesis of occasion log o, in occasion cycles
  task automatic expect_hyp(int o, int h, status_e status, int prep, int attempt, int completion,
                            int write);
    ff_record_t r;
    r = log_record[o][h];
    check(r.status == status, $sformatf(
          "occasion log %0d hypothesis %0d status %s, expected %s",
          o,
          h,
          r.status.name(),
          status.name()
          ));
    check(log_prep[o][h] == prep, $sformatf(
          "hypothesis %0d prep at %0d, expected %0d", h, log_prep[o][h], prep));
    check(log_attempt[o][h] == attempt, $sformatf(
          "hypothesis %0d attempt at %0d, expected %0d", h, log_attempt[o][h], attempt));
    check(int'(r.cycle) == completion, $sformatf(
          "hypothesis %0d completion %0d, expected %0d", h, r.cycle, completion));
    check(log_write[o][h] == write, $sformatf(
          "hypothesis %0d written at %0d, expected %0d", h, log_write[o][h], write));
    check(r.attempts == ((status inside {StatusFound, StatusFailed}) ? 4'd1 : 4'd0), $sformatf(
          "hypothesis %0d attempts", h));
  endtask

  task automatic expect_retire(int o, int h, int cycle);
    check(log_retire[o][h] - log_start[o] == cycle, $sformatf(
          "hypothesis %0d retired at %0d, expected %0d", h, log_retire[o][h] - log_start[o], cycle
          ));
  endtask

  task automatic expect_occasion(int o, int release_cycle, int finish_cycle);
    check(log_release[o] == release_cycle, $sformatf(
          "occasion log %0d bank release at %0d, expected %0d", o, log_release[o], release_cycle));
    check(log_finish[o] == finish_cycle, $sformatf(
          "occasion log %0d finish at %0d, expected %0d", o, log_finish[o], finish_cycle));
  endtask

  task automatic test_basic();
    int o;
    hyp_plan p;
    p = mixed_plan();
    o = log_index(next_number);
    queue_occasion(40, '{slot: 8'd17, symbol: 4'd3});
    arm(mixed_set(32'hFFFFF), p);
    wait_drained();
    expect_hyp(o, 0, StatusFound, 1, 73, 172, 173);
    expect_hyp(o, 1, StatusFailed, 73, 173, 222, 223);
    expect_hyp(o, 2, StatusFound, 173, 245, 324, 325);
    expect_hyp(o, 3, StatusInvalid, NoCycle, NoCycle, 245, 245);
    expect_hyp(o, 4, StatusInvalid, NoCycle, NoCycle, 246, 246);
    expect_hyp(o, 5, StatusFailed, 247, 327, 526, 527);
    expect_hyp(o, 6, StatusInvalid, NoCycle, NoCycle, 327, 327);
    expect_hyp(o, 7, StatusInvalid, NoCycle, NoCycle, 328, 328);
    expect_hyp(o, 8, StatusFound, 329, 527, 556, 557);
    expect_retire(o, 0, 174);
    expect_retire(o, 1, 224);
    expect_retire(o, 2, 326);
    expect_retire(o, 3, 327);
    expect_retire(o, 4, 328);
    expect_retire(o, 5, 528);
    expect_retire(o, 6, 529);
    expect_retire(o, 7, 530);
    expect_retire(o, 8, 558);
    expect_occasion(o, 480, 558);
    check(log_record[o][0].slot == 8'd17 && log_record[o][0].symbol == 4'd3, "record stamp");
    check(log_record[o][2].payload == (p.payload[2] & ((AMax'(1) << 100) - 1)),
          "payload of a found record is cut at A");
    check(log_record[o][1].payload == '0 && log_record[o][1].rnti_idx == '0,
          "failed record payload");
    check(log_record[o][0].rnti_idx == 3'd0 && log_record[o][2].rnti_idx == 3'd2, "RNTI index");
    check(log_record[o][1].stop_bit == 9'd57, "stop bit");
    check(
        log_record[o][5].level == 5'd8 && log_record[o][5].start_cce == 7'd8
          && log_record[o][5].a == 8'd40 && log_record[o][5].size_idx == 2'd0,
        "hypothesis fields of the record");
    check(log_record[o][7].level == 5'd16 && log_record[o][7].start_cce == 7'd90,
          "invalid record fields");
  endtask

  // dispatch skip at 327 meets the invalid record of h6, and h8 is skipped at dispatch
  task automatic test_deadline_dispatch();
    int o;
    o = log_index(next_number);
    queue_occasion(40, '0);
    arm(mixed_set(400), mixed_plan());
    wait_drained();
    expect_hyp(o, 0, StatusFound, 1, 73, 172, 173);
    expect_hyp(o, 1, StatusFailed, 73, 173, 222, 223);
    expect_hyp(o, 2, StatusFound, 173, 245, 324, 325);
    expect_hyp(o, 3, StatusInvalid, NoCycle, NoCycle, 245, 245);
    expect_hyp(o, 4, StatusInvalid, NoCycle, NoCycle, 246, 246);
    expect_hyp(o, 5, StatusSkipped, 247, NoCycle, 327, 327);
    expect_hyp(o, 6, StatusInvalid, NoCycle, NoCycle, 327, 327);
    expect_hyp(o, 7, StatusInvalid, NoCycle, NoCycle, 328, 328);
    expect_hyp(o, 8, StatusSkipped, 329, NoCycle, 481, 481);
    expect_occasion(o, 480, 482);
  endtask

  // the counter passes the deadline before h8 is decided
  task automatic test_deadline_counter();
    int o;
    o = log_index(next_number);
    queue_occasion(40, '0);
    arm(mixed_set(300), mixed_plan());
    wait_drained();
    expect_hyp(o, 0, StatusFound, 1, 73, 172, 173);
    expect_hyp(o, 1, StatusFailed, 73, 173, 222, 223);
    expect_hyp(o, 2, StatusSkipped, 173, NoCycle, 245, 245);
    expect_hyp(o, 3, StatusInvalid, NoCycle, NoCycle, 245, 245);
    expect_hyp(o, 4, StatusInvalid, NoCycle, NoCycle, 246, 246);
    expect_hyp(o, 5, StatusSkipped, 247, NoCycle, 327, 327);
    expect_hyp(o, 6, StatusInvalid, NoCycle, NoCycle, 327, 327);
    expect_hyp(o, 7, StatusInvalid, NoCycle, NoCycle, 328, 328);
    expect_hyp(o, 8, StatusSkipped, NoCycle, NoCycle, 329, 329);
    expect_occasion(o, 329, 330);
  endtask

  // deadline 0: every valid hypothesis is skipped at its decision from cycle 1
  task automatic test_deadline_zero();
    int o;
    o = log_index(next_number);
    queue_occasion(40, '0);
    arm(mixed_set(0), mixed_plan());
    wait_drained();
    expect_hyp(o, 0, StatusSkipped, NoCycle, NoCycle, 1, 1);
    expect_hyp(o, 3, StatusInvalid, NoCycle, NoCycle, 4, 4);
    expect_hyp(o, 8, StatusSkipped, NoCycle, NoCycle, 9, 9);
    expect_occasion(o, 9, 10);
  endtask

  // deadline 173: h0 fits exactly, h2 is decided with the counter equal to the deadline
  task automatic test_deadline_edge();
    int o;
    o = log_index(next_number);
    queue_occasion(40, '0);
    arm(mixed_set(173), mixed_plan());
    wait_drained();
    expect_hyp(o, 0, StatusFound, 1, 73, 172, 173);
    expect_hyp(o, 1, StatusSkipped, 73, NoCycle, 173, 173);
    expect_hyp(o, 2, StatusSkipped, 173, NoCycle, 245, 245);
    expect_hyp(o, 3, StatusInvalid, NoCycle, NoCycle, 245, 245);
    expect_hyp(o, 4, StatusInvalid, NoCycle, NoCycle, 246, 246);
    expect_hyp(o, 5, StatusSkipped, NoCycle, NoCycle, 247, 247);
    expect_hyp(o, 6, StatusInvalid, NoCycle, NoCycle, 248, 248);
    expect_hyp(o, 7, StatusInvalid, NoCycle, NoCycle, 249, 249);
    expect_hyp(o, 8, StatusSkipped, NoCycle, NoCycle, 250, 250);
    expect_occasion(o, 250, 251);
  endtask

  // validity edges: K = 108 and 109 at L = 1, s + L = C and C + 1, L = 0 and 16
  task automatic test_validity();
    ff_set_t s;
    hyp_plan p;
    int o;
    s = empty_set();
    set_size(s, 0, 1'b1, 84);
    set_size(s, 1, 1'b1, 85);
    set_cand(s, 0, 1, 9, 4'b0011);
    set_cand(s, 1, 2, 9, 4'b0001);
    set_cand(s, 2, 0, 0, 4'b0001);
    set_cand(s, 3, 16, 0, 4'b0001);
    p = new();
    p.set_hyp(0, 50, 10, 1'b1);
    o = log_index(next_number);
    queue_occasion(10, '0);
    arm(s, p);
    wait_drained();
    expect_hyp(o, 0, StatusFound, 1, 73, 82, 83);
    for (int h = 1; h < 5; h++) expect_hyp(o, h, StatusInvalid, NoCycle, NoCycle, 72 + h, 72 + h);
    expect_occasion(o, 76, 84);
  endtask

  // a sink that takes a record only in occasion cycles 50 mod 100 stalls the ninth decision
  task automatic test_rob_full();
    ff_set_t s;
    hyp_plan p;
    int o;
    s = empty_set();
    set_size(s, 0, 1'b1, 40);
    for (int c = 0; c < 12; c++) set_cand(s, c, 3, 0, 4'b0001);
    set_cand(s, 12, 2, 0, 4'b0001);
    p = new();
    p.set_hyp(12, 70, 40, 1'b1);
    sink_mode = 2;
    o = log_index(next_number);
    queue_occasion(8, '0);
    arm(s, p);
    wait_drained();
    sink_mode = 0;
    for (int h = 0; h < 8; h++) expect_hyp(o, h, StatusInvalid, NoCycle, NoCycle, h + 1, h + 1);
    for (int h = 8; h < 12; h++) begin
      expect_hyp(o, h, StatusInvalid, NoCycle, NoCycle, 100 * (h - 8) + 51, 100 * (h - 8) + 51);
    end
    expect_hyp(o, 12, StatusFound, 451, 523, 562, 563);
    for (int h = 0; h < 13; h++) expect_retire(o, h, 100 * h + 50);
    expect_occasion(o, 522, 564);
  endtask

  // a sink held past the counter's saturation: later decisions see 0xFFFFF
  task automatic test_saturation();
    ff_set_t s;
    hyp_plan p;
    int o;
    int hold;
    hold = 1_100_000;
    s = empty_set();
    set_size(s, 0, 1'b1, 40);
    for (int c = 0; c < 12; c++) set_cand(s, c, 3, 0, 4'b0001);
    set_cand(s, 12, 2, 0, 4'b0001);
    p = new();
    p.set_hyp(12, 70, 40, 1'b1);
    sink_mode = 3;
    sink_hold = hold;
    o = log_index(next_number);
    queue_occasion(8, '0);
    arm(s, p);
    wait_drained(1_300_000);
    sink_mode = 0;
    for (int h = 0; h < 8; h++) expect_hyp(o, h, StatusInvalid, NoCycle, NoCycle, h + 1, h + 1);
    for (int h = 8; h < 12; h++) begin
      check(log_record[o][h].status == StatusInvalid && log_record[o][h].cycle == '1, $sformatf(
            "hypothesis %0d decided after saturation: cycle %h", h, log_record[o][h].cycle));
    end
    check(log_prep[o][12] == int'(CycleMax), "prep after saturation");
    check(log_record[o][12].status == StatusSkipped && log_record[o][12].cycle == '1,
          "dispatch after saturation is skipped");
    for (int h = 0; h < 12; h++) expect_retire(o, h, hold + h);
    expect_retire(o, 12, hold + 5 + 72 + 1);
  endtask

  // back-to-back occasions: a normal one, an empty one, an all-invalid one, then one held by quiesce
  task automatic test_back_to_back();
    ff_set_t s_normal;
    ff_set_t s_invalid;
    hyp_plan p;
    hyp_plan p_none;
    int o;
    s_normal = empty_set();
    set_size(s_normal, 1, 1'b1, 64);
    set_cand(s_normal, 3, 4, 4, 4'b0010);
    set_cand(s_normal, 9, 2, 0, 4'b0010);
    p = new();
    p.set_hyp(0, 120, 90, 1'b1);
    p.set_hyp(1, 100, 20, 1'b0);
    s_invalid = empty_set();
    set_size(s_invalid, 0, 1'b1, 100);
    set_cand(s_invalid, 0, 1, 0, 4'b0001);
    set_cand(s_invalid, 1, 4, 10, 4'b0001);

    o = log_index(next_number);
    for (int i = 0; i < 4; i++) queue_occasion(12, '{slot: 8'(i), symbol: 4'(i)});
    arm(s_normal, p);
    p_none = new();
    arm(empty_set(), p_none);
    arm(s_invalid, p_none);
    while (pending.size() > 1) @(posedge clk_i);
    quiesce_request = 1'b1;
    arm(s_normal, p);
    repeat (400) @(posedge clk_i);
    check(pending.size() == 1, "an occasion started under quiesce");
    quiesce_request = 1'b0;
    wait_drained();

    // h0: prep 1..72, attempt 73..162; h1: prep 73..144, attempt 163..182
    expect_hyp(o, 0, StatusFound, 1, 73, 162, 163);
    expect_hyp(o, 1, StatusFailed, 73, 163, 182, 183);
    expect_occasion(o, 144, 184);
    check(log_start[(o+1)%LogOccasions] - log_start[o] == 184, "empty occasion start");
    check(log_empty[(o+1)%LogOccasions] == 1, "empty occasion pulse");
    expect_occasion((o + 1) % LogOccasions, 1, 2);
    check(log_start[(o+2)%LogOccasions] - log_start[(o+1)%LogOccasions] == 2,
          "all-invalid occasion start");
    expect_hyp((o + 2) % LogOccasions, 0, StatusInvalid, NoCycle, NoCycle, 1, 1);
    expect_hyp((o + 2) % LogOccasions, 1, StatusInvalid, NoCycle, NoCycle, 2, 2);
    expect_occasion((o + 2) % LogOccasions, 1, 3);
    check(log_start[(o+3)%LogOccasions] - log_start[(o+2)%LogOccasions] > 400,
          "quiesce did not hold the occasion");
    expect_hyp((o + 3) % LogOccasions, 1, StatusFailed, 73, 163, 182, 183);
    expect_occasion((o + 3) % LogOccasions, 144, 184);
  endtask

  // random sets, outcomes, sink stalls and prep latencies against the model
  function automatic ff_set_t random_set(ref hyp_plan p, input int num_cce);
    ff_set_t s;
    int hyps;
    int lengths[5];
    s = empty_set();
    for (int z = 0; z < NumSizes; z++)
    set_size(s, z, $urandom_range(9) != 0, $urandom_range(AMax, AMin));
    hyps = 0;
    for (int c = 0; c < NumCand; c++) begin
      logic [NumSizes-1:0] mask;
      int level;
      mask = ($urandom_range(3) == 0) ? 4'($urandom) : 4'b0000;
      if (hyps + $countones(mask) > MaxHyp) mask = '0;
      hyps += $countones(mask);
      case ($urandom_range(
          11
      ))
        0: level = $urandom_range(31);
        1, 2: level = 1;
        3, 4: level = 2;
        5, 6: level = 4;
        7, 8: level = 8;
        default: level = 16;
      endcase
      set_cand(s, c, level, $urandom_range(num_cce + 2), mask);
    end
    p = new();
    for (int h = 0; h < MaxHyp; h++) begin
      int full;
      full = $urandom_range(1100, 40);
      p.set_hyp(h, full, $urandom_range(full, 5), $urandom_range(3) == 0);
    end
    case ($urandom_range(
        3
    ))
      0: s.deadline = cycle_t'($urandom_range(3000));
      1: s.deadline = cycle_t'($urandom_range(20000));
      default: s.deadline = '1;
    endcase
    return s;
  endfunction

  task automatic test_random(int occasions);
    sink_mode   = 1;
    prep_random = 1'b1;
    for (int i = 0; i < occasions; i++) begin
      ff_set_t s;
      hyp_plan p;
      int num_cce;
      num_cce = $urandom_range(NumCce, 1);
      s = random_set(p, num_cce);
      sink_percent = $urandom_range(100, 5);
      queue_occasion(num_cce, '{slot: 8'($urandom), symbol: 4'($urandom)});
      arm(s, p);
    end
    wait_drained(4_000_000);
    sink_mode   = 0;
    prep_random = 1'b0;
  endtask

  // reset while an occasion runs and records wait for a slow sink, then a fresh occasion
  task automatic test_reset(int occasions);
    for (int i = 0; i < occasions; i++) begin
      ff_set_t s;
      hyp_plan p;
      int num_cce;
      int wait_cycles;
      num_cce = $urandom_range(NumCce, 1);
      s = random_set(p, num_cce);
      sink_mode = 1;
      sink_percent = 10;
      prep_random = 1'b1;
      queue_occasion(num_cce, '0);
      arm(s, p);
      wait_cycles = $urandom_range(3000, 1);
      repeat (wait_cycles) @(posedge clk_i);
      #0.3 rst_ni = 1'b0;
      model = new();
      pending.delete();
      plans.delete();
      bank_owned = '0;
      next_number = '0;
      rate_at = NoCycle;
      frozen_at = NoCycle;
      core_end = NoCycle;
      arm_request = 1'b0;
      sink_mode = 0;
      prep_random = 1'b0;
      repeat (2) @(posedge clk_i);
      #0.5 rst_ni = 1'b1;
      check(!running && drained && !rec_valid, "state left over from before the reset");
      test_basic();
    end
  endtask

  initial begin
    for (int o = 0; o < LogOccasions; o++) clear_log(o);
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    reset_dut();
    if (test_name inside {"all", "basic"}) test_basic();
    if (test_name inside {"all", "deadline"}) begin
      test_deadline_dispatch();
      test_deadline_counter();
      test_deadline_zero();
      test_deadline_edge();
    end
    if (test_name inside {"all", "basic"}) test_validity();
    if (test_name inside {"all", "rob_full"}) test_rob_full();
    if (test_name inside {"all", "back_to_back"}) test_back_to_back();
    if (test_name inside {"all", "random"}) test_random(12);
    if (test_name inside {"all", "reset"}) test_reset(3);
    if (test_name == "saturation") test_saturation();
    check(model.rob.size() == 0, "model reorder buffer not empty at the end");
    $display("seen: %0d found, %0d dispatch skips, %0d decision skips, %0d reorder stall cycles",
             seen_found, seen_dispatch_skip, seen_decision_skip, seen_rob_stall);
    $display("seen: %0d cycles with two record writes, %0d sink stall cycles", seen_double_write,
             seen_sink_stall);
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
