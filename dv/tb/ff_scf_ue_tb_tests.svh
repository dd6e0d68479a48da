// scenarios of ff_scf_ue_tb, selected by +TEST=name

// occasions of the vector files, back to back
function automatic void plan_vectors(inout tb_occasion plan[$]);
  bit first_only;
  bit must_find;
  need_vectors();
  plan = vectors;
  first_only = $test$plusargs("FIRST_CAND_ONLY");
  must_find = $test$plusargs("MUST_FIND");
  foreach (plan[i]) begin
    plan[i].must_find = must_find;
    if (first_only) begin
      for (int c = 1; c < NumCand; c++) plan[i].set.cand[c] = '0;
    end
  end
endfunction

// the transmitted RNTI moved to each index in turn, then left disabled
function automatic void plan_rnti(inout tb_occasion plan[$]);
  tb_occasion file[$];
  need_vectors();
  file = vectors;
  for (int i = 0; i < NumRnti; i++) begin
    tb_occasion occ;
    ff_rnti_t   sent;
    occ = file[0].copy();
    for (int c = 1; c < NumCand; c++) occ.set.cand[c] = '0;
    sent = occ.set.rnti[0];
    occ.set.rnti[0] = occ.set.rnti[i];
    occ.set.rnti[i] = sent;
    occ.word[0][0].rnti_idx = i;
    occ.must_find = 1'b1;
    plan.push_back(occ);
  end

  // the sent RNTI disabled, so the mask empties
  begin
    tb_occasion occ;
    occ = file[0].copy();
    occ.set.rnti[0].enable = 1'b0;
    plan.push_back(occ);
  end

  // only one RNTI, not the sent one
  begin
    tb_occasion occ;
    occ = file[0].copy();
    for (int i = 0; i < NumRnti; i++) occ.set.rnti[i].enable = i == 5;
    plan.push_back(occ);
  end
endfunction

// noise-only occasions of random candidates

function automatic void plan_noise(inout tb_occasion plan[$]);
  int unsigned count;
  if (!$value$plusargs("OCCASIONS=%d", count)) count = 6;
  for (int i = 0; i < int'(count); i++) begin
    tb_occasion  occ;
    int unsigned cces;
    occ  = new();
    cces = $urandom_range(NumCce, 16);
    occ.noise(cces);
    occ.random_set(cces, $urandom_range(20, 1), 10);
    plan.push_back(occ);
  end
endfunction

// model run of one occasion as planned, with an ideal sink, to place deadlines
function automatic ff_model_occasion predict(tb_occasion occ);
  ff_model_occasion m;
  int retire[$];
  int finish;
  m = new();
  m.num_cce = occ.llr.size() / CceLlrs;
  if (m.num_cce > NumCce) m.num_cce = NumCce;
  for (int i = 0; i < m.num_cce * CceLlrs; i++) m.llr[i] = byte'($signed(occ.llr[i]));
  m.set  = occ.set;
  finish = ff_model_run_occasion(m, retire, 2_000_000, TbCfg.num_cores);
  return m;
endfunction

// noise occasion of hypotheses with long and short attempts
function automatic tb_occasion deadline_occasion();
  tb_occasion  occ;
  int unsigned sizes[4] = '{140, 12, 64, 40};
  occ = new();
  occ.noise(32, 3);
  occ.enable_rntis(8);
  for (int z = 0; z < NumSizes; z++) begin
    occ.set.size[z].valid = 1'b1;
    occ.set.size[z].a = AWidth'(sizes[z]);
  end
  occ.set.cand[0] = '{level: 5'd16, start_cce: 7'd0, size_mask: 4'b0001};
  occ.set.cand[1] = '{level: 5'd4, start_cce: 7'd4, size_mask: 4'b0010};
  occ.set.cand[2] = '{level: 5'd8, start_cce: 7'd8, size_mask: 4'b1111};
  occ.set.cand[3] = '{level: 5'd2, start_cce: 7'd2, size_mask: 4'b0101};
  occ.set.cand[4] = '{level: 5'd16, start_cce: 7'd16, size_mask: 4'b0001};
  return occ;
endfunction

function automatic void plan_deadline(inout tb_occasion plan[$]);
  ff_model_occasion m;
  tb_occasion base;
  int last;
  base = deadline_occasion();
  m = predict(base);
  last = m.hyps.size() - 1;
  foreach (m.hyps[h]) begin
    $display("unbounded: hyp %0d L %0d A %0d prep %0d start %0d last %0d full %0d", h,
             m.hyps[h].level, m.hyps[h].a, m.hyps[h].prep_start, m.hyps[h].attempt_start,
             m.hyps[h].attempt_last, m.hyps[h].code.l_full);
  end

  // first hypothesis one cycle short, then exactly fitting
  for (int slack = -1; slack <= 0; slack++) begin
    tb_occasion occ;
    occ = base.copy();
    occ.set.deadline = cycle_t'(m.hyps[0].attempt_start + m.hyps[0].code.l_full + slack);
    plan.push_back(occ);
  end

  // last hypothesis one cycle short, then exactly fitting
  for (int slack = -1; slack <= 0; slack++) begin
    tb_occasion occ;
    occ = base.copy();
    occ.set.deadline = cycle_t'(m.hyps[last].attempt_start + m.hyps[last].code.l_full + slack);
    plan.push_back(occ);
  end

  // deadline passed in the prep stage, and at zero
  begin
    tb_occasion occ;
    occ = base.copy();
    occ.set.deadline = cycle_t'(m.hyps[2].prep_start + 1);
    plan.push_back(occ);
    occ = base.copy();
    occ.set.deadline = '0;
    plan.push_back(occ);
  end
  plan.push_back(base.copy());
endfunction

// every rule that makes a hypothesis invalid
function automatic void plan_invalid(inout tb_occasion plan[$]);
  tb_occasion occ;
  occ = new();
  occ.noise(8);
  occ.enable_rntis(2);
  occ.set.size[0] = '{valid: 1'b1, a: 8'd40};
  occ.set.size[1] = '{valid: 1'b0, a: 8'd40};
  occ.set.size[2] = '{valid: 1'b1, a: 8'd85};
  occ.set.size[3] = '{valid: 1'b1, a: 8'd84};
  occ.set.cand[0] = '{level: 5'd3, start_cce: 7'd0, size_mask: 4'b0001};
  occ.set.cand[1] = '{level: 5'd0, start_cce: 7'd0, size_mask: 4'b0001};
  occ.set.cand[2] = '{level: 5'd12, start_cce: 7'd0, size_mask: 4'b0001};
  occ.set.cand[3] = '{level: 5'd8, start_cce: 7'd1, size_mask: 4'b0001};
  occ.set.cand[4] = '{level: 5'd4, start_cce: 7'd4, size_mask: 4'b0011};
  occ.set.cand[5] = '{level: 5'd1, start_cce: 7'd7, size_mask: 4'b1101};
  occ.set.cand[6] = '{level: 5'd16, start_cce: 7'd0, size_mask: 4'b0001};
  occ.set.cand[7] = '{level: 5'd2, start_cce: 7'd8, size_mask: 4'b0001};
  occ.set.cand[8] = '{level: 5'd31, start_cce: 7'd0, size_mask: 4'b0001};
  occ.set.cand[9] = '{level: 5'd2, start_cce: 7'd6, size_mask: 4'b0100};
  plan.push_back(occ);
endfunction

// arm refusals and PSLVERR cases, then an occasion that still decodes
task automatic test_registers();
  tb_occasion plan[$];
  tb_occasion occ;
  logic [31:0] data;
  logic error;
  int unsigned waits;
  bit done;
  ff_set_t big;

  reg_check(RegId, 32'hFFFF_FFFF, IdValue, "ID");
  reg_check(RegBuild, 32'h00FF_FF07, 32'h0008_2001, "BUILD");
  reg_check(RegDeadline, 32'hFFFF_FFFF, 32'h000F_FFFF, "DEADLINE reset");
  reg_check(RegStatus, 32'h0000_00F7, 32'h0, "STATUS reset");

  // unmapped, read-only and bad strobes
  reg_write(12'h030, 32'h1, 1'b1);
  reg_read(12'h030, data, 1'b1);
  reg_read(12'h300, data, 1'b1);
  reg_write(RegId, 32'h0, 1'b1);
  reg_write(RegStatus, 32'h0, 1'b1);
  reg_write(RegHypCount, 32'h0, 1'b1);
  reg_write(RegRecord, 32'h0, 1'b1);
  apb.access(1'b1, RegRetries, 32'h3, 4'b0111, data, error, waits);
  if (!error) fail("write with PSTRB 0111 accepted");
  reg_check(RegRetries, 32'hF, 32'h0, "RETRIES after a refused strobe");
  reg_write(RegRetries, 32'd9, 1'b1);
  reg_write(RegRetries, 32'd8);
  reg_check(RegRetries, 32'hF, 32'd8, "RETRIES");

  // MODE keeps bit 0 and LIST_STOP only
  reg_check(RegMode, 32'hFFFF_FFFF, {ListStopReset, 16'h0}, "MODE reset");
  reg_write(RegMode, 32'hFFFF_FFFF);
  reg_check(RegMode, 32'hFFFF_FFFF, 32'hFFFF_0001, "MODE with every bit written");
  apb.access(1'b1, RegMode, 32'h0, 4'b0001, data, error, waits);
  if (!error) fail("MODE write with PSTRB 0001 accepted");
  reg_check(RegMode, 32'hFFFF_FFFF, 32'hFFFF_0001, "MODE after a refused strobe");
  reg_write(RegMode, 32'h2);
  reg_check(RegMode, 32'hFFFF_FFFF, 32'h0, "MODE with bit 1 written");
  reg_write(RegMode, {ListStopReset, 16'h0});
  reg_write(RegSize, {1'b1, 23'h0, 8'd11}, 1'b1);
  reg_write(RegSize, {1'b1, 23'h0, 8'd141}, 1'b1);
  reg_write(RegSize, {1'b0, 23'h0, 8'd141});
  reg_check(RegSize, 32'h8000_00FF, {1'b0, 23'h0, 8'd141}, "SIZE 0 invalid entry");
  reg_read(RegRecord, data, 1'b1);
  reg_read(RegRecord + 12'h1C, data, 1'b1);
  err_caused[ErrFifoEmpty] = 1'b1;
  reg_write(RegAbort, 32'h0);
  err_caused[ErrAbortIgnored] = 1'b1;
  reg_check(RegAbort, 32'hFFFF_FFFF, 32'h0, "ABORT reads zero");
  working.retries = 8;
  working.size[0] = '{valid: 1'b0, a: 8'd141};

  // refused arms: no RNTI enabled, then more than 64 hypotheses
  reg_write(RegCtrl, 32'h1, 1'b1);
  err_caused[ErrArmRefused] = 1'b1;
  big = '0;
  big.deadline = 20'hFFFFF;
  big.rnti[3] = '{enable: 1'b1, rnti: 16'hBEEF};
  big.size[0] = '{valid: 1'b1, a: 8'd40};
  for (int c = 0; c < 17; c++) big.cand[c] = '{level: 5'd8, start_cce: 7'd0, size_mask: 4'hF};
  program_set(big);
  reg_check(RegHypCount, 32'h1FF, 32'd68, "HYP_COUNT of 68");
  reg_write(RegCtrl, 32'h1, 1'b1);
  reg_check(RegStatus, 32'h1, 32'h0, "ARMED after refusal");

  // ERR is write-one-to-clear
  reg_check(RegErr, 32'h7F, 32'(err_caused), "ERR before clearing");
  reg_write(RegErr, 32'(1 << ErrAbortIgnored));
  err_caused[ErrAbortIgnored] = 1'b0;
  reg_check(RegErr, 32'h7F, 32'(err_caused), "ERR after clearing one bit");

  // armed: a second arm and every working-set write refused
  occ = new();
  occ.noise(8);
  occ.enable_rntis(3);
  occ.set.retries = 2;
  occ.set.size[0] = '{valid: 1'b1, a: 8'd40};
  occ.set.cand[0] = '{level: 5'd8, start_cce: 7'd0, size_mask: 4'b0001};
  occ.set.cand[1] = '{level: 5'd4, start_cce: 7'd4, size_mask: 4'b0001};
  arm(occ, done);
  reg_check(RegStatus, 32'h1, 32'h1, "ARMED");
  reg_write(RegCtrl, 32'h1, 1'b1);
  reg_write(RegRetries, 32'd1, 1'b1);
  reg_write(RegDeadline, 32'd100, 1'b1);
  reg_write(RegMode, 32'd1, 1'b1);
  reg_write(RegSize + 12'h4, {1'b1, 23'h0, 8'd64}, 1'b1);
  reg_write(RegRnti + 12'h1C, {1'b1, 15'h0, 16'h1234}, 1'b1);
  reg_write(RegCand + 12'hFC, 32'h0001_0008, 1'b1);
  reg_check(RegRetries, 32'hF, 32'd2, "RETRIES kept while armed");
  reg_check(RegDeadline, 32'hF_FFFF, 32'hF_FFFF, "DEADLINE kept while armed");
  reg_check(RegMode, 32'hFFFF_FFFF, {ListStopReset, 16'h0}, "MODE kept while armed");
  reg_check(RegSize + 12'h4, 32'h8000_00FF, 32'h0, "SIZE 1 kept while armed");
  reg_check(RegCand + 12'hFC, 32'hFFFF_FFFF, 32'h0, "CAND 63 kept while armed");
  plan.push_back(occ);
  fork
    source.send(occ);
  join
  wait_records(plan_records(plan));
endtask

// stream errors, each followed by occasions that must decode as loaded
function automatic void plan_stream_errors(inout tb_occasion plan[$]);
  tb_occasion occ;

  // stray beats before any occasion
  occ = new();
  occ.no_first = 1'b1;
  occ.noise(1);
  plan.push_back(occ);

  // partial last CCE
  occ = new();
  occ.noise(5);
  repeat (60) occ.llr.push_back(llr_in_t'($urandom));
  occ.enable_rntis(4);
  occ.set.size[0] = '{valid: 1'b1, a: 8'd40};
  occ.set.cand[0] = '{level: 5'd4, start_cce: 7'd0, size_mask: 4'b0001};
  occ.set.cand[1] = '{level: 5'd1, start_cce: 7'd4, size_mask: 4'b0001};
  occ.set.cand[2] = '{level: 5'd1, start_cce: 7'd5, size_mask: 4'b0001};
  occ.set.cand[3] = '{level: 5'd2, start_cce: 7'd4, size_mask: 4'b0001};
  plan.push_back(occ);

  // more than 96 CCEs
  occ = new();
  occ.noise(99);
  occ.enable_rntis(2);
  occ.set.size[1] = '{valid: 1'b1, a: 8'd64};
  occ.set.cand[0] = '{level: 5'd16, start_cce: 7'd80, size_mask: 4'b0010};
  occ.set.cand[1] = '{level: 5'd1, start_cce: 7'd95, size_mask: 4'b0010};
  occ.set.cand[2] = '{level: 5'd1, start_cce: 7'd96, size_mask: 4'b0010};
  occ.set.cand[3] = '{level: 5'd2, start_cce: 7'd96, size_mask: 4'b0010};
  plan.push_back(occ);

  // exactly 96 CCEs, no error
  occ = new();
  occ.noise(96);
  occ.enable_rntis(1);
  occ.set.size[2] = '{valid: 1'b1, a: 8'd12};
  occ.set.cand[0] = '{level: 5'd16, start_cce: 7'd80, size_mask: 4'b0100};
  plan.push_back(occ);

  // stray beats between occasions
  occ = new();
  occ.no_first = 1'b1;
  occ.noise(2);
  plan.push_back(occ);

  // no TLAST, closed by the next first beat
  occ = new();
  occ.noise(6);
  repeat (20) occ.llr.push_back(llr_in_t'($urandom));
  occ.no_last = 1'b1;
  occ.enable_rntis(8);
  occ.set.size[0] = '{valid: 1'b1, a: 8'd12};
  occ.set.cand[0] = '{level: 5'd4, start_cce: 7'd0, size_mask: 4'b0001};
  occ.set.cand[1] = '{level: 5'd2, start_cce: 7'd5, size_mask: 4'b0001};
  occ.set.cand[2] = '{level: 5'd1, start_cce: 7'd6, size_mask: 4'b0001};
  plan.push_back(occ);

  occ = new();
  occ.noise(16);
  occ.random_set(16, 8, 0);
  plan.push_back(occ);
endfunction

// DR-1: deadline-cut occasions back to back, then a normal one
function automatic void plan_deadline_cut(inout tb_occasion plan[$]);
  for (int i = 0; i < 4; i++) begin
    tb_occasion occ;
    occ = new();
    occ.noise(32);
    occ.enable_rntis(8);
    occ.set.size[0] = '{valid: 1'b1, a: 8'd140};
    occ.set.size[1] = '{valid: 1'b1, a: 8'd40};
    for (int c = 0; c < 12; c++) begin
      occ.set.cand[c] = '{level: 5'd16, start_cce: 7'(16 * (c % 2)), size_mask: 4'b0011};
    end
    occ.set.deadline = i < 3 ? cycle_t'(400 + 150 * i) : 20'hFFFFF;
    plan.push_back(occ);
  end
endfunction

// DR-1: an all-invalid occasion after a short stream, one with no hypotheses, then normal ones
function automatic void plan_all_invalid(inout tb_occasion plan[$]);
  tb_occasion occ;
  occ = new();
  occ.noise(2);
  occ.enable_rntis(1);
  occ.set.size[0] = '{valid: 1'b1, a: 8'd40};
  for (int c = 0; c < 6; c++)
  occ.set.cand[c] = '{level: 5'd4, start_cce: 7'(c), size_mask: 4'b0001};
  plan.push_back(occ);

  occ = new();
  occ.noise(3);
  occ.enable_rntis(1);
  plan.push_back(occ);

  for (int i = 0; i < 2; i++) begin
    occ = new();
    occ.noise(24);
    occ.random_set(24, 10, 0);
    plan.push_back(occ);
  end
endfunction

// DR-6: slow reader with occasions queued, 13 hypotheses then 64 with other sizes
function automatic void plan_slow_reader(inout tb_occasion plan[$]);
  tb_occasion occ;
  read_mode = ReadRandom;
  if (!$value$plusargs("READ_GAP=%d", max_read_gap)) max_read_gap = 300;

  occ = new();
  occ.noise(40);
  occ.enable_rntis(4);
  occ.set.size[0] = '{valid: 1'b1, a: 8'd40};
  occ.set.size[1] = '{valid: 1'b1, a: 8'd12};
  occ.set.size[2] = '{valid: 1'b1, a: 8'd100};
  for (int c = 0; c < 4; c++) begin
    occ.set.cand[c] = '{level: 5'(1 << (c + 1)), start_cce: 7'(8 * c), size_mask: 4'b0111};
  end
  occ.set.cand[4] = '{level: 5'd1, start_cce: 7'd39, size_mask: 4'b0001};
  plan.push_back(occ);

  occ = new();
  occ.noise(64);
  occ.enable_rntis(8);
  occ.set.size[0] = '{valid: 1'b1, a: 8'd64};
  occ.set.size[1] = '{valid: 1'b1, a: 8'd24};
  occ.set.size[2] = '{valid: 1'b1, a: 8'd140};
  occ.set.size[3] = '{valid: 1'b1, a: 8'd71};
  for (int c = 0; c < 16; c++) begin
    occ.set.cand[c] = '{level: 5'(1 << (c % 5)), start_cce: 7'(4 * c), size_mask: 4'hF};
  end
  plan.push_back(occ);

  occ = new();
  occ.noise(8);
  occ.random_set(8, 6, 10);
  plan.push_back(occ);
endfunction

// DR-11: the reader stops for 20,000 cycles, then drains
function automatic void plan_reader_stop(inout tb_occasion plan[$]);
  read_mode = ReadStop;
  if (!$value$plusargs("STOP_CYCLES=%d", stop_cycles)) stop_cycles = 20_000;
  stop_at = cycle + 300;
  for (int i = 0; i < 3; i++) begin
    tb_occasion occ;
    occ = new();
    occ.noise(48);
    occ.enable_rntis(8);
    occ.set.size[0] = '{valid: 1'b1, a: 8'd40};
    occ.set.size[1] = '{valid: 1'b1, a: 8'd64};
    for (int c = 0; c < 32; c++) begin
      occ.set.cand[c] = '{level: 5'(1 << (c % 4)), start_cce: 7'(c), size_mask: 4'b0011};
    end
    occ.set.deadline = i == 0 ? 20'd15_000 : 20'd60_000;
    plan.push_back(occ);
  end
