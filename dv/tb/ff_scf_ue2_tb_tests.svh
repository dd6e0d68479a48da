// scenarios of the dual-core build, included inside ff_scf_ue_tb

// model run of one occasion on two cores with an ideal sink
function automatic ff_model_occasion predict_ue2(tb_occasion occ);
  ff_model_occasion m;
  int retire[$];
  m = new();
  m.num_cce = occ.llr.size() / CceLlrs;
  if (m.num_cce > NumCce) m.num_cce = NumCce;
  for (int i = 0; i < m.num_cce * CceLlrs; i++) m.llr[i] = byte'($signed(occ.llr[i]));
  m.set = occ.set;
  void'(ff_model_run_occasion(m, retire, 2_000_000, CfgUe2.num_cores));
  return m;
endfunction

// a DCI with a random payload on candidate c at a mean LLR, written over the LLRs of its CCEs
function automatic void put_dci(tb_occasion occ, int unsigned c, int unsigned size_idx,
                                int unsigned rnti_idx, real mean);
  ff_model_code code;
  logic [AMax-1:0] payload;
  bit coded[$];
  llr_in_t llr[$];
  int unsigned first;
  code = new(occ.set.cand[c].level, occ.set.size[size_idx].a);
  payload = '0;
  for (int j = 0; j < code.a; j++) payload[j] = 1'($urandom);
  encode_dci(code, payload, occ.set.rnti[rnti_idx].rnti, coded);
  transmit(coded, mean, llr);
  first = occ.set.cand[c].start_cce * CceLlrs;
  foreach (llr[i]) occ.llr[first+i] = llr[i];
  occ.word[c][size_idx] = '{valid: 1'b1, rnti_idx: rnti_idx, payload: payload};
endfunction

// long N = 512 hypotheses that pass, each followed by a short N = 128 one on noise, so the
// second core's verdicts overtake the first core's
function automatic tb_occasion mixed_occasion();
  tb_occasion occ;
  occ = new();
  occ.noise(48);
  occ.enable_rntis(4);
  occ.set.size[0] = '{valid: 1'b1, a: 8'd140};
  occ.set.size[1] = '{valid: 1'b1, a: 8'd12};
  for (int i = 0; i < 4; i++) begin
    occ.set.cand[2*i]   = '{level: 5'd8, start_cce: 7'(12 * i), size_mask: 4'b0001};
    occ.set.cand[2*i+1] = '{level: 5'd1, start_cce: 7'(12 * i + 8), size_mask: 4'b0010};
    put_dci(occ, 2 * i, 0, i, 16.0);
  end
  occ.must_find = 1'b1;
  return occ;
endfunction

function automatic void plan_out_of_order(inout tb_occasion plan[$]);
  plan.push_back(mixed_occasion());
  plan.push_back(mixed_occasion());
  plan[1].set.retries = 4;
endfunction

