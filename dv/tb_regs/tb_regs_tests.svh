// register map
task automatic test_regmap();
  logic [31:0] data;
  logic        error;
  logic [11:0] unmapped[$];
  logic [11:0] ro      [$];

  check_all_regs("reset");
  expect_status(32'hFFFF_FFFF, 32'h0, "reset");
  rd(AddrIrqStatus, data, error);
  if (data !== 32'h0 || error) fail("IRQ_STATUS not zero after reset");

  // every working-set register, all bits
  for (int i = 0; i < NumCand; i++) begin
    wr(AddrCand + 12'(4 * i), $urandom);
    if (i % 4 == 3) rd_check(AddrHypCount, "hyp count while filling");
  end
  for (int i = 0; i < NumSizes; i++) begin
    logic [31:0] value;
    value = $urandom & 32'h7FFF_FFFF;
    if (i % 2 == 0) value = {1'b1, value[30:8], 8'($urandom_range(140, 12))};
    wr(AddrSize + 12'(4 * i), value);
  end
  for (int i = 0; i < NumRnti; i++) wr(AddrRnti + 12'(4 * i), $urandom);
  wr(AddrRetries, 32'($urandom_range(8)));
  wr(AddrDeadline, $urandom);
  wr(AddrIrqEnable, $urandom);
  wr(AddrCtrl, 32'hFFFF_FFFE);
  check_all_regs("after writes");
  expect_status(32'h0000_0007, 32'h4, "quiesce");
  wr(AddrCtrl, 32'h0);

  // boundaries of SIZE and RETRIES
  foreach (m_size[i]) begin
    wr(AddrSize + 12'(4 * i), 32'h8000_000C);
    wr(AddrSize + 12'(4 * i), 32'h8000_008C);
    wr(AddrSize + 12'(4 * i), 32'h0000_00FF);
    wr(AddrSize + 12'(4 * i), 32'h8000_000B);
    wr(AddrSize + 12'(4 * i), 32'h8000_008D);
    wr(AddrSize + 12'(4 * i), 32'h8000_0000);
    wr(AddrSize + 12'(4 * i), 32'hFFFF_FFFF);
    rd_check(AddrSize + 12'(4 * i), "size bounds");
  end
  for (int t = 0; t < 16; t++) begin
    wr(AddrRetries, 32'(t));
    rd_check(AddrRetries, "retries bounds");
  end
  // bits above T are unlisted, so only T itself is range checked
  wr(AddrRetries, 32'hFFFF_FFF8);
  rd_check(AddrRetries, "retries high bits");
  wr(AddrRetries, 32'h0000_0015);
  rd_check(AddrRetries, "retries high bits");
  wr(AddrRetries, 32'h0000_0003);
  rd_check(AddrRetries, "retries");

  // hypothesis count while CAND entries are rewritten
  for (int n = 0; n < 300; n++) begin
    int unsigned i;
    i = $urandom_range(NumCand - 1);
    wr(AddrCand + 12'(4 * i), n % 3 == 0 ? 32'h0 : $urandom);
    rd_check(AddrHypCount, "hyp count");
  end
  foreach (m_cand[i]) wr(AddrCand + 12'(4 * i), 32'h000F_0000);
  rd_check(AddrHypCount, "hyp count 256");
  foreach (m_cand[i]) wr(AddrCand + 12'(4 * i), 32'h0);
  rd_check(AddrHypCount, "hyp count 0");
  for (int i = 0; i < NumCand; i++) wr(AddrCand + 12'(4 * i), $urandom);
  check_all_regs("random set");

  // refused writes change no register
  ro = '{AddrId, AddrBuild, AddrStatus, AddrHypCount};
  for (int w = 0; w < RecordWords; w++) ro.push_back(AddrRecord + 12'(4 * w));
  foreach (ro[i]) wr(ro[i], $urandom);
  check_all_regs("read-only writes");

  unmapped = '{
      12'h030,
      12'h034,
      12'h038,
      12'h03C,
      12'h050,
      12'h05C,
      12'h080,
      12'h09C,
      12'h0FC,
      12'h200 + 12'h20,
      12'h3FC,
      12'h400,
      12'h800,
      12'hFFC,
      12'h001,
      12'h002,
      12'h003,
      12'h00B,
      12'h042,
      12'h061,
      12'h103,
      12'h1FE,
      12'h201,
      12'h21F,
      12'h025
  };
  foreach (unmapped[i]) begin
    wr(unmapped[i], $urandom);
    rd(unmapped[i], data, error);
    if (!error) fail($sformatf("read of unmapped 0x%03h without PSLVERR", unmapped[i]));
  end
  check_all_regs("unmapped");

  for (int n = 0; n < 60; n++) begin
    logic [11:0] addr;
    logic [ 3:0] strb;
    case (n % 6)
      0: addr = AddrCand + 12'(4 * $urandom_range(NumCand - 1));
      1: addr = AddrSize + 12'(4 * $urandom_range(NumSizes - 1));
      2: addr = AddrRnti + 12'(4 * $urandom_range(NumRnti - 1));
      3: addr = AddrRetries;
      4: addr = AddrDeadline;
      default: addr = n % 12 == 5 ? AddrIrqEnable : AddrCtrl;
    endcase
    do strb = 4'($urandom); while (strb == 4'hF);
    write_strb(addr, addr == AddrCtrl ? $urandom & 32'hFFFF_FFFE : $urandom, strb, error);
  end
  check_all_regs("bad strobes");
  wr(AddrErr, 32'h0);
  wr(AddrIrqStatus, 32'h0);
  check_all_regs("zero clears");

  // working set while armed
  wr(AddrRnti + 12'h8, 32'h8000_1234);
  foreach (m_cand[i]) if (i >= 16) wr(AddrCand + 12'(4 * i), 32'h0);
  if (hyp_count() > MaxHyp) fail("testbench: too many hypotheses");
  // an ARM with a bad strobe is refused for its strobe, not as an ARM, whether or not it could arm
  for (int i = 16; i < 33; i++) wr(AddrCand + 12'(4 * i), 32'h000F_0000);
  if (hyp_count() <= MaxHyp) fail("testbench: too few hypotheses");
  write_strb(AddrCtrl, 32'h1, 4'h3, error);
  rd_check(AddrErr, "arm with a bad strobe and over 64 hypotheses");
  wr(AddrErr, 32'h7F);
  foreach (m_cand[i]) if (i >= 16) wr(AddrCand + 12'(4 * i), 32'h0);
  write_strb(AddrCtrl, 32'h1, 4'h1, error);
  write_strb(AddrCtrl, 32'h1, 4'h7, error);
  check_all_regs("arm with a bad strobe");
  wr(AddrHypCount, 32'h0);
  wr(AddrErr, 32'h7F);
  wr(AddrCtrl, 32'h2);
  wr(AddrCtrl, 32'h0);
  check_all_regs("flags cleared");
  wr(AddrCtrl, 32'h1);
  rd_check(AddrCtrl, "armed");
  expect_status(32'h0000_0007, 32'h1, "armed");
  for (int n = 0; n < 40; n++) begin
    logic [11:0] addr;
    case (n % 5)
      0: addr = AddrCand + 12'(4 * $urandom_range(NumCand - 1));
      1: addr = AddrSize + 12'(4 * $urandom_range(NumSizes - 1));
      2: addr = AddrRnti + 12'(4 * $urandom_range(NumRnti - 1));
      3: addr = AddrRetries;
      default: addr = AddrDeadline;
    endcase
    wr(addr, n % 2 ? 32'h0 : 32'h8000_0020);
  end
  check_all_regs("working set while armed");
  wr(AddrCtrl, 32'h3);
  check_all_regs("arm while armed");
  wr(AddrCtrl, 32'h2);
  check_all_regs("quiesce while armed");

  // reset brings back every reset value
  do_reset();
  check_all_regs("second reset");
  expect_status(32'hFFFF_FFFF, 32'h0, "second reset");
endtask

// program a set of candidates from a list of {L, start, mask}
task automatic program_cands(input logic [31:0] cands[$]);
  for (int i = 0; i < NumCand; i++) begin
    logic [31:0] value;
    value = i < cands.size() ? cands[i] : 32'h0;
    if (m_cand[i] != value) wr(AddrCand + 12'(4 * i), value);
  end
endtask

task automatic clear_cands();
  foreach (m_cand[i]) if (m_cand[i] != 0) wr(AddrCand + 12'(4 * i), 32'h0);
endtask

function automatic logic [31:0] cand(input int level, input int start, input int mask);
  return {12'b0, 4'(mask), 1'b0, 7'(start), 3'b0, 5'(level)};
endfunction

task automatic setup_basic(input logic [31:0] deadline);
  wr(AddrRnti, 32'h8000_ABCD);
  wr(AddrSize + 0, 32'h8000_0028);
  wr(AddrSize + 4, 32'h8000_0054);
  wr(AddrSize + 8, 32'h8000_0055);
  wr(AddrSize + 12, 32'h0000_0030);
  wr(AddrDeadline, deadline);
endtask

// ARM, ABORT, QUIESCE and IDLE
task automatic test_arm();
  logic        [31:0] cands  [$];
  logic        [31:0] data;
  logic        [31:0] status;
  logic               error;
  int unsigned        s;
  int unsigned        beats;

  // refusals
  wr(AddrCtrl, 32'h1);
  rd_check(AddrErr, "no rnti");
  rd_irq_status(data);
  if (data[IrqError] !== 1'b1) fail("IRQ_STATUS.ERROR not set by a refused ARM");
  clear_flags();
  setup_basic(32'hF_FFFF);
  cands.delete();
  for (int i = 0; i < 16; i++) cands.push_back(cand(3, i, 4'hF));
  cands.push_back(cand(3, 20, 4'h1));
  program_cands(cands);
  rd_check(AddrHypCount, "65 hypotheses");
  wr(AddrCtrl, 32'h1);
  check_all_regs("65 hypotheses");
  clear_flags();
  void'(cands.pop_back());
  program_cands(cands);
  wr(AddrRnti, 32'h0000_ABCD);
  wr(AddrRnti + 28, 32'h8000_0001);
  wr(AddrCtrl, 32'h3);
  check_all_regs("64 hypotheses and rnti 7");
  expect_status(32'h0000_0007, 32'h5, "armed and quiesced");
  wr(AddrCtrl, 32'h3);
  check_all_regs("armed twice");
  clear_flags();

  // abort has no effect but its flag
  wr(AddrAbort, 32'h0000_0000);
  wr(AddrAbort, 32'h0000_00FF);
  check_all_regs("abort");
  rd_irq_status(data);
  if (data[IrqError] !== 1'b1) fail("IRQ_STATUS.ERROR not set by ABORT");
  clear_flags();

  // quiesce holds the start; clearing it starts the occasion in the next cycle
  send_occasion(beats_of(5));
  step(20);
  expect_status(32'h0000_00F7, {24'b0, BankFree, BankFull, 4'b0} | 32'h5,
                "quiesced with a full bank");
  expect_status(32'hFF00_0000, 32'h0100_0000, "next stream occasion");
  if (occ_count != 0) fail("occasion started while quiesced");
  wr(AddrCtrl, 32'h0);
  step(2);
  if (occ_count != 1) fail("occasion did not start after QUIESCE cleared");
  // the 64 invalid hypotheses fill the FIFO and the reorder buffer
  step(700);
  wr(AddrCtrl, 32'h2);
  rd_status(status);
  if (status[2:0] !== 3'b010)
    fail($sformatf("running occasion with a full FIFO: STATUS 0x%08h", status));
  if (status[7:4] !== {BankFree, BankFree})
    fail($sformatf("bank not released: STATUS 0x%08h", status));
  if (status[15:8] !== 8'd0) fail("last started occasion not 0");
  if (status[21:16] !== 6'd32) fail($sformatf("FIFO level %0d, expected 32", status[21:16]));
  drain_and_check("quiesce occasion");
  step(20);
  expect_status(32'h003F_00F7, 32'h4, "idle after drain");
  wr(AddrCtrl, 32'h0);
  expect_status(32'h0000_0007, 32'h0, "not idle without quiesce");

  // working-set write and ARM write in the cycle of occasion start
  for (int k = 0; k < 2; k++) begin
    program_cands('{cand(3, 0, 1), cand(1, 90, 1)});
    wr(AddrCtrl, 32'h1);
    beats = beats_of(2);
    tick();
    s = now();
    fork
      send_occasion(beats);
      begin
        goto_cycle(s + beats - 1);
        if (k == 0) wr(AddrDeadline, 32'h1234);
        else wr(AddrCtrl, 32'h1);
        if (first_accept_cycle != s) fail("testbench: first beat not taken at once");
        if (last_access_cycle != run_start || run_start != s + beats) begin
          fail($sformatf("access in cycle %0d, occasion start in %0d", last_access_cycle, run_start
               ));
        end
        if (k == 0) wr(AddrDeadline, 32'h1234);
      end
    join
    wait_quiet();
    drain_and_check("start-cycle access");
    check_all_regs("start-cycle access");
    clear_flags();
  end
endtask

// write-one-to-clear and the interrupt
task automatic test_w1c();
  logic        [31:0] data;
  logic               error;
  int unsigned        s;

  for (int reg_index = 0; reg_index < 2; reg_index++) begin
    for (int d = -3; d <= 3; d++) begin
      clear_flags();
      tick();
      s = now() + 4;
      fork
        begin
          goto_cycle(s + d);
          send_beat(1'b0, 1'b0);
        end
        begin
          goto_cycle(s - 1);
          if (reg_index == 0) wr(AddrErr, 32'h8);
          else wr(AddrIrqStatus, 32'h4);
        end
      join
      step(2);
      // a stream error is an event in the cycle after its beat
      m_err[ErrStray] = reg_index == 1 || d >= -1;
      rd_check(AddrErr, $sformatf("ERR after clear with event at %0d", d));
      rd_irq_status(data);
      if (data[IrqError] !== (reg_index == 0 || d >= -1)) begin
        fail($sformatf("IRQ_STATUS.ERROR %b after clear with event at offset %0d", data[IrqError], d
             ));
      end
    end
  end

  // irq_o follows IRQ_STATUS and IRQ_ENABLE of the previous cycle
  clear_flags();
  send_beat(1'b0, 1'b0);
  step(3);
  if (irq !== 1'b0) fail("irq_o high with nothing enabled");
  wr(AddrIrqEnable, 32'h3);
  step(3);
  if (irq !== 1'b0) fail("irq_o high for a disabled source");
  wr(AddrIrqEnable, 32'h4);
  @(negedge clk);
  if (irq !== 1'b0) fail("irq_o high in the cycle after the enabling write");
  @(negedge clk);
  if (irq !== 1'b1) fail("irq_o low two cycles after the enabling write");
  tick();
  wr(AddrIrqStatus, 32'h4);
  @(negedge clk);
  if (irq !== 1'b1) fail("irq_o low in the cycle after the clearing write");
  @(negedge clk);
  if (irq !== 1'b0) fail("irq_o high two cycles after the clearing write");
  tick();
  fork
    send_beat(1'b0, 1'b0);
    begin
      int unsigned accepted;
      @(negedge clk);
      while (!(axis_req.tvalid && axis_rsp.tready)) @(negedge clk);
      accepted = cyc;
      if (irq !== 1'b0) fail("irq_o high in the cycle the beat is accepted");
      @(negedge clk);
      if (irq !== 1'b0) fail("irq_o high in the event cycle");
      @(negedge clk);
      if (irq !== 1'b0) fail("irq_o high in the cycle after the event");
      @(negedge clk);
      if (irq !== 1'b1) fail("irq_o low two cycles after the event");
    end
  join
  tick();
  wr(AddrIrqEnable, 32'h0);
  step(2);
  if (irq !== 1'b0) fail("irq_o high after IRQ_ENABLE cleared");
  clear_flags();

  // occasion with no hypotheses: OCC_DONE only
  wr(AddrRnti, 32'h8000_0001);
  wr(AddrIrqEnable, 32'h2);
  wr(AddrCtrl, 32'h1);
  fork
    send_occasion(beats_of(1));
    begin
      @(negedge clk);
      while (dut.mon.sched.occ_start !== 1'b1) @(negedge clk);
      s = cyc;
      while (cyc < s + 3) begin
        if (irq !== 1'b0) fail($sformatf("irq_o high in occasion cycle %0d", cyc - s));
        @(negedge clk);
      end
      if (irq !== 1'b1) fail("irq_o low in occasion cycle 3 of an occasion without hypotheses");
    end
  join
  tick();
  wait_quiet();
  rd_irq_status(data);
  if (data !== 32'h2) fail($sformatf("IRQ_STATUS 0x%08h after an empty occasion", data));
  rd_check(AddrErr, "empty occasion");
  expect_status(32'h003F_FF07, 32'h0, "after empty occasion");
  wr(AddrIrqStatus, 32'h2);
  step(2);
  if (irq !== 1'b0) fail("irq_o high after OCC_DONE cleared");

  // records: RECORD and OCC_DONE
  wr(AddrIrqEnable, 32'h1);
  program_cands('{cand(3, 0, 1), cand(0, 0, 1)});
  wr(AddrCtrl, 32'h1);
  send_occasion(beats_of(1));
  wait_quiet();
  step(40);
  rd_irq_status(data);
  if (data !== 32'h3) fail($sformatf("IRQ_STATUS 0x%08h after an occasion with two records", data));
  if (irq !== 1'b1) fail("irq_o low with RECORD enabled and set");
  drain_and_check("w1c records");
endtask

// stream intake
task automatic test_stream();
  logic        [31:0] data;
  logic        [31:0] status;
  logic               error;
  int unsigned        beats_list[$];

  // beats held through reset are not taken
  axis_req = '{tvalid: 1'b1, tdata: '1, tuser: 1'b1, tlast: 1'b0};
  rst_n = 1'b0;
  step(6);
  axis_req = '0;
  rst_n = 1'b1;
  model_reset();
  stream_reset();
  in_ready_from = now() + 1;
  step(3);

  // stray beats
  send_occasion(3, 1'b0, 1'b0);
  send_occasion(2, 1'b0, 1'b1);
  rd_check(AddrErr, "stray");
  expect_status(32'hFF00_00F0, 32'h0, "stray");
  clear_flags();

  // CCE counts at the edges of partial and overflow, read back through hypothesis validity
  setup_basic(32'h0);
  beats_list = '{13, 14, 27, 28, 41, 42, MaxBeats, MaxBeats + 1, MaxBeats + 40};
  foreach (beats_list[i]) begin
    int unsigned beats;
    int unsigned cces;
    beats = beats_list[i];
    cces  = BeatLlrs * beats / CceLlrs;
    if (cces > NumCce) cces = NumCce;
    program_cands('{cand(1, cces > 0 ? cces - 1 : 0, 1), cand(1, cces, 1),
                  cand(2, cces > 1 ? cces - 2 : 0, 1), cand(2, cces > 0 ? cces - 1 : 0, 1),
                  cand(16, cces > 16 ? cces - 16 : 0, 3), cand(1, 0, 4'hF)});
    wr(AddrCtrl, 32'h1);
    send_occasion(beats);
    wait_quiet();
    rd_check(AddrErr, $sformatf("%0d beats", beats));
    drain_and_check($sformatf("%0d beats", beats));
    clear_flags();
  end

  // bank filling and the next stream occasion while an occasion streams in
  program_cands('{cand(3, 0, 1)});
  send_occasion(20, 1'b1, 1'b0);
  rd_status(status);
  if (status[31:24] !== 8'(in_next) || status[7:4] !== {bank_state[1], bank_state[0]}
      || bank_state[in_occ.bank] != BankFilling) begin
    fail($sformatf("filling: STATUS 0x%08h, next occasion %0d", status, in_next));
  end
  send_occasion(beats_of(2) - 20, 1'b0, 1'b1);
  rd_status(status);
  if (status[7:4] !== {bank_state[1], bank_state[0]})
    fail($sformatf("full: STATUS 0x%08h", status));
  wr(AddrCtrl, 32'h1);
  wait_quiet();
  drain_and_check("filling");

  // a first beat inside an occasion while the other bank is owned
  program_cands('{cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1),
                cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1),
                cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1),
                cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1),
                cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1),
                cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1),
                cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1),
                cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1),
                cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1),
                cand(1, 0, 1), cand(1, 0, 3), cand(1, 0, 3), cand(1, 0, 3)});
  rd_check(AddrHypCount, "held-beat set");
  rd_status(status);
  wr(AddrCtrl, 32'h1);
  send_occasion(beats_of(2));
  step(700);
  if (!run_active) fail("testbench: first occasion not stalled on the FIFO");
  program_cands('{cand(2, 3, 1), cand(1, 4, 2), cand(1, 5, 1)});
  wr(AddrCtrl, 32'h1);
  send_occasion(beats_of(5) + 3, 1'b1, 1'b0);
  fork
    send_occasion(beats_of(6));
    begin
      step(20);
      if (in_state != IntakeHolding) fail("testbench: first beat not held");
      rd_check(AddrErr, "held beat");
      expect_status(32'hFF00_FFF7, status_value(
                    status[31:24] + 3, 0, status[31:24], bank_state[1], bank_state[0], 3'b011),
                    "held beat");
      drain_and_check("held beat, first occasion");
      wait_quiet();
      wr(AddrCtrl, 32'h1);
    end
  join
  wait_quiet();
  drain_and_check("held beat, later occasions");
  expect_status(32'hFFFF_FFF7, status_value(
                status[31:24] + 3, 0, status[31:24] + 2, BankFree, BankFree, 3'b000),
                "after held beat");
  clear_flags();

  // a first beat waiting outside an occasion for its bank
  program_cands('{cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1),
                cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1),
                cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1),
                cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1),
                cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1),
                cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1),
                cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1),
                cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1),
                cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1), cand(1, 0, 1)});
  wr(AddrCtrl, 32'h1);
  send_occasion(beats_of(1));
  send_occasion(beats_of(1));
  fork
    send_occasion(beats_of(1));
    begin
      step(700);
      if (!run_active) fail("testbench: occasion not stalled on the FIFO");
      drain_and_check("waiting first beat");
    end
  join
  clear_cands();
  wr(AddrCtrl, 32'h1);
  wait_quiet();
  wr(AddrCtrl, 32'h1);
  wait_quiet();
  drain_and_check("waiting first beat, later occasions");
  rd_check(AddrErr, "waiting first beat");
endtask

// occasion numbers wrap after 256
task automatic test_wrap();
  logic [31:0] status;
  wr(AddrRnti, 32'h8000_0001);
  wr(AddrSize, 32'h8000_0020);
  wr(AddrDeadline, 32'h0);
  program_cands('{cand(1, 0, 1), cand(2, 0, 1)});
  for (int k = 0; k < 260; k++) begin
    wr(AddrCtrl, 32'h1);
    send_occasion(k % 7 == 0 ? 2 : beats_of(1));
    if (k % 5 == 0) begin
      wait_quiet();
      drain_and_check("wrap");
    end
  end
  wait_quiet();
  drain_and_check("wrap");
  rd_status(status);
  if (status[31:8] !== {8'(260), 8'b0, 8'(259)})
    fail($sformatf("after 260 occasions: STATUS 0x%08h", status));
  rd_check(AddrErr, "wrap");
endtask

// record window
task automatic test_window();
  logic [31:0] data;
  logic [31:0] status;
  logic        error;
  rec_t        record;
  bit          empty;
  logic [31:0] cands  [$];

  // empty window
  for (int w = 0; w < RecordWords; w++) begin
    rd(AddrRecord + 12'(4 * w), data, error);
    if (!error) fail($sformatf("empty window word %0d without PSLVERR", w));
  end
  m_err[ErrFifoEmpty] = 1'b1;
  check_all_regs("empty window");
  rd_irq_status(data);
  if (data !== 32'h4) fail($sformatf("IRQ_STATUS 0x%08h after an empty window read", data));
  clear_flags();

  // zero hypotheses
  wr(AddrRnti + 4, 32'h8000_0002);
  wr(AddrCtrl, 32'h1);
  send_occasion(beats_of(4));
  wait_quiet();
  rd_irq_status(data);
  if (data !== 32'h2)
    fail($sformatf("IRQ_STATUS 0x%08h after an occasion without hypotheses", data));
  rd(AddrRecord, data, error);
  if (!error) fail("record after an occasion without hypotheses");
  m_err[ErrFifoEmpty] = 1'b1;
  clear_flags();

  // every kind of invalid hypothesis
  wr(AddrSize + 0, 32'h8000_0054);
  wr(AddrSize + 4, 32'h8000_0055);
  wr(AddrSize + 8, 32'h0000_0020);
  wr(AddrSize + 12, 32'h8000_008C);
  cands = '{
      cand(0, 0, 4'hF),
      cand(3, 0, 4'hF),
      cand(5, 1, 4'hF),
      cand(31, 2, 4'hF),
      cand(1, 0, 4'h6),
      cand(1, 0, 4'h8),
      cand(2, 7, 4'h4),
      cand(4, 5, 4'h4),
      cand(8, 1, 4'h4),
      cand(16, 0, 4'h4),
      cand(1, 9, 4'h1),
      cand(2, 8, 4'h2),
      cand(4, 6, 4'h8),
      cand(8, 2, 4'h1),
      cand(16, 100, 4'h3),
      cand(1, 127, 4'h1)
  };
  program_cands(cands);
  rd_check(AddrHypCount, "invalid set");
  wr(AddrCtrl, 32'h1);
  send_occasion(beats_of(9) + 2);
  wait_quiet();
  step(400);
  rd_status(status);
  if (status[21:16] !== 6'(hyp_count()))
    fail($sformatf("FIFO level %0d, expected %0d", status[21:16], hyp_count()));

  // any word any number of times before the pop
  for (int n = 0; n < 12; n++) begin
    int unsigned w;
    w = $urandom_range(RecordWords - 2);
    rd(AddrRecord + 12'(4 * w), data, error);
    if (error || data !== exp_fifo[0][w])
      fail($sformatf("word %0d before the pop = 0x%08h", w, data));
  end
  rd_status(status);
  if (status[21:16] !== 6'(hyp_count())) fail("FIFO level changed without a pop");
  pop_and_check("invalid");
  rd_status(status);
  if (status[21:16] !== 6'(hyp_count() - 1)) fail("FIFO level not decremented by the pop");
  drain_and_check("invalid");
  clear_flags();

  // deadline 0: every valid hypothesis skipped, with a fast reader
  wr(AddrDeadline, 32'h0);
  cands.delete();
  for (int i = 0; i < NumCand; i++)
    cands.push_back(cand(1 << (i % 5), i % 20, i < 3 ? 4'hF : 4'h1 << (i % 4)));
  while (cands.size() > 0 && cands.size() + 9 > MaxHyp) void'(cands.pop_back());
  program_cands(cands);
  rd_check(AddrHypCount, "deadline 0 set");
  if (hyp_count() != MaxHyp) fail("testbench: deadline-0 set is not 64 hypotheses");
  wr(AddrCtrl, 32'h1);
  fork
    send_occasion(beats_of(24));
    begin
      int unsigned start_cycle;
      int unsigned started;
      started = occ_count;
      start_cycle = cyc;
      while (occ_count == started) tick();
      while (exp_fifo.size() != 0 || run_active || full_q.size() != 0) begin
        rd_status(status);
        if (status[21:16] != 0) pop_and_check("deadline 0");
        if (cyc - start_cycle > 30000) begin
          fail("deadline-0 occasion did not finish");
          break;
        end
      end
    end
  join
  rd_check(AddrErr, "deadline 0");

  // a deadline that ends during the first prep: the first hypothesis is skipped at dispatch
  // in the cycle its prep is ready, and the next one at the prep stage in that same cycle
  clear_flags();
  wr(AddrDeadline, 32'd10);
  program_cands('{cand(1, 0, 1), cand(1, 1, 1), cand(1, 2, 1), cand(3, 0, 1)});
  prep_log.delete();
  write_log.delete();
  stream_checks = 1'b0;
  wr(AddrCtrl, 32'h1);
  send_occasion(beats_of(4));
  wait_quiet();
  begin
    int unsigned ready;
    int unsigned expected_oc[4];
    ready = 1 + prep_cycles(5'd1);
    expected_oc = '{ready, ready, ready + 1, ready + 2};
    if (prep_log.size() != 1 || prep_log[0] != {32'd1, 32'd0}) begin
      fail($sformatf(
           "deadline 10: %0d preps, first 0x%016h, expected one of hyp 0 in cycle 1",
           prep_log.size(),
           prep_log.size() ? prep_log[0] : 64'h0
           ));
    end
    foreach (write_log[i])
    $display(
        "deadline 10: record of hyp %0d written in occasion cycle %0d",
        write_log[i][31:0],
        write_log[i][63:32]
    );
    // hyp 1 shares its write cycle with hyp 0, and the monitor port shows one record a cycle
    for (int h = 0; h < 4; h++) begin
      bit seen = 1'b0;
      if (h == 1) continue;
      foreach (write_log[i])
      if (write_log[i][31:0] == h) begin
        seen = 1'b1;
        if (write_log[i][63:32] != expected_oc[h]) begin
          fail($sformatf(
               "deadline 10: record of hyp %0d written in occasion cycle %0d, expected %0d",
               h,
               write_log[i][63:32],
               expected_oc[h]
               ));
        end
      end
      if (!seen) fail($sformatf("deadline 10: no record write seen for hyp %0d", h));
    end
    for (int h = 0; h < 4; h++) begin
      rec_t record;
      record = '0;
      record[0] = run_word0[h];
      record[1] = run_word1[h];
      record[2] = {4'b0, run_occ.stamp.symbol, run_occ.stamp.slot, 16'b0};
      record[7] = {20'(expected_oc[h]), 12'b0};
      exp_fifo.push_back(record);
    end
  end
  drain_and_check("deadline 10");
  stream_checks = 1'b1;
  wr(AddrDeadline, 32'h0);
  program_cands(cands);

  // second deadline-0 occasion without a reader, so the FIFO fills
  wr(AddrCtrl, 32'h1);
  send_occasion(beats_of(30));
  step(1500);
  if (!run_active) fail("testbench: occasion not stalled");
  drain_and_check("deadline 0 stalled");
  wait_quiet();
  drain_and_check("deadline 0 stalled, rest");
endtask

// reset in mid-traffic, with an access and a beat in the first cycle after it
task automatic reset_and_restart(input string where);
  logic        [31:0] data;
  logic               error;
  int unsigned        first;
  #0.4 rst_n = 1'b0;
  apb_req  = '0;
  axis_req = '0;
  step(3);
  rst_n = 1'b1;
  model_reset();
  stream_reset();
  first = now();
  in_ready_from = first + 1;
  fork
    begin
      rd(AddrId, data, error);
      if (last_access_cycle != first + 1) fail("testbench: access not in the first cycles");
      if (error || data !== IdValue)
        fail($sformatf("%s: ID 0x%08h in the first access after reset", where, data));
    end
    send_beat(1'b1, 1'b0);
  join
  if (first_accept_cycle > first + 1)
    fail($sformatf(
         "%s: first beat taken in cycle %0d after reset", where, first_accept_cycle - first));
  send_occasion(beats_of(3) - 1, 1'b0, 1'b1);
  check_all_regs(where);
  expect_status(32'hFFFF_FFF7, status_value(1, 0, 0, BankFree, BankFull, 3'b000), where);
  setup_basic(32'h0);
  program_cands('{cand(1, 2, 4'h3), cand(1, 3, 4'h1), cand(7, 0, 4'h1)});
  wr(AddrCtrl, 32'h1);
  wait_quiet();
  drain_and_check(where);
  rd_check(AddrErr, where);
  clear_flags();
endtask

// a read and a write whose setup phases lie in the last cycle of reset take one wait state
task automatic reset_setup_transfers(input string where);
  for (int k = 0; k < 2; k++) begin
    #0.4 rst_n = 1'b0;
    apb_req  = '0;
    axis_req = '0;
    step(2);
    model_reset();
    stream_reset();
    fork
      begin
        if (k == 0) rd_check(AddrId, where);
        else wr(AddrDeadline, 32'h0001_2345);
      end
      begin
        tick();
        rst_n = 1'b1;
        in_ready_from = now() + 1;
      end
    join
    if (!apb_setup_in_reset) fail("testbench: setup phase not in reset");
    // in_ready_from is the second cycle after reset, the cycle with PREADY high
    if (last_access_cycle != in_ready_from) begin
      fail($sformatf(
           "%s: PREADY in cycle %0d, expected %0d", where, last_access_cycle, in_ready_from));
    end
  end
  check_all_regs(where);
endtask

task automatic test_reset();
  logic        [31:0] data;
  logic               error;
  int unsigned        n;

  // during a stream occasion
  fork
    begin
      fork
        send_occasion(beats_of(20));
      join_none
      step(50);
      disable fork;
    end
  join
  reset_and_restart("reset while filling");

  // during a running occasion with the FIFO full
  setup_basic(32'h0);
  program_cands('{cand(1, 0, 4'hF), cand(2, 0, 4'hF), cand(4, 0, 4'hF), cand(8, 0, 4'hF),
                cand(16, 0, 4'hF), cand(1, 1, 4'hF), cand(2, 2, 4'hF), cand(4, 4, 4'hF),
                cand(8, 8, 4'hF), cand(3, 0, 4'hF), cand(1, 5, 4'hF), cand(1, 6, 4'hF),
                cand(1, 7, 4'hF)});
  wr(AddrCtrl, 32'h1);
  send_occasion(beats_of(20));
  send_occasion(beats_of(2), 1'b1, 1'b0);
  step(600);
  if (!run_active) fail("testbench: occasion not running");
  reset_and_restart("reset while running");

  // while a first beat is held behind an owned bank
  clear_cands();
  for (int i = 0; i < 48; i++) wr(AddrCand + 12'(4 * i), cand(1, 0, 1));
  wr(AddrCtrl, 32'h1);
  send_occasion(beats_of(2));
  step(700);
  if (!run_active) fail("testbench: occasion not stalled before the held beat");
  send_occasion(beats_of(1), 1'b1, 1'b0);
  fork
    begin
      fork
        send_occasion(beats_of(1));
      join_none
      step(10);
      if (in_state != IntakeHolding) fail("testbench: no held beat");
      disable fork;
    end
  join
  reset_and_restart("reset while holding a first beat");

  // during a window read, in its wait state
  wr(AddrCtrl, 32'h1);
  send_occasion(beats_of(4));
  wait_quiet();
  fork
    rd(AddrRecord, data, error);
    begin
      @(negedge clk);
      while (!(apb_req.psel && apb_req.penable)) @(negedge clk);
    end
  join_any
  reset_and_restart("reset during a window read");
  wait fork;

  // during a register write and with the stream stalled behind two full banks
  for (int k = 0; k < 4; k++) begin
    send_occasion(beats_of(1 + k));
    n = $urandom_range(20, 1);
    fork
      begin
        fork
          send_occasion(beats_of(7));
          begin
            forever wr(AddrCand + 12'(4 * $urandom_range(NumCand - 1)), $urandom);
          end
        join_none
        step(n);
        disable fork;
      end
    join
    reset_and_restart($sformatf("reset %0d", k));
  end

  reset_setup_transfers("setup phase in reset");
endtask

// a run from whatever state the block starts in
task automatic test_random_start();
  reset_and_restart("random start");
  check_all_regs("random start");
  clear_cands();
  test_window();
endtask

// MODE: reset value, the decoding bit and LIST_STOP, refused writes and the latch at occasion start
task automatic expect_mode(input logic [31:0] value, input mode_e latched, input int latched_stop,
                           input string where);
  logic [31:0] data;
  logic        error;
  rd(AddrMode, data, error);
  if (data !== value || error) begin
    fail($sformatf("%s: MODE 0x%08h PSLVERR %b, expected 0x%08h", where, data, error, value));
  end
  if (dut.u_scf.u_csr.shadow_o.mode !== latched) begin
    fail($sformatf("%s: shadow mode %b, expected %b", where, dut.u_scf.u_csr.shadow_o.mode, latched
         ));
  end
  // the shadow offset is checked once an occasion has latched it
  if (latched_stop >= 0 && dut.u_scf.u_csr.shadow_o.list_stop !== pm_t'(latched_stop)) begin
    fail($sformatf(
         "%s: shadow LIST_STOP 0x%04h, expected 0x%04h",
         where,
         dut.u_scf.u_csr.shadow_o.list_stop,
         latched_stop
         ));
  end
endtask

task automatic test_mode();
  logic [31:0] values[$];
  logic        error;

  expect_mode(ModeReset, ModeFlip, -1, "reset");

  // bit 0 and bits 31:16 are kept, bits 15:1 read zero
  values = '{
      32'h1,
      32'hFFFF_FFFE,
      32'hFFFF_FFFF,
      32'h8000_0000,
      32'h0000_0003,
      32'h1234_5679,
      32'h0001_FFFE,
      32'h0
  };
  foreach (values[i]) begin
    wr(AddrMode, values[i]);
    expect_mode(values[i] & ModeMask, ModeFlip, -1, "write");
  end

  // any strobe but 4'b1111 is refused
  for (int strb = 0; strb < 15; strb++) begin
    write_strb(AddrMode, 32'hFFFF_0001, 4'(strb), error);
    if (!error) fail($sformatf("MODE write with strobe %b without PSLVERR", 4'(strb)));
  end
  expect_mode(32'h0, ModeFlip, -1, "strobes");
  clear_flags();

  // refused while armed, latched at occasion start, free again once the occasion has started
  setup_basic(32'hF_FFFF);
  program_cands('{cand(3, 0, 1), cand(3, 1, 3)});
  wr(AddrMode, 32'h0040_0001);
  wr(AddrCtrl, 32'h1);
  wr(AddrMode, 32'h0);
  wr(AddrMode, 32'hFFFF_0001);
  expect_mode(32'h0040_0001, ModeFlip, -1, "armed");
  send_occasion(beats_of(2));
  wait_quiet();
  expect_mode(32'h0040_0001, ModeList, 'h40, "first occasion");
  wr(AddrMode, 32'h0007_0000);
  expect_mode(32'h0007_0000, ModeList, 'h40, "after the first occasion");
  drain_and_check("mode occasion");
  wr(AddrCtrl, 32'h1);
  send_occasion(beats_of(2));
  wait_quiet();
  expect_mode(32'h0007_0000, ModeFlip, 'h7, "second occasion");
  drain_and_check("mode occasion");
  rd_check(AddrErr, "mode occasions");

  // reset returns the register to its reset value
  wr(AddrMode, 32'hFFFF_0001);
  wr(AddrCtrl, 32'h1);
  send_occasion(beats_of(2));
  wait_quiet();
  expect_mode(32'hFFFF_0001, ModeList, 'hFFFF, "third occasion");
  drain_and_check("mode occasion");
  do_reset();
  expect_mode(ModeReset, ModeFlip, -1, "second reset");
  check_all_regs("second reset");
endtask

// MODE: every LIST_STOP with either decoding bit, then each of bits 15:1 alone
task automatic test_mode_values();
  logic [31:0] data;
  logic        error;

  rd(AddrMode, data, error);
  if (data !== 32'h0020_0000 || error) begin
    fail($sformatf("MODE reads 0x%08h PSLVERR %b after reset, expected 0x00200000", data, error));
  end

  for (int value = 0; value < 65536; value++) begin
    logic [14:0] reserved;
    reserved = 15'($urandom);
    wr(AddrMode, {16'(value), reserved, 1'(value >> 8) ^ 1'(value)});
    rd_check(AddrMode, $sformatf("LIST_STOP 0x%04h", value));
  end

  for (int k = 1; k < 16; k++) begin
    wr(AddrMode, 32'h1 << k);
    rd_check(AddrMode, $sformatf("bit %0d alone", k));
    wr(AddrMode, 32'hFFFF_0001 | (32'h1 << k));
    rd_check(AddrMode, $sformatf("bit %0d with every field set", k));
  end
  wr(AddrMode, 32'h0000_FFFE);
  rd_check(AddrMode, "bits 15:1");
  if (m_mode !== 32'h0) fail("testbench: MODE model keeps bits 15:1");

  do_reset();
  rd(AddrMode, data, error);
  if (data !== 32'h0020_0000 || error) begin
    fail($sformatf("MODE reads 0x%08h PSLVERR %b after a reset, expected 0x00200000", data, error));
  end
endtask
