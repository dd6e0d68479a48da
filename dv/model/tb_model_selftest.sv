module tb_model_selftest;

  import ff_pkg::*;
  import ff_tables_pkg::*;
  import ff_model_pkg::*;

  localparam bit [23:0] Crc24cPoly = 24'hB2B117;
  localparam int SubblockPattern[32] = '{
      0,
      1,
      2,
      4,
      3,
      5,
      6,
      7,
      8,
      16,
      9,
      17,
      10,
      18,
      11,
      19,
      12,
      20,
      13,
      21,
      14,
      22,
      15,
      23,
      24,
      25,
      26,
      28,
      27,
      29,
      30,
      31
  };

  int errors = 0;
  int checks = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  // crc24c of the 24 leading ones and the payload, bit i is crc bit i
  function automatic bit [23:0] crc_of(int a, bit [AMax-1:0] payload);
    bit [23:0] r;
    bit [23:0] out;
    r = '0;
    for (int m = 0; m < 24 + a; m++) begin
      bit feedback;
      feedback = (m < 24 ? 1'b1 : payload[m-24]) ^ r[23];
      r = r << 1;
      if (feedback) r ^= Crc24cPoly;
    end
    for (int i = 0; i < 24; i++) out[i] = r[23-i];
    return out;
  endfunction

  function automatic bit [23:0] column_of(int m);
    bit [23:0] r;
    bit [23:0] out;
    r = 24'h1;
    for (int s = 0; s < m; s++) begin
      bit top;
      top = r[23];
      r   = r << 1;
      if (top) r ^= Crc24cPoly;
    end
    for (int i = 0; i < 24; i++) out[i] = r[23-i];
    return out;
  endfunction

  // encoder of the transmitter: crc, rnti scrambling, interleaving, polar transform, rate matching
  function automatic void encode(input ff_model_code code, input bit [AMax-1:0] payload,
                                 input bit [15:0] rnti, output bit u[NMax], output byte e_llrs[$],
                                 input int magnitude);
    bit [23:0] parity;
    bit c[KMax];
    bit x[NMax];
    int pi[$];
    int n;
    n = code.n;
    parity = crc_of(code.a, payload);
    for (int i = 8; i < 24; i++) parity[i] ^= rnti[15-(i-8)];
    for (int j = 0; j < code.a; j++) c[j] = payload[j];
    for (int i = 0; i < 24; i++) c[code.a+i] = parity[i];
    ff_model_roles(code.k, pi);
    foreach (u[i]) u[i] = 1'b0;
    foreach (code.info_bits[k]) u[code.info_bits[k]] = c[pi[k]];
    foreach (x[i]) x[i] = u[i];
    for (int h = 1; h < n; h = 2 * h)
    for (int b = 0; b < n; b += 2 * h) for (int j = b; j < b + h; j++) x[j] ^= x[j+h];
    e_llrs.delete();
    for (int k = 0; k < code.e; k++) begin
      int index;
      int jn;
      case (code.mode)
        RmRepetition: index = k % n;
        RmPuncturing: index = k + n - code.e;
        default:      index = k;
      endcase
      jn = SubblockPattern[(32*index)/n] * (n / 32) + index % (n / 32);
      e_llrs.push_back(byte'(x[jn] ? -magnitude : magnitude));
    end
  endfunction

  // literal visit of "Steps" with an explicit stack, for comparison with ff_model_walk
  function automatic void visit_steps(input int log_n, input ff_model_mask_t sched,
                                      output int step[NMax], output int total);
    int stack_stage [$];
    int stack_node  [$];
    int stack_phase [$];
    bit stack_paired[$];
    int cycles;
    cycles = 0;
    foreach (step[i]) step[i] = 0;
    stack_stage.push_back(log_n);
    stack_node.push_back(0);
    stack_phase.push_back(0);
    stack_paired.push_back(0);
    while (stack_stage.size() > 0) begin
      int top;
      int s;
      int j;
      top = stack_stage.size() - 1;
      s   = stack_stage[top];
      j   = stack_node[top];
      if (s == 0 || stack_phase[top] == 2) begin
        void'(stack_stage.pop_back());
        void'(stack_node.pop_back());
        void'(stack_phase.pop_back());
        void'(stack_paired.pop_back());
        continue;
      end
      begin
        int child;
        bit live;
        bit merge;
        bit paired;
        child = 2 * j + stack_phase[top];
        stack_phase[top]++;
        live = !ff_model_rate0(sched, s - 1, child);
        if (!live) continue;
        merge = s <= 5 &&
            (ff_model_rate0(sched, s - 1, 2 * j) != ff_model_rate0(sched, s - 1, 2 * j + 1));
        paired = merge && !stack_paired[top];
        if (!paired) cycles += ((1 << (s - 1)) + 63) / 64;
        if (s - 1 == 0) step[child] = cycles;
        stack_stage.push_back(s - 1);
        stack_node.push_back(child);
        stack_phase.push_back(0);
        stack_paired.push_back(paired);
      end
    end
    total = cycles;
  endfunction

  function automatic void random_payload(int a, output bit [AMax-1:0] payload);
    payload = '0;
    for (int j = 0; j < a; j++) payload[j] = 1'($urandom_range(0, 1));
  endfunction

  task automatic test_tables();
    for (int m = 0; m < 188; m++)
      check(FF_CRC_COL[m] == column_of(m), $sformatf("crc column %0d", m));
    for (int a = AMin; a <= AMax; a++)
      check(FF_CRC_ONES[a] == crc_of(a, '0), $sformatf("crc ones A = %0d", a));
    for (int i = 0; i < 32; i++)
      check(int'(FF_SUBBLOCK_PATTERN[i]) == SubblockPattern[i], "sub-block pattern");
    check(int'(FF_REL_SEQ[0]) == 0 && int'(FF_REL_SEQ[1023]) == 1023, "reliability sequence ends");
  endtask

  task automatic test_codes();
    int step  [NMax];
    int total;
    ff_model_walk(9, '0, step, total);
    check(total == 1032, $sformatf(
          "N = 512 without frozen bits takes %0d step cycles, not 1032", total));
    check(ModelSetup + total + ModelDrain == 4 + 1032, "full length without frozen bits");

    for (int a = AMin; a <= AMax; a++) begin
      for (int level = 1; level <= 16; level = 2 * level) begin
        ff_model_code code;
        int expect_n;
        int visit[NMax];
        int visit_total;
        int prefrozen_count;
        int frozen_count;
        string tag;
        code = new(level, a);
        tag = $sformatf("L = %0d A = %0d", level, a);
        expect_n = level == 1 ? 128 : level == 2 ? 256 : 512;
        check(code.valid == !(level == 1 && code.k > 108), {tag, " validity"});
        if (!code.valid) continue;
        check(code.n == expect_n, {tag, " N"});
        prefrozen_count = 0;
        frozen_count = 0;
        for (int i = 0; i < NMax; i++) begin
          prefrozen_count += code.prefrozen[i];
          frozen_count += code.frozen[i];
          if (code.prefrozen[i]) check(code.frozen[i], {tag, " pre-frozen bit not frozen"});
          if (code.sched[i]) check(code.frozen[i], {tag, " scheduled-off bit not frozen"});
        end
        check(frozen_count == code.n - code.k, {tag, " frozen count"});
        check(code.info_bits.size() == code.k, {tag, " information bit count"});
        if (code.mode == RmRepetition)
          check(prefrozen_count == 0, {tag, " pre-frozen under repetition"});
        else check(prefrozen_count >= code.n - code.e, {tag, " pre-frozen count"});
        if (code.n < NMax) check(code.sched == code.frozen, {tag, " schedule mask"});
        visit_steps(code.log_n, code.sched, visit, visit_total);
        check(visit_total == code.num_steps, {tag, " total step cycles"});
        for (int i = 0; i < code.n; i++)
        if (!code.sched[i])
          check(visit[i] == code.step[i], $sformatf("%s step of bit %0d", tag, i));
        check(code.l_full == ModelSetup + code.num_steps + ModelDrain, {
              tag, " last information bit ends the schedule"});
        for (int i = 1; i < code.info_bits.size(); i++)
        check(code.step[code.info_bits[i]] > code.step[code.info_bits[i-1]], {
              tag, " one decision per cycle"});
      end
    end
  endtask

  task automatic test_rate_recovery();
    ff_model_code code;
    byte e_llrs[$];
    ff_model_llrs_t y;

    code = new(16, 140);
    e_llrs.delete();
    for (int k = 0; k < code.e; k++) e_llrs.push_back(-32);
    ff_model_rate_recover(code, e_llrs, y);
    check(y[0] == -127 && y[1727%512] == -127, "repetition saturates at -127");
    check(y[511] == -96, "three repetitions sum");

    code = new(4, 40);
    e_llrs.delete();
    for (int k = 0; k < code.e; k++) e_llrs.push_back(byte'(k % 31 + 1));
    ff_model_rate_recover(code, e_llrs, y);
    check(y[0] == 0 && y[79] == 0 && y[80] == 1, "puncturing");

    code = new(1, 100);
    check(code.mode == RmShortening, "L = 1 A = 100 shortens");
    e_llrs.delete();
    for (int k = 0; k < code.e; k++) e_llrs.push_back(-3);
    ff_model_rate_recover(code, e_llrs, y);
    check(y[107] == -3 && y[108] == 127 && y[127] == 127, "shortening");

    code = new(1, 23);
    check(code.mode == RmPuncturing, "L = 1 K = 47 punctures");
    code = new(1, 24);
    check(code.mode == RmShortening, "L = 1 K = 48 shortens");
    code = new(2, 70);
    check(code.mode == RmPuncturing, "L = 2 K = 94 punctures");
    code = new(2, 71);
    check(code.mode == RmShortening, "L = 2 K = 95 shortens");
  endtask

  task automatic test_noiseless();
    for (int trial = 0; trial < 60; trial++) begin
      ff_model_code code;
      ff_model_attempt at;
      bit [AMax-1:0] payload;
      ff_rnti_t [NumRnti-1:0] rnti;
      bit u[NMax];
      byte e_llrs[$];
      ff_model_llrs_t y;
      int level;
      int a;
      int target;
      int decided;
      string tag;

      level = 1 << (trial % 5);
      a = trial < 5 ? 140 : $urandom_range(AMin, AMax);
      if (level == 1 && a > 84) a = 84;
      code = new(level, a);
      random_payload(a, payload);
      for (int r = 0; r < NumRnti; r++) begin
        rnti[r].rnti   = 16'(1000 * r + trial + 1);
        rnti[r].enable = 1'($urandom_range(0, 1));
      end
      target = $urandom_range(0, NumRnti - 1);
      rnti[target].enable = 1'b1;
      encode(code, payload, rnti[target].rnti, u, e_llrs, 20);
      ff_model_rate_recover(code, e_llrs, y);
      at  = ff_model_decode(code, y, rnti, -1, 8);
      tag = $sformatf("noiseless L = %0d A = %0d", level, a);
      check(at.pass, {tag, " passes"});
      check(at.rnti_idx == target, $sformatf("%s rnti %0d, expected %0d", tag, at.rnti_idx, target
            ));
      check(at.payload == payload, {tag, " payload"});
      check(at.stop_bit == code.info_bits[code.k-1], {tag, " stop bit"});
      check(at.length == code.l_full, {tag, " length"});
      decided = 0;
      for (int i = 0; i < code.n; i++) if (!code.sched[i]) decided++;
      check(at.decisions.size() == decided, {tag, " decision count"});
      foreach (at.decisions[d]) begin
        int i;
        i = int'(at.decisions[d].bit_index);
        check(at.decisions[d].bit_value == u[i], $sformatf("%s bit %0d", tag, i));
        check(at.decisions[d].bit_info == !code.frozen[i], $sformatf("%s info flag %0d", tag, i));
        check(at.decisions[d].step == code.step[i], $sformatf("%s step %0d", tag, i));
      end
      check(at.flip_idx.size() == 8, {tag, " flip list size"});

      // a wrong rnti must not pass
      rnti[target].enable = 1'b0;
      for (int r = 0; r < NumRnti; r++)
      if (rnti[r].rnti == rnti[target].rnti) rnti[r].enable = 1'b0;
      if (rnti != '0) begin
        at = ff_model_decode(code, y, rnti, -1, 0);
        check(!at.pass, {tag, " passes under a wrong rnti"});
        check(at.length < code.l_full, {tag, " stops early under a wrong rnti"});
      end
    end
  endtask

  task automatic test_flips();
    int rescued;
    int failed_first;
    rescued = 0;
    failed_first = 0;
    for (int trial = 0; trial < 400; trial++) begin
      ff_model_code code;
      ff_model_attempt first;
      bit [AMax-1:0] payload;
      ff_rnti_t [NumRnti-1:0] rnti;
      bit u[NMax];
      byte e_llrs[$];
      ff_model_llrs_t y;
      int offered_idx[$];
      int offered_mag[$];

      code = new((trial % 2) != 0 ? 2 : 4, (trial % 3) != 0 ? 40 : 64);
      random_payload(code.a, payload);
      rnti = '0;
      rnti[0] = '{enable: 1'b1, rnti: 16'hFFFF};
      rnti[3] = '{enable: 1'b1, rnti: 16'(trial)};
      encode(code, payload, rnti[3].rnti, u, e_llrs, 3);
      foreach (e_llrs[k]) begin
        int noisy;
        noisy = int'(e_llrs[k]) + int'($urandom_range(0, 8)) + int'($urandom_range(0, 8)) - 8;
        e_llrs[k] = byte'(ff_model_max(-32, ff_model_min(31, noisy)));
      end
      ff_model_rate_recover(code, e_llrs, y);
      first = ff_model_decode(code, y, rnti, -1, 8);

      // flip list: the 8 smallest offered magnitudes, earlier first on ties
      foreach (first.decisions[d]) begin
        if (!first.decisions[d].bit_info) continue;
        offered_idx.push_back(int'(first.decisions[d].bit_index));
        offered_mag.push_back(int'(first.decisions[d].magnitude));
      end
      for (int r = 0; r < first.flip_idx.size(); r++) begin
        int best;
        best = -1;
        foreach (offered_mag[o]) if (best < 0 || offered_mag[o] < offered_mag[best]) best = o;
        check(first.flip_idx[r] == offered_idx[best] && first.flip_mag[r] == offered_mag[best],
              $sformatf("flip list entry %0d", r));
        offered_mag[best] = 1000;
      end
      check(first.flip_idx.size() == ff_model_min(8, offered_idx.size()), "flip list length");
      if (first.pass) continue;

      failed_first++;
      foreach (first.flip_idx[r]) begin
        ff_model_attempt retry;
        retry = ff_model_decode(code, y, rnti, first.flip_idx[r], 8);
        check(retry.flip_idx.size() == 0, "a retry keeps no flip list");
        foreach (retry.decisions[d]) begin
          if (int'(retry.decisions[d].bit_index) >= first.flip_idx[r]) begin
            if (int'(retry.decisions[d].bit_index) == first.flip_idx[r])
              check(retry.decisions[d].bit_value != first.decisions[d].bit_value,
                    "flipped decision");
            break;
          end
          check(retry.decisions[d] == first.decisions[d], "decisions before the flip");
        end
        if (retry.pass) begin
          check(retry.payload == payload && retry.rnti_idx == 3,
                "a passing retry decodes the sent dci");
          rescued++;
          break;
        end
      end
    end
    $display("flip retries rescued %0d of %0d failed first attempts", rescued, failed_first);
    check(rescued > 0, "no flip retry ever succeeded");
  endtask

  // one occasion with the ideal sink
  function automatic ff_model_occasion occasion(int num_cce, int deadline);
    ff_model_occasion occ;
    occ = new();
    occ.number = 8'd5;
    occ.num_cce = num_cce;
    occ.stamp = '{slot: 8'd17, symbol: 4'd3};
    for (int i = 0; i < CceLlrs * num_cce; i++)
    occ.llr[i] = byte'(int'($urandom_range(0, 63)) - 32);
    occ.set.deadline = cycle_t'(deadline);
    occ.set.size[0]  = '{valid: 1'b1, a: 8'd40};
    occ.set.size[1]  = '{valid: 1'b1, a: 8'd64};
    occ.set.size[2]  = '{valid: 1'b0, a: 8'd50};
    occ.set.rnti[0]  = '{enable: 1'b1, rnti: 16'h1234};
    return occ;
  endfunction

  task automatic test_schedule();
    ff_model_occasion occ;
    ff_model_sched sched;
    int finish;
    int retire_none[$];
    int len;
    int lfull;
    ff_model_code code;

    // one L = 4 hypothesis
    occ = occasion(8, ModelCycleMax);
    occ.set.cand[0] = '{level: 5'd4, start_cce: 7'd2, size_mask: 4'b0001};
    finish = ff_model_run_occasion(occ, retire_none);
    len = occ.hyps[0].first.length;
    check(occ.hyps[0].prep_start == 1, "first prep in cycle 1");
    check(occ.hyps[0].attempt_start == 73, "attempt after a 72-cycle prep");
    check(occ.hyps[0].attempt_last == 72 + len, "attempt last cycle");
    check(occ.hyps[0].write_cycle == 73 + len, "record written after the attempt");
    check(finish == 74 + len, "occasion finish");
    check(occ.hyps[0].record.status inside {StatusFound, StatusFailed}, "attempt record status");
    check(int'(occ.hyps[0].record.cycle) == 72 + len, "completion cycle");
    check(
        occ.hyps[0].record.attempts == 1 && occ.hyps[0].record.slot == 17 &&
          occ.hyps[0].record.symbol == 3 && occ.hyps[0].record.occasion == 5 &&
          occ.hyps[0].record.level == 4 && occ.hyps[0].record.start_cce == 2 &&
          occ.hyps[0].record.a == 40,
        "record fields");

    // the same hypothesis one cycle short of fitting
    code = new(4, 40);
    lfull = code.l_full;
    occ = occasion(8, 73 + lfull - 1);
    occ.set.cand[0] = '{level: 5'd4, start_cce: 7'd2, size_mask: 4'b0001};
    void'(ff_model_run_occasion(occ, retire_none));
    check(
        occ.hyps[0].record.status == StatusSkipped && occ.hyps[0].write_cycle == 73 &&
          occ.hyps[0].record.cycle == 73 && occ.hyps[0].record.attempts == 0,
        "skipped at dispatch");
    occ = occasion(8, 73 + lfull);
    occ.set.cand[0] = '{level: 5'd4, start_cce: 7'd2, size_mask: 4'b0001};
    void'(ff_model_run_occasion(occ, retire_none));
    check(occ.hyps[0].attempt_start == 73, "fits with the deadline on its last cycle");
    check(occ.hyps[0].attempt_last + 1 - occ.hyps[0].attempt_start <= lfull,
          "attempt within L_full");

    // skipped in the prep stage, invalid hypotheses
    occ = occasion(8, 0);
    occ.set.cand[0] = '{level: 5'd4, start_cce: 7'd2, size_mask: 4'b0111};
    occ.set.cand[1] = '{level: 5'd3, start_cce: 7'd0, size_mask: 4'b0001};
    occ.set.cand[2] = '{level: 5'd8, start_cce: 7'd1, size_mask: 4'b0001};
    occ.set.cand[3] = '{level: 5'd1, start_cce: 7'd7, size_mask: 4'b0001};
    finish = ff_model_run_occasion(occ, retire_none);
    check(occ.hyps.size() == 6, "expansion");
    check(occ.hyps[0].record.status == StatusSkipped && occ.hyps[0].write_cycle == 1,
          "deadline 0 skips");
    check(occ.hyps[1].record.status == StatusSkipped && occ.hyps[1].write_cycle == 2,
          "second skip");
    check(occ.hyps[2].record.status == StatusInvalid && occ.hyps[2].record.size_idx == 2,
          "size not valid");
    check(occ.hyps[3].record.status == StatusInvalid, "level 3");
    check(occ.hyps[4].record.status == StatusInvalid, "CCE range past C");
    check(occ.hyps[5].record.status == StatusSkipped && occ.hyps[5].record.hyp == 5, "last CCE");
    check(finish == 7, "finish after six records");

    // reorder buffer full with a silent sink
    occ = occasion(8, ModelCycleMax);
    for (int c = 0; c < 10; c++)
      occ.set.cand[c] = '{level: 5'd3, start_cce: 7'd0, size_mask: 4'b0001};
    sched = new();
    sched.start(occ);
    for (int x = 0; x < 40; x++) sched.step(x == 20 || x == 30);
    check(
        occ.hyps[7].write_cycle == 8 && occ.hyps[8].write_cycle == 21 && occ.hyps[9].write_cycle == 31,
        $sformatf(
        "reorder buffer holds 8 records (%0d %0d %0d)",
        occ.hyps[7].write_cycle,
        occ.hyps[8].write_cycle,
        occ.hyps[9].write_cycle
        ));
    check(sched.bank_release_cycle == 1,
          "an occasion without a valid hypothesis releases in cycle 1");

    // three L = 4 hypotheses share two input sets
    occ = occasion(8, ModelCycleMax);
    occ.set.cand[0] = '{level: 5'd4, start_cce: 7'd0, size_mask: 4'b0011};
    occ.set.cand[1] = '{level: 5'd4, start_cce: 7'd4, size_mask: 4'b0001};
    finish = ff_model_run_occasion(occ, retire_none);
    begin
      int end0;
      end0 = occ.hyps[0].attempt_last;
      check(occ.hyps[1].prep_start == 73, "second prep in the other set");
      check(occ.hyps[2].prep_start == ff_model_max(145, end0 + 1), "third prep waits for set 0");
      check(occ.hyps[1].attempt_start == ff_model_max(145, end0 + 1), "second attempt");
      check(occ.hyps[2].attempt_start == ff_model_max(
            occ.hyps[2].prep_start + 72, occ.hyps[1].attempt_last + 1), "third attempt");
    end

    // empty occasion
    occ   = occasion(8, ModelCycleMax);
    sched = new();
    sched.start(occ);
    sched.step(0);
    check(sched.ev.occ_start && sched.ev.running, "start cycle");
    sched.step(0);
    check(sched.ev.bank_release && sched.ev.running, "empty occasion releases in cycle 1");
    sched.step(0);
    check(sched.ev.finished && !sched.ev.running && sched.can_start(),
          "empty occasion finishes in cycle 2");
  endtask

  task automatic test_stepped();
    ff_model_occasion occ;
    ff_model_sched sched;
    int starts;
    int stops;
    int decisions;
    int writes;
    int retired;
    occ = occasion(16, 3000);
    for (int c = 0; c < 12; c++)
      occ.set.cand[c] = '{level: 5'(1 << (c % 5)), start_cce: 7'(c), size_mask: 4'b0011};
    sched = new();
    sched.start(occ);
    starts = 0;
    stops = 0;
    decisions = 0;
    writes = 0;
    retired = 0;
    for (int x = 0; x < 6000; x++) begin
      sched.step_auto();
      starts += sched.ev.attempt_start;
      stops += sched.ev.attempt_stop;
      decisions += sched.ev.decision;
      writes += sched.ev.writes.size();
      if (sched.ev.retire) begin
        check(int'(sched.ev.retired.hyp) == retired, "records retire in hypothesis order");
        retired++;
      end
      if (sched.ev.attempt_stop)
        check(sched.ev.cycle <= 3000, "no attempt ends after the deadline");
    end
    check(writes == 24 && retired == 24, "every hypothesis gets one record");
    check(starts == stops, "attempts start and stop");
    foreach (occ.hyps[h]) begin
      if (occ.hyps[h].attempt_start >= 0) begin
        ff_model_attempt at;
        int seen;
        at   = occ.hyps[h].first;
        seen = 0;
        foreach (at.decisions[d]) if (at.decisions[d].step <= at.steps) seen++;
        decisions -= seen;
      end
    end
    check(decisions == 0, "decisions reported up to the stop bit");
  endtask

  function automatic logic [TdataWidth-1:0] beat_data(int base);
    logic [TdataWidth-1:0] data;
    for (int i = 0; i < BeatLlrs; i++)
    data[LlrInWidth*i+:LlrInWidth] = LlrInWidth'((base + i) % 61 - 30);
    return data;
  endfunction

  task automatic test_intake();
    ff_model_intake intake;
    ff_stamp_t stamp;
    bit [3:0] seen;
    intake = new();
    stamp  = '{slot: 8'd1, symbol: 4'd2};

    // two whole CCEs
    for (int b = 0; b < 27; b++) intake.push(beat_data(8 * b), b == 0, b == 26, stamp);
    check(intake.closed.size() == 1 && intake.closed[0].num_cce == 2 && intake.closed[0].err == 0,
          "two CCEs");
    check(intake.closed[0].llr[215] == byte'(215 % 61 - 30) && intake.closed[0].number == 0,
          "LLR placement");

    // partial last CCE
    for (int b = 0; b < 28; b++) intake.push(beat_data(0), b == 0, b == 27, stamp);
    check(intake.closed[1].num_cce == 2 && intake.err[0] && intake.closed[1].number == 1,
          "partial CCE");

    // fewer than eight LLRs past the last CCE are no error
    for (int b = 0; b < 14; b++) intake.push(beat_data(0), b == 0, b == 13, stamp);
    check(intake.closed[2].num_cce == 1 && intake.closed[2].err == 0, "last beat straddles");

    // stray beat, then a marker inside an occasion
    intake.push(beat_data(0), 1'b0, 1'b0, stamp);
    check(intake.err == 4'b1000 && intake.closed.size() == 3, "stray beat");
    for (int b = 0; b < 30; b++) intake.push(beat_data(0), b == 0, 1'b0, stamp);
    intake.push(beat_data(0), 1'b1, 1'b0, stamp);
    check(
        intake.err[2] && intake.closed.size() == 4 && intake.closed[3].num_cce == 2 && intake.closed[3].err[2],
        "marker closes the occasion");
    check(intake.filling && intake.current.number == 4, "held beat opens the next occasion");
    for (int b = 1; b < 27; b++) intake.push(beat_data(0), 1'b0, b == 26, stamp);
    check(intake.closed[4].num_cce == 2, "occasion after a marker");

    // overflow
    seen = '0;
    for (int b = 0; b < 1300; b++) begin
      intake.push(beat_data(b), b == 0, b == 1299, stamp);
      if (intake.err[1]) check(b == 1296, "overflow flagged at the first dropped beat");
      seen |= intake.err;
    end
    check(intake.closed[5].num_cce == 96 && seen == 4'b0010, "overflow");
    check(intake.closed[5].err == 3'b010, "overflow, not partial");
  endtask

  initial begin
    #1000000;
    $fatal(1, "watchdog");
  end

  initial begin
    test_tables();
    test_codes();
    test_rate_recovery();
    test_noiseless();
    test_flips();
    test_schedule();
    test_stepped();
    test_intake();
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