// registers of the ring, the record window unmapped, and the ring writes refused while records
// are staged, outstanding or unread
task automatic test_registers_ue2();
  tb_occasion plan[$];
  tb_occasion occ;
  logic [31:0] data;
  bit done;
  int unsigned polls;

  reg_check(RegId, 32'hFFFF_FFFF, IdValue, "ID");
  reg_check(RegBuild, 32'hFFFF_FFFF, 32'h0208_0006, "BUILD");
  reg_check(RegStatus, 32'h003F_0007, 32'h0, "STATUS");
  reg_read(RegRecord, data, 1'b1);
  reg_read(RegRecord + 12'h1C, data, 1'b1);
  reg_write(RegRingWr, 32'h0, 1'b1);
  reg_write(RegRingSize, 32'd1, 1'b1);
  reg_write(RegRingSize, 32'd13, 1'b1);
  reg_write(RegRingSize, 32'd0, 1'b1);
  reg_check(RegRingSize, 32'hFFFF_FFFF, 32'(ring_log_size), "RING_SIZE after refused writes");
  reg_write(RegRingSize, 32'd12);
  reg_check(RegRingSize, 32'hFFFF_FFFF, 32'd12, "RING_SIZE of 12");
  reg_write(RegRingSize, 32'(ring_log_size));
  reg_write(RegRingBase, ring_base | 32'h1F);
  reg_check(RegRingBase, 32'hFFFF_FFFF, ring_base, "RING_BASE with its low bits written");
  reg_write(RegRingRd, 32'h1, 1'b1);
  reg_write(RegRingRd, 32'hFFFF, 1'b1);
  reg_write(RegRingRd, 32'h0);
  reg_check(RegRingRd, 32'hFFFF_FFFF, 32'h0, "RING_RD after refused writes");

  // two bursts held in the responder, the rest staged
  reader_on = 1'b0;
  mem.b_hold = 1'b1;
  occ = new();
  occ.noise(16);
  occ.enable_rntis(2);
  occ.set.size[0] = '{valid: 1'b1, a: 8'd40};
  for (int c = 0; c < 6; c++)
    occ.set.cand[c] = '{level: 5'd2, start_cce: 7'(2 * c), size_mask: 4'b0001};
  plan.push_back(occ);
  arm(occ, done);
  source.send(occ);
  polls = 0;
  while (mem.outstanding() < CfgUe2.ring_outstanding && polls < 50_000) begin
    @(posedge clk);
    polls++;
  end
  if (mem.outstanding() != CfgUe2.ring_outstanding) fail("no two bursts outstanding");
  repeat (50) @(posedge clk);
  reg_write(RegRingBase, ring_base + 32'h1000, 1'b1);
  reg_write(RegRingSize, 32'(ring_log_size), 1'b1);
  reg_check(RegRingWr, 32'hFFFF_FFFF, 32'h0, "RING_WR with every response held");
  reg_check(RegStatus, 32'h0000_0004, 32'h0, "STATUS.IDLE without QUIESCE");
  reg_write(RegRingRd, 32'h1, 1'b1);

  // answered but unread
  mem.b_hold = 1'b0;
  polls = 0;
  forever begin
    reg_read(RegRingWr, data);
    if (data == 32'(occ.hyps()) || polls > 5_000) break;
    polls++;
  end
  if (data != 32'(occ.hyps())) fail($sformatf("RING_WR stops at %0d", data));
  reg_write(RegRingBase, ring_base + 32'h1000, 1'b1);
  reg_write(RegRingSize, 32'(ring_log_size), 1'b1);
  reg_write(RegRingRd, 32'(occ.hyps() + 1), 1'b1);
  reg_write(RegRingRd, 32'h0);
  reader_on = 1'b1;
  wait_records(plan_records(plan));

  // every record read: the ring may move, and the next records go to the new one
  repeat (100) @(posedge clk);
  ring_base = ring_base + 32'h2000;
  ring_log_size = 3;
  mem.fill(ring_base, ring_records() * RecordBits / 8, RingPoison);
  reg_write(RegRingBase, ring_base);
  reg_write(RegRingSize, 32'(ring_log_size));
  reg_check(RegRingWr, 32'hFFFF_FFFF, 32'(occ.hyps()), "RING_WR after the ring moved");
  occ = new();
  occ.noise(24);
  occ.random_set(24, 12, 0);
  plan.push_back(occ);
  arm(occ, done);
  source.send(occ);
  wait_records(plan_records(plan));
endtask

// an abort while core CORE runs an attempt, or while a prep is in flight
task automatic test_abort_core();
  string phase;
  int unsigned core;
  tb_occasion plan[$];
  tb_occasion first;
  ff_model_occasion m;
  longint unsigned start;
  longint unsigned ta;
  int unsigned aborts_before;
  int x;
  bit hit;
  if (!$value$plusargs("PHASE=%s", phase)) phase = "attempt";
  if (!$value$plusargs("CORE=%d", core)) core = 1;
  first = abort_occasion();
  m = predict_ue2(first);
  x = -1;
  if (phase == "prep") begin
    foreach (m.hyps[i]) begin
      if (x < 0 && i > 1 && m.hyps[i].prep_start > 0) x = m.hyps[i].prep_start + 5;
    end
  end else begin
    foreach (m.hyps[i]) begin
      foreach (m.hyps[i].attempts[j]) begin
        ff_model_attempt at;
        at = m.hyps[i].attempts[j];
        if (x < 0 && at.start_cycle >= 0 && at.core == int'(core) && at.length >= 12) begin
          x = at.start_cycle + at.length / 2;
        end
      end
    end
  end
  if (x < 0) $fatal(1, "no occasion cycle for an abort in phase %s on core %0d", phase, core);
  $display("abort in %s: ta in occasion cycle %0d", phase, x);
  plan.push_back(first);
  for (int i = 0; i < 2; i++) begin
    tb_occasion occ;
    occ = new();
    occ.noise(24);
    occ.random_set(24, 10, 0);
    plan.push_back(occ);
  end
  aborts_before = monitor.aborts.size();
  fork
    arm_all(plan, 0);
    begin
      foreach (plan[i]) source.send(plan[i]);
    end
    begin
      wait_start(monitor.starts.size(), start);
      abort_at(first.number, start + longint'(x) - AbortLatency);
    end
  join
  wait_records(plan_records(plan));
  if (monitor.aborts.size() != aborts_before + 1) begin
    fail("the abort did not take effect");
    return;
  end

  // the design's own events in ta show the phase
  ta  = monitor.aborts[$].cycle;
  hit = 1'b0;
  foreach (monitor.attempts[i]) begin
    if (monitor.attempts[i].occ_index == monitor.aborts[$].occ_index &&
        monitor.attempts[i].aborted && monitor.attempts[i].stop == ta &&
        monitor.attempts[i].core == core)
      hit = 1'b1;
  end
  if (phase == "prep") begin
    hit = 1'b0;
    foreach (monitor.preps[p]) begin
      ff_model_hyp h;
      h = scoreboard.model_hyp(monitor.preps[p].occ_index, monitor.preps[p].hyp);
      if (monitor.preps[p].occ_index == monitor.aborts[$].occ_index && h != null &&
          monitor.preps[p].cycle < ta &&
          monitor.preps[p].cycle + prep_cycles(
              LevelWidth'(h.level)
          ) > ta)
        hit = 1'b1;
    end
  end
  if (!hit) fail($sformatf("the abort in occasion cycle %0d was not in phase %s", ta, phase));
endtask

// DR-7: a ring of four records kept full by a slow reader, with long random response latency
function automatic void plan_ring_full(inout tb_occasion plan[$]);
  read_mode = ReadRandom;
  if (!$value$plusargs("READ_GAP=%d", max_read_gap)) max_read_gap = 400;
  for (int i = 0; i < 3; i++) begin
    tb_occasion occ;
    occ = new();
    occ.noise(32);
    occ.random_set(32, 16, 5);
    plan.push_back(occ);
  end
endfunction

// the burst numbered `number` is answered exactly in cycle `at`
task automatic answer_at(input longint unsigned number, input longint unsigned at);
  while (!(mem.b_wait.size() != 0 && mem.b_wait[0].number == number)) @(posedge clk);
  mem.hold_response(number, at);
endtask

task automatic wait_bursts(input longint unsigned count);
  while (mem.aw_accepted < count) @(posedge clk);
endtask

// SLVERR and DECERR, one of them with the next burst outstanding, one answered in the access
// cycle of a W1C of RING_ERROR, which must leave the flag set and the writer halted, and one
// answered in the cycle in which the next burst is issued
task automatic test_ring_error();
  tb_occasion plan[$];
  longint unsigned number;
  longint unsigned issued;
  longint unsigned at;
  logic error;
  for (int i = 0; i < 4; i++) begin
    tb_occasion occ;
    occ = new();
    occ.noise(32);
    occ.random_set(32, 14, 0);
    plan.push_back(occ);
  end
  ring_service_errors = 1'b1;
  fork
    run_plan(plan, plan_records(plan));
    begin
      // SLVERR
      wait_bursts(3);
      mem.inject_error(0, 2'b10);

      // DECERR held until the next burst is issued
      wait_bursts(mem.aw_accepted + 4);
      number = mem.aw_accepted;
      mem.inject_error(0, 2'b11);
      mem.hold_response(number, '1);
      while (mem.issued < number + 2) @(posedge clk);
      repeat (20) @(posedge clk);
      mem.hold_response(number, 0);

      // an error answered in the cycle of the clearing write
      wait_bursts(mem.aw_accepted + 4);
      ring_service_errors = 1'b0;
      number = mem.aw_accepted;
      mem.inject_error(0, 2'b10);
      mem.hold_response(number, '1);
      while (!(mem.b_wait.size() != 0 && mem.b_wait[0].number == number)) @(posedge clk);

      // the reader leaves the bus, so the write lands in the cycle asked for
      reader_on = 1'b0;
      while (reg_busy || apb.busy) @(posedge clk);
      at = cycle + 30;
      mem.hold_response(number, at);
      write_at(RegErr, 32'(1) << ErrRing, at, error);
      if (error) fail("W1C of ERR answered PSLVERR");
      issued = mem.issued;
      repeat (3) @(posedge clk);
      if (mem.coincident_clears == 0) fail("the error response missed the cycle of the W1C");
      reg_check(RegErr, 32'(1) << ErrRing, 32'(1) << ErrRing,
                "RING_ERROR after an error in the cycle of its clearing write");
      repeat (200) @(posedge clk);
      if (mem.issued != issued) fail("a burst was issued with RING_ERROR set");
      ring_service_errors = 1'b1;
      reader_on = 1'b1;
    end
  join

  // an error answered in the cycle a burst is issued: INVALID records arrive faster than bursts
  // leave, and with no response latency each response lands in the issue cycle of the next burst
  begin
    tb_occasion  occ;
    int unsigned base;
    occ = new();
    occ.noise(4);
    occ.enable_rntis(1);
    occ.set.size[0] = '{valid: 1'b1, a: 8'd40};
    for (int c = 0; c < 24; c++)
    occ.set.cand[c] = '{level: 5'd3, start_cce: 7'd0, size_mask: 4'b0001};
    mem.b_latency_min = 0;
    mem.b_latency_max = 0;
    base = scoreboard.records_read;
    fork
      run_plan('{occ}, base + occ.hyps());
      begin
        wait_bursts(mem.aw_accepted + 6);
        mem.inject_error(0, 2'b10);
      end
    join
  end
  if (mem.stale_responses == 0) fail("no response came after an error for an outstanding burst");
  if (mem.rewrites_checked < 3) fail("fewer than three records were written again");
  if (mem.issues_at_error == 0) fail("no burst was issued in the cycle of an error response");
endtask

// RING_WR reads whose setup phase lies in reset and is the first cycle after a reset of the block,
// with the first beat of an occasion waiting from the second reset on
task automatic first_cycle_after_reset();
  tb_occasion late;
  logic [31:0] rdata;
  logic error;
  int unsigned base;
  bit done;
  late = new();
  late.noise(12);
  late.random_set(12, 6, 0);
  for (int first_after = 0; first_after < 2; first_after++) begin
    if (first_after) begin
      fork
        begin
          repeat (3) @(posedge clk);
          source.send(late);
        end
      join_none
    end
    reset_access(!first_after, 1'b0, RegRingWr, 32'h0, rdata, error);
    if (error || rdata != 0) begin
      fail($sformatf("RING_WR read against a reset: PSLVERR %0d, data %08h", error, rdata));
    end
  end
  ring_setup();
  base = scoreboard.records_read;
  arm(late, done);
  wait_records(base + late.hyps());
endtask

// the block's reset with bursts outstanding and the responder reset with it, or after QUIESCE
// has reported idle with the responder left running
task automatic test_reset_ring();
  string phase;
  tb_occasion plan[$];
  int unsigned first;
  int unsigned base;
  int unsigned records;
  if (!$value$plusargs("PHASE=%s", phase)) phase = "bursts";
  source.stall_percent = 10;
  for (int i = 0; i < 5; i++) begin
    tb_occasion occ;
    occ = new();
    occ.noise(32);
    occ.random_set(32, 12, 0);
    plan.push_back(occ);
  end

  if (phase == "idle") begin
    logic [31:0] status;
    int unsigned polls;
    bit done;
    arm(plan[0], done);
    source.send(plan[0]);
    while (monitor.starts.size() == 0) @(posedge clk);
    reg_write(RegCtrl, 32'h2);
    polls = 0;
    forever begin
      reg_read(RegStatus, status);
      if (status[2] || polls > 20_000) break;
      polls++;
    end
    if (!status[2]) fail("STATUS.IDLE never rose under QUIESCE");
    if (mem.outstanding() != 0) fail("STATUS.IDLE with a burst outstanding");
    if (mem.ring_wr != plan[0].hyps()) begin
      fail($sformatf("STATUS.IDLE with %0d of %0d records answered", mem.ring_wr, plan[0].hyps()));
    end
    mem_live = 1'b1;
    reset_block($urandom_range(4, 2));
    mem_live = 1'b0;
    plan.delete(0);
    base = scoreboard.records_read;
    run_plan(plan, base + plan_records(plan));
  end else begin
    fork
      begin
        foreach (plan[i]) source.send(plan[i]);
      end
      arm_all(plan, 0);
    join_none
    while (mem.outstanding() == 0 || monitor.starts.size() < 2) @(posedge clk);
    repeat ($urandom_range(3)) @(posedge clk);
    $display("reset with %0d bursts outstanding at cycle %0d", mem.outstanding(), cycle);
    reset_block($urandom_range(4, 1));
    while (apb.busy) @(posedge clk);
    base  = scoreboard.records_read;
    first = 0;
    while (first < plan.size() && plan[first].begun) first++;
    records = 0;
    for (int i = int'(first); i < plan.size(); i++) records += hyp_count(plan[i].set);
    $display("reset: occasions from %0d on must decode, %0d records", first, records);
    arm_all(plan, first);
    wait_records(base + records);
    while (!plan[plan.size()-1].sent) @(posedge clk);
  end
  repeat (100) @(posedge clk);
  first_cycle_after_reset();
endtask

// QUIESCE with every response held: not idle while bursts are outstanding, and RECORD and
// OCC_DONE only once RING_WR has passed the records
task automatic test_quiesce_ue2();
  tb_occasion plan[$];
  tb_occasion occ;
  logic [31:0] status;
  int unsigned polls;
  bit done;

  reg_write(RegIrqEnable, 32'h3);
  occ = new();
  occ.noise(16);
  occ.enable_rntis(3);
  occ.set.size[0] = '{valid: 1'b1, a: 8'd24};
  for (int c = 0; c < 3; c++)
    occ.set.cand[c] = '{level: 5'd4, start_cce: 7'(4 * c), size_mask: 4'b0001};
  plan.push_back(occ);
  mem.b_hold = 1'b1;
  arm(occ, done);
  source.send(occ);
  while (monitor.starts.size() == 0) @(posedge clk);
  reg_write(RegCtrl, 32'h2);
  polls = 0;
  forever begin
    reg_read(RegStatus, status);
    if (!status[1] || polls > 20_000) break;
    polls++;
  end
  while (mem.outstanding() < CfgUe2.ring_outstanding && polls < 50_000) begin
    @(posedge clk);
    polls++;
  end
  repeat (100) @(posedge clk);
  reg_check(RegStatus, 32'h0000_0007, 32'h0, "STATUS with responses held under QUIESCE");
  reg_check(RegIrqStatus, 32'h3, 32'h0, "IRQ_STATUS before any OKAY");
  if (irq !== 1'b0) fail("interrupt before RING_WR advanced");

  mem.b_hold = 1'b0;
  polls = 0;
  forever begin
    reg_read(RegStatus, status);
    if (status[2] && mem.outstanding() != 0) fail("STATUS.IDLE with a burst outstanding");
    if (status[2] || polls > 20_000) break;
    polls++;
  end
  if (!status[2]) fail("STATUS.IDLE never rose under QUIESCE");
  if (mem.ring_wr != occ.hyps()) begin
    fail($sformatf("STATUS.IDLE with %0d of %0d records answered", mem.ring_wr, occ.hyps()));
  end
  wait_records(plan_records(plan));
  reg_check(RegIrqStatus, 32'h3, 32'h3, "IRQ_STATUS after the occasion");
  if (irq !== 1'b1) fail("no interrupt for RECORD and OCC_DONE");
  reg_write(RegIrqStatus, 32'h3);
  reg_write(RegIrqEnable, 32'h0);

  // an armed occasion waits for QUIESCE to clear
  occ = new();
  occ.noise(16);
  occ.random_set(16, 8, 0);
  plan.push_back(occ);
  wait_disarmed();
  program_set(occ.set);
  reg_write(RegCtrl, 32'h3);
  scoreboard.arm(occ);
  source.send(occ);
  repeat (300) @(posedge clk);
  reg_check(RegStatus, 32'h0000_0007, 32'h0000_0005, "armed and idle under QUIESCE");
  reg_write(RegCtrl, 32'h0);
  wait_records(plan_records(plan));
endtask

// targets of the dual-core build: N = 512 latency and the 64-hypothesis occasion
function automatic void report_measure_ue2();
  longint unsigned worst;
  longint unsigned longest;
  longint unsigned last_write;
  longint unsigned busy[MaxCores];
  int unsigned last_occ;
  worst = 0;
  longest = 0;
  busy = '{default: 0};
  last_occ = scoreboard.started.size() - 1;
  for (int o = 0; o <= int'(last_occ); o++) begin
    longint unsigned latency;
    latency = attempt_latency(o);
    if (latency > worst) worst = latency;
  end
  foreach (monitor.attempts[i]) begin
    longint unsigned length;
    length = monitor.attempts[i].stop - monitor.attempts[i].start + 1;
    if (scoreboard.started[monitor.attempts[i].occ_index].model.set.cand[0].level >= 4 &&
        length > longest)
      longest = length;
    if (monitor.attempts[i].occ_index == last_occ) busy[monitor.attempts[i].core] += length;
  end
  last_write = 0;
  foreach (monitor.writes[w]) begin
    if (monitor.writes[w].occ_index == last_occ && monitor.writes[w].cycle > last_write) begin
      last_write = monitor.writes[w].cycle;
    end
  end
  $display(
      "measured: N = 512 attempt length at most %0d cycles, at most %0d cycles from channel LLRs ready to attempt end (target 1,200)",
      longest, worst);
  $display(
      "measured: 64-hypothesis N = 512 occasion with T = 0 and K = %0d takes %0d cycles from start to its last record written on two cores (target 40,000)",
      scoreboard.started[last_occ].model.set.size[0].a + CrcLen, last_write + 1);
  $display("measured: in that occasion core 0 is idle %0d cycles and core 1 %0d cycles of %0d",
           last_write + 1 - busy[0], last_write + 1 - busy[1], last_write + 1);
  if (longest == 0 || worst == 0 || last_write == 0) fail("no attempt or record was measured");
  if (busy[0] == 0 || busy[1] == 0) fail("a core ran no attempt in the measured occasion");
  if (worst > 1200) fail($sformatf("N = 512 attempt took %0d cycles from its LLRs", worst));
  if (last_write + 1 > 40_000) fail("64-hypothesis occasion past 40,000 cycles");
endfunction

task automatic run_ue2_test(input string name);
  tb_occasion plan[$];
  case (name)
    "out_of_order": plan_out_of_order(plan);
    "ring_full": plan_ring_full(plan);
    "measure_ue2": plan_measure(plan);
    "registers_ue2": test_registers_ue2();
    "abort_core": test_abort_core();
    "ring_error": test_ring_error();
    "reset_ring": test_reset_ring();
    "quiesce_ue2": test_quiesce_ue2();
    "rv_abort_cores": test_rv_abort_cores();
    "rv_record_lanes": test_rv_record_lanes();
    "rv_ring_move": test_rv_ring_move();
    "rv_ring_take": test_rv_ring_take();
    "rv_rob_wait": test_rv_rob_wait();
    "rv_ring_retire": test_rv_ring_retire();
    "list_out_of_order": begin
      plan_out_of_order(plan);
      foreach (plan[i]) make_list(plan[i]);
    end
    default: $fatal(1, "unknown test %s", name);
  endcase
  if (plan.size() != 0) run_plan(plan, plan_records(plan));
  if (name == "measure_ue2") report_measure_ue2();
endtask

// cases of the review of the dual-core build

function automatic int rv_key(int level, int a);
  return 1000 * level + a;
endfunction

// first-attempt length and L_full of every code on LLRs that are all zero, for codes whose first
// attempt fails, keyed by rv_key
function automatic void rv_zero_codes(input ff_rnti_t [NumRnti-1:0] rnti, ref int length[int],
                                      ref int full[int]);
  int levels[5];
  levels = '{1, 2, 4, 8, 16};
  length.delete();
  full.delete();
  foreach (levels[l]) begin
    for (int a = AMin; a <= AMax; a++) begin
      ff_model_code code;
      ff_model_attempt at;
      ff_model_llrs_t y;
      byte zeros[$];
      code = new(levels[l], a);
      if (!code.valid) continue;
      repeat (code.e) zeros.push_back(8'sd0);
      ff_model_rate_recover(code, zeros, y);
      at = ff_model_decode(code, y, rnti, -1, 1);
      if (at.pass) continue;
      length[rv_key(levels[l], a)] = at.length;
      full[rv_key(levels[l], a)]   = code.l_full;
    end
  end
endfunction

// an occasion of all-zero LLRs, so that every attempt length follows from its code alone
function automatic tb_occasion rv_zero_occasion();
  tb_occasion occ;
  occ = new();
  repeat (NumCce / 4 * CceLlrs) occ.llr.push_back('0);
  occ.enable_rntis(NumRnti);
  return occ;
endfunction

// hypothesis 0 on core 0 and hypothesis 1 on core 1 end their first attempts in the same cycle te,
// and both retries would be cut in te + 1, which is ta
task automatic test_rv_abort_cores();
  tb_occasion plan[$];
  tb_occasion occ;
  ff_model_occasion m;
  ff_record_t seen[$];
  int length[int];
  int full[int];
  int unsigned index;
  int te;
  bit hit;

  occ = rv_zero_occasion();
  occ.set.retries = 1;
  rv_zero_codes(occ.set.rnti, length, full);
  hit = 1'b0;
  foreach (length[k0]) begin
    foreach (length[k1]) begin
      int p0;
      int p1;
      int deadline;
      if (hit) break;
      p0 = prep_cycles(LevelWidth'(k0 / 1000));
      p1 = prep_cycles(LevelWidth'(k1 / 1000));
      if (length[k0] != p1 + length[k1]) continue;
      te = p0 + length[k0];
      deadline = te + ff_model_min(full[k0], full[k1]);
      if (1 + p0 + full[k0] > deadline || 1 + p0 + p1 + full[k1] > deadline) continue;
      occ.set.deadline = cycle_t'(deadline);
      occ.set.size[0] = '{valid: 1'b1, a: AWidth'(k0 % 1000)};
      occ.set.size[1] = '{valid: 1'b1, a: AWidth'(k1 % 1000)};
      occ.set.cand[0] = '{level: LevelWidth'(k0 / 1000), start_cce: 7'd0, size_mask: 4'b0001};
      occ.set.cand[1] = '{level: LevelWidth'(k1 / 1000), start_cce: 7'd0, size_mask: 4'b0010};
      m = predict_ue2(occ);
      hit = 1'b1;
      for (int h = 0; h < 2; h++) begin
        hit &= m.hyps[h].record.status == StatusRetriesCut && m.hyps[h].write_cycle == te + 1 &&
            m.hyps[h].core == h;
      end
    end
    if (hit) break;
  end
  if (!hit) $fatal(1, "no pair of codes whose retries are cut on both cores in one cycle");
  $display("L %0d A %0d on core 0 and L %0d A %0d on core 1 end in cycle %0d, DEADLINE %0d",
           occ.set.cand[0].level, occ.set.size[0].a, occ.set.cand[1].level, occ.set.size[1].a, te,
           occ.set.deadline);
  plan.push_back(occ);
  plan.push_back(rv_noise_occasion(4, 2, 24, 2));
  rv_run_abort(plan, te + 1, index);

  for (int h = 0; h < 2; h++) begin
    rv_records(occ.number, h, seen);
    if (seen.size() != 1 || seen[0].status != StatusAborted || seen[0].cycle != cycle_t'(te + 1))
    begin
      fail($sformatf("hypothesis %0d should have one ABORTED record written in cycle %0d", h, te + 1
           ));
    end
    if (rv_attempts(index, h) != 1) fail($sformatf("hypothesis %0d made more than one attempt", h));
  end
  foreach (monitor.attempts[i]) begin
    if (monitor.attempts[i].occ_index == index && monitor.attempts[i].core != monitor.attempts[i].hyp)
    begin
      fail($sformatf(
           "hypothesis %0d ran on core %0d", monitor.attempts[i].hyp, monitor.attempts[i].core));
    end
  end
  if (count_status(StatusRetriesCut) != 0) fail("a retry was cut in the abort cycle");
endtask

// both cores' verdicts, a skip at dispatch and the prep stage's INVALID record written in one cycle
// x, of which the monitor shows core 0's record only
task automatic test_rv_record_lanes();
  tb_occasion plan[$];
  tb_occasion occ;
  ff_model_occasion m;
  ff_record_t seen[$];
  int length[int];
  int full[int];
  int levels[5];
  int unsigned index;
  int x;
  int shown;
  bit hit;

  levels = '{1, 2, 4, 8, 16};
  occ = rv_zero_occasion();
  rv_zero_codes(occ.set.rnti, length, full);
  hit = 1'b0;

  // prep of h0, h1, h2 and h3 back to back, h2 and h3 in the second sets, and h4 decided in x:
  // len(h1) = P(h2) + P(h3) and len(h0) = P(h1) + len(h1)
  foreach (length[k1]) begin
    foreach (levels[l2]) begin
      foreach (levels[l3]) begin
        foreach (length[k0]) begin
          int p0;
          int p1;
          int p2;
          int p3;
          int deadline;
          int k2;
          if (hit) break;
          p0 = prep_cycles(LevelWidth'(k0 / 1000));
          p1 = prep_cycles(LevelWidth'(k1 / 1000));
          p2 = prep_cycles(LevelWidth'(levels[l2]));
          p3 = prep_cycles(LevelWidth'(levels[l3]));
          if (length[k1] != p2 + p3 || length[k0] != p1 + length[k1]) continue;
          x = p0 + length[k0] + 1;
          deadline = ff_model_max(1 + p0 + full[k0], 1 + p0 + p1 + full[k1]);

          // h2 with the longest L_full at its level, so that it does not fit in x
          k2 = -1;
          foreach (full[k]) begin
            if (k / 1000 == levels[l2] && (k2 < 0 || full[k] > full[k2])) k2 = k;
          end
          if (k2 < 0 || x + full[k2] <= deadline) continue;
          occ.set.deadline = cycle_t'(deadline);
          occ.set.size[0] = '{valid: 1'b1, a: AWidth'(k0 % 1000)};
          occ.set.size[1] = '{valid: 1'b1, a: AWidth'(k1 % 1000)};
          occ.set.size[2] = '{valid: 1'b1, a: AWidth'(k2 % 1000)};
          occ.set.size[3] = '{valid: 1'b1, a: AWidth'(k2 % 1000)};
          occ.set.cand[0] = '{
              level: LevelWidth'(k0 / 1000),
              start_cce: 7'd0,
              size_mask: 4'b0001
          };
          occ.set.cand[1] = '{
              level: LevelWidth'(k1 / 1000),
              start_cce: 7'd0,
              size_mask: 4'b0010
          };
          occ.set.cand[2] = '{
              level: LevelWidth'(levels[l2]),
              start_cce: 7'd0,
              size_mask: 4'b0100
          };
          occ.set.cand[3] = '{
              level: LevelWidth'(levels[l3]),
              start_cce: 7'd0,
              size_mask: 4'b1000
          };
          occ.set.cand[4] = '{level: 5'd3, start_cce: 7'd0, size_mask: 4'b0001};
          m = predict_ue2(occ);
          hit = m.hyps[0].core == 0 && m.hyps[1].core == 1 && m.hyps[2].core == 0 &&
              m.hyps[0].write_cycle == x && m.hyps[1].write_cycle == x &&
              m.hyps[2].record.status == StatusSkipped && m.hyps[2].write_cycle == x &&
              m.hyps[4].record.status == StatusInvalid && m.hyps[4].write_cycle == x;
        end
      end
    end
    if (hit) break;
  end
  if (!hit) $fatal(1, "no set of codes that writes four records in one cycle");
  $display("records of hypotheses 0, 1, 2 and 4 written in cycle %0d", x);
  plan.push_back(occ);
  index = monitor.starts.size();
  run_plan(plan, plan_records(plan));

  // the completion cycles place every write in x
  for (int h = 0; h < 5; h++) begin
    int write;
    if (h == 3) continue;
    rv_records(occ.number, h, seen);
    if (seen.size() != 1) begin
      fail($sformatf("hypothesis %0d has %0d records", h, seen.size()));
      continue;
    end
    write = int'(seen[0].cycle) + (seen[0].status inside {StatusFound, StatusFailed});
    if (write != x) fail($sformatf("hypothesis %0d written in cycle %0d, not %0d", h, write, x));
  end

  // one write shown in x, core 0's, and none of the others later
  shown = 0;
  foreach (monitor.writes[w]) begin
    if (monitor.writes[w].occ_index != index) continue;
    if (monitor.writes[w].cycle == longint'(x)) begin
      shown++;
      if (monitor.writes[w].hyp != 0)
        fail($sformatf("cycle %0d shows hypothesis %0d", x, monitor.writes[w].hyp));
    end
    if (monitor.writes[w].hyp inside {1, 2, 4}) begin
      fail($sformatf(
           "the write of hypothesis %0d is shown in cycle %0d",
           monitor.writes[w].hyp,
           monitor.writes[w].cycle
           ));
    end
  end
  if (shown != 1) fail($sformatf("%0d writes shown in cycle %0d", shown, x));
endtask

// the ring moved out of a range that fails every burst, once RING_ERROR had been cleared and the
// failed record had failed again, with the moves refused while a response is awaited
task automatic test_rv_ring_move();
  tb_occasion plan[$];
  tb_occasion occ;
  logic [31:0] failing;
  logic [31:0] moved;
  longint unsigned number;
  int unsigned failed;
  int unsigned first_issue;
  int unsigned pointer;
  int unsigned polls;

  // a first occasion read in full, so RING_WR equals RING_RD
  occ = new();
  occ.noise(8);
  occ.random_set(8, 5, 0);
  plan.push_back(occ);
  run_plan(plan, plan_records(plan));
  while (mem.outstanding() != 0) @(posedge clk);

  failing = 32'h9000_0000;
  mem.fail_range(failing, ring_records() * RecordBits / 8, 2'b11);
  reg_write(RegRingBase, failing);
  ring_base = failing;

  occ = new();
  occ.noise(2);
  occ.enable_rntis(2);
  occ.set.size[0] = '{valid: 1'b1, a: 8'd40};
  for (int c = 0; c < 6; c++) begin
    occ.set.cand[c] = '{level: c < 4 ? 5'd3 : 5'd1, start_cce: 7'(c % 2), size_mask: 4'b0001};
  end
  plan.push_back(occ);
  failed = mem.resp_count[3];
  fork
    arm_all(plan, 1);
    source.send(occ);
  join

  // the first burst fails, and the second one's response changes nothing
  polls = 0;
  while ((mem.resp_count[3] == failed || mem.outstanding() != 0) && polls < 20_000) begin
    @(posedge clk);
    polls++;
  end
  if (mem.resp_count[3] == failed) fail("no burst into the failing range was answered");
  reg_check(RegErr, 32'(1) << ErrRing, 32'(1) << ErrRing, "RING_ERROR after the first failure");
  pointer = ring_rd;
  reg_check(RegRingWr, 32'hFFFF_FFFF, 32'(pointer), "RING_WR after the first failure");

  // cleared once: the failed record fails again, and the next burst's response is held back
  number = mem.aw_accepted + 1;
  mem.hold_response(number, '1);
  failed = mem.resp_count[3];
  reg_write(RegErr, 32'(1) << ErrRing);
  polls = 0;
  while ((mem.resp_count[3] == failed || mem.outstanding() != 1 || mem.aw_accepted <= number) &&
         polls < 20_000) begin
    @(posedge clk);
    polls++;
  end
  if (mem.outstanding() != 1 || mem.aw_accepted <= number) begin
    fail("no failed burst with the next one still outstanding");
  end
  reg_check(RegErr, 32'(1) << ErrRing, 32'(1) << ErrRing, "RING_ERROR after the second failure");

  // a response is awaited, so no move yet
  moved = 32'h8000_8000;
  reg_write(RegRingBase, moved, 1'b1);
  reg_write(RegRingSize, 32'd4, 1'b1);
  reg_check(RegRingBase, 32'hFFFF_FFFF, failing, "RING_BASE after a refused move");
  mem.hold_response(number, 0);
  while (mem.outstanding() != 0) @(posedge clk);

  // RING_ERROR set, records staged and every response in: the move is accepted, and the staged
  // records are issued into the new ring from slot RING_WR once RING_ERROR is cleared
  ring_log_size = 4;
  mem.fill(moved, ring_records() * RecordBits / 8, RingPoison);
  reg_write(RegRingBase, moved);
  reg_write(RegRingSize, 32'(ring_log_size));
  ring_base = moved;
  reg_check(RegRingWr, 32'hFFFF_FFFF, 32'(pointer), "RING_WR after the move");
  first_issue = mem.issue_addr.size();
  reg_write(RegErr, 32'(1) << ErrRing);
  wait_records(plan_records(plan));
  while (mem.outstanding() != 0) @(posedge clk);

  if (mem.issue_addr.size() - first_issue != occ.hyps()) begin
    fail($sformatf(
         "%0d bursts into the new ring for %0d records",
         mem.issue_addr.size() - first_issue,
         occ.hyps()
         ));
  end
  for (int i = int'(first_issue); i < mem.issue_addr.size(); i++) begin
    logic [31:0] want;
    want = moved + 32'(RecordBits / 8) * 32'((pointer + i - first_issue) % ring_records());
    if (mem.issue_addr[i] != want) begin
      fail($sformatf(
           "burst %0d after the move at %08h, expected %08h",
           i - first_issue,
           mem.issue_addr[i],
           want
           ));
    end
  end
endtask

// one record taken by the writer in a known cycle c, with RING_WR equal to RING_RD and nothing
// staged before, and RING_BASE written in cycle c + offset
task automatic rv_take_and_move(input int offset);
  tb_occasion single;
  ff_model_occasion m;
  logic [31:0] previous_base;
  logic [31:0] moved;
  logic [31:0] want;
  longint unsigned start;
  longint unsigned take;
  int unsigned index;
  int unsigned pointer;
  int unsigned first_issue;
  int unsigned records;
  int write;
  logic error;
  bit done;

  reader_on = 1'b0;
  while (reg_busy || mem.outstanding() != 0) @(posedge clk);
  pointer = ring_rd;
  records = scoreboard.records_read;

  // the record is written in cycle `write`, retires in the next cycle and is offered, and taken,
  // two cycles after that
  single = rv_noise_occasion(1, 1, 40, 0);
  m = predict_ue2(single);
  write = m.hyps[0].write_cycle;
  previous_base = ring_base;
  moved = ring_base + 32'h4000;
  mem.fill(moved, ring_records() * RecordBits / 8, RingPoison);
  index = monitor.starts.size();
  first_issue = mem.issue_addr.size();
  fork
    begin
      arm(single, done);
      source.send(single);
    end
    begin
      wait_start(index, start);
      take = start + longint'(write + 3);
      write_at(RegRingBase, moved, take + longint'(offset), error);
      if (offset == 0 && error) fail("RING_BASE written in the cycle of the take was refused");
      if (offset != 0 && !error) fail("RING_BASE written with a record staged was accepted");
      if (!error) ring_base = moved;
    end
  join
  reader_on = 1'b1;
  wait_records(records + 1);

  if (monitor.retires[$] != start + longint'(write + 1)) begin
    fail($sformatf(
         "the record retired in occasion cycle %0d, not %0d", monitor.retires[$] - start, write + 1
         ));
  end
  if (mem.issue_addr.size() != first_issue + 1) begin
    fail($sformatf("%0d bursts for one record", mem.issue_addr.size() - first_issue));
    return;
  end
  want = (error ? previous_base : moved) + 32'(RecordBits / 8) * 32'(pointer % ring_records());
  $display("RING_BASE written in cycle c + %0d (%s), the burst issued in c + %0d at %08h", offset,
           error ? "refused" : "accepted", mem.issue_cycle[first_issue] - take,
           mem.issue_addr[first_issue]);
  if (mem.issue_cycle[first_issue] <= take) fail("the burst was issued in the take cycle");
  if (mem.issue_addr[first_issue] != want) begin
    fail($sformatf("the burst went to %08h, not to %08h", mem.issue_addr[first_issue], want));
  end
endtask

// RING_BASE written in the take cycle is accepted and the record goes to the new ring, and in the
// cycle after it is refused and the record stays in the old one
task automatic test_rv_ring_take();
  tb_occasion plan[$];
  tb_occasion occ;
  occ = new();
  occ.noise(8);
  occ.random_set(8, 5, 0);
  plan.push_back(occ);
  run_plan(plan, plan_records(plan));
  rv_take_and_move(0);
  rv_take_and_move(1);
endtask

// every retire of one occasion of INVALID records from the ring sink's timing: a record taken in
// cycle c frees the duplicate check from c + 1, and an entry freed by a response in cycle r takes
// the next record from r + 1
task automatic test_rv_ring_retire();
  tb_occasion occ;
  ff_record_t seen[$];
  longint unsigned start;
  int unsigned index;
  int unsigned first_retire;
  int unsigned first_response;
  int retire[$];
  int write[$];
  int response[$];
  string text;

  occ = new();
  occ.noise(1);
  occ.enable_rntis(2);
  occ.set.size[0] = '{valid: 1'b1, a: 8'd40};
  for (int c = 0; c < 16; c++)
    occ.set.cand[c] = '{level: 5'd3, start_cce: 7'd0, size_mask: 4'b0001};
  index = monitor.starts.size();
  first_retire = monitor.retires.size();
  first_response = mem.response_cycle.size();
  run_plan('{occ}, scoreboard.records_read + occ.hyps());
  while (mem.outstanding() != 0) @(posedge clk);
  start = monitor.starts[index].cycle;

  for (int h = 0; h < int'(occ.hyps()); h++) begin
    rv_records(occ.number, h, seen);
    if (seen.size() != 1) begin
      fail($sformatf("hypothesis %0d has %0d records", h, seen.size()));
      return;
    end
    write.push_back(int'(seen[0].cycle));
    response.push_back(int'(mem.response_cycle[first_response+h] - start));
  end
  retire.push_back(write[0] + 1);
  for (int h = 0; h < int'(occ.hyps()) - 1; h++) begin
    int take;
    take = retire[h] + 2;
    if (h >= int'(CfgUe2.ring_outstanding)) begin
      take = ff_model_max(take, response[h-CfgUe2.ring_outstanding] + 1);
    end
    retire.push_back(ff_model_max(take + 1, write[h+1] + 1));
  end

  text = "";
  foreach (retire[h]) begin
    longint unsigned seen_at;
    seen_at = monitor.retires[first_retire+h] - start;
    text = {text, $sformatf(" %0d/%0d", seen_at, response[h])};
    if (seen_at != longint'(retire[h])) begin
      fail($sformatf(
           "hypothesis %0d retired in cycle %0d, the sink's timing gives %0d", h, seen_at, retire[h]
           ));
    end
  end
  $display("retire and response cycles:%s", text);
endtask

// hypothesis 0 retries long while 1 to 7 are written behind it, so 8 to 10 wait for its record to
// retire and the reorder buffer never holds more than 8
task automatic test_rv_rob_wait();
  tb_occasion plan[$];
  tb_occasion occ;
  ff_model_occasion m;
  ff_record_t seen[$];
  longint unsigned start;
  longint unsigned first_retire;
  int unsigned index;
  int prep_cycle[int];
  int last_written;
  int draws;

  draws = 0;
  do begin
    occ = new();
    occ.noise(24);
    occ.enable_rntis(NumRnti);
    occ.set.retries = MaxRetries;
    occ.set.size[0] = '{valid: 1'b1, a: 8'd140};
    occ.set.size[1] = '{valid: 1'b1, a: 8'd40};
    occ.set.cand[0] = '{level: 5'd8, start_cce: 7'd0, size_mask: 4'b0001};
    for (int c = 1; c <= 10; c++) begin
      occ.set.cand[c] = '{level: 5'd1, start_cce: 7'(7 + c), size_mask: 4'b0010};
      rv_put_dci(occ, c, 1, $urandom_range(NumRnti - 1), rv_payload(40));
    end
    m = predict_ue2(occ);
    draws++;
  end while (!(m.hyps[0].made == MaxRetries + 1 && m.hyps[8].prep_start > m.hyps[0].write_cycle) &&
             draws < 20);
  if (m.hyps[8].prep_start <= m.hyps[0].write_cycle) $fatal(1, "hypothesis 8 does not wait");
  occ.must_find = 1'b1;
  plan.push_back(occ);
  index = monitor.starts.size();
  run_plan(plan, plan_records(plan));
  start = monitor.starts[index].cycle;

  // at every prep start fewer than 8 records were held, a retire counting in its own cycle
  foreach (monitor.preps[p]) begin
    int held;
    if (monitor.preps[p].occ_index != index) continue;
    prep_cycle[monitor.preps[p].hyp] = int'(monitor.preps[p].cycle);
    held = 0;
    foreach (monitor.preps[q]) begin
      held += monitor.preps[q].occ_index == index && monitor.preps[q].cycle < monitor.preps[p].cycle;
    end
    foreach (monitor.retires[r]) begin
      held -= monitor.retires[r] >= start && monitor.retires[r] < start + monitor.preps[p].cycle;
    end
    if (held >= int'(ModelRobDepth)) begin
      fail($sformatf("prep of hypothesis %0d with %0d records held", monitor.preps[p].hyp, held));
    end
  end

  // the case: 1 to 7 written before 0, and 8 prepped only after 0 retired
  last_written = 0;
  for (int h = 1; h <= 7; h++) begin
    rv_records(occ.number, h, seen);
    if (seen.size() == 1 && int'(seen[0].cycle) > last_written) last_written = int'(seen[0].cycle);
  end
  rv_records(occ.number, 0, seen);
  first_retire = 0;
  foreach (monitor.retires[r]) begin
    if (first_retire == 0 && monitor.retires[r] >= start) first_retire = monitor.retires[r];
  end
  $display(
      "hypothesis 0 completes in cycle %0d, 1 to 7 by cycle %0d, 0 retires in %0d, 8 prepped in %0d",
      seen[0].cycle, last_written, first_retire - start, prep_cycle[8]);
  if (seen.size() != 1 || int'(seen[0].cycle) <= last_written) begin
    fail("hypothesis 0 did not end after hypotheses 1 to 7");
  end
  if (!prep_cycle.exists(8) || start + longint'(prep_cycle[8]) <= first_retire) begin
    fail("hypothesis 8 was prepped before hypothesis 0 retired");
  end
endtask