endfunction

// bank 0 owned, bank 1 filling, and a first beat arrives
function automatic void plan_bank_hold(inout tb_occasion plan[$]);
  tb_occasion occ;
  occ = new();
  occ.noise(64);
  occ.enable_rntis(8);
  occ.set.size[0] = '{valid: 1'b1, a: 8'd140};
  for (int c = 0; c < 24; c++)
  occ.set.cand[c] = '{level: 5'd16, start_cce: 7'(16 * (c % 4)), size_mask: 4'b0001};
  plan.push_back(occ);

  occ = new();
  occ.noise(10);
  occ.no_last = 1'b1;
  occ.random_set(10, 6, 0);
  plan.push_back(occ);

  occ = new();
  occ.noise(20);
  occ.random_set(20, 6, 0);
  plan.push_back(occ);
endfunction

// random occasions from the vector file or made here, with random stalls and reads
function automatic void plan_random(inout tb_occasion plan[$]);
  int unsigned count;
  source.stall_percent = 30;
  read_mode = ReadRandom;
  max_read_gap = 60;
  plan = vectors;
  if ($test$plusargs("RANDOM_T")) begin
    foreach (plan[i]) begin
      plan[i].set.retries = RetryWidth'($urandom_range(MaxRetries));
      plan[i].has_peer = 1'b0;
    end
  end
  if (!$value$plusargs("OCCASIONS=%d", count)) count = 4;
  for (int i = 0; i < int'(count); i++) begin
    tb_occasion  occ;
    int unsigned cces;
    occ  = new();
    cces = $urandom_range(NumCce, 1);
    occ.noise(cces, $urandom_range(32, 2));
    occ.random_set(cces, $urandom_range(64, 0), 10);
    plan.insert($urandom_range(plan.size()), occ);
  end
  foreach (plan[i]) begin
    if ($urandom_range(3) == 0) begin
      ff_model_occasion m;
      int unsigned pick;
      m = predict(plan[i]);
      if (m.hyps.size() != 0) begin
        pick = $urandom_range(m.hyps.size() - 1);
        if (m.hyps[pick].attempt_start >= 0) begin
          plan[i].set.deadline = cycle_t'(m.hyps[pick].attempt_start + m.hyps[pick].code.l_full -
                                          $urandom_range(1));
        end
      end
    end
  end
endfunction

