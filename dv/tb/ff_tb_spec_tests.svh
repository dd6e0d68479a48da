// register, mode and list record scenarios, with the values of the interface specification typed in

localparam logic [31:0] SpecId = 32'h4646_0101;
localparam logic [31:0] SpecModeReset = 32'h0020_0000;

function automatic logic [31:0] spec_mode_word(mode_e mode, pm_t list_stop);
  return {list_stop, 15'h0, mode == ModeList};
endfunction

// the testbench's copy of the working set follows a MODE write made outside program_set
function automatic void spec_track_mode(logic [31:0] value);
  working.mode = value[0] ? ModeList : ModeFlip;
  working.list_stop = value[31:16];
endfunction

task automatic spec_write_strb(input logic [11:0] addr, input logic [31:0] data,
                               input logic [3:0] strb, output logic error);
  logic [31:0] rdata;
  int unsigned waits;
  while (reg_busy) @(posedge clk);
  reg_busy = 1'b1;
  apb.access(1'b1, addr, data, strb, rdata, error, waits);
  reg_busy = 1'b0;
endtask

// noise over 32 CCEs: four hypotheses at L = 4, A = 40, then two at L = 8, A = 64
function automatic tb_occasion spec_noise_occasion(mode_e mode, pm_t list_stop,
                                                   int unsigned retries);
  tb_occasion occ;
  occ = new();
  occ.noise(32);
  occ.enable_rntis(NumRnti);
  occ.set.retries = RetryWidth'(retries);
  occ.set.mode = mode;
  occ.set.list_stop = list_stop;
  occ.set.size[0] = '{valid: 1'b1, a: 8'd40};
  occ.set.size[1] = '{valid: 1'b1, a: 8'd64};
  for (int c = 0; c < 4; c++) begin
    occ.set.cand[c] = '{level: 5'd4, start_cce: CceWidth'(4 * c), size_mask: 4'b0001};
  end
  for (int c = 4; c < 6; c++) begin
    occ.set.cand[c] = '{level: 5'd8, start_cce: CceWidth'(16 + 8 * (c - 4)), size_mask: 4'b0010};
  end
  return occ;
endfunction

// some hypothesis after the first ends otherwise with LIST_STOP at 32 than at 0xFFFF
function automatic bit spec_stop_matters(tb_occasion occ);
  tb_occasion other;
  ff_model_occasion latched;
  ff_model_occasion changed;
  other = occ.copy();
  other.set.mode = ModeList;
  other.set.list_stop = occ.set.list_stop == 16'hFFFF ? 16'd32 : 16'hFFFF;
  latched = predict(occ);
  changed = predict(other);
  for (int i = 1; i < latched.hyps.size(); i++) begin
    if (latched.hyps[i].record != changed.hyps[i].record) return 1'b1;
  end
  return 1'b0;
endfunction

function automatic tb_occasion spec_stop_occasion(mode_e mode, pm_t list_stop);
  for (int draws = 0; draws < 50; draws++) begin
    tb_occasion occ;
    occ = spec_noise_occasion(mode, list_stop, MaxRetries);
    if (spec_stop_matters(occ)) return occ;
  end
  $fatal(1, "no noise occasion that LIST_STOP at 32 and at 0xFFFF decode apart");
  return null;
endfunction