// the block's reset in mid-traffic, with the source and reader going on
task automatic reset_when(input string phase);
  case (phase)
    "intake": begin
      while (!(axis_req.tvalid && axis_rsp.tready && !axis_req.tuser)) @(posedge clk);
      repeat ($urandom_range(30)) @(posedge clk);
    end
    "prep": while (!observed.sched.prep_start) @(posedge clk);
    "apb": begin
      while (!observed.core[0].attempt_start) @(posedge clk);
      while (!(apb_req.psel && !apb_req.penable)) @(posedge clk);
      $display("reset with an APB transfer in its access phase at cycle %0d", cycle);
      reset_block(1, 1'b1);
      return;
    end
    "attempt": begin
      while (!observed.core[0].attempt_start) @(posedge clk);
      repeat ($urandom_range(20, 3)) @(posedge clk);
    end
    default: begin
      while (!(apb_req.psel && apb_req.paddr >= RegRecord)) @(posedge clk);
      @(posedge clk);
    end
  endcase
  $display("reset in %s at cycle %0d", phase, cycle);
  reset_block($urandom_range(4, 1), $test$plusargs("APB_IN_FLIGHT"));
endtask

task automatic test_reset();
  string phase;
  tb_occasion plan[$];
  tb_occasion late;
  int unsigned first;
  int unsigned base;
  int unsigned records;
  bit done;
  if (!$value$plusargs("PHASE=%s", phase)) phase = "attempt";
  if (phase == "list_attempt" || phase == "list_select") begin
    test_reset_list(phase);
    return;
  end
  source.stall_percent = 20;
  read_mode = phase == "fifo" ? ReadRandom : ReadFast;
  max_read_gap = 8;

  for (int i = 0; i < 6; i++) begin
    tb_occasion occ;
    occ = new();
    occ.noise(i < 2 ? 40 : 16);
    occ.random_set(i < 2 ? 40 : 16, i < 2 ? 12 : 5, 0);
    plan.push_back(occ);
  end

  // the source goes on through the reset; arms start again after it
  fork
    begin
      foreach (plan[i]) source.send(plan[i]);
    end
    arm_all(plan, 0);
  join_none
  reset_when(phase);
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

  // an access and a first beat in the first cycle after another reset
  late = new();
  late.noise(12);
  late.random_set(12, 6, 0);
  repeat (100) @(posedge clk);
  fork
    begin
      reset_block(3);
      reg_check(RegStatus, 32'h0000_0007, 32'h0, "STATUS in the first cycle after reset");
    end
    begin
      @(posedge clk);
      source.send(late);
    end
  join
  base = scoreboard.records_read;
  arm(late, done);
  wait_records(base + late.hyps());
endtask

// measured targets: N = 512 attempt length over K, and a 64-hypothesis occasion
function automatic void plan_measure(inout tb_occasion plan[$]);
  tb_occasion file[$];
  need_vectors();
  file = vectors;
  foreach (file[i]) begin
    file[i].must_find = 1'b1;
    for (int c = 1; c < NumCand; c++) file[i].set.cand[c] = '0;
    plan.push_back(file[i]);
  end

  // 64 hypotheses of the last codeword, T = 0
  begin
    tb_occasion occ;
    occ = file[file.size()-1].copy();
    occ.must_find = 1'b1;
    for (int c = 0; c < NumCand; c++) begin
      occ.set.cand[c] = occ.set.cand[0];
      occ.word[c][0]  = occ.word[0][0];
    end
    occ.set.retries = 0;
    plan.push_back(occ);
  end
endfunction

function automatic void report_measure();
  longint unsigned max_length;
  longint unsigned max_ready;
  int unsigned max_k;
  max_length = 0;
  max_ready = 0;
  max_k = 0;
  foreach (monitor.attempts[i]) begin
    longint unsigned length;
    int unsigned occ_index;
    int unsigned level;
    occ_index = monitor.attempts[i].occ_index;
    level = scoreboard.started[occ_index].model.set.cand[0].level;
    if (level < 4) continue;
    length = monitor.attempts[i].stop - monitor.attempts[i].start + 1;
    if (length > max_length) begin
      max_length = length;
      max_k = scoreboard.started[occ_index].model.set.size[0].a + CrcLen;
    end
  end
  foreach (scoreboard.started[o]) begin
    longint unsigned ready;
    ready = attempt_latency(o);
    if (ready > max_ready) max_ready = ready;
  end
  $display(
      "measured: N = 512 attempt length at most %0d cycles (K = %0d), at most %0d cycles from channel LLRs ready to attempt end at T = 0 (target 1,200)",
      max_length, max_k, max_ready);
  if (max_length == 0 || max_ready == 0) fail("no N = 512 attempt was measured");
  if (max_ready > 1200) fail($sformatf("N = 512 attempt took %0d cycles from its LLRs", max_ready));

  begin
    int unsigned last_occ;
    longint unsigned last_write;
    last_occ   = scoreboard.started.size() - 1;
    last_write = 0;
    foreach (monitor.writes[w]) begin
      if (monitor.writes[w].occ_index == last_occ && monitor.writes[w].cycle > last_write) begin
        last_write = monitor.writes[w].cycle;
      end
    end
    $display(
        "measured: 64-hypothesis N = 512 occasion with T = 0 and K = %0d takes %0d cycles from start to its last record written (target 78,000)",
        scoreboard.started[last_occ].model.set.size[0].a + CrcLen, last_write + 1);
    if (last_write == 0) fail("no record of the measured occasion was written");
    if (last_write + 1 > 78_000) fail("64-hypothesis occasion past 78,000 cycles");

    // idle cycles of the core and of the prep stage over that occasion
    begin
      longint unsigned core_busy;
      longint unsigned prep_busy;
      int unsigned level;
      core_busy = 0;
      prep_busy = 0;
      level = scoreboard.started[last_occ].model.set.cand[0].level;
      foreach (monitor.attempts[i]) begin
        if (monitor.attempts[i].occ_index == last_occ) begin
          core_busy += monitor.attempts[i].stop - monitor.attempts[i].start + 1;
        end
      end
      foreach (monitor.preps[p]) begin
        if (monitor.preps[p].occ_index == last_occ) prep_busy += prep_cycles(LevelWidth'(level));
      end
      $display(
          "measured: in that occasion the core is idle %0d cycles and the prep stage %0d cycles of %0d",
          last_write + 1 - core_busy, last_write + 1 - prep_busy, last_write + 1);
    end
  end
endfunction

// QUIESCE holds an armed occasion back, then the interrupt sources
task automatic test_quiesce_irq();
  tb_occasion plan[$];
  tb_occasion occ;
  bit done;
  logic [31:0] status;

  reg_write(RegIrqEnable, 32'h7);
  reg_check(RegIrqEnable, 32'hFFFF_FFFF, 32'h7, "IRQ_ENABLE");
  reg_write(RegCtrl, 32'h2);
  reg_check(RegCtrl, 32'h3, 32'h2, "CTRL with QUIESCE");
  reg_check(RegStatus, 32'h7, 32'h4, "STATUS idle under QUIESCE");

  occ = new();
  occ.noise(16);
  occ.random_set(16, 5, 0);
  plan.push_back(occ);
  wait_disarmed();
  program_set(occ.set);
  reg_write(RegCtrl, 32'h3);
  scoreboard.arm(occ);
  source.send(occ);
  repeat (300) @(posedge clk);
  reg_check(RegStatus, 32'h3F_00F7, 32'h00_0025, "STATUS armed, bank 0 full, idle");
  if (irq !== 1'b0) fail("interrupt before any record");

  // an ERR event raises ERROR
  reg_write(RegAbort, 32'h5);
  err_caused[ErrAbortIgnored] = 1'b1;
  repeat (3) @(posedge clk);
  reg_check(RegIrqStatus, 32'h7, 32'h4, "IRQ_STATUS after an ERR event");
  if (irq !== 1'b1) fail("no interrupt for ERROR");
  reg_write(RegIrqStatus, 32'h4);
  repeat (3) @(posedge clk);
  if (irq !== 1'b0) fail("interrupt stays after clearing ERROR");

  // release, decode, and the record and occasion-done sources
  reader_on = 1'b0;
  reg_write(RegCtrl, 32'h0);
  forever begin
    reg_read(RegStatus, status);
    if (status[21:16] == occ.hyps() && !status[1]) break;
    repeat (20) @(posedge clk);
  end
  reg_check(RegIrqStatus, 32'h7, 32'h3, "IRQ_STATUS after the occasion");
  if (irq !== 1'b1) fail("no interrupt for RECORD and OCC_DONE");
  reg_write(RegIrqEnable, 32'h4);
  repeat (3) @(posedge clk);
  if (irq !== 1'b0) fail("interrupt with its sources disabled");
  reg_write(RegIrqStatus, 32'h3);
  reg_check(RegIrqStatus, 32'h7, 32'h0, "IRQ_STATUS cleared");
  reader_on = 1'b1;
  wait_records(plan_records(plan));
endtask

// occasion numbers and stamps past 256 occasions, most with no hypothesis
function automatic void plan_wrap(inout tb_occasion plan[$]);
  int unsigned count;
  if (!$value$plusargs("OCCASIONS=%d", count)) count = 260;
  for (int i = 0; i < int'(count); i++) begin
    tb_occasion occ;
    occ = new();
    occ.noise(1);
    occ.enable_rntis(1);
    occ.set.rnti[0].rnti = 16'h4321;
    occ.set.size[0] = '{valid: 1'b1, a: 8'd12};
    if (i % 16 == 0 || i >= int'(count) - 4) begin
      occ.set.cand[0] = '{level: 5'd1, start_cce: 7'd0, size_mask: 4'b0001};
    end
    plan.push_back(occ);
  end
endfunction

// ARM written back to back across the start that clears ARMED
task automatic test_arm_race();
  tb_occasion first;
  tb_occasion second;
  logic [31:0] data;
  logic error;
  int unsigned waits;
  int unsigned refused;
  bit done;

  first = new();
  first.noise(8);
  first.random_set(8, 3, 0);
  second = new();
  second.set = first.set;
  second.noise(8);
  arm(first, done);
  fork
    begin
      source.send(first);
      source.send(second);
    end
  join_none

  refused = 0;
  forever begin
    int unsigned starts;
    bit expect_refused;
    starts = monitor.starts.size();
    apb.access(1'b1, RegCtrl, 32'h1, 4'hF, data, error, waits);
    expect_refused = monitor.starts.size() == starts || monitor.starts[$].cycle >= cycle;
    if (error !== expect_refused) begin
      fail($sformatf(
           "ARM in cycle %0d: PSLVERR %0d, expected %0d (start in cycle %0d)",
           cycle,
           error,
           expect_refused,
           monitor.starts.size() ? monitor.starts[$].cycle : 0
           ));
    end
    if (!error) break;
    refused++;
  end
  scoreboard.arm(second);
  err_caused[ErrArmRefused] = refused != 0;
  $display("ARM refused %0d times before the start", refused);
  wait_records(plan_records('{first, second}));
endtask

// an ERR event in the cycle of its clearing write keeps the bit set; the event's latency behind
// the stray beat is measured first on the interrupt, which follows IRQ_STATUS one cycle later
task automatic test_w1c();
  longint unsigned accepted;
  int latency;
  reg_write(RegIrqEnable, 32'h4);
  source.send_stray(1, 1'b0);
  accepted = cycle;
  while (irq !== 1'b1) @(posedge clk);
  latency = int'(cycle - 2 - accepted);
  $display("ERR event %0d cycles after the accepted beat", latency);
  reg_write(RegErr, 32'h7F);
  reg_write(RegIrqStatus, 32'h7);

  for (int same = 0; same < 2; same++) begin
    int offset;
    offset = same ? 1 - latency : -latency;
    fork
      begin
        if (offset < 0) repeat (-offset) @(posedge clk);
        reg_write(RegErr, 32'(1 << ErrStray));
      end
      begin
        if (offset > 0) repeat (offset) @(posedge clk);
        source.send_stray(1, 1'b0);
      end
    join
    repeat (4) @(posedge clk);
    reg_check(RegErr, 32'h7F, 32'(same) << ErrStray,
              same ? "ERR event in the clearing cycle" : "ERR event in the cycle before the clear");
    reg_write(RegErr, 32'h7F);
    reg_write(RegIrqStatus, 32'h7);
  end
  reg_write(RegIrqEnable, 32'h0);
  scoreboard.err_expected = '0;
endtask

// one DCI on candidate 0 at CCE 0 over L CCEs, sent under a random entry of a full table, or
// under a value one bit away from that entry that no entry holds (RNTI bit absent_bit if given)
function automatic tb_occasion dci_occasion(int unsigned level, int unsigned a,
                                            int unsigned retries, bit absent, real mean,
                                            int absent_bit = -1);
  ff_model_code            code;
  tb_occasion              occ;
  logic         [AMax-1:0] payload;
  logic         [    15:0] value;
  bit                      coded   [$];
  int unsigned             sent;
  code = new(level, a);
  occ  = new();
  occ.enable_rntis(NumRnti);
  for (int i = 1; i < NumRnti; i++) begin
    for (int j = 0; j < i; j++)
    if (occ.set.rnti[j].rnti == occ.set.rnti[i].rnti) occ.set.rnti[i].rnti ^= 16'h8000;
  end
  payload = '0;
  for (int j = 0; j < int'(a); j++) payload[j] = 1'($urandom);
  sent  = $urandom_range(NumRnti - 1);
  value = occ.set.rnti[sent].rnti;

  // the flipped RNTI bit is not the one of the last CRC bit, so the mask empties mid-attempt
  if (absent) begin
    bit clash;
    do begin
      value = occ.set.rnti[sent].rnti ^
          (16'h1 << (absent_bit >= 0 ? absent_bit : $urandom_range(15, 1)));
      clash = 1'b0;
      for (int i = 0; i < NumRnti; i++) if (occ.set.rnti[i].rnti == value) clash = 1'b1;
    end while (clash);
  end
  encode_dci(code, payload, value, coded);
  transmit(coded, mean, occ.llr);
  occ.set.retries = RetryWidth'(retries);
  occ.set.size[0] = '{valid: 1'b1, a: AWidth'(a)};
  occ.set.cand[0] = '{level: LevelWidth'(level), start_cce: 7'd0, size_mask: 4'b0001};
  if (!absent) occ.word[0][0] = '{valid: 1'b1, rnti_idx: sent, payload: payload};
  occ.label = $sformatf("L %0d A %0d T %0d mean %.2f", level, a, retries, mean);
  return occ;
endfunction

function automatic bit mask_stop(ff_model_hyp h, int j);
  ff_model_attempt at;
  at = h.attempts[j];
  return !at.pass && h.code.role[at.stop_bit] >= h.a + int'(CrcPlainBits) &&
      at.stop_bit != h.code.info_bits[h.code.info_bits.size()-1];
endfunction

// the model's outcome of hypothesis 0 shows the case
function automatic bit case_hit(string kind, ff_model_hyp h, int unsigned retries);
  ff_model_attempt last;
  if (!h.valid) return 1'b0;
  last = h.attempts[h.attempts.size()-1];
  case (kind)
    "crc_flip":
    return h.outcome == StatusFound && h.attempts.size() > 1 && h.code.role[last.flip_bit] >= h.a;
    "info_flip":
    return h.outcome == StatusFound && h.attempts.size() > 1 && h.code.role[last.flip_bit] < h.a;
    "last_bit_flip":
    return h.outcome == StatusFound && h.attempts.size() > 1 &&
        last.flip_bit == h.code.info_bits[h.code.info_bits.size()-1];
    "parity_flip":
    return h.outcome == StatusFound && h.attempts.size() > 1 && h.code.role[last.flip_bit] >= h.a &&
        h.code.role[last.flip_bit] < h.a + int'(CrcPlainBits);
    "paired_steps":
    return h.outcome == StatusFound && h.attempts.size() > 1 && h.code.paired[last.flip_bit];
    "mask_empty_first": return mask_stop(h, 0);
    "mask_empty_retry": begin
      for (int j = 1; j < h.attempts.size(); j++) if (mask_stop(h, j)) return 1'b1;
      return 1'b0;
    end
    "short_list":
    return h.outcome == StatusFailed && h.attempts.size() > 1 &&
        h.attempts.size() < int'(retries) + 1;
    "final_fail_retry": begin
      for (int j = 1; j < h.attempts.size(); j++) begin
        if (!h.attempts[j].pass && h.attempts[j].stop_bit == h.code.info_bits[h.code.info_bits.size()-1])
          return 1'b1;
      end
      return 1'b0;
    end
    default: $fatal(1, "unknown case %s", kind);
  endcase
  return 1'b0;
endfunction

// channel draws until the model shows the case, with the code and mean LLR of the case unless
// the plusargs give them
function automatic tb_occasion search_case(string kind);
  int unsigned level;
  int unsigned a;
  int unsigned draws;
  real low;
  real high;
  bit absent;
  case (kind)
    "crc_flip", "info_flip": begin
      level = 4;
      a = 40;
      low = 1.0;
      high = 4.0;
    end
    "last_bit_flip": begin
      level = 1;
      a = 24;
      low = 6.0;
      high = 20.0;
    end
    "short_list": begin
      level = 8;
      a = 12;
      low = 0.0;
      high = 0.5;
    end
    "final_fail_retry": begin
      level = 4;
      a = 40;
      low = 1.0;
      high = 4.0;
    end
    default: begin
      level = 8;
      a = 64;
      low = 1.5;
      high = 12.0;
    end
  endcase
  absent = kind inside {"mask_empty_first", "mask_empty_retry", "final_fail_retry"};
  void'($value$plusargs("LEVEL=%d", level));
  void'($value$plusargs("SIZE=%d", a));
  if (!$value$plusargs("DRAWS=%d", draws)) draws = 20_000;
  for (int unsigned d = 0; d < draws; d++) begin
    tb_occasion occ;
    ff_model_occasion m;
    real mean;
    mean = low + (high - low) * real'($urandom_range(1000)) / 1000.0;
    // RNTI bit 0 goes with CRC bit 23, which is always decided last
    occ = dci_occasion(level, a, MaxRetries, absent, mean, kind == "final_fail_retry" ? 0 : -1);
    m = predict(occ);
    if (case_hit(kind, m.hyps[0], MaxRetries)) begin
      $display("case %s after %0d draws: %s, %0d attempts", kind, d + 1, occ.label,
               m.hyps[0].attempts.size());
      return occ;
    end
  end
  $fatal(1, "no %s case in %0d draws", kind, draws);
  return null;
endfunction

// the case from the vector file when there is one, else from the search
function automatic tb_occasion case_occasion(string kind);
  if (vectors.size() != 0) return vectors[0];
  return search_case(kind);
endfunction

// of the hypotheses whose model outcome shows the case, the first with the most attempts
function automatic ff_model_hyp case_hyp(string kind, ff_model_occasion m);
  ff_model_hyp best;
  best = null;
  foreach (m.hyps[i]) begin
    if (!case_hit(kind, m.hyps[i], int'(m.set.retries))) continue;
    if (best == null || m.hyps[i].attempts.size() > best.attempts.size()) best = m.hyps[i];
  end
  if (best == null) $fatal(1, "no hypothesis shows the case %s", kind);
  return best;
endfunction

// retries of the design that failed at the last information or CRC bit
function automatic int unsigned final_fail_retries();
  int unsigned count;
  count = 0;
  foreach (monitor.attempts[i]) begin
    ff_model_hyp h;
    if (monitor.attempts[i].retry == 0 || !monitor.attempts[i].closed ||
        monitor.attempts[i].aborted || monitor.attempts[i].pass)
      continue;
    h = scoreboard.model_hyp(monitor.attempts[i].occ_index, monitor.attempts[i].hyp);
    if (h != null && monitor.attempts[i].stop_bit == h.code.info_bits[h.code.info_bits.size()-1])
      count++;
  end
  return count;
endfunction

// scoreboard counts that show the case happened in the design
function automatic void expect_case(string kind);
  int unsigned seen;
  case (kind)
    "crc_flip": seen = scoreboard.found_flip_crc;
    "info_flip": seen = scoreboard.found_flip - scoreboard.found_flip_crc;
    "last_bit_flip": seen = scoreboard.found_flip_last;
    "parity_flip": seen = $countones(scoreboard.found_flip_parity);
    "paired_steps": seen = scoreboard.found_flip_paired;
    "mask_empty_first": seen = scoreboard.stop_mask - scoreboard.stop_mask_retry;
    "mask_empty_retry": seen = scoreboard.stop_mask_retry;
    "short_list": seen = scoreboard.failed_short_list;
    "final_fail_retry": seen = final_fail_retries();
    default: seen = 0;
  endcase
  $display("case %s seen %0d times", kind, seen);
  if (seen == 0) fail($sformatf("case %s never happened", kind));
endfunction

// the flip case, then a noise occasion of random candidates at T = 8
task automatic test_flip();
  string kind;
  tb_occasion plan[$];
  tb_occasion occ;
  if (!$value$plusargs("CASE=%s", kind)) kind = "crc_flip";
  plan.push_back(case_occasion(kind));
  occ = new();
  occ.noise(16);
  occ.random_set(16, 6, 0);
  occ.set.retries = MaxRetries;
  plan.push_back(occ);
  if (kind == "parity_flip") expect_parity_flips(predict(plan[0]));
  if (kind == "paired_steps") expect_paired_steps(predict(plan[0]));
  run_plan(plan, plan_records(plan));
  expect_case(kind);
  if (kind == "parity_flip" && !(&scoreboard.found_flip_parity)) begin
    fail($sformatf("CRC bits flipped in found records %b", scoreboard.found_flip_parity));
  end
  if (kind == "paired_steps" && (scoreboard.found_flip_paired < 2 || scoreboard.stop_paired < 2)) begin
    fail($sformatf(
         "%0d found records flipped a paired bit and %0d attempts stopped at one",
         scoreboard.found_flip_paired,
         scoreboard.stop_paired
         ));
  end
endtask

// the model shows a first attempt that stops on an empty mask at a leaf decided in a pair, a retry
// that flips a paired CRC bit after a parity stop there, and one that flips a paired payload bit
function automatic void expect_paired_steps(ff_model_occasion m);
  bit mask_stop;
  bit crc_flip;
  bit payload_flip;
  mask_stop = 1'b0;
  crc_flip = 1'b0;
  payload_flip = 1'b0;
  foreach (m.hyps[i]) begin
    ff_model_hyp h;
    ff_model_attempt first;
    ff_model_attempt last;
    int role;
    h = m.hyps[i];
    if (!h.valid) continue;
    first = h.attempts[0];
    last  = h.attempts[h.attempts.size()-1];
    role  = h.code.role[first.stop_bit];
    if (!first.pass && first.rnti_mask == '0 && h.code.paired[first.stop_bit] &&
        role >= h.a + int'(CrcPlainBits))
      mask_stop = 1'b1;
    if (h.outcome != StatusFound || h.attempts.size() < 2 || !h.code.paired[last.flip_bit])
      continue;
    role = h.code.role[last.flip_bit];
    if (role < h.a) payload_flip = 1'b1;
    else if (role < h.a + int'(CrcPlainBits) && first.stop_bit == last.flip_bit) crc_flip = 1'b1;
    $display("hyp %0d: A %0d L %0d, retry %0d flips paired bit %0d (role %0d) and passes", i, h.a,
             h.level, last.retry, last.flip_bit, role);
  end
  if (!(mask_stop && crc_flip && payload_flip)) begin
    $fatal(1, "paired steps: mask stop %0d, CRC flip %0d, payload flip %0d in the model",
           mask_stop, crc_flip, payload_flip);
  end
endfunction

// the model passes hypothesis i by a retry that flips the bit of CRC bit i, after a first attempt
// that stopped at that bit
function automatic void expect_parity_flips(ff_model_occasion m);
  if (m.hyps.size() != int'(CrcPlainBits)) begin
    $fatal(1, "the parity flip occasion has %0d hypotheses", m.hyps.size());
  end
  foreach (m.hyps[i]) begin
    ff_model_hyp h;
    ff_model_attempt last;
    int bit_index;
    bit hit;
    h = m.hyps[i];
    bit_index = -1;
    foreach (h.code.info_bits[k]) begin
      if (h.code.role[h.code.info_bits[k]] == h.a + i) bit_index = h.code.info_bits[k];
    end
    last = h.attempts[h.attempts.size()-1];
    hit  = case_hit("parity_flip", h, int'(m.set.retries));
    if (!hit || last.flip_bit != bit_index || h.attempts[0].stop_bit != bit_index) begin
      $fatal(1,
             "hyp %0d: CRC bit %0d is bit %0d, first attempt stops at %0d, attempt %0d flips %0d",
             i, i, bit_index, h.attempts[0].stop_bit, h.attempts.size(), last.flip_bit);
    end
    $display("hyp %0d: A %0d L %0d, CRC bit %0d is bit %0d, retry %0d flips it and passes", i, h.a,
             h.level, i, bit_index, last.retry);
  end
endfunction

// DEADLINE at the passing retry's start plus L_full plus SLACK, so that retry is the last to fit
task automatic test_flip_deadline();
  string kind;
  tb_occasion occ;
  tb_occasion plan[$];
  ff_model_occasion m;
  ff_model_hyp h;
  ff_model_attempt pass;
  int slack;
  int unsigned cut_before;
  if (!$value$plusargs("CASE=%s", kind)) kind = "last_bit_flip";
  if (!$value$plusargs("SLACK=%d", slack)) slack = 0;
  occ = case_occasion(kind);
  m   = predict(occ);
  h   = case_hyp(kind, m);

  // a vector case keeps its own T, at which the file's model lines hold
  if (vectors.size() == 0) occ.set.retries = RetryWidth'(h.attempts.size() - 1);
  m = predict(occ);
  h = m.hyps[h.index];
  pass = h.attempts[h.attempts.size()-1];
  occ.set.deadline = cycle_t'(pass.start_cycle + h.code.l_full + slack);
  $display("retry %0d flips bit %0d and starts in cycle %0d, L_full %0d, DEADLINE %0d", pass.retry,
           pass.flip_bit, pass.start_cycle, h.code.l_full, occ.set.deadline);

  // the model must see the edge too, so that the design is compared on it
  m = predict(occ);
  if (m.hyps[h.index].record.status != (slack >= 0 ? StatusFound : StatusRetriesCut)) begin
    $fatal(1, "hyp %0d ends with status %0d in the model at DEADLINE %0d", h.index,
           m.hyps[h.index].record.status, occ.set.deadline);
  end
  plan.push_back(occ);
  cut_before = scoreboard.retries_cut;
  run_plan(plan, plan_records(plan));
  if (slack >= 0) expect_case(kind);
  else if (scoreboard.retries_cut == cut_before) fail("the last retry was not cut");
  if (slack >= 0 && kind == "paired_steps" && scoreboard.found_flip_paired == 0)
    fail("the retry that flips a paired bit was not found");
  if (slack >= 0 && kind == "parity_flip" &&
      !scoreboard.found_flip_parity[h.code.role[pass.flip_bit]-h.a]) begin
    fail($sformatf("the flip of CRC bit %0d was not found", h.code.role[pass.flip_bit] - h.a));
  end
endtask

// cycles from the bank release to ta in phase released, enough for the next occasion but one to
// take the released bank
localparam int ReleasedMargin = 40;

// the cycle in which the last hypothesis leaves the prep stage
function automatic int bank_release_cycle(ff_model_occasion m);
  ff_model_hyp last;
  last = m.hyps[m.hyps.size()-1];
  return last.prep_start + int'(prep_cycles(LevelWidth'(last.level))) - 1;
endfunction

// every phase of an abort names one occasion cycle for ta, from the model's schedule
function automatic int abort_cycle(string phase, ff_model_occasion m);
  case (phase)
    "prep":  return m.hyps[0].prep_start + 30;
    "attempt", "filling": begin
      foreach (m.hyps[i]) begin
        ff_model_attempt at;
        at = m.hyps[i].attempts[0];
        if (at.start_cycle >= 0 && at.length >= 12) return at.start_cycle + at.length / 2;
      end
    end
    "retry", "quiesce": begin
      foreach (m.hyps[i]) begin
        foreach (m.hyps[i].attempts[j]) begin
          ff_model_attempt at;
          at = m.hyps[i].attempts[j];
          if (phase == "quiesce" && at.start_cycle < 600) continue;
          if (j > 0 && at.start_cycle >= 0 && at.length >= 12)
            return at.start_cycle + at.length / 2;
        end
      end
    end
    "verdict_end", "verdict_retry", "attempt_end": begin
      foreach (m.hyps[i]) begin
        foreach (m.hyps[i].attempts[j]) begin
          ff_model_attempt at;
          bit ends;
          at = m.hyps[i].attempts[j];
          if (at.start_cycle < 0) continue;
          ends = j == m.hyps[i].attempts.size() - 1;
          if (phase == "verdict_end" && ends) return at.last_cycle + 1;
          if (phase == "verdict_retry" && !ends) return at.last_cycle + 1;
          if (phase == "attempt_end") return at.last_cycle;
        end
      end
    end
    "pair": begin
      // the cycle in which an information or CRC bit is decided inside a pair of steps
      foreach (m.hyps[i]) begin
        foreach (m.hyps[i].attempts[j]) begin
          ff_model_attempt at;
          at = m.hyps[i].attempts[j];
          if (at.start_cycle < 0) continue;
          foreach (at.decisions[d]) begin
            ff_model_decision_t dec;
            dec = at.decisions[d];
            if (dec.step <= at.steps && dec.bit_info && m.hyps[i].code.paired[dec.bit_index])
              return at.decision_cycle(dec.step);
          end
        end
      end
    end
    "released": begin
      int release_cycle;
      int best;
      release_cycle = bank_release_cycle(m);
      best = -1;
      foreach (m.hyps[i]) begin
        foreach (m.hyps[i].attempts[j]) begin
          ff_model_attempt at;
          int middle;
          at = m.hyps[i].attempts[j];
          middle = at.start_cycle + at.length / 2;
          if (at.start_cycle < 0 || at.length < 12 || middle < release_cycle + ReleasedMargin)
            continue;
          if (best < 0 || middle < best) best = middle;
        end
      end
      if (best >= 0) return best;
    end
    default: ;
  endcase
  $fatal(1, "no occasion cycle for an abort in phase %s", phase);
  return 0;
endfunction

// noise occasion of eight hypotheses at T = 8, small enough that the reorder buffer never fills,
// so the model's schedule with any sink is the design's
function automatic tb_occasion abort_occasion();
  tb_occasion occ;
  occ = new();
  occ.noise(32, 12);
  occ.enable_rntis(8);
  occ.set.retries = MaxRetries;
  occ.set.size[0] = '{valid: 1'b1, a: 8'd40};
  occ.set.size[1] = '{valid: 1'b1, a: 8'd100};
  occ.set.cand[0] = '{level: 5'd16, start_cce: 7'd0, size_mask: 4'b0011};
  occ.set.cand[1] = '{level: 5'd8, start_cce: 7'd16, size_mask: 4'b0011};
  occ.set.cand[2] = '{level: 5'd4, start_cce: 7'd24, size_mask: 4'b0011};
  occ.set.cand[3] = '{level: 5'd2, start_cce: 7'd28, size_mask: 4'b0011};
  return occ;
endfunction

// an abort of the first occasion in one phase, then occasions that decode as usual
task automatic test_abort();
  string phase;
  tb_occasion plan[$];
  tb_occasion first;
  ff_model_occasion m;
  longint unsigned start;
  int unsigned aborts_before;
  int x;
  if (!$value$plusargs("PHASE=%s", phase)) phase = "attempt";
  first = abort_occasion();
  m = predict(first);
  x = abort_cycle(phase, m);
  $display("abort in %s: ta in occasion cycle %0d, occasion finishes in cycle %0d", phase, x,
           m.hyps[m.hyps.size()-1].write_cycle + 1);
  plan.push_back(first);
  for (int i = 0; i < 2; i++) begin
    tb_occasion occ;
    occ = new();
    occ.noise(phase == "filling" && i == 0 || phase == "released" && i == 1 ? NumCce : 24);
    occ.random_set(24, 8, 0);
    plan.push_back(occ);
  end
  aborts_before = monitor.aborts.size();
  fork
    arm_all(plan, 0);
    begin
      source.send(plan[0]);
      if (phase == "filling") source.stall_percent = 85;
      source.send(plan[1]);
      source.stall_percent = phase == "released" ? 85 : 0;
      source.send(plan[2]);
      source.stall_percent = 0;
    end
    begin
      wait_start(monitor.starts.size(), start);
      abort_at(first.number, start + longint'(x) - AbortLatency);
      if (phase == "released") check_released_bank(plan[2]);
    end
  join
  wait_records(plan_records(plan));
  if (monitor.aborts.size() != aborts_before + 1) begin
    fail("the abort did not take effect");
    return;
  end
  check_abort_phase(phase, monitor.aborts[$].occ_index, monitor.aborts[$].cycle);
  if (phase == "released") check_released_records(first, monitor.aborts[$].cycle);
endtask

// after ta the occasion that took the released bank still fills it
task automatic check_released_bank(tb_occasion filling);
  for (int i = 0; i < 2; i++) begin
    logic [31:0] status;
    logic [ 1:0] state;
    reg_read(RegStatus, status);
    state = filling.number % NumBanks ? status[7:6] : status[5:4];
    if (state != BankFilling) begin
      fail($sformatf(
           "after the abort bank %0d of occasion %0d reads state %0d",
           filling.number % NumBanks,
           filling.number,
           state
           ));
    end
    if (status[31:24] != 8'(filling.number + 1)) begin
      fail($sformatf("after the abort the next stream occasion reads %0d", status[31:24]));
    end
    if (filling.sent) fail("the occasion in the released bank closed before the check");
    repeat (100) @(posedge clk);
  end
endtask

// the abort came after the release, with the next occasion full and the one after it filling;
// every record of the aborted occasion written from ta on is ABORTED, and since a FOUND or FAILED
// record is written in the cycle after its completion cycle, every other one completes before ta
function automatic void check_released_records(tb_occasion aborted, longint unsigned ta);
  int unsigned seen;
  int unsigned count;
  if (!scoreboard.abort_after_release) fail("the abort took effect before the bank release");
  if (scoreboard.abort_full != 1) begin
    fail($sformatf("%0d full banks waiting in ta, expected 1", scoreboard.abort_full));
  end
  if (!scoreboard.abort_filling || scoreboard.abort_filling_number != 8'(aborted.number + 2)) begin
    fail("the occasion after the next was not filling the released bank in ta");
  end
  seen  = 0;
  count = 0;
  foreach (records_seen[i]) begin
    ff_record_t r;
    bit consistent;
    r = records_seen[i];
    if (r.occasion != 8'(aborted.number)) continue;
    seen++;
    consistent = r.status == StatusAborted ? longint'(r.cycle) >= ta : longint'(r.cycle) < ta;
    count += r.status == StatusAborted;
    if (!consistent) fail($sformatf("ta in occasion cycle %0d: %s", ta, record_text(r)));
  end
  $display("occasion %0d: %0d records, %0d ABORTED", aborted.number, seen, count);
  if (seen != aborted.hyps()) begin
    fail($sformatf("%0d records of the aborted occasion, expected %0d", seen, aborted.hyps()));
  end
  if (count == 0) fail("no hypothesis of the aborted occasion was ABORTED");
endfunction

// what the design did in ta shows the phase, apart from the model
function automatic void check_abort_phase(string phase, int unsigned occ_index,
                                          longint unsigned ta);
  bit hit;
  hit = 1'b0;
  foreach (monitor.attempts[i]) begin
    if (monitor.attempts[i].occ_index != occ_index) continue;
    if (monitor.attempts[i].aborted && monitor.attempts[i].stop == ta) begin
      if (phase inside {"attempt", "filling", "attempt_end"} && monitor.attempts[i].retry == 0)
        hit = 1'b1;
      if (phase == "retry" && monitor.attempts[i].retry != 0) hit = 1'b1;
      if (phase inside {"released", "pair"}) hit = 1'b1;
    end
    if (!monitor.attempts[i].aborted && monitor.attempts[i].stop + 1 == ta &&
        phase inside {"verdict_end", "verdict_retry"})
      hit = 1'b1;
  end
  if (phase == "prep") begin
    foreach (monitor.preps[p]) begin
      if (monitor.preps[p].occ_index == occ_index && monitor.preps[p].cycle < ta &&
          monitor.preps[p].cycle + 72 > ta)
        hit = 1'b1;
    end
  end
  if (phase == "filling" && !scoreboard.abort_filling)
    fail("the next occasion was not filling in ta");
  if (!hit) fail($sformatf("the abort in occasion cycle %0d was not in phase %s", ta, phase));
endfunction

// ABORT writes that name no running occasion, and one in the cycle of the last record
task automatic test_abort_ignored();
  string phase;
  if (!$value$plusargs("PHASE=%s", phase)) phase = "idle";
  case (phase)
    "start": abort_in_start_cycle();
    "last_record": abort_at_last_record();
    default: abort_not_running();
  endcase
endtask

// before any start, a later occasion while one runs, and a finished occasion
task automatic abort_not_running();
  tb_occasion plan[$];
  tb_occasion occ;
  longint unsigned start;
  bit done;
  expect_ignored_abort(5, 1'b1);
  occ = abort_occasion();
  plan.push_back(occ);
  fork
    arm(occ, done);
    source.send(occ);
  join
  wait_start(0, start);
  expect_ignored_abort(occ.number + 1, 1'b1);
  wait_records(plan_records(plan));
  expect_ignored_abort(occ.number, 1'b1);
endtask

// the last beat is released so that the occasion starts in the access cycle of the ABORT write
task automatic abort_in_start_cycle();
  tb_occasion plan[$];
  tb_occasion occ;
  longint unsigned start;
  logic error;
  bit done;
  int unsigned starts;
  occ = abort_occasion();
  plan.push_back(occ);
  arm(occ, done);
  source.hold_last = 1'b1;
  fork
    source.send(occ);
  join_none
  while (!source.holding) @(posedge clk);
  source.hold_last = 1'b0;
  while (reg_busy) @(posedge clk);
  reg_busy = 1'b1;
  while (apb.busy) @(posedge clk);
  starts = monitor.starts.size();
  @(negedge clk);
  source.release_last = 1'b1;
  @(posedge clk);
  begin
    logic [31:0] rdata;
    int unsigned waits;
    apb.access(1'b1, RegAbort, 32'(occ.number), 4'hF, rdata, error, waits);
  end
  reg_busy = 1'b0;
  wait_start(starts, start);
  @(negedge clk);
  if (scoreboard.abort_writes[$].cycle != start) begin
    fail($sformatf("ABORT in cycle %0d, start in cycle %0d", scoreboard.abort_writes[$].cycle, start
         ));
  end
  check_ignored(1'b1);
  wait_records(plan_records(plan));
endtask

// accepted, since the occasion finishes only in the next cycle, and without effect
task automatic abort_at_last_record();
  tb_occasion plan[$];
  tb_occasion occ;
  ff_model_occasion m;
  longint unsigned start;
  int last_write;
  bit done;
  occ = abort_occasion();
  plan.push_back(occ);
  m = predict(occ);
  last_write = 0;
  foreach (m.hyps[i]) if (m.hyps[i].write_cycle > last_write) last_write = m.hyps[i].write_cycle;
  fork
    arm(occ, done);
    source.send(occ);
    begin
      wait_start(0, start);
      abort_at(occ.number, start + longint'(last_write));
    end
  join
  wait_records(plan_records(plan));
  if (!scoreboard.abort_writes[$].accepted) fail("ABORT in the cycle of the last record refused");
  if (monitor.aborts.size() != 0) fail("ABORT in the cycle of the last record took effect");
  check_ignored(1'b0);
endtask

task automatic expect_ignored_abort(input int unsigned occasion, input bit ignored);
  reg_write(RegAbort, 32'(occasion));
  check_ignored(ignored);
endtask

// ERR.ABORT_IGNORED reads as the last ABORT write left it, and is cleared for the next one
task automatic check_ignored(input bit ignored);
  reg_check(
      RegErr, 32'(1) << ErrAbortIgnored, 32'(ignored) << ErrAbortIgnored,
      ignored ? "ABORT_IGNORED after an ignored ABORT" : "ABORT_IGNORED after an accepted ABORT");
  reg_write(RegErr, 32'(1) << ErrAbortIgnored);
endtask

// an ABORT write whose setup phase lies in reset, another in the first cycle after a reset, then
// an occasion
task automatic test_abort_after_reset();
  tb_occasion plan[$];
  tb_occasion occ;
  logic [31:0] rdata;
  logic error;
  occ = new();
  occ.noise(16);
  occ.random_set(16, 6, 0);
  plan.push_back(occ);
  repeat (20) @(posedge clk);

  for (int first_after = 0; first_after < 2; first_after++) begin
    reset_access(!first_after, 1'b1, RegAbort, 32'h0, rdata, error);
    if (error) fail("ABORT against a reset answered with PSLVERR");
`ifdef FF_TB_UE2
    ring_setup();
`endif
    check_ignored(1'b1);
  end
  reset_access(1'b1, 1'b0, RegId, 32'h0, rdata, error);
  if (error || rdata !== IdValue) begin
    fail($sformatf("ID read with its setup in reset: PSLVERR %0d, data %08h", error, rdata));
  end
`ifdef FF_TB_UE2
  ring_setup();
`endif
  run_plan(plan, scoreboard.records_read + plan_records(plan));
endtask

// QUIESCE set while an occasion with retries runs and an abort of it is in flight, after which
// IDLE must wait for its last record and the armed occasion behind it for QUIESCE to clear
task automatic test_quiesce_abort();
  tb_occasion plan[$];
  tb_occasion first;
  ff_model_occasion m;
  longint unsigned start;
  logic [31:0] status;
  logic error;
  int x;
  int unsigned polls;
  first = abort_occasion();
  m = predict(first);
  x = abort_cycle("quiesce", m);
  plan.push_back(first);
  begin
    tb_occasion occ;
    occ = new();
    occ.noise(24);
    occ.random_set(24, 8, 0);
    occ.set.retries = MaxRetries;
    plan.push_back(occ);
  end
  fork
    arm_all(plan, 0);
    begin
      foreach (plan[i]) source.send(plan[i]);
    end
  join_none

  // ABORT in w and QUIESCE in ta, once the second occasion is armed
  wait_start(monitor.starts.size(), start);
  while (scoreboard.armed.size() == 0) @(posedge clk);
  quiesce_on = 1'b1;
  abort_at(first.number, start + longint'(x) - AbortLatency);
  begin
    logic [31:0] rdata;
    int unsigned waits;
    reg_busy = 1'b1;
    apb.access(1'b1, RegCtrl, 32'h2, 4'hF, rdata, error, waits);
    reg_busy = 1'b0;
  end

  // IDLE is high only with the aborted occasion finished and every record past the sink's input
  polls = 0;
  forever begin
    reg_read(RegStatus, status);
    if (status[2]) begin
      if (scoreboard.sched.ev.running || scoreboard.sched.rob.size() != 0) begin
        fail("STATUS.IDLE while the occasion runs or records wait in the reorder buffer");
      end
      break;
    end
    polls++;
    if (polls > 20_000) begin
      fail("STATUS.IDLE never rose under QUIESCE");
      break;
    end
  end
  if (monitor.aborts.size() == 0) fail("the abort did not take effect");
  repeat (200) @(posedge clk);
  reg_check(RegStatus, 32'h7, 32'h5, "armed and idle under QUIESCE");
  quiesce_on = 1'b0;
  reg_write(RegCtrl, 32'h0);
  wait_records(plan_records(plan));
endtask

// random occasions, with an abort of a random share of them at a random point
task automatic aborter(input int unsigned percent);
  int unsigned seen;
  seen = monitor.starts.size();
  forever begin
    longint unsigned start;
    int unsigned number;
    wait_start(seen, start);
    number = monitor.starts[seen].occasion;
    seen++;
    if ($urandom_range(99) < percent) begin
      repeat ($urandom_range(3000, 4)) @(posedge clk);
      reg_write(RegAbort, 32'(number));
    end
  end
endtask

// measured latency of every N = 512 attempt, from its channel LLRs or its retry being ready
function automatic longint unsigned attempt_latency(int unsigned occ_index);
  longint unsigned worst;
  worst = 0;
  foreach (monitor.attempts[i]) begin
    longint unsigned ready;
    int unsigned level;
    ff_model_hyp h;
    if (monitor.attempts[i].occ_index != occ_index || monitor.attempts[i].aborted) continue;
    h = scoreboard.model_hyp(occ_index, monitor.attempts[i].hyp);
    if (h == null || h.code.n != NMax) continue;
    level = h.level;
    ready = 0;
    if (monitor.attempts[i].retry == 0) begin
      foreach (monitor.preps[p]) begin
        if (monitor.preps[p].occ_index == occ_index && monitor.preps[p].hyp == monitor.attempts[i].hyp) begin
          ready = monitor.preps[p].cycle + prep_cycles(LevelWidth'(level));
        end
      end
    end else begin
      for (int j = i - 1; j >= 0; j--) begin
        if (monitor.attempts[j].occ_index == occ_index && monitor.attempts[j].hyp == monitor.attempts[i].hyp) begin
          ready = monitor.attempts[j].stop + 1;
          break;
        end
      end
    end
    if (monitor.attempts[i].stop + 1 - ready > worst) worst = monitor.attempts[i].stop + 1 - ready;
  end
  return worst;
endfunction

// every attempt fails at T = 8, since the only table entry is one bit away from the DCI's RNTI in
// the bit of the CRC bit decided last, and eight hypotheses keep both input sets busy
function automatic void plan_measure_retry(inout tb_occasion plan[$]);
  tb_occasion occ;
  ff_model_code code;
  int late_bit;
  bit absent;
  need_vectors();
  occ = vectors[0].copy();
  occ.set.retries = MaxRetries;
  absent = vectors[0].has_peer;
  for (int h = 0; h < int'(occ.hyps()); h++) begin
    if (vectors[0].peer_status[h] == StatusFound) absent = 1'b0;
  end
  if (absent) begin
    plan.push_back(occ);
    return;
  end

  code = new(occ.set.cand[0].level, occ.set.size[0].a);
  late_bit = -1;
  foreach (code.info_bits[k]) begin
    int role;
    role = code.role[code.info_bits[k]];
    if (role >= code.a + int'(CrcPlainBits)) late_bit = 15 - (role - code.a - int'(CrcPlainBits));
  end
  for (int i = 1; i < NumRnti; i++) occ.set.rnti[i] = '0;
  occ.set.rnti[0].enable = 1'b1;
  occ.set.rnti[0].rnti ^= 16'h1 << late_bit;
  occ.word[0][0].valid = 1'b0;
  for (int c = 1; c < NumCand; c++) occ.set.cand[c] = c < 8 ? occ.set.cand[0] : '0;
  $display("RNTI bit %0d differs, L %0d A %0d", late_bit, code.level, code.a);
  plan.push_back(occ);
endfunction

function automatic void report_measure_retry();
  longint unsigned worst;
  int unsigned overlaps;
  int unsigned attempts;
  int unsigned occ_index;
  occ_index = scoreboard.started.size() - 1;
  worst = attempt_latency(occ_index);

  // a prep of the next hypothesis inside a first attempt, so a retry waits for the other set
  overlaps = 0;
  attempts = 0;
  foreach (monitor.attempts[i]) begin
    if (monitor.attempts[i].occ_index != occ_index) continue;
    attempts++;
    if (monitor.attempts[i].retry != 0) continue;
    foreach (monitor.preps[p]) begin
      if (monitor.preps[p].occ_index == occ_index &&
          monitor.preps[p].hyp == monitor.attempts[i].hyp + 1 &&
          monitor.preps[p].cycle >= monitor.attempts[i].start &&
          monitor.preps[p].cycle <= monitor.attempts[i].stop)
        overlaps++;
    end
  end
  $display(
      "measured: N = 512 attempt latency at T = 8 with every attempt failing, at most %0d cycles from its input being ready to its last cycle over %0d attempts (target 1,200)",
      worst, attempts);
  if (attempts == 0 || worst == 0) fail("no attempt of the measured occasion was seen");
  if (overlaps == 0) fail("no hypothesis was prepped during the first attempt of the one before");
  if (scoreboard.status_count[StatusFound] != 0) fail("an attempt passed");
  if (worst > 1200) fail($sformatf("N = 512 attempt took %0d cycles from its input", worst));
endfunction

task automatic run_test(input string name);
  tb_occasion plan[$];
  case (name)
    "vectors", "smoke": plan_vectors(plan);
    "rnti": plan_rnti(plan);
    "noise": plan_noise(plan);
    "deadline": plan_deadline(plan);
    "invalid": plan_invalid(plan);
    "stream_errors": plan_stream_errors(plan);
    "deadline_cut": plan_deadline_cut(plan);
    "all_invalid": plan_all_invalid(plan);
    "slow_reader": plan_slow_reader(plan);
    "reader_stop": plan_reader_stop(plan);
    "bank_hold": plan_bank_hold(plan);
    "random": begin
      int unsigned percent;
      plan_random(plan);
      if ($value$plusargs("ABORTS=%d", percent)) begin
        fork
          aborter(percent);
        join_none
      end
    end
    "wrap": plan_wrap(plan);
    "measure": plan_measure(plan);
    "measure_retry": plan_measure_retry(plan);
    "flip": test_flip();
    "flip_deadline": test_flip_deadline();
    "abort": test_abort();
    "abort_ignored": test_abort_ignored();
    "abort_after_reset": test_abort_after_reset();
    "quiesce_abort": test_quiesce_abort();
    "registers": test_registers();
    "reset": test_reset();
    "quiesce_irq": test_quiesce_irq();
    "arm_race": test_arm_race();
    "w1c": test_w1c();
    "rv_abort_cut": test_rv_abort_cut();
    "rv_abort_skip": test_rv_abort_skip();
    "rv_fifo_take": test_rv_fifo_take();
    "rv_dup_wrap": test_rv_dup_wrap();
    "rv_rob_share": test_rv_rob_share();
    "rv_dup_full_match": test_rv_dup_full_match();
    "at_back_to_back", "at_abort", "at_after_cut", "at_deadline", "at_first_crc":
    run_timing_test(name);
    "rv6_two_records": test_rv6_two_records();
    "list_vectors", "list_random", "list_noise", "list_ties", "list_duplicate", "list_near",
        "list_flagged", "list_rescue", "list_lengths", "list_deadline", "list_mode_change",
        "list_abort", "list_abort_select", "list_measure", "list_stop":
    run_list_test(name, plan);
    "spec_regs", "spec_mode_switch", "spec_list_records": run_spec_test(name);
    "list_codes", "list_stop_range", "list_mode_rob", "list_abort_cut", "list_cores", "list_collide":
    run_stress_test(name, plan);
    "alt_modes": test_alt_modes();
    "list_neighbour": test_list_neighbour();
`ifdef FF_TB_UE2
    default: run_ue2_test(name);
`else
    default: $fatal(1, "unknown test %s", name);
`endif
  endcase
  if (plan.size() != 0) run_plan(plan, plan_records(plan));
  if (name == "measure") report_measure();
  if (name == "measure_retry") report_measure_retry();
  if (name == "list_measure") report_list_measure();
endtask

// cases of the review of retries, aborts, the duplicate check and the sinks

// the records read so far of one hypothesis of the occasion numbered `number`
function automatic void rv_records(input int unsigned number, input int unsigned hyp,
                                   ref ff_record_t found[$]);
  found.delete();
  foreach (records_seen[i]) begin
    if (records_seen[i].occasion == 8'(number) && records_seen[i].hyp == HypWidth'(hyp)) begin
      found.push_back(records_seen[i]);
    end
  end
endfunction

// noise occasion of `count` candidates of one code side by side, with eight RNTIs
function automatic tb_occasion rv_noise_occasion(int unsigned count, int unsigned level,
                                                 int unsigned a, int unsigned retries);
  tb_occasion occ;
  occ = new();
  occ.noise(count * level);
  occ.enable_rntis(NumRnti);
  occ.set.retries = RetryWidth'(retries);
  occ.set.size[0] = '{valid: 1'b1, a: AWidth'(a)};
  for (int c = 0; c < int'(count); c++) begin
    occ.set.cand[c] = '{
        level: LevelWidth'(level),
        start_cce: CceWidth'(c * level),
        size_mask: 4'b0001
    };
  end
  return occ;
endfunction

// a noiseless codeword of one payload of size entry z under RNTI entry rnti_idx, over the CCEs of
// candidate c
function automatic void rv_put_dci(tb_occasion occ, int unsigned c, int unsigned z,
                                   int unsigned rnti_idx, logic [AMax-1:0] payload);
  ff_model_code code;
  bit coded[$];
  int unsigned first;
  code = new(occ.set.cand[c].level, occ.set.size[z].a);
  encode_dci(code, payload, occ.set.rnti[rnti_idx].rnti, coded);
  first = occ.set.cand[c].start_cce * CceLlrs;
  foreach (coded[i]) occ.llr[first+i] = coded[i] ? -llr_in_t'(16) : llr_in_t'(16);
  occ.word[c][z] = '{valid: 1'b1, rnti_idx: rnti_idx, payload: payload};
endfunction

function automatic logic [AMax-1:0] rv_payload(int unsigned a);
  logic [AMax-1:0] payload;
  payload = '0;
  for (int j = 0; j < int'(a); j++) payload[j] = 1'($urandom);
  return payload;
endfunction

// the plan's first occasion is aborted so that ta is occasion cycle x; the plan runs to its end
task automatic rv_run_abort(input tb_occasion plan[$], input int x, output int unsigned index);
  longint unsigned start;
  index = monitor.starts.size();
  fork
    arm_all(plan, 0);
    begin
      foreach (plan[i]) source.send(plan[i]);
    end
    begin
      wait_start(index, start);
      abort_at(plan[0].number, start + longint'(x) - AbortLatency);
    end
  join
  wait_records(plan_records(plan));
  if (monitor.aborts.size() == 0 || monitor.aborts[$].occ_index != index ||
      monitor.aborts[$].cycle != longint'(x)) begin
    fail($sformatf("the abort did not take effect in occasion cycle %0d", x));
  end
endtask

// the attempts that the monitor saw in occasion `index`
function automatic int unsigned rv_attempts(int unsigned index, int unsigned hyp);
  int unsigned count;
  count = 0;
  foreach (monitor.attempts[i]) begin
    count += monitor.attempts[i].occ_index == index && monitor.attempts[i].hyp == hyp;
  end
  return count;
endfunction

// retry 1 of hypothesis 0 would be cut in te + 1, and the abort takes effect there
task automatic test_rv_abort_cut();
  tb_occasion plan[$];
  tb_occasion occ;
  ff_model_occasion m;
  ff_record_t seen[$];
  int unsigned index;
  int te;
  int draws;

  draws = 0;
  do begin
    occ = rv_noise_occasion(1, 8, 40, 1);
    m   = predict(occ);
    draws++;
  end while (m.hyps[0].attempts.size() != 2 && draws < 100);
  if (m.hyps[0].attempts.size() != 2) $fatal(1, "no first attempt that leads to retry 1");
  te = m.hyps[0].attempts[0].last_cycle;
  occ.set.deadline = cycle_t'(te + m.hyps[0].code.l_full);
  m = predict(occ);
  if (m.hyps[0].record.status != StatusRetriesCut || m.hyps[0].write_cycle != te + 1) begin
    $fatal(1, "without an abort retry 1 is not cut in cycle %0d", te + 1);
  end
  $display("first attempt ends in cycle %0d, DEADLINE %0d cuts retry 1 in cycle %0d", te,
           occ.set.deadline, te + 1);
  plan.push_back(occ);
  plan.push_back(rv_noise_occasion(3, 2, 24, 2));
  rv_run_abort(plan, te + 1, index);

  rv_records(occ.number, 0, seen);
  if (seen.size() != 1 || seen[0].status != StatusAborted || seen[0].cycle != cycle_t'(te + 1)) begin
    fail($sformatf("hypothesis 0 should have one ABORTED record written in cycle %0d", te + 1));
  end
  if (count_status(StatusRetriesCut) != 0) fail("a retry was cut in the abort cycle");
  if (rv_attempts(index, 0) != 1) fail("hypothesis 0 should make its first attempt only");
endtask

// hypothesis 1, ready before te, would be skipped in te + 1, where hypothesis 0's verdict is kept
task automatic test_rv_abort_skip();
  tb_occasion plan[$];
  tb_occasion occ;
  ff_model_occasion m;
  ff_record_t seen[$];
  int unsigned index;
  int te;
  int draws;

  draws = 0;
  do begin
    occ = rv_noise_occasion(2, 8, 40, 0);
    m   = predict(occ);
    te  = m.hyps[0].attempts[0].last_cycle;
    draws++;
  end while (m.hyps[1].ready > te && draws < 200);
  if (m.hyps[1].ready > te) $fatal(1, "no first attempt that outlasts the next prep");
  occ.set.deadline = cycle_t'(m.hyps[0].attempt_start + m.hyps[0].code.l_full);
  m = predict(occ);
  if (m.hyps[0].write_cycle != te + 1 || m.hyps[1].record.status != StatusSkipped ||
      m.hyps[1].write_cycle != te + 1) begin
    $fatal(1, "without an abort hypothesis 1 is not skipped in cycle %0d", te + 1);
  end
  $display("hypothesis 0 ends in cycle %0d, hypothesis 1 ready in cycle %0d, DEADLINE %0d", te,
           m.hyps[1].ready, occ.set.deadline);
  plan.push_back(occ);
  plan.push_back(rv_noise_occasion(3, 2, 24, 2));
  rv_run_abort(plan, te + 1, index);

  rv_records(occ.number, 0, seen);
  if (seen.size() != 1 || !(seen[0].status inside {StatusFound, StatusFailed}) ||
      seen[0].cycle != cycle_t'(te)) begin
    fail($sformatf("hypothesis 0 should keep its verdict of cycle %0d", te));
  end
  rv_records(occ.number, 1, seen);
  if (seen.size() != 1 || seen[0].status != StatusAborted || seen[0].cycle != cycle_t'(te + 1)) begin
    fail($sformatf("hypothesis 1 should have one ABORTED record written in cycle %0d", te + 1));
  end
  if (count_status(StatusSkipped) != 0) fail("a hypothesis was skipped in the abort cycle");
  if (rv_attempts(index, 1) != 0) fail("hypothesis 1 started an attempt");
endtask

// with no window read and room in the FIFO, a record taken in cycle c is written in c + 1 to
// c + 8 and the writer takes the next one from c + 9, which sets every retire and the slot rule
task automatic test_rv_fifo_take();
  tb_occasion occ;
  ff_record_t seen[$];
  int unsigned index;
  int unsigned base;
  longint unsigned start;
  int retire[$];
  int dup_free;
  int writer_free;
  int due;
  int valid_hyp;
  int prep_seen;
  bit done;

  reader_on = 1'b0;
  occ = new();
  occ.noise(2);
  occ.enable_rntis(4);
  occ.set.size[0] = '{valid: 1'b1, a: 8'd40};
  valid_hyp = 10;
  for (int c = 0; c < 12; c++) begin
    occ.set.cand[c] = '{
        level: c == valid_hyp ? 5'd1 : 5'd3,
        start_cce: 7'd0,
        size_mask: 4'b0001
    };
  end
  index = monitor.starts.size();
  base  = monitor.retires.size();
  arm(occ, done);
  source.send(occ);
  wait_start(index, start);
  while (monitor.retires.size() < base + occ.hyps()) @(posedge clk);
  reader_on = 1'b1;
  wait_records(occ.hyps());

  // the sink's rules applied to the write cycles, from the completion cycles of the records
  dup_free = 0;
  writer_free = 0;
  for (int h = 0; h < int'(occ.hyps()); h++) begin
    int write;
    int take;
    rv_records(occ.number, h, seen);
    if (seen.size() != 1) begin
      fail($sformatf("hypothesis %0d has %0d records", h, seen.size()));
      return;
    end
    write = int'(seen[0].cycle) + (seen[0].status inside {StatusFound, StatusFailed});
    retire.push_back(ff_model_max(write + 1, dup_free));
    take = ff_model_max(retire[h] + 2, writer_free);
    dup_free = take + 1;
    writer_free = take + 9;
  end
  for (int h = 0; h < int'(occ.hyps()); h++) begin
    longint unsigned seen_at;
    seen_at = monitor.retires[base+h] - start;
    if (seen_at != longint'(retire[h])) begin
      fail($sformatf(
           "hypothesis %0d retired in cycle %0d, the sink's timing gives %0d", h, seen_at, retire[h]
           ));
    end
  end

  // the prep of the valid hypothesis starts once fewer than 8 records are held, a retire counting
  // in its own cycle
  rv_records(occ.number, valid_hyp - 1, seen);
  due = int'(seen[0].cycle) + 1;
  forever begin
    int held;
    held = valid_hyp;
    foreach (retire[h]) held -= retire[h] < due;
    if (held < int'(ModelRobDepth)) break;
    due++;
  end
  prep_seen = -1;
  foreach (monitor.preps[p]) begin
    if (monitor.preps[p].occ_index == index && monitor.preps[p].hyp == valid_hyp) begin
      prep_seen = int'(monitor.preps[p].cycle);
    end
  end
  begin
    string text;
    text = "";
    foreach (retire[h]) text = {text, $sformatf(" %0d", retire[h])};
    $display("retires in cycles%s, prep of hypothesis %0d in cycle %0d, expected %0d", text,
             valid_hyp, prep_seen, due);
  end
  if (prep_seen != due) fail("the prep of the valid hypothesis is not in the expected cycle");
endtask

// one DCI found at L = 4 in occasion 7 and at L = 8 in occasion 7 again, 256 occasions later,
// with no record in between
task automatic test_rv_dup_wrap();
  tb_occasion plan[$];
  tb_occasion first;
  tb_occasion again;
  ff_set_t set;
  ff_record_t seen[$];
  ff_model_occasion m4;
  ff_model_occasion m8;
  logic [AMax-1:0] payload;
  int unsigned offset;

  set = '0;
  set.deadline = 20'hFFFFF;
  for (int i = 0; i < 2; i++) set.rnti[i] = '{enable: 1'b1, rnti: 16'($urandom)};
  set.size[0] = '{valid: 1'b1, a: 8'd40};
  payload = rv_payload(40);
  first = new();
  first.set = set;
  first.set.cand[0] = '{level: 5'd4, start_cce: 7'd0, size_mask: 4'b0001};
  first.noise(4);
  rv_put_dci(first, 0, 0, 1, payload);
  again = new();
  again.set = set;
  again.set.cand[0] = '{level: 5'd8, start_cce: 7'd0, size_mask: 4'b0001};
  again.noise(8);
  rv_put_dci(again, 0, 0, 1, payload);
  m4 = predict(first);
  m8 = predict(again);
  if (m4.hyps[0].record.status != StatusFound || m8.hyps[0].record.status != StatusFound) begin
    $fatal(1, "the DCI is not found at both levels");
  end
  first.must_find = 1'b1;
  again.must_find = 1'b1;

  offset = (256 + 7 - source.next_number % 256) % 256;
  for (int i = 0; i <= int'(offset) + 256; i++) begin
    tb_occasion occ;
    if (i == int'(offset)) occ = first;
    else if (i == int'(offset) + 256) occ = again;
    else begin
      occ = new();
      occ.set = set;
      occ.noise(1);
    end
    plan.push_back(occ);
  end
  run_plan(plan, plan_records(plan));

  rv_records(7, 0, seen);
  if (first.number != 7 || again.number != 7 || seen.size() != 2) begin
    fail($sformatf(
         "occasions %0d and %0d gave %0d records of occasion 7 hypothesis 0",
         first.number,
         again.number,
         seen.size()
         ));
    return;
  end
  foreach (seen[i]) begin
    if (seen[i].status != StatusFound || seen[i].unchecked || seen[i].payload != payload ||
        seen[i].level != LevelWidth'(i == 0 ? 4 : 8)) begin
      fail($sformatf("occasion 7 record %0d should be FOUND: %s", i, record_text(seen[i])));
    end
  end
endtask

// the FIFO full, an occasion of eight INVALID records held in the reorder buffer, and the next
// occasion started behind it
task automatic test_rv_rob_share();
  tb_occasion plan[$];
  tb_occasion fill;
  tb_occasion held;
  tb_occasion next;
  int unsigned base;
  int unsigned next_index;
  longint unsigned start;
  longint unsigned first_prep;
  int unsigned last_held;
  int unsigned first_next;
  logic [31:0] status;
  bit done;

  reader_on = 1'b0;
  fill = new();
  fill.noise(1);
  fill.enable_rntis(2);
  fill.set.size[0] = '{valid: 1'b1, a: 8'd40};
  for (int c = 0; c < 34; c++)
    fill.set.cand[c] = '{level: 5'd3, start_cce: 7'd0, size_mask: 4'b0001};
  held = new();
  held.noise(1);
  held.set = fill.set;
  for (int c = 8; c < NumCand; c++) held.set.cand[c] = '0;
  next = rv_noise_occasion(3, 1, 40, 0);
  plan = '{fill, held, next};

  // the FIFO, the writer and the duplicate check full, and the reorder buffer empty
  base = monitor.retires.size();
  next_index = monitor.starts.size() + 2;
  fork
    arm_all(plan, 0);
    begin
      source.send(fill);
      while (monitor.retires.size() < base + fill.hyps()) @(posedge clk);
      source.send(held);
      source.send(next);
    end
  join
  wait_start(next_index, start);
  repeat (300) @(posedge clk);
  reg_read(RegStatus, status);
  if (status[21:16] != 6'd32) fail($sformatf("FIFO level %0d, expected 32", status[21:16]));
  if (monitor.retires.size() != base + fill.hyps()) fail("a record retired with the FIFO full");
  foreach (monitor.preps[p]) begin
    if (monitor.preps[p].occ_index == next_index)
      fail("a prep started with the reorder buffer full");
  end

  // one record read frees the FIFO, the first held record retires, and the next occasion's first
  // prep starts in the cycle after it
  read_record(done);
  while (monitor.retires.size() <= base + fill.hyps()) @(posedge clk);
  first_prep = 0;
  while (first_prep == 0) begin
    @(posedge clk);
    foreach (monitor.preps[p]) begin
      if (monitor.preps[p].occ_index == next_index && first_prep == 0) begin
        first_prep = start + monitor.preps[p].cycle;
      end
    end
  end
  $display("first retire after the read in cycle %0d, first prep of the next occasion in cycle %0d",
           monitor.retires[base+fill.hyps()], first_prep);
  if (first_prep != monitor.retires[base+fill.hyps()] + 1) begin
    fail("the next occasion's first prep is not in the cycle after the first retire");
  end
  reader_on = 1'b1;
  wait_records(plan_records(plan));

  // every held record leaves before the next occasion's
  last_held  = 0;
  first_next = records_seen.size();
  foreach (records_seen[i]) begin
    if (records_seen[i].occasion == 8'(held.number)) last_held = i;
    if (records_seen[i].occasion == 8'(next.number) && i < first_next) first_next = i;
  end
  if (last_held > first_next) fail("a record of the next occasion left before a held one");
endtask

// sixteen FOUND records fill the duplicate table, then a match of the first, unmatched FOUND
// records, and the duplicate of an unchecked record
task automatic test_rv_dup_full_match();
  tb_occasion occ;
  tb_occasion plan[$];
  ff_model_occasion m;
  ff_record_t seen[$];

  occ = new();
  occ.noise(48);
  occ.enable_rntis(NumRnti);
  occ.set.size[0] = '{valid: 1'b1, a: 8'd40};
  occ.set.cand[0] = '{level: 5'd16, start_cce: 7'd0, size_mask: 4'b0001};
  for (int c = 1; c < 16; c++) begin
    occ.set.cand[c] = '{level: 5'd1, start_cce: 7'(15 + c), size_mask: 4'b0001};
  end
  occ.set.cand[16] = '{level: 5'd8, start_cce: 7'd0, size_mask: 4'b0001};
  occ.set.cand[17] = '{level: 5'd1, start_cce: 7'd31, size_mask: 4'b0001};
  occ.set.cand[18] = '{level: 5'd16, start_cce: 7'd32, size_mask: 4'b0001};
  occ.set.cand[19] = '{level: 5'd8, start_cce: 7'd32, size_mask: 4'b0001};
  rv_put_dci(occ, 0, 0, 3, rv_payload(40));
  for (int c = 1; c < 16; c++) rv_put_dci(occ, c, 0, $urandom_range(NumRnti - 1), rv_payload(40));
  rv_put_dci(occ, 17, 0, 5, rv_payload(40));
  rv_put_dci(occ, 18, 0, 6, rv_payload(40));

  // the L = 8 candidates see the first half of an L = 16 codeword, which is their own codeword
  occ.word[16][0] = occ.word[0][0];
  occ.word[19][0] = occ.word[18][0];
  m = predict(occ);
  foreach (m.hyps[h]) begin
    if (m.hyps[h].record.status != StatusFound) $fatal(1, "hypothesis %0d is not found", h);
  end
  occ.must_find = 1'b1;
  plan.push_back(occ);
  run_plan(plan, plan_records(plan));

  for (int h = 0; h < 20; h++) begin
    bit want_duplicate;
    bit want_unchecked;
    want_duplicate = h == 16;
    want_unchecked = h >= 17;
    rv_records(occ.number, h, seen);
    if (seen.size() != 1 ||
        seen[0].status != (want_duplicate ? StatusDuplicate : StatusFound) ||
        seen[0].unchecked != want_unchecked || seen[0].kept_hyp != 0) begin
      fail($sformatf(
           "hypothesis %0d should be %s%s: %s",
           h,
           want_duplicate ? "DUPLICATE of 0" : "FOUND",
           want_unchecked ? " unchecked" : "",
           seen.size() ? record_text(
               seen[0]
           ) : "no record"
           ));
    end
  end
endtask

// attempts at the edges of the attempt timing: back-to-back starts, aborts in the first and last
// cycles of an attempt, a retry behind a skip or cut of the other set, the deadline fit, and the
// earliest stop

task automatic run_timing_test(input string name);
  case (name)
    "at_back_to_back": test_at_back_to_back();
    "at_abort": test_at_abort();
    "at_after_cut": test_at_after_cut();
    "at_deadline": test_at_deadline();
    "at_first_crc": test_at_first_crc();
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask

// noise occasion with one candidate per code, each on CCEs of its own, eight RNTIs and T retries
function automatic tb_occasion at_occasion(int unsigned levels[$], int unsigned sizes[$],
                                           int unsigned retries);
  tb_occasion  occ;
  int unsigned cce;
  occ = new();
  occ.enable_rntis(NumRnti);
  occ.set.retries = RetryWidth'(retries);
  cce = 0;
  foreach (levels[c]) begin
    int z;
    z = -1;
    for (int i = 0; i < NumSizes; i++) begin
      if (z < 0 && occ.set.size[i].valid && occ.set.size[i].a == AWidth'(sizes[c])) z = i;
    end
    for (int i = 0; i < NumSizes; i++) begin
      if (z < 0 && !occ.set.size[i].valid) begin
        occ.set.size[i] = '{valid: 1'b1, a: AWidth'(sizes[c])};
        z = i;
      end
    end
    if (z < 0) $fatal(1, "more than %0d sizes", NumSizes);
    if (cce % levels[c] != 0) cce += levels[c] - cce % levels[c];
    occ.set.cand[c] = '{
        level: LevelWidth'(levels[c]),
        start_cce: CceWidth'(cce),
        size_mask: NumSizes'(1 << z)
    };
    cce += levels[c];
  end
  occ.noise(cce);
  return occ;
endfunction

// the attempt that the model runs on the same core just before `at`, else null
function automatic ff_model_attempt at_before(ff_model_occasion m, ff_model_attempt at);
  ff_model_attempt best;
  best = null;
  foreach (m.hyps[i]) begin
    foreach (m.hyps[i].attempts[j]) begin
      ff_model_attempt other;
      other = m.hyps[i].attempts[j];
      if (other.start_cycle < 0 || other.core != at.core || other.start_cycle >= at.start_cycle)
        continue;
      if (best == null || other.start_cycle > best.start_cycle) best = other;
    end
  end
  return best;
endfunction

// an attempt that starts in the cycle after the last cycle of the one before it on its core
function automatic bit at_back(ff_model_occasion m, ff_model_attempt at);
  ff_model_attempt previous;
  if (at.start_cycle < 0) return 1'b0;
  previous = at_before(m, at);
  return previous != null && at.start_cycle == previous.last_cycle + 1;
endfunction

// the design's attempt of a hypothesis and retry in occasion `index`, else -1
function automatic int at_seen(int unsigned index, int hyp, int retry);
  foreach (monitor.attempts[i]) begin
    if (monitor.attempts[i].occ_index == index && monitor.attempts[i].hyp == hyp &&
        monitor.attempts[i].retry == retry)
      return i;
  end
  return -1;
endfunction

// the design's attempt that started last before attempt i on the same core, else -1
function automatic int at_seen_before(int i);
  int best;
  best = -1;
  foreach (monitor.attempts[k]) begin
    if (monitor.attempts[k].occ_index != monitor.attempts[i].occ_index ||
        monitor.attempts[k].core != monitor.attempts[i].core ||
        monitor.attempts[k].start >= monitor.attempts[i].start)
      continue;
    if (best < 0 || monitor.attempts[k].start > monitor.attempts[best].start) best = k;
  end
  return best;
endfunction

// the design ran the model's attempt in its predicted cycles and core, and with `back` set in the
// cycle after the last cycle of the attempt before it on that core
function automatic void at_expect(int unsigned index, ff_model_hyp h, ff_model_attempt at, bit back,
                                  string what);
  int i;
  int k;
  i = at_seen(index, h.index, at.retry);
  if (i < 0) begin
    fail($sformatf(
         "%s: hyp %0d attempt %0d never started, predicted in cycle %0d",
         what,
         h.index,
         at.retry,
         at.start_cycle
         ));
    return;
  end
  $display("%s: hyp %0d retry %0d on core %0d in cycles %0d to %0d, predicted %0d to %0d", what,
           h.index, at.retry, monitor.attempts[i].core, monitor.attempts[i].start,
           monitor.attempts[i].stop, at.start_cycle, at.last_cycle);
  if (monitor.attempts[i].start != longint'(at.start_cycle) ||
      monitor.attempts[i].core != at.core || monitor.attempts[i].aborted ||
      monitor.attempts[i].stop != longint'(at.last_cycle)) begin
    fail($sformatf("%s: hyp %0d retry %0d not in its predicted cycles", what, h.index, at.retry));
  end
  if (back) begin
    k = at_seen_before(i);
    if (k < 0 || monitor.attempts[k].stop + 1 != monitor.attempts[i].start) begin
      fail($sformatf(
           "%s: hyp %0d retry %0d does not follow the attempt before it", what, h.index, at.retry));
    end
  end
endfunction

// one record of the hypothesis, with this status and completion cycle
function automatic void at_expect_record(int unsigned number, int hyp, status_e status,
                                         int completion, string what);
  ff_record_t seen[$];
  rv_records(number, hyp, seen);
  if (seen.size() != 1 || seen[0].status != status || seen[0].cycle != cycle_t'(completion)) begin
    fail($sformatf(
         "%s: hyp %0d should have one %s record of cycle %0d: %s",
         what,
         hyp,
         status_name(
             status
         ),
         completion,
         seen.size() ? record_text(
             seen[0]
         ) : "no record"
         ));
  end
endfunction

// draws of a four-hypothesis noise occasion at T = 8 until the model runs an attempt with two or
// more step cycles that waited for its core and starts right after the attempt before it there: a
// first attempt (kind first) or a retry behind an attempt of the other set (kind retry)
function automatic tb_occasion at_busy(input string kind, output ff_model_occasion m,
                                       output int hyp, output int retry);
  for (int draws = 0; draws < 200; draws++) begin
    tb_occasion occ;
    occ = at_occasion('{8, 2, 4, 1}, '{40, 24, 64, 12}, MaxRetries);
    m   = predict(occ);
    foreach (m.hyps[i]) begin
      foreach (m.hyps[i].attempts[j]) begin
        ff_model_attempt at;
        at = m.hyps[i].attempts[j];
        if ((kind == "first") != (j == 0) || !at_back(
                m, at
            ) || at.steps < 2 || at.ready_cycle >= at.start_cycle)
          continue;
        hyp   = i;
        retry = j;
        return occ;
      end
    end
  end
  $fatal(1, "no %s attempt that waits for a busy core", kind);
  return null;
endfunction

// a retry right after its failed attempt, and a first attempt that was ready while its core was
// busy, each in the cycle after the last cycle of the attempt before it
task automatic test_at_back_to_back();
  tb_occasion plan[$];
  tb_occasion occ;
  ff_model_occasion m;
  int unsigned index;
  int first;
  int retry_hyp;
  int retry;

  retry_hyp = -1;
  for (int draws = 0; draws < 20 && retry_hyp < 0; draws++) begin
    int unused;
    occ = at_busy("first", m, first, unused);
    foreach (m.hyps[i]) begin
      for (int j = 1; j < m.hyps[i].attempts.size(); j++) begin
        ff_model_attempt at;
        at = m.hyps[i].attempts[j];
        if (retry_hyp < 0 && at_back(m, at) && at_before(m, at) == m.hyps[i].attempts[j-1]) begin
          retry_hyp = i;
          retry = j;
        end
      end
    end
  end
  if (retry_hyp < 0) $fatal(1, "no retry right after its failed attempt");
  plan.push_back(occ);
  index = monitor.starts.size();
  run_plan(plan, plan_records(plan));
  at_expect(index, m.hyps[first], m.hyps[first].attempts[0], 1'b1,
            "first attempt ready while its core was busy");
  at_expect(index, m.hyps[retry_hyp], m.hyps[retry_hyp].attempts[retry], 1'b1,
            "retry right after its failed attempt");
endtask

// ta in the start cycle t of an attempt that follows another attempt on its core (it must not
// start), in t + S (its first step cycle), in the cycle that decides its stop bit, or in its last
// cycle, for a first attempt (CASE=first) or a retry (CASE=retry)
task automatic test_at_abort();
  string phase;
  string kind;
  tb_occasion plan[$];
  tb_occasion occ;
  ff_model_occasion m;
  ff_model_attempt at;
  int unsigned index;
  int hyp;
  int retry;
  int ta;
  int i;
  if (!$value$plusargs("PHASE=%s", phase)) phase = "start";
  if (!$value$plusargs("CASE=%s", kind)) kind = "first";
  occ = at_busy(kind, m, hyp, retry);
  at  = m.hyps[hyp].attempts[retry];
  case (phase)
    "start": ta = at.start_cycle;
    "first_step": ta = at.start_cycle + ModelSetup;
    "stop": ta = at.start_cycle + ModelSetup + at.steps - 1;
    "last": ta = at.last_cycle;
    default: $fatal(1, "unknown phase %s", phase);
  endcase
  $display("hyp %0d retry %0d in cycles %0d to %0d, stop bit in cycle %0d, ta %0d", hyp, retry,
           at.start_cycle, at.last_cycle, at.start_cycle + ModelSetup + at.steps - 1, ta);
  plan.push_back(occ);
  plan.push_back(rv_noise_occasion(3, 2, 24, 2));
  rv_run_abort(plan, ta, index);

  at_expect_record(occ.number, hyp, StatusAborted, ta, "abort");
  i = at_seen(index, hyp, retry);
  if (phase == "start") begin
    int k;
    if (i >= 0) fail($sformatf("hyp %0d started attempt %0d in ta", hyp, retry));
    k = -1;
    foreach (monitor.attempts[a]) begin
      if (monitor.attempts[a].occ_index == index && monitor.attempts[a].core == at.core &&
          monitor.attempts[a].stop + 1 == longint'(ta))
        k = a;
    end
    if (k < 0) fail("no attempt on the core ended in the cycle before ta");
  end else if (i < 0 || monitor.attempts[i].start != longint'(at.start_cycle) ||
               !monitor.attempts[i].aborted || monitor.attempts[i].stop != longint'(ta)) begin
    fail($sformatf(
         "hyp %0d: attempt %0d of cycle %0d should end without a verdict in ta",
         hyp,
         retry,
         at.start_cycle
         ));
  end
endtask

// DEADLINE that skips (CASE=skip) or cuts (CASE=cut) the set a core considers in t, so that the
// retry of its other set, ready by t, starts in t + 1
task automatic test_at_after_cut();
  string kind;
  tb_occasion plan[$];
  tb_occasion occ;
  ff_model_occasion m;
  int unsigned index;
  int cut_hyp;
  int cut_cycle;
  int next_hyp;
  int next_retry;
  if (!$value$plusargs("CASE=%s", kind)) kind = "skip";
  cut_hyp = -1;
  for (int draws = 0; draws < 100 && cut_hyp < 0; draws++) begin
    ff_model_occasion unbounded;
    // each core holds a short code in one set and a long one in the other
    if (TbCfg.num_cores == 1) occ = at_occasion('{2, 8, 1, 16}, '{24, 140, 12, 100}, MaxRetries);
    else occ = at_occasion('{2, 1, 8, 16}, '{24, 12, 140, 100}, MaxRetries);
    unbounded = predict(occ);
    foreach (unbounded.hyps[i]) begin
      foreach (unbounded.hyps[i].attempts[j]) begin
        ff_model_attempt at;
        ff_model_hyp h;
        at = unbounded.hyps[i].attempts[j];
        if (cut_hyp >= 0 || at.start_cycle < 0 || (kind == "skip") != (j == 0)) continue;
        occ.set.deadline = cycle_t'(at.start_cycle + unbounded.hyps[i].code.l_full - 1);
        m = predict(occ);
        h = m.hyps[i];
        if (h.record.status != (j == 0 ? StatusSkipped : StatusRetriesCut) || h.prep_start < 0 ||
            h.write_cycle != at.start_cycle)
          continue;
        foreach (m.hyps[y]) begin
          for (int r = 1; r < m.hyps[y].attempts.size(); r++) begin
            ff_model_attempt next;
            next = m.hyps[y].attempts[r];
            if (cut_hyp < 0 && next.core == h.core && next.start_cycle == at.start_cycle + 1 &&
                next.ready_cycle <= at.start_cycle) begin
              cut_hyp = i;
              cut_cycle = at.start_cycle;
              next_hyp = y;
              next_retry = r;
            end
          end
        end
      end
    end
  end
  if (cut_hyp < 0) $fatal(1, "no retry behind a %s of the other set", kind);
  $display("DEADLINE %0d: hyp %0d %s in cycle %0d, then retry %0d of hyp %0d", occ.set.deadline,
           cut_hyp, kind, cut_cycle, next_retry, next_hyp);
  plan.push_back(occ);
  index = monitor.starts.size();
  run_plan(plan, plan_records(plan));
  at_expect_record(occ.number, cut_hyp, kind == "skip" ? StatusSkipped : StatusRetriesCut,
                   cut_cycle, kind);
  if (at_seen(index, cut_hyp, m.hyps[cut_hyp].made) >= 0) begin
    fail($sformatf("hyp %0d started the attempt that does not fit", cut_hyp));
  end
  at_expect(index, m.hyps[next_hyp], m.hyps[next_hyp].attempts[next_retry], 1'b0, $sformatf(
            "retry behind the %s", kind));
endtask

// DEADLINE equal to the start of an attempt plus L_full, plus SLACK, for a first attempt
// (CASE=first) or a retry (CASE=retry) that starts right after the attempt before it
task automatic test_at_deadline();
  string kind;
  tb_occasion plan[$];
  tb_occasion occ;
  ff_model_occasion m;
  int unsigned index;
  int slack;
  int hyp;
  int retry;
  int start;
  if (!$value$plusargs("CASE=%s", kind)) kind = "first";
  if (!$value$plusargs("SLACK=%d", slack)) slack = 0;
  hyp = -1;
  for (int draws = 0; draws < 100 && hyp < 0; draws++) begin
    ff_model_occasion unbounded;
    occ = at_occasion('{8, 2, 4, 1}, '{40, 24, 64, 12}, MaxRetries);
    unbounded = predict(occ);
    foreach (unbounded.hyps[i]) begin
      foreach (unbounded.hyps[i].attempts[j]) begin
        ff_model_attempt at;
        ff_model_hyp h;
        bit shown;
        at = unbounded.hyps[i].attempts[j];
        if (hyp >= 0 || !at_back(unbounded, at) || (kind == "first") != (j == 0)) continue;
        occ.set.deadline = cycle_t'(at.start_cycle + unbounded.hyps[i].code.l_full + slack);
        m = predict(occ);
        h = m.hyps[i];
        if (slack >= 0)
          shown = h.attempts[j].start_cycle == at.start_cycle && at_back(m, h.attempts[j]);
        else
          shown = h.record.status == (j == 0 ? StatusSkipped : StatusRetriesCut) &&
              h.write_cycle == at.start_cycle && h.made == j;
        if (!shown) continue;
        hyp   = i;
        retry = j;
        start = at.start_cycle;
      end
    end
  end
  if (hyp < 0) $fatal(1, "no %s attempt at the deadline edge", kind);
  $display("hyp %0d retry %0d: start %0d, L_full %0d, DEADLINE %0d", hyp, retry, start,
           m.hyps[hyp].code.l_full, occ.set.deadline);
  plan.push_back(occ);
  index = monitor.starts.size();
  run_plan(plan, plan_records(plan));
  if (slack >= 0) begin
    at_expect(index, m.hyps[hyp], m.hyps[hyp].attempts[retry], 1'b1, "attempt that fits");
  end else begin
    at_expect_record(occ.number, hyp, retry == 0 ? StatusSkipped : StatusRetriesCut, start,
                     "attempt one cycle too long");
    if (at_seen(index, hyp, retry) >= 0) fail("the attempt that does not fit started");
  end
endtask

// the code whose first CRC bit in bit order is a parity bit decided in the fewest step cycles,
// since no code decides a CRC bit first; a first attempt and a retry right after it both stop there
task automatic test_at_first_crc();
  int levels[5];
  tb_occasion plan[$];
  tb_occasion occ;
  ff_model_occasion m;
  int unsigned index;
  int crc_first;
  int level;
  int a;
  int q;
  int stop_bit;
  int first_hyp;
  int retry_hyp;
  int retry;
  levels = '{1, 2, 4, 8, 16};
  crc_first = 0;
  q = -1;
  foreach (levels[l]) begin
    for (int size = AMin; size <= AMax; size++) begin
      ff_model_code code;
      code = new(levels[l], size);
      if (!code.valid) continue;
      if (code.role[code.info_bits[0]] >= size) crc_first++;
      foreach (code.info_bits[k]) begin
        int bit_index;
        bit_index = code.info_bits[k];
        if (code.role[bit_index] < size) continue;
        if (code.role[bit_index] < size + int'(CrcPlainBits) &&
            (q < 0 || code.step[bit_index] < q)) begin
          q = code.step[bit_index];
          level = levels[l];
          a = size;
          stop_bit = bit_index;
        end
        break;
      end
    end
  end
  $display(
      "codes that decide a CRC bit first: %0d; first CRC bit earliest at L %0d A %0d, bit %0d, step cycle %0d",
      crc_first, level, a, stop_bit, q);
  if (crc_first != 0) fail("a code decides a CRC bit first, so the earliest stop is not covered");

  first_hyp = -1;
  retry_hyp = -1;
  for (int draws = 0; draws < 200 && (first_hyp < 0 || retry_hyp < 0); draws++) begin
    occ = at_occasion('{level, level, level, level}, '{a, a, a, a}, MaxRetries);
    m = predict(occ);
    first_hyp = -1;
    retry_hyp = -1;
    foreach (m.hyps[i]) begin
      foreach (m.hyps[i].attempts[j]) begin
        ff_model_attempt at;
        at = m.hyps[i].attempts[j];
        if (at.start_cycle < 0 || at.pass || at.stop_bit != stop_bit) continue;
        if (j == 0 && first_hyp < 0) first_hyp = i;
        if (j > 0 && retry_hyp < 0 && m.hyps[i].attempts[j-1].stop_bit == stop_bit && at_before(
                m, at
            ) == m.hyps[i].attempts[j-1] && at_back(
                m, at
            )) begin
          retry_hyp = i;
          retry = j;
        end
      end
    end
  end
  if (first_hyp < 0 || retry_hyp < 0) $fatal(1, "no stops at the first CRC bit in a row");
  plan.push_back(occ);
  index = monitor.starts.size();
  run_plan(plan, plan_records(plan));
  at_expect(index, m.hyps[first_hyp], m.hyps[first_hyp].attempts[0], 1'b0,
            "first attempt stopped at the first CRC bit");
  at_expect(index, m.hyps[retry_hyp], m.hyps[retry_hyp].attempts[retry], 1'b1,
            "retry stopped at the first CRC bit after an attempt that stopped there");
  foreach (monitor.attempts[i]) begin
    if (monitor.attempts[i].occ_index == index && !monitor.attempts[i].aborted &&
        monitor.attempts[i].stop_bit == stop_bit && !monitor.attempts[i].pass &&
        monitor.attempts[i].stop - monitor.attempts[i].start + 1 != ModelSetup + q + ModelDrain) begin
      fail($sformatf(
           "hyp %0d retry %0d stopped at bit %0d after %0d cycles, expected S + q + D = %0d",
           monitor.attempts[i].hyp,
           monitor.attempts[i].retry,
           stop_bit,
           monitor.attempts[i].stop - monitor.attempts[i].start + 1,
           ModelSetup + q + ModelDrain
           ));
    end
  end
endtask

// a core writes two records in one cycle w: the verdict of the attempt whose last cycle is w - 1,
// and the skip (CASE=skip) or cut (CASE=cut) of its other set, considered in w

// the hypothesis whose planned attempts hold `at`, else -1
function automatic int rv6_owner(ff_model_occasion m, ff_model_attempt at);
  foreach (m.hyps[i]) begin
    foreach (m.hyps[i].attempts[j]) if (m.hyps[i].attempts[j] == at) return i;
  end
  return -1;
endfunction

task automatic test_rv6_two_records();
  string kind;
  string verdict;
  status_e cut_status;
  tb_occasion plan[$];
  tb_occasion occ;
  ff_model_occasion m;
  int unsigned index;
  int end_hyp;
  int cut_hyp;
  int cut_retry;
  int w;
  bit shown;
  if (!$value$plusargs("CASE=%s", kind)) kind = "skip";
  cut_status = kind == "skip" ? StatusSkipped : StatusRetriesCut;
  cut_hyp = -1;
  for (int draws = 0; draws < 200 && cut_hyp < 0; draws++) begin
    ff_model_occasion unbounded;
    // short codes end their hypotheses while long ones wait in the other set
    if (draws % 2 == 0)
      occ = at_occasion(
          '{1, 8, 2, 16, 1, 8}, '{12, 140, 24, 100, 12, 140}, $urandom_range(1, MaxRetries)
      );
    else
      occ = at_occasion(
          '{2, 1, 8, 16, 1, 2}, '{24, 12, 140, 100, 12, 24}, $urandom_range(1, MaxRetries)
      );
    unbounded = predict(occ);
    foreach (unbounded.hyps[i]) begin
      foreach (unbounded.hyps[i].attempts[j]) begin
        ff_model_attempt at;
        ff_model_attempt previous;
        int y;
        at = unbounded.hyps[i].attempts[j];
        if (cut_hyp >= 0 || (kind == "skip") != (j == 0) || !at_back(unbounded, at)) continue;
        previous = at_before(unbounded, at);
        y = rv6_owner(unbounded, previous);
        if (y < 0 || y == i || unbounded.hyps[y].attempt_last != previous.last_cycle) continue;

        // the attempt of hypothesis i no longer fits, and hypothesis y still ends as before
        occ.set.deadline = cycle_t'(at.start_cycle + unbounded.hyps[i].code.l_full - 1);
        m = predict(occ);
        w = at.start_cycle;
        shown = m.hyps[i].record.status == cut_status && m.hyps[i].write_cycle == w &&
            m.hyps[i].made == j && m.hyps[y].record.status inside {StatusFound, StatusFailed} &&
            m.hyps[y].write_cycle == w && m.hyps[y].attempt_last == w - 1 &&
            m.hyps[y].core == m.hyps[i].core;
        if (!shown) continue;
        cut_hyp   = i;
        cut_retry = j;
        end_hyp   = y;
      end
    end
  end
  if (cut_hyp < 0) $fatal(1, "no verdict and %s of the other set in one cycle", kind);
  verdict = status_name(m.hyps[end_hyp].record.status);
  $display("DEADLINE %0d, T %0d: core %0d writes hyp %0d %s and hyp %0d %s in cycle %0d",
           occ.set.deadline, occ.set.retries, m.hyps[cut_hyp].core, end_hyp, verdict, cut_hyp,
           status_name(cut_status), w);
  plan.push_back(occ);
  index = monitor.starts.size();
  run_plan(plan, plan_records(plan));

  // both records of cycle w, the verdict's attempt ended in w - 1 and the cut attempt never ran
  at_expect(index, m.hyps[end_hyp], m.hyps[end_hyp].attempts[m.hyps[end_hyp].made-1], 1'b0,
            "attempt that ends its hypothesis");
  at_expect_record(occ.number, end_hyp, m.hyps[end_hyp].record.status, w - 1, "verdict");
  at_expect_record(occ.number, cut_hyp, cut_status, w, kind);
  if (at_seen(index, cut_hyp, cut_retry) >= 0) fail("the attempt that does not fit started");
  shown = 1'b0;
  foreach (monitor.writes[e]) begin
    if (monitor.writes[e].occ_index == index && monitor.writes[e].cycle == longint'(w)) begin
      shown = monitor.writes[e].hyp == end_hyp;
    end
  end
  if (!shown) fail($sformatf("the record write of cycle %0d does not show hyp %0d", w, end_hyp));
endtask

// list mode

// an occasion of the SC-flip vector files or made here, decoded in list mode with LIST_STOP at its
// reset value; the generator's SC-flip outcome no longer applies
function automatic void make_list(tb_occasion occ);
  if (occ.set.mode != ModeList) begin
    occ.has_peer = 1'b0;
    occ.set.list_stop = ListStopReset;
  end
  occ.set.mode = ModeList;
endfunction

// list attempt length by the step schedule of the specification: 64 elements up to the step into
// the first leaf outside the schedule mask, 8 a slot after it, Rate-0 nodes stepped into after it,
// and two selection cycles after every leaf outside the schedule mask
function automatic int list_length(ff_model_code code, int stop_bit);
  bit rate0[LogNMax+1][NMax];
  int stages[$];
  int nodes[$];
  int cycles;
  int first;
  bit wide;
  for (int j = 0; j < code.n; j++) rate0[0][j] = code.sched[j];
  for (int s = 1; s <= code.log_n; s++) begin
    for (int j = 0; j < (code.n >> s); j++) rate0[s][j] = rate0[s-1][2*j] && rate0[s-1][2*j+1];
  end
  first = -1;
  for (int j = code.n - 1; j >= 0; j--) if (!code.sched[j]) first = j;
  cycles = 0;
  wide   = 1'b1;

  // walk in visit order, left child on top of the stack
  stages = '{code.log_n - 1, code.log_n - 1};
  nodes  = '{1, 0};
  while (stages.size() != 0) begin
    int s;
    int j;
    s = stages.pop_back();
    j = nodes.pop_back();
    if (rate0[s][j] && wide) continue;
    cycles += wide ? ((1 << s) + NumPe - 1) / NumPe : ((1 << s) + SlotPe - 1) / SlotPe;
    if (rate0[s][j]) continue;
    if (s == 0) begin
      cycles += SelectCycles;
      if (j == first) wide = 1'b0;
      if (j == stop_bit) return ModelSetup + cycles + ModelDrain;
      continue;
    end
    stages.push_back(s - 1);
    nodes.push_back(2 * j + 1);
    stages.push_back(s - 1);
    nodes.push_back(2 * j);
  end
  $fatal(1, "bit %0d is never decided in list mode", stop_bit);
  return 0;
endfunction

function automatic int last_info_bit(ff_model_code code);
  return code.info_bits[code.info_bits.size()-1];
endfunction

function automatic int list_full(ff_model_code code);
  return list_length(code, last_info_bit(code));
endfunction

// the model's list attempts against the schedule: one attempt, and its length from the walk
function automatic void check_list_model(ff_model_occasion m);
  foreach (m.hyps[i]) begin
    ff_model_hyp h;
    ff_model_attempt at;
    h = m.hyps[i];
    if (!h.valid || h.attempts.size() == 0) continue;
    at = h.attempts[0];
    if (h.attempts.size() != 1) begin
      fail($sformatf("model: list hyp %0d plans %0d attempts", i, h.attempts.size()));
    end
    if (h.l_full != list_full(h.code)) begin
      fail($sformatf(
           "model: list hyp %0d L %0d A %0d has L_full %0d, the walk gives %0d",
           i,
           h.level,
           h.a,
           h.l_full,
           list_full(
               h.code
           )
           ));
    end
    if (at.length != list_length(h.code, at.stop_bit)) begin
      fail($sformatf(
           "model: list hyp %0d L %0d A %0d stops at bit %0d after %0d cycles, the walk gives %0d",
           i,
           h.level,
           h.a,
           at.stop_bit,
           at.length,
           list_length(
               h.code, at.stop_bit
           )
           ));
    end
  end
endfunction

function automatic ff_model_occasion predict_list(tb_occasion occ);
  ff_model_occasion m;
  m = predict(occ);
  check_list_model(m);
  return m;
endfunction

// vector files in list mode
function automatic void plan_list_vectors(inout tb_occasion plan[$]);
  plan_vectors(plan);
  foreach (plan[i]) make_list(plan[i]);
  if ($test$plusargs("EXPECT_SATURATION")) expect_saturation(plan);
endfunction

// some repetition code combines its copies into a saturated channel LLR
function automatic void expect_saturation(tb_occasion plan[$]);
  int unsigned saturated;
  saturated = 0;
  foreach (plan[i]) begin
    ff_model_occasion m;
    m = predict_list(plan[i]);
    foreach (m.hyps[h]) begin
      if (!m.hyps[h].valid || m.hyps[h].code.mode != RmRepetition) continue;
      for (int n = 0; n < m.hyps[h].code.n; n++) begin
        if (m.hyps[h].y[n] == 8'sd127 || m.hyps[h].y[n] == -8'sd127) begin
          saturated++;
          break;
        end
      end
    end
  end
  $display("%0d repetition hypotheses with a saturated channel LLR", saturated);
  if (saturated == 0) fail("no repetition hypothesis saturates a channel LLR");
endfunction

// random occasions in list mode, with stalls, a random reader and some deadlines on the edge
function automatic void plan_list_random(inout tb_occasion plan[$]);
  int unsigned count;
  source.stall_percent = 30;
  read_mode = ReadRandom;
  max_read_gap = 60;
  plan = vectors;
  if (!$value$plusargs("OCCASIONS=%d", count)) count = 3;
  for (int i = 0; i < int'(count); i++) begin
    tb_occasion  occ;
    int unsigned cces;
    occ  = new();
    cces = $urandom_range(NumCce, 1);
    occ.noise(cces, $urandom_range(32, 2));
    occ.random_set(cces, $urandom_range(12, 0), 10);
    plan.insert($urandom_range(plan.size()), occ);
  end
  foreach (plan[i]) begin
    make_list(plan[i]);
    plan[i].set.retries = RetryWidth'($urandom_range(MaxRetries));
    if ($urandom_range(2) == 0) begin
      ff_model_occasion m;
      int unsigned pick;
      m = predict_list(plan[i]);
      if (m.hyps.size() != 0) begin
        pick = $urandom_range(m.hyps.size() - 1);
        if (m.hyps[pick].valid && m.hyps[pick].attempt_start >= 0) begin
          plan[i].set.deadline = cycle_t
              '(m.hyps[pick].attempt_start + list_full(m.hyps[pick].code) - $urandom_range(1));
        end
      end
    end
  end
endfunction

// noise-only list occasions with every RNTI entry enabled
function automatic void plan_list_noise(inout tb_occasion plan[$]);
  int unsigned count;
  if (!$value$plusargs("OCCASIONS=%d", count)) count = 3;
  for (int i = 0; i < int'(count); i++) begin
    tb_occasion  occ;
    int unsigned cces;
    occ  = new();
    cces = $urandom_range(NumCce, 16);
    occ.noise(cces);
    occ.random_set(cces, 10, 0);
    occ.enable_rntis(NumRnti);
    make_list(occ);
    plan.push_back(occ);
  end
endfunction

// penalty of deciding d on a leaf LLR
function automatic int list_penalty(bit d, llr_t llr);
  int value;
  value = int'($signed(llr));
  return d != (value < 0) ? (value < 0 ? -value : value) : 0;
endfunction

// selections of a model attempt where a candidate that was not kept has the PM of slot 7, so the
// candidate order decided which of the two stays
function automatic int unsigned model_boundary_ties(ff_model_attempt at);
  int unsigned ties;
  ties = 0;
  foreach (at.selects[s]) begin
    ff_model_select_t sel;
    sel = at.selects[s];
    if (!sel.split || sel.check || sel.slot_live != '1) continue;
    for (int r = 0; r < NumSlots; r++) begin
      int unsigned p;
      bit sibling_kept;
      int base;
      p = sel.slot_parent[r];
      sibling_kept = 1'b0;
      for (int x = 0; x < NumSlots; x++) begin
        if (x != r && sel.slot_parent[x] == p) sibling_kept = 1'b1;
      end
      if (sibling_kept) continue;
      base = int'(sel.slot_pm[r]) - list_penalty(sel.slot_bit[r], sel.leaf_llr[p]);
      if (base + list_penalty(!sel.slot_bit[r], sel.leaf_llr[p]) == int'(sel.slot_pm[NumSlots-1]))
        ties++;
    end
  end
  return ties;
endfunction

// paths of the slots after the last selection of a model attempt
function automatic void model_paths(ff_model_attempt at, output bit [NMax-1:0] path[NumSlots]);
  bit [NMax-1:0] previous[NumSlots];
  foreach (path[r]) path[r] = '0;
  foreach (at.selects[s]) begin
    previous = path;
    for (int r = 0; r < NumSlots; r++) begin
      path[r] = at.selects[s].slot_live[r] ? previous[at.selects[s].slot_parent[r]] : '0;
      path[r][at.selects[s].bit_index] = at.selects[s].slot_bit[r];
    end
  end
endfunction

// unflagged slots after the last selection of a passing model attempt, another with the winner's
// PM, the smallest (tie), or with an RNTI entry other than the winner's (two_rnti)
function automatic bit model_final(ff_model_hyp h, ff_set_t set, string kind);
  ff_model_attempt at;
  ff_model_select_t last;
  bit [NMax-1:0] path[NumSlots];
  logic [AMax-1:0] payload;
  int best;
  int rnti;
  at = h.attempts[0];
  if (!at.pass || at.selects.size() == 0) return 1'b0;
  last = at.selects[at.selects.size()-1];
  model_paths(at, path);
  best = -1;
  for (int r = 0; r < NumSlots; r++) begin
    if (!last.slot_live[r] || last.slot_flag[r]) continue;
    if (best < 0 || last.slot_pm[r] < last.slot_pm[best]) best = r;
  end
  if (best < 0) return 1'b0;
  rnti = path_rnti(h, path[best], set, payload);
  for (int r = 0; r < NumSlots; r++) begin
    if (r == best || !last.slot_live[r] || last.slot_flag[r]) continue;
    if (kind == "tie" && last.slot_pm[r] == last.slot_pm[best]) return 1'b1;
    if (kind == "two_rnti" && path_rnti(h, path[r], set, payload) != rnti) return 1'b1;
  end
  return 1'b0;
endfunction

// low-magnitude channel LLRs, where candidates often meet with equal path metrics, drawn until
// the model keeps one of two equal candidates by their order
function automatic void plan_list_ties(inout tb_occasion plan[$]);
  for (int draws = 0; draws < 50; draws++) begin
    tb_occasion occ;
    ff_model_occasion m;
    int unsigned ties;
    occ = at_occasion('{8, 4, 2, 1}, '{40, 64, 24, 12}, 0);
    occ.noise(occ.llr.size() / CceLlrs, 1 + draws % 2);
    make_list(occ);
    m = predict_list(occ);
    ties = 0;
    foreach (m.hyps[i]) if (m.hyps[i].valid) ties += model_boundary_ties(m.hyps[i].attempts[0]);
    if (ties == 0) continue;
    $display("%0d selections of the model keep one of two equal candidates by their order", ties);
    plan.push_back(occ);
    return;
  end
  $fatal(1, "no selection with equal candidates at the edge of the list");
endfunction

// one DCI at L = 16 from CCE 0, also seen by the L = 8 candidate of its first half
function automatic void plan_list_duplicate(inout tb_occasion plan[$]);
  tb_occasion occ;
  occ = dci_occasion(16, 40, 0, 1'b0, 14.0);
  occ.llr = {occ.llr, occ.llr};
  occ.set.cand[1] = '{level: 5'd8, start_cce: 7'd0, size_mask: 4'b0001};
  occ.set.cand[2] = '{level: 5'd8, start_cce: 7'd8, size_mask: 4'b0001};
  occ.set.cand[3] = '{level: 5'd4, start_cce: 7'd16, size_mask: 4'b0001};
  occ.word[1][0] = occ.word[0][0];
  occ.must_find = 1'b1;
  make_list(occ);
  plan.push_back(occ);
endfunction

function automatic void plan_list_near(inout tb_occasion plan[$]);
  string kind;
  if (!$value$plusargs("CASE=%s", kind)) kind = "two_rnti";
  plan.push_back(near_pair_occasion(kind, 8));
  plan.push_back(near_pair_occasion(kind, 2));
endfunction

// draws until the model's list attempt of hypothesis 0 stops before its last bit with every path
// flagged, by parity (CASE=parity) or by empty RNTI masks (CASE=mask)
function automatic tb_occasion list_flagged_occasion(string kind);
  int unsigned draws;
  if (!$value$plusargs("DRAWS=%d", draws)) draws = 400;
  for (int unsigned d = 0; d < draws; d++) begin
    tb_occasion occ;
    ff_model_occasion m;
    ff_model_hyp h;
    ff_model_attempt at;
    int role;
    real mean;
    if (kind == "parity") begin
      mean = 0.5 + real'($urandom_range(100)) / 50.0;
      occ  = dci_occasion(8, 40, 0, 1'b0, mean);
    end else begin
      mean = 4.0 + real'($urandom_range(100)) / 10.0;
      occ  = dci_occasion(8, 64, 0, 1'b1, mean);
      for (int j = 1; j < NumRnti; j++) occ.set.rnti[j].enable = 1'b0;
    end
    make_list(occ);
    m = predict_list(occ);
    h = m.hyps[0];
    if (!h.valid) continue;
    at   = h.attempts[0];
    role = h.code.role[at.stop_bit];
    if (at.pass || at.stop_bit == last_info_bit(h.code) || role < h.a) continue;
    if (at.selects.size() == 0 || (at.selects[$].slot_live & ~at.selects[$].slot_flag) != '0)
      continue;
    if ((kind == "parity") != (role < h.a + int'(CrcPlainBits))) continue;
    $display("list stop by %s after %0d draws: %s, stop at bit %0d (CRC bit %0d) of %0d", kind,
             d + 1, occ.label, at.stop_bit, role - h.a, last_info_bit(h.code));
    return occ;
  end
  $fatal(1, "no list stop by %s in %0d draws", kind, draws);
  return null;
endfunction

function automatic void plan_list_flagged(inout tb_occasion plan[$]);
  string kind;
  if (!$value$plusargs("CASE=%s", kind)) kind = "parity";
  plan.push_back(list_flagged_occasion(kind));
endfunction

// a DCI that SC-flip with T = 0 misses and list mode finds, decoded once in each mode, from the
// generator's case when there is one, else from draws of the model
function automatic void plan_list_rescue(inout tb_occasion plan[$]);
  int unsigned draws;
  if (vectors.size() != 0) begin
    tb_occasion flip_occ;
    tb_occasion list_occ;
    ff_model_occasion flip_model;
    ff_model_occasion list_model;
    list_occ = vectors[0];
    list_occ.must_find = 1'b1;
    for (int c = 1; c < NumCand; c++) list_occ.set.cand[c] = '0;
    flip_occ = list_occ.copy();
    flip_occ.set.mode = ModeFlip;
    flip_occ.set.retries = 0;
    flip_occ.must_find = 1'b0;
    flip_model = predict(flip_occ);
    list_model = predict_list(list_occ);
    if (list_occ.set.mode != ModeList || flip_model.hyps[0].record.status != StatusFailed ||
        list_model.hyps[0].record.status != StatusFound) begin
      $fatal(1, "the model does not confirm the generator's case");
    end
    plan.push_back(flip_occ);
    plan.push_back(list_occ);
    return;
  end
  if (!$value$plusargs("DRAWS=%d", draws)) draws = 2000;
  for (int unsigned d = 0; d < draws; d++) begin
    tb_occasion flip_occ;
    tb_occasion list_occ;
    ff_model_occasion m;
    real mean;
    mean = 1.0 + real'($urandom_range(100)) / 50.0;
    flip_occ = dci_occasion(4, 40, 0, 1'b0, mean);
    m = predict(flip_occ);
    if (!m.hyps[0].valid || m.hyps[0].record.status != StatusFailed) continue;
    list_occ = flip_occ.copy();
    make_list(list_occ);
    m = predict_list(list_occ);
    if (m.hyps[0].record.status != StatusFound ||
        m.hyps[0].record.payload != list_occ.word[0][0].payload)
      continue;
    $display("SC-flip misses and list mode finds after %0d draws: %s", d + 1, flip_occ.label);
    list_occ.must_find = 1'b1;
    plan.push_back(flip_occ);
    plan.push_back(list_occ);
    return;
  end
  $fatal(1, "no DCI that only list mode finds in %0d draws", draws);
endfunction

// the SC-flip record FAILED, then the list record FOUND with the transmitted DCI
function automatic void expect_list_rescue(tb_occasion plan[$]);
  ff_record_t flip[$];
  ff_record_t list[$];
  rv_records(plan[0].number, 0, flip);
  rv_records(plan[1].number, 0, list);
  if (flip.size() != 1 || flip[0].status != StatusFailed) fail("the SC-flip record is not FAILED");
  if (list.size() != 1 || list[0].status != StatusFound ||
      list[0].payload != plan[1].word[0][0].payload) begin
    fail("the list record does not carry the transmitted DCI");
  end
endfunction

// attempt lengths at N = 512 for L = 4 and L = 8 with the same K, all on clean DCIs
function automatic tb_occasion list_lengths_occasion();
  tb_occasion  occ;
  int unsigned levels[4] = '{4, 8, 4, 8};
  int unsigned sizes [4] = '{140, 140, 40, 40};
  occ = new();
  occ.enable_rntis(NumRnti);
  occ.set.size[0] = '{valid: 1'b1, a: 8'd140};
  occ.set.size[1] = '{valid: 1'b1, a: 8'd40};
  occ.noise(32);
  for (int c = 0; c < 4; c++) begin
    occ.set.cand[c] = '{
        level: LevelWidth'(levels[c]),
        start_cce: CceWidth'(8 * c),
        size_mask: NumSizes'(c < 2 ? 1 : 2)
    };
    put_word(occ, c, c < 2 ? 0 : 1, c % NumRnti, 16.0);
  end
  occ.must_find = 1'b1;
  make_list(occ);
  return occ;
endfunction

// a DCI on candidate c, written over the LLRs of its CCEs
function automatic void put_word(tb_occasion occ, int unsigned c, int unsigned size_idx,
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

task automatic test_list_lengths();
  tb_occasion plan[$];
  tb_occasion occ;
  ff_model_occasion m;
  int unsigned index;
  int seen[4];
  occ = list_lengths_occasion();
  m   = predict_list(occ);
  plan.push_back(occ);
  index = monitor.starts.size();
  run_plan(plan, plan_records(plan));
  foreach (seen[h]) begin
    ff_model_hyp hyp;
    int i;
    hyp = m.hyps[h];
    at_expect(index, hyp, hyp.attempts[0], 1'b0, $sformatf("L %0d K %0d", hyp.level, hyp.code.k));
    i = at_seen(index, h, 0);
    seen[h] = i < 0 ? -1 : int'(monitor.attempts[i].stop - monitor.attempts[i].start + 1);
    if (i >= 0 && seen[h] != list_length(hyp.code, monitor.attempts[i].stop_bit)) begin
      fail($sformatf(
           "L %0d K %0d: %0d cycles to bit %0d, the walk gives %0d",
           hyp.level,
           hyp.code.k,
           seen[h],
           monitor.attempts[i].stop_bit,
           list_length(
               hyp.code, monitor.attempts[i].stop_bit
           )
           ));
    end
  end
  for (int pair = 0; pair < 2; pair++) begin
    int i4;
    int i8;
    i4 = at_seen(index, 2 * pair, 0);
    i8 = at_seen(index, 2 * pair + 1, 0);
    if (i4 < 0 || i8 < 0) continue;
    $display("K %0d: L = 4 takes %0d cycles to bit %0d, L = 8 takes %0d cycles to bit %0d",
             m.hyps[2*pair].code.k, seen[2*pair], monitor.attempts[i4].stop_bit, seen[2*pair+1],
             monitor.attempts[i8].stop_bit);
    if (monitor.attempts[i4].stop_bit == monitor.attempts[i8].stop_bit &&
        seen[2*pair] != seen[2*pair+1]) begin
      fail($sformatf(
           "K %0d: L = 4 and L = 8 stop at the same bit after different lengths",
           m.hyps[2*pair].code.k
           ));
    end
  end
endtask

// DEADLINE equal to the start of a list attempt plus L_full, plus SLACK
task automatic test_list_deadline();
  tb_occasion plan[$];
  tb_occasion occ;
  ff_model_occasion m;
  ff_model_occasion unbounded;
  int unsigned index;
  int slack;
  int hyp;
  int start;
  int full;
  if (!$value$plusargs("SLACK=%d", slack)) slack = 0;
  occ = list_lengths_occasion();
  unbounded = predict_list(occ);

  // the last hypothesis waits for its core, so its start is not the occasion's first attempt
  hyp = unbounded.hyps.size() - 1;
  start = unbounded.hyps[hyp].attempt_start;
  full = list_full(unbounded.hyps[hyp].code);
  if (unbounded.hyps[hyp].attempts[0].stop_bit == last_info_bit(
          unbounded.hyps[hyp].code
      ) && unbounded.hyps[hyp].attempts[0].length != full) begin
    fail($sformatf(
         "model: L_full %0d, the walk gives %0d", unbounded.hyps[hyp].attempts[0].length, full));
  end
  occ.set.deadline = cycle_t'(start + full + slack);
  occ.set.retries = MaxRetries;
  m = predict_list(occ);
  $display("hyp %0d: start %0d, L_full %0d, DEADLINE %0d", hyp, start, full, occ.set.deadline);
  if (slack >= 0 ? m.hyps[hyp].attempt_start != start :
      m.hyps[hyp].record.status != StatusSkipped || m.hyps[hyp].write_cycle != start) begin
    $fatal(1, "the model does not show the deadline edge of hyp %0d", hyp);
  end
  plan.push_back(occ);
  index = monitor.starts.size();
  run_plan(plan, plan_records(plan));
  if (slack >= 0) begin
    at_expect(index, m.hyps[hyp], m.hyps[hyp].attempts[0], 1'b0, "list attempt that fits");
  end else begin
    at_expect_record(occ.number, hyp, StatusSkipped, start, "list attempt one cycle too long");
    if (at_seen(index, hyp, 0) >= 0) fail("the list attempt that does not fit started");
  end
  if (scoreboard.status_count[StatusRetriesCut] != 0) fail("RETRIES_CUT in list mode");
endtask

// the hypothesis whose attempt ends last in the model, and the core and set of its prep
function automatic ff_model_hyp last_attempt_hyp(ff_model_occasion m);
  ff_model_hyp last;
  last = null;
  foreach (m.hyps[i]) begin
    if (m.hyps[i].attempt_last < 0) continue;
    if (last == null || m.hyps[i].attempt_last > last.attempt_last) last = m.hyps[i];
  end
  return last;
endfunction

// an occasion of one mode whose last attempt runs on core 0 and set 0, then an occasion of the
// other mode, armed and loaded ahead, whose first attempt takes that core and set (CASE=to_list
// or to_flip)
task automatic test_list_mode_change();
  string kind;
  tb_occasion plan[$];
  tb_occasion first;
  tb_occasion second;
  ff_model_occasion m;
  ff_model_occasion next;
  ff_model_hyp last;
  ff_model_hyp after;
  int unsigned index;
  int i;
  int k;
  if (!$value$plusargs("CASE=%s", kind)) kind = "to_list";
  first = null;
  for (int draws = 0; draws < 400 && first == null; draws++) begin
    tb_occasion occ;
    if (TbCfg.num_cores == 1) occ = at_occasion('{2, 4, 1}, '{24, 40, 12}, MaxRetries);
    else occ = at_occasion('{4, 2, 1, 8, 2}, '{40, 24, 12, 64, 40}, MaxRetries);
    if (kind == "to_flip") make_list(occ);
    m = kind == "to_flip" ? predict_list(occ) : predict(occ);
    last = last_attempt_hyp(m);
    if (last != null && last.core == 0 && last.set == 0) first = occ;
  end
  if (first == null) $fatal(1, "no occasion whose last attempt runs on core 0 and set 0");
  second = at_occasion('{4, 2}, '{40, 24}, MaxRetries);
  if (kind == "to_list") make_list(second);
  next = kind == "to_list" ? predict_list(second) : predict(second);
  if (next.hyps[0].core != 0 || next.hyps[0].set != 0) begin
    $fatal(1, "the model preps hyp 0 into core %0d set %0d", next.hyps[0].core, next.hyps[0].set);
  end
  $display("hyp %0d ends the first occasion on core 0 set 0 in cycle %0d", last.index,
           last.attempt_last);
  plan.push_back(first);
  plan.push_back(second);
  index = monitor.starts.size();
  run_plan(plan, plan_records(plan));

  // the first attempt of the second occasion follows the last attempt of the first on core 0
  i = at_seen(index, last.index, last.made - 1);
  k = at_seen(index + 1, 0, 0);
  if (i < 0 || k < 0) begin
    fail("the attempts at the mode change were not seen");
    return;
  end
  $display(
      "last attempt in cycles %0d to %0d of occasion %0d, next first attempt from cycle %0d of occasion %0d (starts %0d apart)",
      monitor.attempts[i].start, monitor.attempts[i].stop, first.number, monitor.attempts[k].start,
      second.number, monitor.starts[index+1].cycle - monitor.starts[index].cycle);
  if (monitor.attempts[i].core != 0 || monitor.attempts[k].core != 0) begin
    fail("the attempts at the mode change ran on another core");
  end
  after = scoreboard.model_hyp(index + 1, 0);
  if (after == null) fail("the model holds no hyp 0 after the mode change");
  else at_expect(index + 1, after, after.attempts[0], 1'b0, "first attempt after the mode change");
endtask

// an abort in the middle of a list attempt, then an SC-flip occasion and a list occasion
task automatic test_list_abort();
  tb_occasion plan[$];
  tb_occasion first;
  ff_model_occasion m;
  longint unsigned start;
  int aborts_before;
  int x;
  first = abort_occasion();
  first.set.retries = 0;
  make_list(first);
  m = predict_list(first);
  x = abort_cycle("attempt", m);
  $display("abort of a list occasion in occasion cycle %0d", x);
  plan.push_back(first);
  for (int i = 0; i < 2; i++) begin
    tb_occasion occ;
    occ = new();
    occ.noise(24);
    occ.random_set(24, 8, 0);
    if (i == 1) make_list(occ);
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
  check_abort_phase("attempt", monitor.aborts[$].occ_index, monitor.aborts[$].cycle);
  if (scoreboard.started[monitor.aborts[$].occ_index].model.set.mode != ModeList) begin
    fail("the aborted occasion was not in list mode");
  end
endtask

// the split of a first attempt on core 0 and set 0 with the most live slots before it, other than
// the attempt's last selection and its first; returns its selection index, or -1 with no such split
function automatic int select_target(ff_model_occasion m, output int hyp);
  int best;
  int most;
  best = -1;
  most = 1;
  hyp  = -1;
  foreach (m.hyps[i]) begin
    ff_model_attempt at;
    if (m.hyps[i].core != 0 || m.hyps[i].set != 0 || m.hyps[i].attempt_start < 0) continue;
    at = m.hyps[i].attempts[0];
    for (int k = 1; k + 1 < at.selects.size(); k++) begin
      int live;
      live = $countones(at.selects[k-1].slot_live);
      if (!at.selects[k].split || live <= most) continue;
      most = live;
      best = k;
      hyp  = i;
    end
  end
  return best;
endfunction

// an abort whose ta falls in the first or second selection cycle of a split, then a list occasion
// and an SC-flip occasion whose first attempts take the same core and set
task automatic list_abort_select(input bit second);
  string which;
  tb_occasion plan[$];
  tb_occasion first;
  ff_model_occasion m;
  ff_model_attempt at;
  ff_model_select_t sel;
  tb_select_t shown[$];
  longint unsigned start;
  int unsigned index;
  int unsigned aborts_before;
  int unsigned records_before;
  int hyp;
  int k;
  int x;
  int i;
  int previous;
  which = second ? "second" : "first";
  first = null;
  for (int draws = 0; draws < 100 && first == null; draws++) begin
    tb_occasion occ;
    occ = abort_occasion();
    occ.set.retries = 0;
    make_list(occ);
    m = predict_list(occ);
    k = select_target(m, hyp);
    if (k >= 0) first = occ;
  end
  if (first == null) $fatal(1, "no list attempt on core 0 and set 0 with a split to abort in");
  at  = m.hyps[hyp].attempts[0];
  sel = at.selects[k];
  x   = at.decision_cycle(sel.step) - (second ? 0 : 1);
  $display(
      "abort with ta in occasion cycle %0d, the %s selection cycle of bit %0d (selection %0d of %0d, %0d live slots before it) of hyp %0d",
      x, which, sel.bit_index, k, at.selects.size(), $countones(at.selects[k-1].slot_live), hyp);
  plan.push_back(first);
  for (int j = 0; j < 2; j++) begin
    tb_occasion occ;
    ff_model_occasion next;
    occ = dci_occasion(8, 40, 0, 1'b0, 14.0);
    if (j == 0) make_list(occ);
    next = j == 0 ? predict_list(occ) : predict(occ);
    if (next.hyps[0].core != 0 || next.hyps[0].set != 0 || next.hyps[0].outcome != StatusFound) begin
      $fatal(1, "the model does not find the DCI of %s on core 0 set 0", occ.label);
    end
    plan.push_back(occ);
  end

  index = monitor.starts.size();
  aborts_before = monitor.aborts.size();
  records_before = scoreboard.records_read;
  fork
    arm_all(plan, 0);
    begin
      foreach (plan[j]) source.send(plan[j]);
    end
    begin
      wait_start(index, start);
      abort_at(first.number, start + longint'(x) - AbortLatency);
    end
  join
  wait_records(records_before + plan_records(plan));

  // ta in the chosen selection cycle, after the selections before it
  if (monitor.aborts.size() != aborts_before + 1 || monitor.aborts[$].occ_index != index) begin
    fail("the abort did not take effect");
    return;
  end
  if (monitor.aborts[$].cycle != longint'(x)) begin
    fail($sformatf("ta in occasion cycle %0d, planned %0d", monitor.aborts[$].cycle, x));
  end
  i = at_seen(index, hyp, 0);
  if (i < 0) begin
    fail($sformatf("hyp %0d never started", hyp));
    return;
  end
  if (!monitor.attempts[i].aborted || monitor.attempts[i].core != 0 ||
      monitor.attempts[i].start != longint'(at.start_cycle)) begin
    fail($sformatf(
         "hyp %0d ran on core %0d from cycle %0d (aborted %0d), planned core 0 from %0d",
         hyp,
         monitor.attempts[i].core,
         monitor.attempts[i].start,
         monitor.attempts[i].aborted,
         at.start_cycle
         ));
  end
  if (monitor.attempts[i].stop - monitor.attempts[i].start != longint'(sel.step - (second ? 0 : 1))) begin
    fail($sformatf(
         "hyp %0d ended %0d cycles after its start, not in the %s selection cycle of bit %0d",
         hyp,
         monitor.attempts[i].stop - monitor.attempts[i].start,
         which,
         sel.bit_index
         ));
  end
  shown = monitor.attempts[i].selection;
  previous = at.decision_cycle(at.selects[k-1].step);
  if (shown.size() != k || shown[k-1].bit_index != at.selects[k-1].bit_index ||
      shown[k-1].cycle != longint'(previous)) begin
    fail($sformatf("hyp %0d showed %0d selections before ta, expected %0d", hyp, shown.size(), k));
  end
  if (scoreboard.started[index].model.set.mode != ModeList) begin
    fail("the aborted occasion was not in list mode");
  end

  // the next two occasions on the same core and set
  for (int j = 1; j <= 2; j++) begin
    ff_model_hyp after;
    after = scoreboard.model_hyp(index + j, 0);
    if (after == null) begin
      fail($sformatf("the model holds no hyp 0 of occasion %0d", plan[j].number));
      continue;
    end
    if (after.core != 0 || after.set != 0 || after.record.status != StatusFound) begin
      fail($sformatf("hyp 0 of occasion %0d did not decode on core 0 set 0", plan[j].number));
    end
    at_expect(index + j, after, after.attempts[0], 1'b0,
              j == 1 ? "list attempt after the abort" : "SC-flip attempt after the abort");
  end
endtask

task automatic test_list_abort_select();
  list_abort_select(1'b0);
  list_abort_select(1'b1);
endtask

// the first split from the middle of the walk on, other than the last selection, else -1
function automatic int middle_split(ff_model_attempt at);
  for (int k = at.selects.size() / 2; k + 1 < at.selects.size(); k++) begin
    if (at.selects[k].split && $countones(at.selects[k-1].slot_live) == NumSlots) return k;
  end
  return -1;
endfunction

// the block's reset in a list attempt on core 0 and set 0, after splits have filled several slots:
// in a step cycle before a split, or in its first or second selection cycle (select and second),
// then a list occasion and an SC-flip occasion whose first attempts take the same core and set
task automatic reset_list(input bit select, input bit second);
  string where;
  tb_occasion plan[$];
  tb_occasion first;
  ff_model_occasion m;
  ff_model_attempt at;
  ff_model_select_t sel;
  tb_select_t shown[$];
  longint unsigned start;
  int unsigned index;
  int unsigned resets_before;
  int unsigned base;
  logic [31:0] rdata;
  logic error;
  bit done;
  int hyp;
  int k;
  int x;
  int i;
  int previous;
  int decided;

  // the early stop is off, so that attempts walk far and MODE holds a value that reset must clear
  first = null;
  for (int draws = 0; draws < 100 && first == null; draws++) begin
    tb_occasion occ;
    occ = abort_occasion();
    occ.set.retries = 0;
    make_list(occ);
    occ.set.list_stop = '1;
    m = predict_list(occ);
    if (select_target(m, hyp) < 0) continue;
    k = middle_split(m.hyps[hyp].attempts[0]);
    if (k >= 0) first = occ;
  end
  if (first == null) $fatal(1, "no list attempt on core 0 and set 0 with a split to reset in");
  at = m.hyps[hyp].attempts[0];
  sel = at.selects[k];
  previous = at.decision_cycle(at.selects[k-1].step);
  decided = at.decision_cycle(sel.step) - SelectCycles;
  if (!select) begin
    x = $urandom_range(decided, previous + 1);
    where = "a step cycle before";
  end else begin
    x = decided + (second ? 2 : 1);
    where = second ? "the second selection cycle of" : "the first selection cycle of";
  end
  $display(
      "reset from occasion cycle %0d, %s bit %0d (selection %0d of %0d, %0d live slots before it) of hyp %0d",
      x, where, sel.bit_index, k, at.selects.size(), $countones(at.selects[k-1].slot_live), hyp);

  for (int j = 0; j < 2; j++) begin
    tb_occasion occ;
    ff_model_occasion next;
    occ = dci_occasion(8, 40, 0, 1'b0, 14.0);
    if (j == 0) make_list(occ);
    next = j == 0 ? predict_list(occ) : predict(occ);
    if (next.hyps[0].core != 0 || next.hyps[0].set != 0 || next.hyps[0].outcome != StatusFound) begin
      $fatal(1, "the model does not find the DCI of %s on core 0 set 0", occ.label);
    end
    plan.push_back(occ);
  end

  index = monitor.starts.size();
  resets_before = monitor.resets;
  fork
    arm(first, done);
    source.send(first);
  join
  if (!done) fail("the list occasion was not armed");
  wait_start(index, start);
  if (second) begin
    reset_access(1'b0, 1'b0, RegMode, 32'h0, rdata, error, start + longint'(x));
    if (error || rdata !== {ListStopReset, 16'h0}) begin
      fail($sformatf(
           "MODE read in the first cycle after reset: PSLVERR %0d, data %08h", error, rdata));
    end
`ifdef FF_TB_UE2
    ring_setup();
`endif
  end else begin
    reset_block($urandom_range(4, 1), 1'b0, start + longint'(x));
    reg_check(RegMode, 32'hFFFF_FFFF, {ListStopReset, 16'h0}, "MODE after reset");
  end

  // the attempt shows the selections before the reset and no stop
  if (monitor.resets != resets_before + 1) fail("the reset was not seen");
  i = at_seen(index, hyp, 0);
  if (i < 0) begin
    fail($sformatf("hyp %0d never started", hyp));
    return;
  end
  if (monitor.attempts[i].core != 0 || monitor.attempts[i].start != longint'(at.start_cycle) ||
      monitor.attempts[i].aborted || monitor.attempts[i].stop != 0) begin
    fail($sformatf(
         "hyp %0d ran on core %0d from cycle %0d and showed an end in cycle %0d (aborted %0d), planned core 0 from %0d and no end",
         hyp,
         monitor.attempts[i].core,
         monitor.attempts[i].start,
         monitor.attempts[i].stop,
         monitor.attempts[i].aborted,
         at.start_cycle
         ));
  end
  shown = monitor.attempts[i].selection;
  if (shown.size() != k || shown[k-1].bit_index != at.selects[k-1].bit_index ||
      shown[k-1].cycle != longint'(previous)) begin
    fail($sformatf(
         "hyp %0d showed %0d selections before the reset, expected %0d", hyp, shown.size(), k));
  end

  // the next two occasions on the same core and set
  index = monitor.starts.size();
  base  = scoreboard.records_read;
  run_plan(plan, base + plan_records(plan));
  for (int j = 0; j < 2; j++) begin
    ff_model_hyp after;
    after = scoreboard.model_hyp(index + j, 0);
    if (after == null) begin
      fail($sformatf("the model holds no hyp 0 of occasion %0d", plan[j].number));
      continue;
    end
    if (after.core != 0 || after.set != 0 || after.record.status != StatusFound) begin
      fail($sformatf("hyp 0 of occasion %0d did not decode on core 0 set 0", plan[j].number));
    end
    if (scoreboard.started[index+j].model.set.mode != (j == 0 ? ModeList : ModeFlip)) begin
      fail($sformatf("occasion %0d after the reset ran in the wrong mode", plan[j].number));
    end
    at_expect(index + j, after, after.attempts[0], 1'b0,
              j == 0 ? "list attempt after the reset" : "SC-flip attempt after the reset");
  end
endtask

// a reset in the middle of a list walk (PHASE=list_attempt), or in each selection cycle of a split
// (PHASE=list_select)
task automatic test_reset_list(input string phase);
  if (phase == "list_attempt") begin
    reset_list(1'b0, 1'b0);
  end else begin
    reset_list(1'b1, 1'b0);
    reset_list(1'b1, 1'b1);
  end
endtask

// vector files of an early-stop case, checked to carry the LIST_STOP of the case: the reset value
// (CASE=first, later, check, last, flagged or winner), one block at two values one apart (CASE=edge),
// or the rule off (CASE=off)
function automatic void plan_list_stop(inout tb_occasion plan[$]);
  string kind;
  if (!$value$plusargs("CASE=%s", kind)) kind = "first";
  plan_vectors(plan);
  foreach (plan[i]) begin
    if (plan[i].set.mode != ModeList) $fatal(1, "%s is not in list mode", plan[i].label);
  end
  case (kind)
    "first", "later", "check", "last", "flagged", "winner": begin
      foreach (plan[i]) begin
        if (plan[i].set.list_stop != ListStopReset) begin
          $fatal(1, "%s has LIST_STOP %0d", plan[i].label, plan[i].set.list_stop);
        end
      end
    end
    "edge": begin
      ff_set_t lower;
      if (plan.size() != 2) $fatal(1, "the edge case takes two occasions, not %0d", plan.size());
      lower = plan[0].set;
      lower.list_stop = plan[0].set.list_stop - pm_t'(1);
      if (plan[0].set.list_stop == 0 || plan[1].set != lower || plan[0].llr.size() != plan[1].llr.size()) begin
        $fatal(1, "the edge occasions differ in more than LIST_STOP");
      end
      foreach (plan[0].llr[j]) begin
        if (plan[0].llr[j] != plan[1].llr[j]) $fatal(1, "the edge occasions differ in LLR %0d", j);
      end
      $display("LIST_STOP %0d, then %0d", plan[0].set.list_stop, plan[1].set.list_stop);
    end
    "off": begin
      foreach (plan[i]) begin
        if (plan[i].set.list_stop != '1) begin
          $fatal(1, "%s has LIST_STOP %0d", plan[i].label, plan[i].set.list_stop);
        end
      end
    end
    default: $fatal(1, "unknown early-stop case %s", kind);
  endcase
endfunction

// targets in list mode: N = 512 latency from the input being ready at K = 164 for L = 8 and 16,
// and a 64-hypothesis N = 512 occasion
function automatic void plan_list_measure(inout tb_occasion plan[$]);
  plan_measure(plan);
  foreach (plan[i]) make_list(plan[i]);
endfunction

function automatic void report_list_measure();
  longint unsigned worst;
  longint unsigned last_write;
  int unsigned last_occ;
  int unsigned target;
  int unsigned levels;
  target = TbCfg.num_cores == 1 ? 78_000 : 40_000;
  worst = 0;
  levels = 0;
  last_occ = scoreboard.started.size() - 1;
  for (int o = 0; o <= int'(last_occ); o++) begin
    longint unsigned latency;
    latency = attempt_latency(o);
    if (latency > worst) worst = latency;
    if (scoreboard.started[o].model.set.mode != ModeList) fail("an occasion not in list mode");
  end
  foreach (monitor.attempts[i]) begin
    int unsigned level;
    level = scoreboard.started[monitor.attempts[i].occ_index].model.set.cand[0].level;
    if (level == 8) levels |= 1;
    if (level == 16) levels |= 2;
  end
  last_write = 0;
  foreach (monitor.writes[w]) begin
    if (monitor.writes[w].occ_index == last_occ && monitor.writes[w].cycle > last_write) begin
      last_write = monitor.writes[w].cycle;
    end
  end
  $display(
      "measured: list mode, N = 512 attempt latency at most %0d cycles from channel LLRs ready to attempt end (target 1,200)",
      worst);
  $display(
      "measured: list mode, 64-hypothesis N = 512 occasion with K = %0d at L = %0d takes %0d cycles from start to its last record written (target %0d)",
      scoreboard.started[last_occ].model.set.size[0].a + CrcLen,
      scoreboard.started[last_occ].model.set.cand[0].level, last_write + 1, target);
  if (worst == 0 || last_write == 0) fail("no list attempt or record was measured");
  if (levels != 3) fail("the list attempts did not cover L = 8 and L = 16");
  if (scoreboard.started[last_occ].hyps != NumCand) fail("the last occasion is not 64 hypotheses");
  if (worst > 1200) fail($sformatf("N = 512 list attempt took %0d cycles from its LLRs", worst));
  if (last_write + 1 > target)
    fail($sformatf("64-hypothesis list occasion past %0d cycles", target));
endfunction

task automatic run_list_test(input string name, inout tb_occasion plan[$]);
  case (name)
    "list_vectors": plan_list_vectors(plan);
    "list_random": plan_list_random(plan);
    "list_noise": plan_list_noise(plan);
    "list_ties": plan_list_ties(plan);
    "list_duplicate": plan_list_duplicate(plan);
    "list_near": plan_list_near(plan);
    "list_flagged": plan_list_flagged(plan);
    "list_rescue": begin
      plan_list_rescue(plan);
      run_plan(plan, plan_records(plan));
      expect_list_rescue(plan);
      plan.delete();
    end
    "list_lengths": test_list_lengths();
    "list_deadline": test_list_deadline();
    "list_mode_change": test_list_mode_change();
    "list_abort": test_list_abort();
    "list_abort_select": test_list_abort_select();
    "list_measure": plan_list_measure(plan);
    "list_stop": plan_list_stop(plan);
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask

`include "ff_tb_spec_tests.svh"
`include "ff_tb_list_stress.svh"
`include "ff_tb_alt_modes.svh"
`include "ff_tb_list_neighbour.svh"