// the attempts and records of one occasion in one mode: selections and no decision or retry in
// list mode, decisions and no selection in SC-flip mode, and in the records one attempt in list
// mode and a retry after every failed first attempt in SC-flip mode with T at least 1
function automatic void spec_expect_mode(int unsigned occ_index, int unsigned first_record,
                                         tb_occasion occ, mode_e mode, string what);
  int unsigned attempts;
  int unsigned failed;
  attempts = 0;
  foreach (monitor.attempts[i]) begin
    if (monitor.attempts[i].occ_index != occ_index || !monitor.attempts[i].closed ||
        monitor.attempts[i].aborted)
      continue;
    attempts++;
    if (mode == ModeList && (monitor.attempts[i].selection.size() == 0 ||
                             monitor.attempts[i].decision.size() != 0 ||
                             monitor.attempts[i].retry != 0)) begin
      fail($sformatf(
           "%s: hyp %0d retry %0d with %0d selections and %0d decisions in list mode",
           what,
           monitor.attempts[i].hyp,
           monitor.attempts[i].retry,
           monitor.attempts[i].selection.size(),
           monitor.attempts[i].decision.size()
           ));
    end
    if (mode == ModeFlip && (monitor.attempts[i].selection.size() != 0 ||
                             monitor.attempts[i].decision.size() == 0)) begin
      fail($sformatf(
           "%s: hyp %0d retry %0d with %0d selections and %0d decisions in SC-flip mode",
           what,
           monitor.attempts[i].hyp,
           monitor.attempts[i].retry,
           monitor.attempts[i].selection.size(),
           monitor.attempts[i].decision.size()
           ));
    end
  end
  if (attempts == 0) fail($sformatf("%s: no attempt seen", what));

  failed = 0;
  if (records_seen.size() < first_record + occ.hyps()) begin
    fail($sformatf("%s: %0d records read", what, records_seen.size() - first_record));
    return;
  end
  for (int k = 0; k < int'(occ.hyps()); k++) begin
    ff_record_t r;
    r = records_seen[first_record+k];
    if (r.occasion != 8'(occ.number) || r.hyp != HypWidth'(k)) begin
      fail($sformatf("%s: record %0d is %s", what, k, record_text(r)));
      continue;
    end
    if (r.status == StatusFailed) failed++;
    if (mode == ModeList && r.status inside {StatusFound, StatusFailed, StatusDuplicate} &&
        r.attempts != 1) begin
      fail($sformatf("%s: %s in list mode", what, record_text(r)));
    end
    if (mode == ModeList && r.status == StatusRetriesCut) begin
      fail($sformatf("%s: %s in list mode", what, record_text(r)));
    end
    if (mode == ModeFlip && occ.set.retries != 0 && r.status == StatusFailed && r.attempts < 2) begin
      fail($sformatf("%s: %s without a retry at T = %0d", what, record_text(r), occ.set.retries));
    end
  end
  if (failed == 0) fail($sformatf("%s: no FAILED record", what));
endfunction

// one occasion to its last record, then its mode as seen
task automatic spec_run(input tb_occasion occ, input string what);
  tb_occasion plan[$];
  int unsigned occ_index;
  int unsigned first_record;
  occ_index = monitor.starts.size();
  first_record = records_seen.size();
  plan.push_back(occ);
  run_plan(plan, scoreboard.records_read + plan_records(plan));
  spec_expect_mode(occ_index, first_record, occ, occ.set.mode, what);
endtask

task automatic test_spec_regs();
  logic [31:0] values[$];
  logic [31:0] data;
  logic error;
  tb_occasion occ;

  // identifier 0x4646 and release 1.1
  reg_check(RegId, 32'hFFFF_FFFF, SpecId, "ID");
  reg_write(RegId, 32'h0, 1'b1);
  reg_write(RegId, 32'hFFFF_FFFF, 1'b1);
  reg_check(RegId, 32'hFFFF_FFFF, SpecId, "ID after refused writes");

  // MODE from reset, then the decoding bit and LIST_STOP at their edges
  reg_check(RegMode, 32'hFFFF_FFFF, SpecModeReset, "MODE reset");
  values = '{
      32'h0020_0001,
      32'h0000_0000,
      32'h0000_0001,
      32'h0001_0000,
      32'h001F_0001,
      32'h0021_0000,
      32'h7FFF_0001,
      32'h8000_0000,
      32'hFFFE_0001,
      32'hFFFF_0000,
      32'hFFFF_0001
  };
  for (int k = 16; k < 32; k++) begin
    values.push_back(32'h1 << k);
    values.push_back(32'hFFFF_0001 & ~(32'h1 << k));
  end
  foreach (values[i]) begin
    reg_write(RegMode, values[i]);
    reg_check(RegMode, 32'hFFFF_FFFF, values[i], $sformatf("MODE written 0x%08h", values[i]));
  end

  // bits 15:1 read zero and leave the fields written beside them
  for (int k = 1; k < 16; k++) begin
    reg_write(RegMode, 32'h0040_0001 | (32'h1 << k));
    reg_check(RegMode, 32'hFFFF_FFFF, 32'h0040_0001, $sformatf("MODE with bit %0d written", k));
  end
  reg_write(RegMode, 32'h0040_FFFE);
  reg_check(RegMode, 32'hFFFF_FFFF, 32'h0040_0000, "MODE with bits 15:1 written");

  // a write without every strobe is refused and changes nothing
  for (int strb = 0; strb < 15; strb++) begin
    spec_write_strb(RegMode, 32'hFFFF_0001, 4'(strb), error);
    if (error !== 1'b1) fail($sformatf("MODE write with PSTRB %b accepted", 4'(strb)));
  end
  reg_check(RegMode, 32'hFFFF_FFFF, 32'h0040_0000, "MODE after refused strobes");

  // bits 15:1 with the decoding bit clear leave SC-flip mode, and LIST_STOP 0 is decoded as such
  reg_write(RegMode, 32'hFFFF_FFFE);
  reg_check(RegMode, 32'hFFFF_FFFF, 32'hFFFF_0000, "MODE of the SC-flip occasion");
  spec_track_mode(32'hFFFF_0000);
  spec_run(spec_noise_occasion(ModeFlip, 16'hFFFF, 2), "SC-flip with bits 15:1 written");
  reg_write(RegMode, 32'h0000_FFFF);
  reg_check(RegMode, 32'hFFFF_FFFF, 32'h0000_0001, "MODE of the list occasion");
  spec_track_mode(32'h0000_0001);
  spec_run(spec_noise_occasion(ModeList, 16'd0, 2), "list mode at LIST_STOP 0");

  // after a reset the first occasion decodes in SC-flip mode, and setting the decoding bit alone
  // gives list mode at LIST_STOP 32
  reset_block();
  reg_check(RegId, 32'hFFFF_FFFF, SpecId, "ID after a reset");
  reg_check(RegMode, 32'hFFFF_FFFF, SpecModeReset, "MODE after a reset");
  occ = spec_noise_occasion(ModeFlip, 16'd32, 2);
  if (working.mode != occ.set.mode || working.list_stop != occ.set.list_stop) begin
    $fatal(1, "testbench: the occasion after the reset would write MODE");
  end
  spec_run(occ, "SC-flip from the reset value");
  reg_read(RegMode, data);
  reg_write(RegMode, data | 32'h1);
  reg_check(RegMode, 32'hFFFF_FFFF, 32'h0020_0001, "MODE with the decoding bit set");
  spec_track_mode(data | 32'h1);
  spec_run(spec_noise_occasion(ModeList, 16'd32, 2), "list mode at the reset LIST_STOP");
endtask

// an occasion whose last beat is held and released so that a MODE write has its access cycle
// `offset` cycles after the occasion start
task automatic spec_start_and_write(input tb_occasion occ, input int unsigned offset,
                                    input logic [31:0] value, output logic error);
  logic [31:0] rdata;
  int unsigned waits;
  int unsigned starts;
  longint unsigned start;
  longint unsigned access;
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
  repeat (offset) @(posedge clk);
  apb.access(1'b1, RegMode, value, 4'hF, rdata, error, waits);
  access   = cycle;
  reg_busy = 1'b0;
  wait_start(starts, start);
  if (access != start + offset) begin
    $fatal(1, "testbench: MODE write in cycle %0d, occasion start in cycle %0d", access, start);
  end
endtask

// until some core runs an attempt of occasion occ_index for hypothesis min_hyp or later
task automatic spec_wait_attempt(input int unsigned occ_index, input int unsigned min_hyp);
  forever begin
    for (int c = 0; c < int'(TbCfg.num_cores); c++) begin
      if (monitor.open[c] >= 0 && monitor.attempts[monitor.open[c]].occ_index == occ_index &&
          monitor.attempts[monitor.open[c]].hyp >= min_hyp)
        return;
    end
    if (monitor.starts.size() > occ_index + 1 || scoreboard.read_occ > occ_index) begin
      $fatal(1, "testbench: occasion %0d ended before an attempt of hyp %0d", occ_index, min_hyp);
    end
    @(posedge clk);
  end
endtask

// the mode of an occasion is the one latched at its start: a MODE write in the start cycle is
// refused, one in the next cycle and two more during the attempts are taken for the next occasion
// only, and a write while that one is armed is refused (CASE=to_list or to_flip)
task automatic test_spec_mode_switch();
  string kind;
  mode_e from;
  mode_e to;
  logic [31:0] from_word;
  logic [31:0] to_word;
  logic [31:0] between_word;
  tb_occasion first;
  tb_occasion second;
  tb_occasion third;
  int unsigned occ_index;
  int unsigned first_record;
  int unsigned records;
  logic error;
  bit done;

  if (!$value$plusargs("CASE=%s", kind)) kind = "to_list";
  if (kind != "to_list" && kind != "to_flip") $fatal(1, "unknown case %s", kind);
  from = kind == "to_list" ? ModeFlip : ModeList;
  to = kind == "to_list" ? ModeList : ModeFlip;
  from_word = spec_mode_word(from, 16'd32);
  to_word = spec_mode_word(to, 16'hFFFF);
  between_word = spec_mode_word(from, 16'hFFFF);

  first = spec_noise_occasion(from, 16'd32, MaxRetries);
  second = from == ModeList ? spec_stop_occasion(ModeList, 16'd32) :
      spec_noise_occasion(ModeFlip, 16'd32, MaxRetries);
  third = to == ModeList ? spec_stop_occasion(ModeList, 16'hFFFF) :
      spec_noise_occasion(ModeFlip, 16'hFFFF, MaxRetries);
  occ_index = monitor.starts.size();
  first_record = records_seen.size();
  records = scoreboard.records_read;

  // start cycle
  arm(first, done);
  spec_start_and_write(first, 0, to_word, error);
  if (error !== 1'b1) fail("MODE write in the occasion start cycle accepted");
  reg_check(RegMode, 32'hFFFF_FFFF, from_word, "MODE after a write in the start cycle");
  records += first.hyps();
  wait_records(records);

  // the cycle after the start, and two writes during attempts
  arm(second, done);
  spec_start_and_write(second, 1, to_word, error);
  if (error !== 1'b0) fail("MODE write in the cycle after the occasion start refused");
  spec_track_mode(to_word);
  reg_check(RegMode, 32'hFFFF_FFFF, to_word, "MODE written after the start");
  spec_wait_attempt(occ_index + 1, 1);
  reg_write(RegMode, between_word);
  spec_track_mode(between_word);
  reg_check(RegMode, 32'hFFFF_FFFF, between_word, "MODE written during an attempt");
  spec_wait_attempt(occ_index + 1, 3);
  reg_write(RegMode, to_word);
  spec_track_mode(to_word);
  reg_check(RegMode, 32'hFFFF_FFFF, to_word, "MODE written during a later attempt");

  // armed with the new mode, which a refused write leaves in place
  if (working.mode != third.set.mode || working.list_stop != third.set.list_stop) begin
    $fatal(1, "testbench: the third occasion would write MODE");
  end
  arm(third, done);
  reg_write(RegMode, from_word, 1'b1);
  reg_check(RegMode, 32'hFFFF_FFFF, to_word, "MODE after a write while armed");
  source.send(third);
  records += second.hyps() + third.hyps();
  wait_records(records);

  spec_expect_mode(occ_index, first_record, first, from, "occasion written in its start cycle");
  spec_expect_mode(occ_index + 1, first_record + first.hyps(), second, from,
                   "occasion written after its start");
  spec_expect_mode(occ_index + 2, first_record + first.hyps() + second.hyps(), third, to,
                   "occasion after the mode change");
endtask

// one record of a list occasion against the record layout, field by field from its words;
// want is the status the stimulus leads to, or 0 when only the model knows it
function automatic void spec_check_list_record(record_bits_t bits, tb_occasion occ, tb_hyp_t h,
                                               int unsigned hyp, int unsigned want, string what);
  logic [31:0] w[RecordWords];
  logic [AMax-1:0] payload;
  int unsigned status;
  int unsigned n;
  int unsigned k;
  int unsigned e;
  bit shortened;
  for (int i = 0; i < int'(RecordWords); i++) w[i] = bits[32*i+:32];
  for (int j = 0; j < int'(AMax); j++) payload[j] = w[3+j/32][j%32];
  status = w[0][3:0];

  // fields that every record carries as programmed
  if (w[0][15:8] != 8'(occ.number) || w[0][21:16] != 6'(hyp) || w[0][23:22] != 2'(h.size_idx) ||
      w[0][31:27] != 5'(h.level) || w[1][6:0] != 7'(h.start_cce) || w[1][15:8] != 8'(h.a) ||
      w[2][23:16] != occ.stamp.slot || w[2][27:24] != occ.stamp.symbol) begin
    fail($sformatf("%s: hyp %0d record words %08h %08h %08h", what, hyp, w[0], w[1], w[2]));
  end
  if (w[1][31:25] != 0 || w[2][9] != 1'b0 || w[2][31:28] != 0) begin
    fail($sformatf("%s: hyp %0d reserved bits set: %08h %08h", what, hyp, w[1], w[2]));
  end
  if (w[2][8:0] != 0)
    fail($sformatf("%s: hyp %0d flipped bit %0d in list mode", what, hyp, w[2][8:0]));
  if (want != 0 && status != want) begin
    fail($sformatf(
         "%s: hyp %0d status %s, expected %s", what, hyp, status_name(status), status_name(want)));
  end

  // payload bits from A up are zero in every record
  for (int j = int'(h.a); j < int'(AMax); j++) begin
    if (payload[j]) begin
      fail($sformatf("%s: hyp %0d payload bit %0d set with A = %0d", what, hyp, j, h.a));
      break;
    end
  end

  // code length and rate matching by the code parameters, for the stop bit of a pass
  k = h.a + CrcLen;
  e = CceLlrs * h.level;
  n = h.level == 1 ? 128 : h.level == 2 ? 256 : 512;
  shortened = e < n && 16 * k > 7 * e;

  case (status)
    StatusFound, StatusDuplicate: begin
      if (w[0][7:4] != 1) fail($sformatf("%s: hyp %0d with %0d attempts", what, hyp, w[0][7:4]));
      if (!shortened && w[1][24:16] != 9'(n - 1)) begin
        fail($sformatf("%s: hyp %0d passed at bit %0d of N = %0d", what, hyp, w[1][24:16], n));
      end
      if (occ.word[h.cand][h.size_idx].valid &&
          (w[0][26:24] != 3'(occ.word[h.cand][h.size_idx].rnti_idx) ||
           payload != occ.word[h.cand][h.size_idx].payload)) begin
        fail($sformatf(
             "%s: hyp %0d RNTI entry %0d and payload differ from the DCI sent under entry %0d",
             what,
             hyp,
             w[0][26:24],
             occ.word[h.cand][h.size_idx].rnti_idx
             ));
      end
      if (status == StatusDuplicate && w[1][7]) begin
        fail($sformatf("%s: hyp %0d DUPLICATE with the unchecked flag", what, hyp));
      end
      if (status == StatusFound && w[2][15:10] != 0) begin
        fail($sformatf("%s: hyp %0d FOUND with kept hypothesis %0d", what, hyp, w[2][15:10]));
      end
    end
    StatusFailed: begin
      if (w[0][7:4] != 1 || w[0][26:24] != 0 || payload != 0 || w[1][7] || w[2][15:10] != 0) begin
        fail($sformatf("%s: hyp %0d FAILED record %08h %08h %08h", what, hyp, w[0], w[1], w[2]));
      end
    end
    StatusSkipped, StatusAborted, StatusInvalid: begin
      if (w[0][7:4] != 0 || w[0][26:24] != 0 || w[1][24:16] != 0 || payload != 0 || w[1][7] ||
          w[2][15:10] != 0) begin
        fail(
            $sformatf(
            "%s: hyp %0d %s record %08h %08h %08h", what, hyp, status_name(status), w[0], w[1], w[2]
            ));
      end
    end
    default: fail($sformatf("%s: hyp %0d status %s in list mode", what, hyp, status_name(status)));
  endcase
endfunction

task automatic spec_check_list_records(input tb_occasion occ, input int unsigned first_record,
                                       input int unsigned want[$], input string what);
  tb_hyp_t hyps[$];
  expand(occ.set, hyps);
  if (records_seen.size() < first_record + hyps.size()) begin
    fail($sformatf("%s: %0d records read", what, records_seen.size() - first_record));
    return;
  end
  foreach (hyps[i]) begin
    spec_check_list_record(record_bits_t'(records_seen[first_record+i]), occ, hyps[i], i,
                           i < want.size() ? want[i] : 0, what);
  end
endtask

function automatic void spec_distinct_rntis(tb_occasion occ);
  occ.enable_rntis(NumRnti);
  for (int i = 1; i < NumRnti; i++) begin
    for (int j = 0; j < i; j++) begin
      if (occ.set.rnti[j].rnti == occ.set.rnti[i].rnti) begin
        occ.set.rnti[i].rnti ^= 16'h8000;
        j = -1;
      end
    end
  end
endfunction

// 64 hypotheses over 96 CCEs: FOUND at L = 16 and A = 140 under entry 7, FOUND at L = 1 on CCE 95
// with A = 12, INVALID for each rule and at the edges of the L and start CCE fields, a noise
// hypothesis, and a FOUND at hypothesis 62 of which hypothesis 63 is the DUPLICATE
function automatic tb_occasion spec_edge_occasion(ref int unsigned want[$]);
  tb_occasion occ;
  occ = new();
  occ.noise(NumCce);
  spec_distinct_rntis(occ);
  occ.set.retries = RetryWidth'(MaxRetries);
  occ.set.mode = ModeList;
  occ.set.list_stop = 16'd32;
  occ.set.size[0] = '{valid: 1'b1, a: 8'd140};
  occ.set.size[1] = '{valid: 1'b1, a: 8'd12};
  occ.set.size[2] = '{valid: 1'b1, a: 8'd64};
  occ.set.size[3] = '{valid: 1'b0, a: 8'd40};
  want.delete();

  occ.set.cand[0] = '{level: 5'd16, start_cce: 7'd0, size_mask: 4'b0001};
  rv_put_dci(occ, 0, 0, 7, rv_payload(140));
  want.push_back(StatusFound);
  occ.set.cand[1] = '{level: 5'd1, start_cce: 7'd95, size_mask: 4'b0010};
  rv_put_dci(occ, 1, 1, 0, rv_payload(12));
  want.push_back(StatusFound);
  occ.set.cand[2] = '{level: 5'd1, start_cce: 7'd94, size_mask: 4'b0001};
  want.push_back(StatusInvalid);
  occ.set.cand[3] = '{level: 5'd4, start_cce: 7'd32, size_mask: 4'b0001};
  want.push_back(StatusFailed);
  for (int c = 4; c < 18; c++) begin
    logic [4:0] level;
    logic [6:0] start;
    level = c == 4 ? 5'd0 : c == 5 ? 5'd31 : 5'd3;
    start = c == 6 ? 7'd127 : 7'd40;
    occ.set.cand[c] = '{level: level, start_cce: start, size_mask: 4'b1111};
    repeat (4) want.push_back(StatusInvalid);
  end
  occ.set.cand[18] = '{level: 5'd16, start_cce: 7'd88, size_mask: 4'b0001};
  want.push_back(StatusInvalid);
  occ.set.cand[19] = '{level: 5'd8, start_cce: 7'd0, size_mask: 4'b1000};
  want.push_back(StatusInvalid);
  occ.set.cand[20] = '{level: 5'd16, start_cce: 7'd16, size_mask: 4'b0100};
  rv_put_dci(occ, 20, 2, 7, rv_payload(64));
  want.push_back(StatusFound);
  occ.set.cand[21] = '{level: 5'd8, start_cce: 7'd16, size_mask: 4'b0100};
  occ.word[21][2]  = occ.word[20][2];
  want.push_back(StatusDuplicate);
  occ.must_find = 1'b1;
  return occ;
endfunction

// a full duplicate table: FOUND at L = 16, sixteen FOUND at L = 2 of which the last is unchecked,
// the DUPLICATE of the first, then two noise hypotheses, the last one skipped at dispatch
function automatic tb_occasion spec_table_occasion(ref int unsigned want[$]);
  tb_occasion occ;
  ff_model_occasion m;
  int last;
  occ = new();
  occ.noise(56);
  spec_distinct_rntis(occ);
  occ.set.retries = RetryWidth'(MaxRetries);
  occ.set.mode = ModeList;
  occ.set.list_stop = 16'd32;
  occ.set.size[0] = '{valid: 1'b1, a: 8'd40};
  want.delete();

  occ.set.cand[0] = '{level: 5'd16, start_cce: 7'd0, size_mask: 4'b0001};
  rv_put_dci(occ, 0, 0, 3, rv_payload(40));
  want.push_back(StatusFound);
  for (int c = 1; c <= 16; c++) begin
    occ.set.cand[c] = '{level: 5'd2, start_cce: CceWidth'(14 + 2 * c), size_mask: 4'b0001};
    rv_put_dci(occ, c, 0, c % NumRnti, rv_payload(40));
    want.push_back(StatusFound);
  end
  occ.set.cand[17] = '{level: 5'd8, start_cce: 7'd0, size_mask: 4'b0001};
  occ.word[17][0]  = occ.word[0][0];
  want.push_back(StatusDuplicate);
  occ.set.cand[18] = '{level: 5'd4, start_cce: 7'd48, size_mask: 4'b0001};
  want.push_back(StatusFailed);
  occ.set.cand[19] = '{level: 5'd4, start_cce: 7'd52, size_mask: 4'b0001};
  want.push_back(StatusSkipped);
  occ.must_find = 1'b1;

  // DEADLINE one cycle short of the last attempt's start plus its L_full
  m = predict(occ);
  last = m.hyps.size() - 1;
  if (m.hyps[last].attempt_start < 0) $fatal(1, "testbench: the last hypothesis did not start");
  occ.set.deadline = cycle_t'(m.hyps[last].attempt_start + m.hyps[last].l_full - 1);
  m = predict(occ);
  if (m.hyps[last].record.status != StatusSkipped || m.hyps[last - 1].record.status != StatusFailed) begin
    $fatal(1, "testbench: the model does not skip the last hypothesis alone");
  end
  return occ;
endfunction

task automatic test_spec_list_records();
  tb_occasion plan[$];
  int unsigned want_edge[$];
  int unsigned want_table[$];
  int unsigned first_record;
  bit unchecked_seen;

  first_record = records_seen.size();
  plan.push_back(spec_edge_occasion(want_edge));
  plan.push_back(spec_table_occasion(want_table));
  run_plan(plan, scoreboard.records_read + plan_records(plan));
  spec_check_list_records(plan[0], first_record, want_edge, "edge occasion");
  spec_check_list_records(plan[1], first_record + plan[0].hyps(), want_table, "table occasion");

  // kept hypothesis 62 and the unchecked flag of the 17th FOUND, from the record words
  if (records_seen.size() >= first_record + plan[0].hyps() + plan[1].hyps()) begin
    record_bits_t bits;
    bits = record_bits_t'(records_seen[first_record+63]);
    if (bits[64+15:64+10] != 6'd62) fail($sformatf("hyp 63 keeps hyp %0d", bits[64+15:64+10]));
    for (int i = 0; i <= 17; i++) begin
      bits = record_bits_t'(records_seen[first_record+plan[0].hyps()+i]);
      if (bits[32+7] != (i == 16))
        fail($sformatf("table occasion hyp %0d unchecked %b", i, bits[32+7]));
      if (i == 17 && bits[64+15:64+10] != 6'd0) fail("table occasion hyp 17 keeps another hyp");
    end
  end
  spec_expect_mode(monitor.starts.size() - 2, first_record, plan[0], ModeList, "edge occasion");
  spec_expect_mode(monitor.starts.size() - 1, first_record + plan[0].hyps(), plan[1], ModeList,
                   "table occasion");
endtask

task automatic run_spec_test(input string name);
  case (name)
    "spec_regs": test_spec_regs();
    "spec_mode_switch": test_spec_mode_switch();
    "spec_list_records": test_spec_list_records();
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
