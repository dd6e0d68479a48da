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
                                 input int magnitude, input int invert_role = -1);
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
    if (invert_role >= 0) c[invert_role] = !c[invert_role];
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
                                      output int step[NMax], output bit paired_leaf[NMax],
                                      output int total);
    int stack_stage [$];
    int stack_node  [$];
    int stack_phase [$];
    bit stack_paired[$];
    int cycles;
    cycles = 0;
    foreach (step[i]) step[i] = 0;
    foreach (paired_leaf[i]) paired_leaf[i] = 1'b0;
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
        bit pair_node;
        bit first_out;
        bit paired;
        child = 2 * j + stack_phase[top];
        first_out = stack_phase[top] == 0 || ff_model_rate0(sched, s - 1, 2 * j);
        stack_phase[top]++;
        live = !ff_model_rate0(sched, s - 1, child);
        if (!live) continue;
        pair_node = s <= 5 && s < log_n && !ff_model_rate0(sched, s, j) &&
            !ff_model_rate1(sched, s, j);
        paired = pair_node && first_out && !stack_paired[top];
        if (!paired) cycles += ((1 << (s - 1)) + 63) / 64;
        if (s - 1 == 0) begin
          step[child] = cycles;
          paired_leaf[child] = paired;
        end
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

  // stage 3 node of live leaves 3, 5, 6 and 7 as the left child of an N = 16 root: the pairs are
  // (X, left child), (node of 2 and 3, leaf 3), (right child, node of 4 and 5), then leaf 5 alone and
  // the Rate-1 node of 6 and 7 step by step
  task automatic check_step_example();
    ff_model_mask_t sched;
    int walk[NMax];
    bit walk_paired[NMax];
    int walk_total;
    int visit[NMax];
    bit visit_paired[NMax];
    int visit_total;
    int expect_step[int];
    sched = '1;
    expect_step[3] = 2;
    expect_step[5] = 4;
    expect_step[6] = 6;
    expect_step[7] = 7;
    foreach (expect_step[i]) sched[i] = 1'b0;
    ff_model_walk(4, sched, walk, walk_paired, walk_total);
    visit_steps(4, sched, visit, visit_paired, visit_total);
    check(walk_total == 7 && visit_total == 7, $sformatf(
          "step example takes %0d and %0d step cycles, not 7", walk_total, visit_total));
    foreach (expect_step[i]) begin
      check(walk[i] == expect_step[i] && visit[i] == expect_step[i], $sformatf(
            "step example: leaf %0d in step cycle %0d and %0d, not %0d",
            i,
            walk[i],
            visit[i],
            expect_step[i]
            ));
      check(walk_paired[i] == (i == 3) && visit_paired[i] == (i == 3), $sformatf(
            "step example: leaf %0d paired %0d and %0d", i, walk_paired[i], visit_paired[i]));
    end

    // N = 32 with live leaves 15, 23, 27, 29, 30 and 31, worked by hand: the pairs are (4,0)+(3,1),
    // (2,3)+(1,7), (4,1)+(3,2), (2,5)+(1,11), (3,3)+(2,6), (1,13)+leaf 27 and (2,7)+(1,14)
    expect_step.delete();
    expect_step[15] = 3;
    expect_step[23] = 6;
    expect_step[27] = 8;
    expect_step[29] = 10;
    expect_step[30] = 12;
    expect_step[31] = 13;
    sched = '1;
    foreach (expect_step[i]) sched[i] = 1'b0;
    ff_model_walk(5, sched, walk, walk_paired, walk_total);
    visit_steps(5, sched, visit, visit_paired, visit_total);
    check(walk_total == 13 && visit_total == 13, $sformatf(
          "N = 32 case takes %0d and %0d step cycles, not 13", walk_total, visit_total));
    foreach (expect_step[i]) begin
      check(
          walk[i] == expect_step[i] && visit[i] == expect_step[i] &&
            walk_paired[i] == (i == 27) && visit_paired[i] == (i == 27),
          $sformatf(
          "N = 32 case: leaf %0d in step cycle %0d and %0d, not %0d",
          i,
          walk[i],
          visit[i],
          expect_step[i]
          ));
    end

    // one live leaf at N = 512: stages 8, 7, 6 and 5 step alone in 4 + 2 + 1 + 1 cycles, then the
    // steps into stages 4, 2 and 0 are absorbed, so the leaf is decided in a pair
    for (int leaf = 0; leaf < NMax; leaf += NMax - 1) begin
      sched = '1;
      sched[leaf] = 1'b0;
      ff_model_walk(LogNMax, sched, walk, walk_paired, walk_total);
      visit_steps(LogNMax, sched, visit, visit_paired, visit_total);
      check(
          walk[leaf] == 10 && visit[leaf] == 10 && walk_total == 10 && walk_paired[leaf] &&
            visit_paired[leaf],
          $sformatf(
          "N = 512 with only leaf %0d live: step cycle %0d and %0d, not 10",
          leaf,
          walk[leaf],
          visit[leaf]
          ));
    end
  endtask

  task automatic test_codes();
    int step  [NMax];
    bit paired[NMax];
    int total;
    ff_model_walk(9, '0, step, paired, total);
    check(total == 1032, $sformatf(
          "N = 512 without frozen bits takes %0d step cycles, not 1032", total));
    check(ModelSetup + total + ModelDrain == 2 + 1032, "full length without frozen bits");
    check_step_example();

    for (int a = AMin; a <= AMax; a++) begin
      for (int level = 1; level <= 16; level = 2 * level) begin
        ff_model_code code;
        int expect_n;
        int visit[NMax];
        bit visit_paired[NMax];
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
        visit_steps(code.log_n, code.sched, visit, visit_paired, visit_total);
        check(visit_total == code.num_steps, {tag, " total step cycles"});
        for (int i = 0; i < code.n; i++) begin
          if (code.sched[i]) continue;
          check(visit[i] == code.step[i], $sformatf("%s step of bit %0d", tag, i));
          check(visit_paired[i] == code.paired[i], $sformatf("%s pairing of bit %0d", tag, i));
        end
        check(code.l_full == ModelSetup + code.num_steps + ModelDrain, {
              tag, " last information bit ends the schedule"});
        begin
          bit left_live;
          left_live = 1'b0;
          for (int i = 0; i < code.n / 2; i++) left_live |= !code.sched[i];
          check(left_live, {tag, " first step is the f step out of the root"});
        end
        for (int i = 0; i < code.n; i++)
        if (!code.sched[i])
          check(code.step[i] >= 4, $sformatf("%s bit %0d decided before t + 4", tag, i));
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

  typedef struct {
    int cycle;
    int core;
    int hyp;
    int retry;
  } mark_t;

  mark_t starts[$];
  mark_t stops[$];
  mark_t cut_short[$];
  mark_t shown[$];
  int abort_marks[$];
  int release_marks[$];
  int decisions;

  function automatic void trace_clear();
    starts.delete();
    stops.delete();
    cut_short.delete();
    shown.delete();
    abort_marks.delete();
    release_marks.delete();
    decisions = 0;
  endfunction

  function automatic void trace(ff_model_sched sched);
    ff_model_events ev;
    ev = sched.ev;
    for (int c = 0; c < MaxCores; c++) begin
      mark_t m;
      m = '{cycle: ev.cycle, core: c, hyp: ev.core[c].hyp, retry: ev.core[c].retry};
      if (ev.core[c].attempt_start) starts.push_back(m);
      if (ev.core[c].attempt_stop) stops.push_back(m);
      if (ev.core[c].attempt_abort) cut_short.push_back(m);
      if (ev.core[c].decision) begin
        ff_model_attempt at;
        ff_model_decision_t d;
        at = sched.hyps[ev.core[c].hyp].attempts[ev.core[c].retry];
        d  = ev.core[c].dec;
        check(at.start_cycle + d.step == ev.cycle && d.step <= at.steps,
              "decision in cycle t + q, up to the stop bit");
        decisions++;
      end
      if (c >= sched.num_cores)
        check(!ev.core[c].busy && !ev.core[c].decision, "a missing core shows nothing");
    end
    if (ev.record_write)
      shown.push_back('{cycle: ev.cycle, core: 0, hyp: ev.record_hyp, retry: 0});
    if (ev.occ_abort) abort_marks.push_back(ev.cycle);
    if (ev.bank_release) release_marks.push_back(ev.cycle);
    check(
        ev.attempt_start == ev.core[0].attempt_start && ev.hyp == ev.core[0].hyp &&
            ev.retry == ev.core[0].retry && ev.attempt_abort == ev.core[0].attempt_abort,
        "flat members repeat core 0");
  endfunction

  // runs one occasion with the ideal sink; an ABORT of abort_number is written in cycle abort_w
  function automatic int run_traced(input ff_model_sched sched, input ff_model_occasion occ,
                                    input int abort_w, input int abort_number, output bit accepted);
    trace_clear();
    sched.start(occ);
    accepted = 1'b0;
    for (int x = 0; x < 60000; x++) begin
      if (x == abort_w) accepted = sched.abort(OccWidth'(abort_number));
      sched.step_auto();
      trace(sched);
      if (sched.finish_cycle >= 0 && sched.rob.size() == 0 && x > abort_w + 2)
        return sched.finish_cycle;
    end
    check(0, "occasion did not finish");
    return -1;
  endfunction

  function automatic ff_model_occasion new_occasion(int num_cce, int a, int retries, int deadline);
    ff_model_occasion occ;
    occ = new();
    occ.number = 8'd9;
    occ.num_cce = num_cce;
    occ.stamp = '{slot: 8'd40, symbol: 4'd11};
    occ.set.deadline = cycle_t'(deadline);
    occ.set.retries = RetryWidth'(retries);
    occ.set.size[0] = '{valid: 1'b1, a: 8'(a)};
    occ.set.rnti[0] = '{enable: 1'b1, rnti: 16'hFFFF};
    occ.set.rnti[3] = '{enable: 1'b1, rnti: 16'h1234};
    return occ;
  endfunction

  function automatic void transmit(ff_model_occasion occ, int start_cce, byte e_llrs[$]);
    foreach (e_llrs[k]) occ.llr[CceLlrs*start_cce+k] = e_llrs[k];
  endfunction

  function automatic void add_noise(ref byte e_llrs[$]);
    foreach (e_llrs[k]) begin
      int noisy;
      noisy = int'(e_llrs[k]) + int'($urandom_range(0, 8)) + int'($urandom_range(0, 8)) - 8;
      e_llrs[k] = byte'(ff_model_max(-32, ff_model_min(31, noisy)));
    end
  endfunction

  // one noiseless DCI per candidate, under an RNTI that is not in the table
  function automatic ff_model_occasion wrong_rnti_occasion(int count, int retries);
    ff_model_occasion occ;
    occ = new_occasion(4 * count, AMax, retries, ModelCycleMax);
    for (int c = 0; c < count; c++) begin
      ff_model_code code;
      bit [AMax-1:0] payload;
      bit u[NMax];
      byte e_llrs[$];
      code = new(4, AMax);
      random_payload(AMax, payload);
      encode(code, payload, 16'hBEEF, u, e_llrs, 20);
      transmit(occ, 4 * c, e_llrs);
      occ.set.cand[c] = '{level: 5'd4, start_cce: 7'(4 * c), size_mask: 4'b0001};
    end
    return occ;
  endfunction

  function automatic bit all_fail(ff_model_occasion occ);
    occ.expand();
    foreach (occ.hyps[h]) if (occ.hyps[h].outcome != StatusFailed) return 1'b0;
    return 1'b1;
  endfunction

  function automatic ff_model_occasion failing_occasion(int count, int retries);
    for (int draw = 0; draw < 20; draw++) begin
      ff_model_occasion occ;
      occ = wrong_rnti_occasion(count, retries);
      if (all_fail(occ)) return occ;
    end
    check(0, "no occasion in which every attempt fails");
    return null;
  endfunction

  function automatic void check_aborted(ff_model_hyp h, int cycle, string tag);
    ff_record_t r;
    r = h.record;
    check(
        r.status == StatusAborted && h.write_cycle == cycle && int'(r.cycle) == cycle &&
          r.attempts == 0 && r.stop_bit == 0 && r.flip_bit == 0 && r.rnti_idx == 0 &&
          r.payload == '0 && int'(r.hyp) == h.index && r.occasion == 9 && r.slot == 40,
        $sformatf(
        "%s: hyp %0d record status %0d written %0d, expected ABORTED in %0d",
        tag,
        h.index,
        r.status,
        h.write_cycle,
        cycle
        ));
  endfunction

  function automatic bit has_mark(mark_t marks[$], int cycle, int core, int hyp, int retry);
    foreach (marks[i])
    if (marks[i].cycle == cycle && marks[i].core == core && marks[i].hyp == hyp &&
        marks[i].retry == retry)
      return 1'b1;
    return 1'b0;
  endfunction

  // a noisy DCI whose first attempt fails and whose retry min_retry or later passes
  function automatic ff_model_occasion find_rescue(
      input int min_retry, output bit [AMax-1:0] payload, output bit u[NMax]);
    for (int draw = 0; draw < 20000; draw++) begin
      ff_model_occasion occ;
      ff_model_code code;
      byte e_llrs[$];
      ff_model_hyp h;
      code = new(4, 40);
      random_payload(40, payload);
      encode(code, payload, 16'h1234, u, e_llrs, 3);
      add_noise(e_llrs);
      occ = new_occasion(8, 40, 8, ModelCycleMax);
      occ.set.cand[0] = '{level: 5'd4, start_cce: 7'd0, size_mask: 4'b0001};
      transmit(occ, 0, e_llrs);
      occ.expand();
      h = occ.hyps[0];
      if (!h.first.pass && h.outcome == StatusFound && h.attempts.size() > min_retry) return occ;
    end
    check(0, "no DCI rescued by a late retry");
    return null;
  endfunction

  task automatic test_retries();
    ff_model_occasion occ;
    ff_model_sched sched;
    ff_model_hyp h;
    bit [AMax-1:0] payload;
    bit u[NMax];
    int last;
    int flip;
    int pass_start;
    int lfull;
    bit accepted;
    string tag;

    occ = find_rescue(2, payload, u);
    h = occ.hyps[0];
    last = h.attempts.size() - 1;
    flip = h.first.flip_idx[last-1];
    tag = $sformatf("rescue by retry %0d", last);

    // the flipped decision was wrong in the first attempt
    foreach (h.first.decisions[d]) begin
      if (int'(h.first.decisions[d].bit_index) == flip)
        check(h.first.decisions[d].bit_value != u[flip], {tag, ": the flip fixes a wrong bit"});
    end
    check(
        h.attempts[last].pass && h.attempts[last].payload == payload &&
            h.attempts[last].rnti_idx == 3,
        {tag, ": passes with the sent DCI"});
    for (int j = 1; j <= last; j++) begin
      check(h.attempts[j].retry == j && h.attempts[j].flip_bit == h.first.flip_idx[j-1], {
            tag, ": retry j inverts list entry j"});
      check(h.attempts[j].flip_idx.size() == 0, {tag, ": a retry keeps no list"});
      if (j < last) check(!h.attempts[j].pass, {tag, ": retries stop at the first pass"});
    end

    // alone on one core, each retry starts right after the previous attempt
    sched = new();
    void'(run_traced(sched, occ, -1, 0, accepted));
    h = occ.hyps[0];
    check(h.made == last + 1, {tag, ": attempts made"});
    check(h.attempts[0].ready_cycle == 73 && h.attempts[0].start_cycle == 73, {tag, ": first"});
    for (int j = 0; j <= last; j++) begin
      ff_model_attempt at;
      at = h.attempts[j];
      if (j > 0) begin
        check(at.ready_cycle == h.attempts[j-1].last_cycle + 1, {tag, ": retry ready"});
        check(at.start_cycle == at.ready_cycle, {tag, ": retry starts when ready"});
      end
      check(at.last_cycle == at.start_cycle + at.length - 1 && !at.aborted && at.core == 0, {
            tag, ": attempt last cycle"});
      check(has_mark(starts, at.start_cycle, 0, 0, j), $sformatf("%s: start of retry %0d", tag, j));
      check(has_mark(stops, at.last_cycle, 0, 0, j), $sformatf("%s: stop of retry %0d", tag, j));
    end
    check(starts.size() == last + 1 && stops.size() == last + 1, {tag, ": attempt events"});
    for (int j = 0; j <= last; j++) begin
      foreach (h.attempts[j].decisions[d])
      if (h.attempts[j].decisions[d].step <= h.attempts[j].steps) decisions--;
    end
    check(decisions == 0, {tag, ": every decision of every attempt is reported"});
    check(
        h.record.status == StatusFound && h.record.attempts == last + 1 &&
          int'(h.record.flip_bit) == flip && int'(h.record.stop_bit) == h.attempts[last].stop_bit &&
          int'(h.record.cycle) == h.attempts[last].last_cycle && h.record.rnti_idx == 3 &&
          h.record.payload == payload && h.write_cycle == h.attempts[last].last_cycle + 1,
        {tag, ": FOUND record"});
    check(h.sink_record == h.record, {tag, ": passes the duplicate check unchanged"});

    // the passing retry just fits, then misses by one cycle
    pass_start = h.attempts[last].start_cycle;
    lfull = h.code.l_full;
    occ.set.deadline = cycle_t'(pass_start + lfull);
    sched = new();
    void'(run_traced(sched, occ, -1, 0, accepted));
    h = occ.hyps[0];
    check(h.record.status == StatusFound && h.made == last + 1, {tag, ": fits the deadline"});
    occ.set.deadline = cycle_t'(pass_start + lfull - 1);
    sched = new();
    void'(run_traced(sched, occ, -1, 0, accepted));
    h = occ.hyps[0];
    check(
        h.record.status == StatusRetriesCut && h.made == last && h.record.attempts == last &&
          int'(h.record.stop_bit) == h.attempts[last-1].stop_bit &&
          int'(h.record.flip_bit) == h.first.flip_idx[last-2] && h.write_cycle == pass_start &&
          int'(h.record.cycle) == pass_start && h.record.payload == '0 && h.record.rnti_idx == 0,
        $sformatf(
        "%s: RETRIES_CUT one cycle short (status %0d attempts %0d written %0d)",
        tag,
        h.record.status,
        h.record.attempts,
        h.write_cycle
        ));
    check(shown.size() == 1 && shown[0].cycle == pass_start, {tag, ": a cut is shown"});
    check(stops.size() == last && stops[$].cycle < pass_start, {tag, ": no attempt after the cut"});

    // T limits the retries
    occ.set.deadline = cycle_t'(ModelCycleMax);
    occ.set.retries = RetryWidth'(last - 1);
    sched = new();
    void'(run_traced(sched, occ, -1, 0, accepted));
    h = occ.hyps[0];
    check(
        h.record.status == StatusFailed && h.made == last && h.record.attempts == last &&
            int'(h.record.cycle) == h.attempts[last-1].last_cycle,
        {tag, ": FAILED after T retries"});
  endtask

  task automatic test_short_list();
    ff_model_code code;
    int found;
    code  = new(4, 12);
    found = 0;
    check(code.role[code.info_bits[5]] == 12, "A = 12: CRC bit 0 is the sixth decision");
    for (int draw = 0; draw < 40 && found == 0; draw++) begin
      ff_model_occasion occ;
      ff_model_sched sched;
      ff_model_hyp h;
      bit [AMax-1:0] payload;
      bit u[NMax];
      byte e_llrs[$];
      bit accepted;
      random_payload(12, payload);
      encode(code, payload, 16'h1234, u, e_llrs, 20, 12);
      occ = new_occasion(4, 12, 8, ModelCycleMax);
      occ.set.cand[0] = '{level: 5'd4, start_cce: 7'd0, size_mask: 4'b0001};
      transmit(occ, 0, e_llrs);
      occ.expand();
      h = occ.hyps[0];
      check(!h.first.pass && h.first.stop_bit == code.info_bits[5], "stop at CRC bit 0");
      check(h.first.flip_idx.size() == 6, $sformatf(
            "six decisions offered, list of %0d", h.first.flip_idx.size()));
      if (h.outcome != StatusFailed) continue;
      found = 1;
      sched = new();
      void'(run_traced(sched, occ, -1, 0, accepted));
      h = occ.hyps[0];
      check(
          h.made == 7 && h.record.status == StatusFailed && h.record.attempts == 7 &&
            int'(h.record.flip_bit) == h.first.flip_idx[5] &&
            int'(h.record.stop_bit) == h.attempts[6].stop_bit,
          $sformatf(
          "short list: FAILED after 6 retries (made %0d, status %0d)", h.made, h.record.status));
    end
    check(found != 0, "short list: every draw passed a retry");
  endtask

  task automatic test_alternation();
    ff_model_occasion occ;
    ff_model_sched sched;
    bit accepted;
    int order_hyp[$];
    int order_retry[$];

    // one core, two sets, T = 2
    occ = failing_occasion(2, 2);
    foreach (occ.hyps[h]) check(occ.hyps[h].first.length > 80, "first attempts outlast a prep");
    sched = new();
    void'(run_traced(sched, occ, -1, 0, accepted));
    order_hyp   = '{0, 1, 0, 1, 0, 1};
    order_retry = '{0, 0, 1, 1, 2, 2};
    check(starts.size() == 6, "one core: six attempts");
    foreach (starts[i]) begin
      ff_model_attempt at;
      check(starts[i].hyp == order_hyp[i] && starts[i].retry == order_retry[i], $sformatf(
            "one core: attempt %0d is hyp %0d retry %0d", i, starts[i].hyp, starts[i].retry));
      at = occ.hyps[starts[i].hyp].attempts[starts[i].retry];
      if (i > 0)
        check(at.start_cycle == ff_model_max(at.ready_cycle, stops[i-1].cycle + 1),
              "one core: start when ready and free");
    end
    check(occ.hyps[0].set == 0 && occ.hyps[1].set == 1, "one core: set 0, then set 1");
    foreach (occ.hyps[h])
      check(occ.hyps[h].record.status == StatusFailed && occ.hyps[h].record.attempts == 3,
            "one core: FAILED after T retries");

    // retry 1 of hyp 0 and the first attempt of hyp 1 both ready in cycle 145
    occ = new_occasion(2, 30, 2, ModelCycleMax);
    for (int c = 0; c < 2; c++) begin
      ff_model_code code;
      bit [AMax-1:0] payload;
      bit u[NMax];
      byte e_llrs[$];
      code = new(1, 30);
      random_payload(30, payload);
      encode(code, payload, 16'h1234, u, e_llrs, 20, 30 + 4);
      transmit(occ, c, e_llrs);
      occ.set.cand[c] = '{level: 5'd1, start_cce: 7'(c), size_mask: 4'b0001};
    end
    sched = new();
    void'(run_traced(sched, occ, -1, 0, accepted));
    check(
        occ.hyps[0].first.length == 72 && occ.hyps[0].first.steps == 70 &&
            occ.hyps[1].attempts[0].ready_cycle == 145 &&
            occ.hyps[0].attempts[1].ready_cycle == 145,
        "tie: both ready in cycle 145");
    check(
        starts.size() >= 3 && starts[1].hyp == 0 && starts[1].retry == 1 && starts[1].cycle == 145 &&
            starts[2].hyp == 1 && starts[2].retry == 0,
        "tie: the earlier hypothesis goes first");

    // two cores, four hypotheses
    occ = failing_occasion(4, 2);
    foreach (occ.hyps[h]) check(occ.hyps[h].first.length > 150, "first attempts outlast two preps");
    sched = new(2);
    void'(run_traced(sched, occ, -1, 0, accepted));
    check(occ.hyps[0].core == 0 && occ.hyps[0].set == 0 && occ.hyps[0].prep_start == 1,
          "two cores: hyp 0");
    check(occ.hyps[1].core == 1 && occ.hyps[1].set == 0 && occ.hyps[1].prep_start == 73,
          "two cores: hyp 1 to the core with more free sets");
    check(occ.hyps[2].core == 0 && occ.hyps[2].set == 1 && occ.hyps[2].prep_start == 145,
          "two cores: hyp 2 to core 0 on a tie");
    check(occ.hyps[3].core == 1 && occ.hyps[3].set == 1 && occ.hyps[3].prep_start == 217,
          "two cores: hyp 3");
    check(occ.hyps[1].attempt_start == 145 && occ.hyps[0].attempts[0].last_cycle > 145,
          "two cores: attempts overlap");
    for (int c = 0; c < 2; c++) begin
      int seen;
      seen = 0;
      order_hyp = c == 0 ? '{0, 2, 0, 2, 0, 2} : '{1, 3, 1, 3, 1, 3};
      foreach (starts[i]) begin
        if (starts[i].core != c) continue;
        check(starts[i].hyp == order_hyp[seen] && starts[i].retry == order_retry[seen], $sformatf(
              "core %0d: attempt %0d is hyp %0d retry %0d", c, seen, starts[i].hyp, starts[i].retry
              ));
        seen++;
      end
      check(seen == 6, $sformatf("core %0d: six attempts", c));
    end
  endtask

  // a skip at dispatch is shown before the prep stage's record of the same cycle
  task automatic test_write_order();
    ff_model_occasion occ;
    ff_model_sched sched;
    bit accepted;
    occ = failing_occasion(2, 0);
    occ.set.deadline = cycle_t'(72);
    sched = new();
    void'(run_traced(sched, occ, -1, 0, accepted));
    check(
        occ.hyps[0].record.status == StatusSkipped && occ.hyps[0].write_cycle == 73 &&
          occ.hyps[1].record.status == StatusSkipped && occ.hyps[1].write_cycle == 73,
        "skip at dispatch and skip in the prep stage in one cycle");
    check(shown.size() == 1 && shown[0].cycle == 73 && shown[0].hyp == 0,
          "the dispatch skip is shown");
  endtask

  task automatic test_abort();
    ff_model_occasion occ;
    ff_model_sched sched;
    bit accepted;
    int finish;
    int end0;
    int ta;

    // during the prep of hyp 0
    occ = failing_occasion(3, 2);
    sched = new();
    finish = run_traced(sched, occ, 10, 9, accepted);
    check(accepted && abort_marks.size() == 1 && abort_marks[0] == 12, "abort in prep: ta");
    check_aborted(occ.hyps[0], 12, "abort in prep");
    check_aborted(occ.hyps[1], 13, "abort in prep");
    check_aborted(occ.hyps[2], 14, "abort in prep");
    check(shown.size() == 2 && shown[0].cycle == 13 && shown[1].cycle == 14,
          "abort in prep: ABORTED of a set holder is not shown");
    check(release_marks.size() == 1 && release_marks[0] == 12, "abort in prep: bank release");
    check(starts.size() == 0 && finish == 15 && sched.abort_cycle == 12, "abort in prep: finish");

    // during the first attempt of hyp 0, while hyp 1 is prepped
    sched  = new();
    finish = run_traced(sched, occ, 100, 9, accepted);
    check(accepted && cut_short.size() == 1 && has_mark(cut_short, 102, 0, 0, 0),
          "abort in a first attempt: attempt_abort");
    check(starts.size() == 1 && stops.size() == 0, "abort in a first attempt: no stop");
    check(occ.hyps[0].attempts[0].aborted && occ.hyps[0].attempts[0].last_cycle == 102,
          "abort in a first attempt: attempt ended in ta");
    check_aborted(occ.hyps[0], 102, "abort in a first attempt");
    check_aborted(occ.hyps[1], 102, "abort in a first attempt");
    check_aborted(occ.hyps[2], 103, "abort in a first attempt");
    check(shown.size() == 1 && shown[0].hyp == 2 && release_marks[0] == 102 && finish == 104,
          "abort in a first attempt: shown records and release");

    // during retry 1 of hyp 0, with hyp 1 waiting for its retry and hyp 2 waiting for a set
    sched = new();
    void'(run_traced(sched, occ, -1, 0, accepted));
    ta = occ.hyps[0].attempts[1].start_cycle + 20;
    check(occ.hyps[1].attempts[0].last_cycle < ta && occ.hyps[2].prep_start > ta,
          "abort in a retry: set-up");
    sched  = new();
    finish = run_traced(sched, occ, ta - 2, 9, accepted);
    check(accepted && has_mark(cut_short, ta, 0, 0, 1), "abort in a retry: attempt_abort");
    check(occ.hyps[0].made == 2 && occ.hyps[0].attempts[1].aborted, "abort in a retry: attempts");
    check_aborted(occ.hyps[0], ta, "abort in a retry");
    check_aborted(occ.hyps[1], ta, "abort in a retry");
    check_aborted(occ.hyps[2], ta, "abort in a retry");
    check(shown.size() == 1 && shown[0].cycle == ta && shown[0].hyp == 2,
          "abort in a retry: the prep stage's record is shown");
    check(release_marks.size() == 1 && release_marks[0] == ta && finish == ta + 1,
          "abort in a retry: release and finish");

    // a verdict in ta - 1 that leads to a retry is lost
    sched = new();
    void'(run_traced(sched, occ, -1, 0, accepted));
    end0  = occ.hyps[0].attempts[0].last_cycle;
    sched = new();
    void'(run_traced(sched, occ, end0 - 1, 9, accepted));
    check(stops.size() == 1 && cut_short.size() == 0, "verdict in ta - 1: the attempt stops");
    check_aborted(occ.hyps[0], end0 + 1, "verdict in ta - 1 leading to a retry");
    check(occ.hyps[0].made == 1 && !occ.hyps[0].attempts[0].aborted,
          "verdict in ta - 1: the attempt is whole");

    // an attempt whose last cycle is ta shows no stop
    sched = new();
    void'(run_traced(sched, occ, end0 - 2, 9, accepted));
    check(stops.size() == 0 && has_mark(cut_short, end0, 0, 0, 0),
          "last cycle in ta: ended by the abort");
    check_aborted(occ.hyps[0], end0, "last cycle in ta");

    // a verdict in ta - 1 that ends its hypothesis keeps its record
    occ.set.retries = '0;
    sched = new();
    void'(run_traced(sched, occ, end0 - 1, 9, accepted));
    check(occ.hyps[0].record.status == StatusFailed && occ.hyps[0].write_cycle == end0 + 1,
          "verdict in ta - 1 ending the hypothesis: FAILED kept");
    check_aborted(occ.hyps[1], end0 + 1, "verdict in ta - 1 ending the hypothesis");
    check_aborted(occ.hyps[2], end0 + 1, "verdict in ta - 1 ending the hypothesis");
    check(shown.size() == 1 && shown[0].cycle == end0 + 1 && shown[0].hyp == 0,
          "the attempt record is shown before the prep stage's");

    // the cycle of the last record, after it, the start cycle and another number
    occ.set.retries = RetryWidth'(2);
    sched = new();
    finish = run_traced(sched, occ, -1, 0, accepted);
    sched = new();
    void'(run_traced(sched, occ, finish - 1, 9, accepted));
    check(
        accepted && abort_marks.size() == 0 && cut_short.size() == 0 &&
            occ.hyps[2].record.status == StatusFailed,
        "abort in the last write cycle: no effect");
    sched = new();
    void'(run_traced(sched, occ, finish, 9, accepted));
    check(!accepted, "abort of a finished occasion is ignored");
    sched = new();
    void'(run_traced(sched, occ, 0, 9, accepted));
    check(!accepted && abort_marks.size() == 0, "abort in the start cycle is ignored");
    sched = new();
    void'(run_traced(sched, occ, 50, 8, accepted));
    check(!accepted && abort_marks.size() == 0, "abort of another occasion is ignored");

    // after the bank was released, with a second abort on the way
    ta = occ.hyps[2].prep_start + 100;
    check(occ.hyps[2].attempts[0].start_cycle > ta, "late abort: set-up");
    sched = new();
    trace_clear();
    sched.start(occ);
    for (int x = 0; x <= ta + 4; x++) begin
      if (x == ta - 2) check(sched.abort(8'd9), "late abort accepted");
      if (x == ta - 1) check(sched.abort(8'd9), "second abort accepted");
      sched.step_auto();
      trace(sched);
    end
    check(abort_marks.size() == 1 && abort_marks[0] == ta, "late abort: one ta");
    check(release_marks.size() == 1 && release_marks[0] == occ.hyps[2].prep_start + 71,
          "late abort: no second release");
    check_aborted(occ.hyps[2], ta, "late abort");
    check(sched.finish_cycle == ta + 1, "late abort: finish");

    // two cores end their attempts together
    occ = failing_occasion(4, 2);
    sched = new(2);
    finish = run_traced(sched, occ, 198, 9, accepted);
    check(has_mark(cut_short, 200, 0, 0, 0) && has_mark(cut_short, 200, 1, 1, 0),
          "two cores: both attempts ended");
    for (int h = 0; h < 3; h++) check_aborted(occ.hyps[h], 200, "two cores");
    check_aborted(occ.hyps[3], 201, "two cores");
  endtask

  // no dispatch decision from ta on: a retry due to be cut in ta, and a set due to be skipped there
  task automatic test_abort_dispatch();
    ff_model_occasion occ;
    ff_model_sched sched;
    bit accepted;
    int te;

    // retry 1 of hyp 0 would be cut in te + 1, which is ta
    occ   = failing_occasion(1, 1);
    sched = new();
    void'(run_traced(sched, occ, -1, 0, accepted));
    te = occ.hyps[0].attempts[0].last_cycle;
    check(occ.hyps[0].attempts.size() == 2, "cut in ta: the first attempt leads to retry 1");
    occ.set.deadline = cycle_t'(te + occ.hyps[0].code.l_full);
    sched = new();
    void'(run_traced(sched, occ, -1, 0, accepted));
    check(occ.hyps[0].record.status == StatusRetriesCut && occ.hyps[0].write_cycle == te + 1,
          "cut in ta: RETRIES_CUT in te + 1 without an abort");
    sched = new();
    void'(run_traced(sched, occ, te - 1, 9, accepted));
    check(accepted && abort_marks.size() == 1 && abort_marks[0] == te + 1, "cut in ta: ta");
    check(starts.size() == 1 && stops.size() == 1 && cut_short.size() == 0 && occ.hyps[0].made == 1,
          "cut in ta: the first attempt only");
    check_aborted(occ.hyps[0], te + 1, "cut in ta");
    check(shown.size() == 0, "cut in ta: the ABORTED record is not shown");

    // hyp 1, ready before te, would be skipped in te + 1, where hyp 0's verdict is kept
    occ   = failing_occasion(2, 0);
    sched = new();
    void'(run_traced(sched, occ, -1, 0, accepted));
    te = occ.hyps[0].attempts[0].last_cycle;
    check(occ.hyps[1].ready <= te, "skip in ta: hyp 1 ready before te");
    occ.set.deadline = cycle_t'(occ.hyps[0].attempt_start + occ.hyps[0].code.l_full);
    sched = new();
    void'(run_traced(sched, occ, -1, 0, accepted));
    check(
        occ.hyps[0].record.status == StatusFailed && occ.hyps[0].write_cycle == te + 1 &&
            occ.hyps[1].record.status == StatusSkipped && occ.hyps[1].write_cycle == te + 1,
        "skip in ta: FAILED and DEADLINE_SKIPPED in te + 1 without an abort");
    sched = new();
    void'(run_traced(sched, occ, te - 1, 9, accepted));
    check(occ.hyps[0].record.status == StatusFailed && occ.hyps[0].write_cycle == te + 1,
          "skip in ta: the verdict of ta - 1 is kept");
    check_aborted(occ.hyps[1], te + 1, "skip in ta");
    check(starts.size() == 1 && shown.size() == 1 && shown[0].cycle == te + 1 && shown[0].hyp == 0,
          "skip in ta: only the verdict is shown");
  endtask

  // records of one occasion still held when the next starts delay its prep stage and retire first
  task automatic test_shared_rob();
    ff_model_occasion first;
    ff_model_occasion second;
    ff_model_sched sched;
    ff_record_t retired[$];
    first = new_occasion(8, 40, 0, ModelCycleMax);
    second = new_occasion(8, 40, 0, ModelCycleMax);
    second.number = 8'd10;
    for (int c = 0; c < 8; c++) begin
      first.set.cand[c]  = '{level: 5'd3, start_cce: 7'd0, size_mask: 4'b0001};
      second.set.cand[c] = '{level: 5'd3, start_cce: 7'd0, size_mask: 4'b0001};
    end
    sched = new();
    sched.start(first);
    for (int x = 0; x < 12; x++) sched.step(1'b0);
    check(sched.can_start() && sched.rob.size() == 8, "shared: finished with eight records held");
    sched.start(second);
    for (int x = 0; x < 50; x++) begin
      sched.step(x == 8 || x >= 20 && x <= 48 && x % 2 == 0);
      if (sched.ev.retire) retired.push_back(sched.ev.retired);
    end
    check(second.hyps[0].write_cycle == 9,
          "shared: the retire in cycle 8 still counts, so hyp 0 is decided in cycle 9");
    check(second.hyps[1].write_cycle == 21, "shared: hyp 1 waits for the next retire");
    check(retired.size() == 16, "shared: sixteen records retired");
    foreach (retired[i]) begin
      check(retired[i].occasion == (i < 8 ? 9 : 10) && int'(retired[i].hyp) == i % 8, $sformatf(
            "shared: retire %0d is occasion %0d hyp %0d", i, retired[i].occasion, retired[i].hyp));
    end
  endtask

  // abort while the reorder buffer is full waits for room
  task automatic test_abort_full();
    ff_model_occasion occ;
    ff_model_sched sched;
    occ = new_occasion(8, 40, 0, ModelCycleMax);
    for (int c = 0; c < 10; c++)
      occ.set.cand[c] = '{level: 5'd3, start_cce: 7'd0, size_mask: 4'b0001};
    sched = new();
    sched.start(occ);
    for (int x = 0; x < 40; x++) begin
      if (x == 10) check(sched.abort(8'd9), "abort with a full reorder buffer");
      sched.step(x == 20 || x == 30);
    end
    check(occ.hyps[7].record.status == StatusInvalid && occ.hyps[7].write_cycle == 8,
          "full: records before the abort");
    check_aborted(occ.hyps[8], 21, "full");
    check_aborted(occ.hyps[9], 31, "full");
    check(sched.bank_release_cycle == 1, "full: released in cycle 1 without a valid hypothesis");
  endtask

  function automatic ff_record_t found(int hyp, int level, int start_cce, int size_idx,
                                       int rnti_idx, bit [AMax-1:0] payload, int occasion = 1);
    ff_record_t r;
    r = '0;
    r.status = StatusFound;
    r.occasion = OccWidth'(occasion);
    r.hyp = HypWidth'(hyp);
    r.level = LevelWidth'(level);
    r.start_cce = CceWidth'(start_cce);
    r.size_idx = SizeIdxWidth'(size_idx);
    r.rnti_idx = RntiIdxWidth'(rnti_idx);
    r.payload = payload;
    return r;
  endfunction

  task automatic test_duplicates();
    ff_model_dup dup;
    ff_record_t r;
    ff_record_t out;
    bit [AMax-1:0] payload;
    bit [AMax-1:0] other;
    payload = {AMax{1'b0}} | 140'hABCDE;
    other = payload ^ 1;

    dup = new();
    out = dup.apply(found(0, 16, 0, 1, 2, payload));
    check(out.status == StatusFound && dup.kept.size() == 1, "first FOUND is entered");
    out = dup.apply(found(1, 16, 0, 1, 2, payload));
    check(out.status == StatusFound && dup.kept.size() == 2, "same L is not a duplicate");
    out = dup.apply(found(2, 8, 16, 1, 2, payload));
    check(out.status == StatusFound && dup.kept.size() == 3, "disjoint ranges");
    r = found(3, 8, 8, 1, 2, payload);
    r.cycle = 20'd777;
    r.attempts = 4'd3;
    out = dup.apply(r);
    check(
        out.status == StatusDuplicate && out.kept_hyp == 0 && out.cycle == 777 &&
            out.attempts == 3 && out.payload == payload && dup.kept.size() == 3,
        "overlap at another L: DUPLICATE of the first entry");
    out = dup.apply(found(4, 4, 15, 1, 2, payload));
    check(out.status == StatusDuplicate && out.kept_hyp == 0, "overlap on one CCE");
    out = dup.apply(found(5, 4, 20, 1, 2, payload));
    check(out.status == StatusDuplicate && out.kept_hyp == 2,
          "first matching entry in table order");
    out = dup.apply(found(6, 4, 24, 1, 2, payload));
    check(out.status == StatusFound, "range s to s + L - 1");
    out = dup.apply(found(7, 4, 0, 2, 2, payload));
    check(out.status == StatusFound, "another size index");
    out = dup.apply(found(8, 4, 0, 1, 3, payload));
    check(out.status == StatusFound, "another RNTI");
    out = dup.apply(found(9, 4, 0, 1, 2, other));
    check(out.status == StatusFound, "another payload");
    r = found(10, 4, 0, 1, 2, payload);
    r.status = StatusFailed;
    out = dup.apply(r);
    check(out == r, "other records pass unchanged");
    check(dup.kept.size() == 7, "seven entries");

    // a full table is searched first, and only an unmatched FOUND passes unchecked
    for (int h = 11; h < 20; h++) void'(dup.apply(found(h, 2, 2 * h, 0, 0, payload ^ h)));
    check(dup.kept.size() == 16, "table full");
    out = dup.apply(found(20, 1, 0, 1, 2, payload));
    check(
        out.status == StatusDuplicate && out.kept_hyp == 0 && !out.unchecked &&
              dup.kept.size() == 16,
        "full table: a match is still a duplicate");
    out = dup.apply(found(21, 1, 40, 1, 2, payload));
    check(out.status == StatusFound && out.unchecked && dup.kept.size() == 16,
          "full table: no match, unchecked");
    out = dup.apply(found(22, 2, 40, 1, 2, payload));
    check(out.status == StatusFound && out.unchecked,
          "full table: an unchecked record is not entered");
    r = found(23, 1, 0, 1, 2, payload);
    r.status = StatusInvalid;
    check(dup.apply(r) == r, "full table: other records unchanged");

    // hypothesis 0 empties the table, whatever its status and occasion number
    out = dup.apply(found(0, 8, 8, 1, 2, payload, 2));
    check(out.status == StatusFound && dup.kept.size() == 1, "hypothesis 0 empties the table");
    out = dup.apply(found(1, 16, 0, 1, 2, payload, 3));
    check(out.status == StatusDuplicate && out.kept_hyp == 0,
          "another occasion number alone keeps the table");
    r = found(0, 8, 8, 1, 2, payload, 3);
    r.status = StatusAborted;
    check(dup.apply(r) == r && dup.kept.size() == 0, "an ABORTED hypothesis 0 empties the table");
    void'(dup.apply(found(0, 4, 0, 1, 2, payload, 7)));
    out = dup.apply(found(0, 8, 0, 1, 2, payload, 7));
    check(out.status == StatusFound && dup.kept.size() == 1,
          "the same occasion number 256 occasions later");
    dup.reset();
    check(dup.kept.size() == 0, "reset");
  endtask

  // one DCI at L = 16 is found again at L = 8 on its first eight CCEs
  task automatic test_duplicate_occasion();
    ff_model_occasion occ;
    ff_model_sched sched;
    ff_model_code code;
    bit [AMax-1:0] payload;
    bit u[NMax];
    byte e_llrs[$];
    bit accepted;
    occ = new_occasion(24, 64, 0, ModelCycleMax);
    random_payload(64, payload);
    code = new(16, 64);
    encode(code, payload, 16'h1234, u, e_llrs, 20);
    transmit(occ, 0, e_llrs);
    code = new(8, 64);
    encode(code, payload, 16'h1234, u, e_llrs, 20);
    transmit(occ, 16, e_llrs);
    occ.set.cand[0] = '{level: 5'd8, start_cce: 7'd0, size_mask: 4'b0001};
    occ.set.cand[1] = '{level: 5'd16, start_cce: 7'd0, size_mask: 4'b0001};
    occ.set.cand[2] = '{level: 5'd8, start_cce: 7'd16, size_mask: 4'b0001};
    sched = new(2);
    void'(run_traced(sched, occ, -1, 0, accepted));
    foreach (occ.hyps[h]) begin
      check(
          occ.hyps[h].record.status == StatusFound && occ.hyps[h].record.payload == payload &&
              occ.hyps[h].record.rnti_idx == 3,
          $sformatf("dup occasion: hyp %0d FOUND", h));
    end
    check(occ.hyps[0].sink_record.status == StatusFound, "dup occasion: L = 8 kept");
    check(
        occ.hyps[1].sink_record.status == StatusDuplicate && occ.hyps[1].sink_record.kept_hyp == 0 &&
            occ.hyps[1].sink_record.cycle == occ.hyps[1].record.cycle,
        "dup occasion: L = 16 over the same CCEs is a DUPLICATE");
    check(occ.hyps[2].sink_record.status == StatusFound, "dup occasion: disjoint L = 8 kept");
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

  // retires by the sink's rules, from port events given cycle by cycle
  function automatic ff_model_occasion invalid_occasion(int count);
    ff_model_occasion occ;
    occ = new_occasion(8, 40, 0, ModelCycleMax);
    for (int c = 0; c < count; c++)
    occ.set.cand[c] = '{level: 5'd3, start_cce: 7'd0, size_mask: 4'b0001};
    return occ;
  endfunction

  function automatic ff_apb_req_t window_read(int word, int phase);
    ff_apb_req_t req;
    req = '0;
    req.psel = 1'b1;
    req.penable = phase != 0;
    req.paddr = 12'h200 + 12'(4 * word);
    return req;
  endfunction

  task automatic test_sink_fifo();
    ff_model_sched sched;
    ff_model_sink sink;
    int retired[$];
    int level_full;
    sched = new();
    sink  = new(1'b0);
    sched.start(invalid_occasion(40));
    level_full = -1;
    for (int x = 0; x < 420; x++) begin
      ff_apb_req_t req;
      req = '0;
      if (x >= 400 && x <= 402) req = window_read(7, x - 400);
      sink.step(sched, req, '0, '0);
      if (sched.ev.retire) retired.push_back(x);
      if (level_full < 0 && sink.level == ModelFifoRecords) level_full = x;
    end
    check(retired.size() == 35, $sformatf("fifo sink: %0d retires, expected 35", retired.size()));
    if (retired.size() != 35) return;
    check(retired[0] == 2 && retired[1] == 5, "fifo sink: the first two retires in cycles 2 and 5");
    for (int i = 2; i < 34; i++) begin
      check(retired[i] == 5 + 9 * (i - 1), $sformatf(
            "fifo sink: retire %0d in cycle %0d, expected %0d", i, retired[i], 5 + 9 * (i - 1)));
    end
    check(level_full == 291, $sformatf(
          "fifo sink: level 32 after cycle %0d, expected 291", level_full));
    check(retired[34] == 411, $sformatf(
          "fifo sink: a pop in 401 lets the held record finish and the next retire in 411, not %0d",
          retired[34]
          ));
  endtask

  task automatic test_sink_window_wait();
    ff_model_sched sched;
    ff_model_sink sink;
    int retired[$];
    sched = new();
    sink  = new(1'b0);
    sched.start(invalid_occasion(3));
    for (int x = 0; x < 40; x++) begin
      ff_apb_req_t req;
      req = '0;
      if (x >= 6 && x <= 8) req = window_read(0, x - 6);
      if (x >= 9 && x <= 11) req = window_read(3, x - 9);
      sink.step(sched, req, '0, '0);
      if (sched.ev.retire) retired.push_back(x);
    end
    check(retired.size() == 3 && retired[0] == 2 && retired[1] == 5 && retired[2] == 16,
          "fifo sink: two window reads delay the writer by two cycles");
  endtask

  task automatic test_sink_ring();
    ff_model_sched sched;
    ff_model_sink sink;
    int retired[$];
    sched = new();
    sink  = new(1'b1);
    sched.start(invalid_occasion(10));
    for (int x = 0; x < 200; x++) begin
      ff_axi_req_t req;
      ff_axi_rsp_t rsp;
      req = '0;
      rsp = '0;
      req.b_ready = 1'b1;
      if (x == 100 || x == 130 || x == 135) begin
        req.aw_valid = 1'b1;
        rsp.aw_ready = 1'b1;
      end
      if (x == 120 || x == 140 || x == 150 || x == 160) rsp.b_valid = 1'b1;
      if (x == 140) rsp.b_resp = 2'b10;
      sink.step(sched, '0, req, rsp);
      if (sched.ev.retire) retired.push_back(x);
    end
    check(retired.size() == 5, $sformatf("ring sink: %0d retires, expected 5", retired.size()));
    if (retired.size() != 5) return;
    check(retired[0] == 2 && retired[1] == 5 && retired[2] == 8,
          "ring sink: two records staged and one held by the check without a response");
    check(retired[3] == 122, "ring sink: an OKAY response in 120 frees an entry from 121");
    check(retired[4] == 162,
          "ring sink: an error response frees nothing and the response after it is discarded");
  endtask

  // literal list walk with an explicit stack: Rate-0 children skipped until the first list leaf is
  // decided and stepped into after it, 64 elements up to that leaf and 8 after, two selection cycles
  // after every list leaf, stopping after last_leaf
  function automatic void visit_list_steps(input int log_n, input ff_model_mask_t sched,
                                           input int last_leaf, output int step[NMax],
                                           output int total);
    int stack_stage[$];
    int stack_node [$];
    int stack_phase[$];
    int cycles;
    bit reached;
    bit done;
    cycles  = 0;
    reached = 1'b0;
    done    = 1'b0;
    foreach (step[i]) step[i] = 0;
    stack_stage.push_back(log_n);
    stack_node.push_back(0);
    stack_phase.push_back(0);
    while (stack_stage.size() > 0 && !done) begin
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
        continue;
      end
      begin
        int child;
        bit rate0;
        int width;
        child = 2 * j + stack_phase[top];
        stack_phase[top]++;
        rate0 = ff_model_rate0(sched, s - 1, child);
        if (rate0 && !reached) continue;
        width = reached ? 8 : 64;
        cycles += ((1 << (s - 1)) + width - 1) / width;
        if (rate0) continue;
        if (s - 1 == 0) begin
          step[child] = cycles;
          cycles += 2;
          reached = 1'b1;
          if (child == last_leaf) done = 1'b1;
        end else begin
          stack_stage.push_back(s - 1);
          stack_node.push_back(child);
          stack_phase.push_back(0);
        end
      end
    end
    total = cycles;
  endfunction

  task automatic test_list_walk();
    ff_model_mask_t sched;
    int walk[NMax];
    int walk_total;
    int visit[NMax];
    int visit_total;
    int expect_step[int];

    // N = 16, list leaves 3, 5, 6 and 7: root-left, (2,0), (1,1) and leaf 3 take cycles 1 to 4 on
    // one path; after the selection in 5 and 6 come (2,1) in 7, (1,2) in 8, the Rate-0 leaf 4 in 9
    // and leaf 5 in 10; then (1,3) in 13, leaf 6 in 14 and leaf 7 in 17, whose selection ends in 19
    expect_step[3] = 4;
    expect_step[5] = 10;
    expect_step[6] = 14;
    expect_step[7] = 17;
    sched = '1;
    foreach (expect_step[i]) sched[i] = 1'b0;
    ff_model_list_walk(4, sched, 7, walk, walk_total);
    visit_list_steps(4, sched, 7, visit, visit_total);
    check(walk_total == 19 && visit_total == 19, $sformatf(
          "list walk example takes %0d and %0d cycles, not 19", walk_total, visit_total));
    foreach (expect_step[i])
      check(walk[i] == expect_step[i] && visit[i] == expect_step[i], $sformatf(
            "list walk example: leaf %0d in cycle %0d and %0d, not %0d",
            i,
            walk[i],
            visit[i],
            expect_step[i]
            ));

    // N = 512 with list leaves 0 and 511: 4 + 2 + 7 cycles to leaf 0 on 64 elements, its selection,
    // then the Rate-0 right siblings of its path (1+1+1+1+2+4+8+16), the step into (8,1) (32) and
    // the Rate-0 and live children down the right edge (2 x (16+8+4+2+1+1+1+1))
    sched = '1;
    sched[0] = 1'b0;
    sched[511] = 1'b0;
    ff_model_list_walk(LogNMax, sched, 511, walk, walk_total);
    visit_list_steps(LogNMax, sched, 511, visit, visit_total);
    check(walk[0] == 13 && visit[0] == 13, "list walk, leaf 0 of 512 in cycle 13");
    check(walk[511] == 149 && visit[511] == 149, $sformatf(
          "list walk, leaf 511 of 512 in cycle %0d and %0d, not 149", walk[511], visit[511]));
    check(walk_total == 151 && visit_total == 151, "list walk, 151 cycles to the last selection");

    // the L_full(list) table of the specification, by A for N = 128, 256 and 512
    begin
      int table_a[5] = '{12, 40, 64, 100, 140};
      int table_full[5][3] = '{
          '{207, 244, 325},
          '{316, 379, 470},
          '{397, 468, 591},
          '{0, 626, 797},
          '{0, 774, 955}
      };
      foreach (table_a[row]) begin
        for (int column = 0; column < 3; column++) begin
          ff_model_code code;
          code = new(1 << column, table_a[row]);
          check(
              code.valid == (table_full[row][column] != 0) &&
                    code.l_full_list == table_full[row][column],
              $sformatf(
              "L_full(list) of A = %0d at L = %0d is %0d, the specification gives %0d",
              table_a[row],
              1 << column,
              code.l_full_list,
              table_full[row][column]
              ));
        end
      end
    end

    // every code: the walk against the literal visit, and L_full by N and K alone
    for (int a = AMin; a <= AMax; a++) begin
      int l512;
      l512 = -1;
      for (int level = 1; level <= 16; level = 2 * level) begin
        ff_model_code code;
        int last;
        string tag;
        code = new(level, a);
        if (!code.valid) continue;
        tag  = $sformatf("list walk L = %0d A = %0d", level, a);
        last = code.info_bits[code.k-1];
        visit_list_steps(code.log_n, code.sched, last, visit, visit_total);
        check(visit_total == code.list_num_steps, {tag, " total"});
        check(code.l_full_list == visit_total + 2 && code.full(ModeList
              ) == code.l_full_list && code.full(ModeFlip) == code.l_full, {tag, " L_full"});
        check(code.list_length(last) == code.l_full_list, {tag, " length at the last bit"});
        for (int i = 0; i <= last; i++)
        if (!code.sched[i]) check(code.list_step[i] == visit[i], $sformatf("%s leaf %0d", tag, i));
        check(
            !code.sched[code.b0] && (code.sched & ((ff_model_mask_t'(1) << code.b0) - 1)) ==
              (ff_model_mask_t'(1) << code.b0) - 1,
            {tag, " first list leaf"});
        if (code.n == NMax) begin
          if (l512 < 0) l512 = code.l_full_list;
          check(code.l_full_list == l512, {tag, " L_full differs between L = 4, 8 and 16"});
        end
      end
    end
  endtask

  // independent list decoder: each path keeps its decided bits, node LLRs are recomputed from the
  // root with partial sums from the polar transform of the left sibling's bits, and the CRC bits
  // are checked with the bitwise CRC of the payload decided so far
  typedef struct {
    bit u[NMax];
    int pm;
    bit flag;
    bit [NumRnti-1:0] mask;
    bit [AMax-1:0] payload;
  } ref_path_t;

  function automatic void ref_node(input ff_model_code code, input ff_model_llrs_t root,
                                   input bit u[NMax], input int stage, input int node,
                                   output int out[NMax]);
    int current[NMax];
    for (int m = 0; m < code.n; m++) current[m] = root[m];
    for (int s = code.log_n; s > stage; s--) begin
      int child;
      int half;
      int next  [NMax];
      child = node >> (s - 1 - stage);
      half  = 1 << (s - 1);
      if ((child & 1) == 0) begin
        for (int m = 0; m < half; m++) begin
          int x;
          int z;
          x = current[m];
          z = current[m+half];
          next[m] = (x < 0) != (z < 0) ? -ff_model_min(ff_model_abs(x), ff_model_abs(z)) :
              ff_model_min(ff_model_abs(x), ff_model_abs(z));
        end
      end else begin
        bit beta[NMax];
        for (int m = 0; m < half; m++) beta[m] = u[(child-1)*half+m];
        for (int h = 1; h < half; h = 2 * h)
        for (int b = 0; b < half; b += 2 * h) for (int m = b; m < b + h; m++) beta[m] ^= beta[m+h];
        for (int m = 0; m < half; m++)
        next[m] = beta[m] ? ff_model_sat(current[m+half] - current[m]) :
            ff_model_sat(current[m+half] + current[m]);
      end
      current = next;
    end
    out = current;
  endfunction

  function automatic ff_model_attempt ref_list_decode(
      input ff_model_code code, input ff_model_llrs_t y, input ff_rnti_t [NumRnti-1:0] rnti,
      input pm_t list_stop);
    ff_model_attempt at;
    ff_model_llrs_t root;
    ref_path_t paths[$];
    ref_path_t first;
    int first_leaf;
    int covered;
    int splits;
    at = new();
    ff_model_root(code, y, root);
    foreach (first.u[i]) first.u[i] = 1'b0;
    first.pm = 0;
    first.flag = 1'b0;
    first.payload = '0;
    for (int r = 0; r < NumRnti; r++) first.mask[r] = rnti[r].enable;
    paths.push_back(first);
    first_leaf = 0;
    while (code.sched[first_leaf]) first_leaf++;
    covered = first_leaf;
    splits  = 0;
    for (int i = first_leaf; i < code.n; i++) begin
      ff_model_select_t sel;
      if (code.sched[i]) begin
        int stage;
        if (i <= covered) continue;
        stage = 0;
        while (i % (2 << stage) == 0 && (2 << stage) <= code.n && ff_model_rate0(
            code.sched, stage + 1, i >> (stage + 1)
        ))
        stage++;
        foreach (paths[p]) begin
          int alpha[NMax];
          ref_node(code, root, paths[p].u, stage, i >> stage, alpha);
          for (int m = 0; m < (1 << stage); m++) if (alpha[m] < 0) paths[p].pm -= alpha[m];
        end
        covered = i + (1 << stage) - 1;
        continue;
      end

      sel = '0;
      sel.bit_index = BitIdxWidth'(i);
      if (code.frozen[i]) begin
        foreach (paths[p]) begin
          int alpha[NMax];
          ref_node(code, root, paths[p].u, 0, i, alpha);
          if (alpha[0] < 0) paths[p].pm -= alpha[0];
          sel.slot_live[p] = 1'b1;
          sel.slot_parent[p] = SlotIdxWidth'(p);
          sel.slot_flag[p] = paths[p].flag;
          sel.slot_pm[p] = pm_t'(paths[p].pm);
        end
        at.selects.push_back(sel);
        continue;
      end

      // a check keeps every path in place with its own hard decision at no cost
      if (code.role[i] >= code.a + int'(CrcPlainBits)) begin
        int crc_bit;
        crc_bit = code.role[i] - code.a;
        foreach (paths[p]) begin
          int alpha[NMax];
          bit [23:0] crc;
          bit d;
          ref_node(code, root, paths[p].u, 0, i, alpha);
          d = alpha[0] < 0;
          paths[p].u[i] = d;
          crc = crc_of(code.a, paths[p].payload);
          for (int r = 0; r < NumRnti; r++)
          if (rnti[r].rnti[15-(crc_bit-8)] != (crc[crc_bit] ^ d)) paths[p].mask[r] = 1'b0;
          if (paths[p].mask == '0) paths[p].flag = 1'b1;
          sel.slot_live[p] = 1'b1;
          sel.slot_parent[p] = SlotIdxWidth'(p);
          sel.slot_bit[p] = d;
          sel.slot_flag[p] = paths[p].flag;
          sel.slot_pm[p] = pm_t'(paths[p].pm);
        end
        sel.split = 1'b1;
        sel.check = 1'b1;
        at.selects.push_back(sel);
        splits++;
      end else begin
        ref_path_t children[$];
        int parents[$];
        int role;
        role = code.role[i];
        foreach (paths[p]) begin
          int alpha[NMax];
          ref_node(code, root, paths[p].u, 0, i, alpha);
          for (int d = 0; d < 2; d++) begin
            ref_path_t child;
            bit [23:0] crc;
            int position;
            child = paths[p];
            child.u[i] = d[0];
            if (d == 1 && alpha[0] >= 0) child.pm += alpha[0];
            if (d == 0 && alpha[0] < 0) child.pm -= alpha[0];
            if (role < code.a) child.payload[role] = d[0];
            else begin
              crc = crc_of(code.a, paths[p].payload);
              child.flag |= crc[role-code.a] ^ d[0];
            end

            // stable insertion by path metric keeps the candidate order on ties
            position = children.size();
            while (position > 0 && children[position-1].pm > child.pm) position--;
            children.insert(position, child);
            parents.insert(position, p);
          end
        end
        while (children.size() > NumSlots) begin
          void'(children.pop_back());
          void'(parents.pop_back());
        end
        paths = children;
        foreach (paths[r]) begin
          sel.slot_live[r] = 1'b1;
          sel.slot_parent[r] = SlotIdxWidth'(parents[r]);
          sel.slot_bit[r] = paths[r].u[i];
          sel.slot_flag[r] = paths[r].flag;
          sel.slot_pm[r] = pm_t'(paths[r].pm);
        end
        sel.split = 1'b1;
        at.selects.push_back(sel);
        splits++;
      end

      // the best unflagged path, which need not be the first after a penalty since the last split
      begin
        int winner;
        bit unflagged;
        winner = -1;
        unflagged = 1'b0;
        foreach (paths[r]) begin
          if (paths[r].flag) continue;
          if (!unflagged || paths[r].pm < paths[winner].pm) winner = r;
          unflagged = 1'b1;
        end
        if (unflagged && paths[winner].pm > i + int'(list_stop)) winner = -1;
        if (winner < 0 || splits == code.k) begin
          at.stop_bit = i;
          at.pass = winner >= 0;
          at.winner = winner;
          at.stop_reason = !unflagged ? ListStopFlagged : winner < 0 ? ListStopOffset : ListStopLast;
          if (at.pass) begin
            at.rnti_mask = paths[winner].mask;
            for (int r = NumRnti - 1; r >= 0; r--) if (at.rnti_mask[r]) at.rnti_idx = r;
            at.payload = paths[winner].payload;
          end
          return at;
        end
      end
    end
    return at;
  endfunction

  // the model's list attempt against the independent decoder, selection by selection
  function automatic bit same_list(ff_model_attempt model, ff_model_attempt other, string tag);
    bit ok;
    ok = model.selects.size() == other.selects.size();
    check(ok, $sformatf(
          "%s: %0d selections, the independent decoder %0d",
          tag,
          model.selects.size(),
          other.selects.size()
          ));
    for (int k = 0; ok && k < model.selects.size(); k++) begin
      ff_model_select_t x;
      ff_model_select_t z;
      x = model.selects[k];
      z = other.selects[k];
      x.step = 0;
      x.leaf_llr = '0;
      if (x != z) begin
        ok = 1'b0;
        check(0, $sformatf(
              "%s: selection %0d at bit %0d: live %b parent %h bit %b flag %b, independent bit %0d live %b parent %h bit %b flag %b",
              tag,
              k,
              x.bit_index,
              x.slot_live,
              x.slot_parent,
              x.slot_bit,
              x.slot_flag,
              z.bit_index,
              z.slot_live,
              z.slot_parent,
              z.slot_bit,
              z.slot_flag
              ));
        for (int r = 0; r < NumSlots; r++)
        $display("  slot %0d pm %0d and %0d", r, x.slot_pm[r], z.slot_pm[r]);
      end
    end
    if (ok) begin
      ok = model.stop_bit == other.stop_bit && model.pass == other.pass &&
          model.stop_reason == other.stop_reason &&
          model.winner == other.winner && model.rnti_idx == other.rnti_idx &&
          model.rnti_mask == other.rnti_mask && model.payload == other.payload;
      check(ok, $sformatf(
            "%s: outcome stop %0d pass %0d winner %0d %s, independent %0d %0d %0d %s",
            tag,
            model.stop_bit,
            model.pass,
            model.winner,
            model.stop_reason.name(),
            other.stop_bit,
            other.pass,
            other.winner,
            other.stop_reason.name()
            ));
    end
    return ok;
  endfunction

  function automatic void random_table(output ff_rnti_t [NumRnti-1:0] rnti, input int enabled);
    for (int r = 0; r < NumRnti; r++) rnti[r] = '{enable: 1'(r < enabled), rnti: 16'($urandom())};
  endfunction

  // a check keeps every slot in place with its own hard decision, its PM plus any Rate-0 penalty
  // before the leaf, and its flag
  function automatic void same_check(input ff_model_select_t earlier, input ff_model_select_t s,
                                     input string tag);
    check(s.split && s.slot_live == earlier.slot_live, $sformatf(
          "%s: check at bit %0d keeps the live slots", tag, s.bit_index));
    for (int r = 0; r < NumSlots; r++) begin
      if (!s.slot_live[r]) continue;
      check(
          s.slot_parent[r] == r && s.slot_bit[r] == (s.leaf_llr[r] < 0) &&
                s.slot_pm[r] >= earlier.slot_pm[r] && (s.slot_flag[r] || !earlier.slot_flag[r]),
          $sformatf("%s: check at bit %0d slot %0d", tag, s.bit_index, r));
    end
  endfunction

  // DCIs in noise and noise alone over every N, against the independent decoder
  task automatic test_list_reference();
    int found;
    int flagged;
    int frozen_seen;
    int checks_seen;
    int runs;
    checks_seen = 0;
    found = 0;
    flagged = 0;
    frozen_seen = 0;
    runs = 0;
    for (int trial = 0; trial < 36; trial++) begin
      ff_model_code code;
      ff_model_attempt at;
      ff_model_attempt other;
      ff_rnti_t [NumRnti-1:0] rnti;
      bit [AMax-1:0] payload;
      bit u[NMax];
      byte e_llrs[$];
      ff_model_llrs_t y;
      int level;
      int a;
      string tag;
      level = 1 << (trial % 5);
      a = $urandom_range(AMin, level == 1 ? 84 : AMax);
      code = new(level, a);
      random_table(rnti, trial % 3 == 0 ? 8 : 2);
      random_payload(a, payload);
      encode(code, payload, rnti[1].rnti, u, e_llrs, 3);
      if (trial % 4 == 3) foreach (e_llrs[k]) e_llrs[k] = byte'($urandom_range(0, 62) - 31);
      else add_noise(e_llrs);
      ff_model_rate_recover(code, e_llrs, y);
      at = ff_model_decode_list(code, y, rnti, ModelListStopOff);
      other = ref_list_decode(code, y, rnti, ModelListStopOff);
      tag = $sformatf("list trial %0d L = %0d A = %0d", trial, level, a);
      void'(same_list(at, other, tag));
      check(at.mode == ModeList && at.decisions.size() == 0 && at.flip_idx.size() == 0, {
            tag, " no decisions and no flip list"});
      check(at.length == code.list_length(at.stop_bit
            ) && at.steps == code.list_step[at.stop_bit] + SelectCycles, {tag, " length"});
      foreach (at.selects[k]) begin
        if (!at.selects[k].split) frozen_seen++;
        check(at.selects[k].step == code.list_step[at.selects[k].bit_index] + SelectCycles, {
              tag, " selection cycle"});
        check(at.selects[k].check == (code.role[at.selects[k].bit_index] >= a + int'(CrcPlainBits)),
              {tag, " check on CRC bits 8 to 23"});
        if (at.selects[k].check && k > 0) begin
          same_check(at.selects[k-1], at.selects[k], tag);
          checks_seen++;
        end
      end
      runs++;
      found += at.pass;
      if (!at.pass && at.stop_bit != code.info_bits[code.k-1]) flagged++;
    end
    $display(
        "list against the independent decoder: %0d runs, %0d found, %0d stopped flagged, %0d frozen list leaves, %0d checks",
        runs, found, flagged, frozen_seen, checks_seen);
    check(found > 0 && flagged > 0 && frozen_seen > 0 && checks_seen > 0,
          "list trials cover passes, flagged stops, frozen leaves and checks");
  endtask

  // all-zero LLRs: every PM stays 0, so candidate order alone places the children
  task automatic test_list_tie();
    ff_model_code code;
    ff_model_attempt at;
    ff_rnti_t [NumRnti-1:0] rnti;
    ff_model_llrs_t y;
    code = new(2, 40);
    random_table(rnti, 8);
    foreach (y[i]) y[i] = 0;
    at = ff_model_decode_list(code, y, rnti);
    check(at.selects.size() >= 4, "tie case reaches four selections");
    foreach (at.selects[k]) begin
      ff_model_select_t s;
      int live;
      s = at.selects[k];
      live = k == 0 ? 2 : k == 1 ? 4 : 8;
      check(s.split && s.slot_pm == '0, $sformatf("tie case: selection %0d PMs", k));
      check(s.slot_live == 8'((1 << live) - 1), $sformatf(
            "tie case: selection %0d live %b", k, s.slot_live));
      for (int r = 0; r < live; r++)
      check(
          s.check ? s.slot_parent[r] == r && !s.slot_bit[r] :
                s.slot_parent[r] == r / 2 && s.slot_bit[r] == r[0],
          $sformatf(
          "tie case: selection %0d slot %0d parent %0d bit %0d",
          k,
          r,
          s.slot_parent[r],
          s.slot_bit[r]
          ));
    end
    void'(same_list(at, ref_list_decode(code, y, rnti, ListStopReset), "tie case"));

    // the hard decision of a zero LLR is 0, so d = 1 costs nothing either: equal PMs at the end, and
    // the lowest unflagged slot wins
    if (at.pass)
      for (int r = 0; r < at.winner; r++)
        check(at.selects[$].slot_flag[r], "tie case: the lowest unflagged slot wins");
  endtask

  // noise draws until the list stops with every path flagged at a parity bit and at an RNTI bit; a
  // stop at a payload bit, where the children of every unflagged path rank below eight flagged
  // ones, is checked when it comes up
  task automatic test_list_flagged();
    bit seen[3];
    seen = '{default: 1'b0};
    for (int draw = 0; draw < 400 && !(seen[0] && seen[1]); draw++) begin
      ff_model_code code;
      ff_model_attempt at;
      ff_rnti_t [NumRnti-1:0] rnti;
      byte e_llrs[$];
      ff_model_llrs_t y;
      int crc_bit;
      int kind;
      string tag;
      code = new(draw % 2 == 0 ? 2 : 4, draw % 3 == 0 ? 40 : 64);
      random_table(rnti, 1 + draw % 8);
      for (int k = 0; k < code.e; k++) e_llrs.push_back(byte'($urandom_range(0, 62) - 31));
      ff_model_rate_recover(code, e_llrs, y);
      at = ff_model_decode_list(code, y, rnti, ModelListStopOff);
      if (at.pass || at.stop_bit == code.info_bits[code.k-1]) continue;
      crc_bit = code.role[at.stop_bit] - code.a;
      kind = crc_bit < 0 ? 2 : crc_bit < 8 ? 0 : 1;
      if (seen[kind]) continue;
      tag = $sformatf("flagged stop at role %0d", code.role[at.stop_bit]);
      check(at.selects[$].split && int'(at.selects[$].bit_index) == at.stop_bit, {
            tag, " last selection"});
      check((at.selects[$].slot_flag | ~at.selects[$].slot_live) == '1, {tag, " every slot flagged"
            });
      for (int k = 0; k + 1 < at.selects.size(); k++)
      check((at.selects[k].slot_flag | ~at.selects[k].slot_live) != '1, {tag, " an earlier stop"});
      check(at.length == code.list_length(at.stop_bit) && at.length < code.l_full_list, {
            tag, " length"});
      check(at.rnti_idx == 0 && at.payload == '0 && at.winner < 0, {tag, " no winner"});
      if (kind == 1) begin
        check(at.selects[$].check, {tag, " at a check"});
        same_check(at.selects[at.selects.size()-2], at.selects[$], tag);
      end
      if (kind == 2) begin
        ff_model_select_t last;
        ff_model_select_t previous;
        last = at.selects[$];
        previous = at.selects[at.selects.size()-2];
        for (int r = 0; r < NumSlots; r++)
        if (last.slot_live[r])
          check(previous.slot_flag[last.slot_parent[r]], {tag, " parent flagged"});
      end
      void'(same_list(at, ref_list_decode(code, y, rnti, ModelListStopOff), tag));
      seen[kind] = 1'b1;
    end
    check(seen[0] && seen[1], "flagged stops by parity and by an empty mask");
  endtask

  // N = 512: a list leaf that this L freezes is decided 0 in place, with its penalty
  task automatic test_list_frozen();
    int seen;
    seen = 0;
    for (int a = 12; a <= AMax && seen < 3; a += 7) begin
      for (int level = 4; level <= 16; level = 2 * level) begin
        ff_model_code code;
        ff_model_attempt at;
        ff_model_attempt other;
        ff_rnti_t [NumRnti-1:0] rnti;
        bit [AMax-1:0] payload;
        bit u[NMax];
        byte e_llrs[$];
        ff_model_llrs_t y;
        bit has_frozen;
        code = new(level, a);
        has_frozen = 1'b0;
        for (int i = 0; i < code.info_bits[code.k-1]; i++)
        if (!code.sched[i] && code.frozen[i]) has_frozen = 1'b1;
        if (!has_frozen) continue;
        random_table(rnti, 4);
        random_payload(a, payload);
        encode(code, payload, rnti[2].rnti, u, e_llrs, 2);
        add_noise(e_llrs);
        ff_model_rate_recover(code, e_llrs, y);
        at = ff_model_decode_list(code, y, rnti, ModelListStopOff);
        for (int k = 1; k < at.selects.size(); k++) begin
          ff_model_select_t s;
          ff_model_select_t earlier;
          s = at.selects[k];
          earlier = at.selects[k-1];
          if (s.split) continue;
          check(code.frozen[s.bit_index] && !code.sched[s.bit_index], "frozen list leaf");
          check(
              s.slot_live == earlier.slot_live && s.slot_flag == earlier.slot_flag && s.slot_bit == '0,
              $sformatf(
              "frozen list leaf %0d of L = %0d A = %0d keeps the slots", s.bit_index, level, a));
          for (int r = 0; r < NumSlots; r++) begin
            if (!s.slot_live[r]) continue;
            check(
                s.slot_parent[r] == r && s.slot_pm[r] >= earlier.slot_pm[r] +
                  (s.leaf_llr[r] < 0 ? -int'(s.leaf_llr[r]) : 0),
                $sformatf("frozen list leaf %0d slot %0d", s.bit_index, r));
          end
          seen++;
        end
        other = ref_list_decode(code, y, rnti, ModelListStopOff);
        void'(same_list(at, other, $sformatf("frozen L = %0d A = %0d", level, a)));
      end
    end
    check(seen > 0, "a frozen list leaf at N = 512");
  endtask

  task automatic test_list_noiseless();
    for (int trial = 0; trial < 15; trial++) begin
      ff_model_code code;
      ff_model_attempt at;
      ff_rnti_t [NumRnti-1:0] rnti;
      bit [AMax-1:0] payload;
      bit u[NMax];
      byte e_llrs[$];
      ff_model_llrs_t y;
      int level;
      int a;
      string tag;
      level = 1 << (trial % 5);
      a = $urandom_range(AMin, level == 1 ? 84 : AMax);
      code = new(level, a);
      random_table(rnti, 8);
      rnti[5].rnti = rnti[6].rnti;
      random_payload(a, payload);
      encode(code, payload, rnti[6].rnti, u, e_llrs, 20);
      ff_model_rate_recover(code, e_llrs, y);
      at  = ff_model_decode_list(code, y, rnti);
      tag = $sformatf("noiseless list L = %0d A = %0d", level, a);
      check(at.pass && at.payload == payload && at.rnti_idx == 5, {tag, " passes under RNTI 5"});
      check(at.stop_bit == code.info_bits[code.k-1] && at.length == code.l_full_list, {
            tag, " full length"});
      check(at.selects.size() == code.k + $countones(
            code.frozen & ~code.sched & ((ff_model_mask_t'(1) << at.stop_bit) - 1)), {
            tag, " one selection per list leaf"});
      check(at.selects[$].slot_bit[at.winner] == u[at.stop_bit], {tag, " winner's last bit"});
    end
  endtask

  // list occasions: one attempt per hypothesis, the list L_full at dispatch and the late prep
  function automatic ff_model_occasion list_occasion(int count, int level, int a, int deadline);
    ff_model_occasion occ;
    occ = new_occasion(NumCce, a, 8, deadline);
    occ.set.mode = ModeList;
    occ.set.list_stop = ModelListStopOff;
    for (int i = 0; i < CceLlrs * NumCce; i++) occ.llr[i] = byte'($urandom_range(0, 62) - 31);
    for (int c = 0; c < count; c++)
    occ.set.cand[c] = '{
        level: 5'(level),
        start_cce: 7'(c * level % (NumCce - level + 1)),
        size_mask: 4'b0001
    };
    return occ;
  endfunction

  // a strong DCI on every candidate, so every list attempt runs to L_full
  function automatic ff_model_occasion passing_list_occasion(int count, int level, int a);
    ff_model_occasion occ;
    occ = list_occasion(count, level, a, ModelCycleMax);
    for (int c = 0; c < count; c++) begin
      ff_model_code code;
      bit [AMax-1:0] payload;
      bit u[NMax];
      byte e_llrs[$];
      code = new(level, a);
      random_payload(a, payload);
      encode(code, payload, 16'h1234, u, e_llrs, 20);
      transmit(occ, int'(occ.set.cand[c].start_cce), e_llrs);
    end
    return occ;
  endfunction

  // one scheduler through SC-flip, list and SC-flip occasions gives what fresh ones give
  task automatic test_list_mode_change();
    ff_model_occasion occ[3];
    ff_model_occasion fresh[3];
    ff_model_sched sched;
    int index;
    int retire_none[$];
    for (int i = 0; i < 3; i++) begin
      occ[i] = passing_list_occasion(3, 4, 64);
      occ[i].set.retries = 2;
      if (i != 1) occ[i].set.mode = ModeFlip;
      fresh[i] = new();
      fresh[i].num_cce = occ[i].num_cce;
      fresh[i].number = occ[i].number;
      fresh[i].stamp = occ[i].stamp;
      fresh[i].llr = occ[i].llr;
      fresh[i].set = occ[i].set;
      void'(ff_model_run_occasion(fresh[i], retire_none));
    end
    sched = new();
    index = 0;
    for (int x = 0; x < 20000 && index < 3; x++) begin
      if (sched.can_start() && sched.rob.size() == 0) begin
        sched.start(occ[index]);
        index++;
      end
      sched.step_auto();
    end
    for (int x = 0; x < 5000; x++) sched.step_auto();
    for (int i = 0; i < 3; i++) begin
      foreach (occ[i].hyps[h]) begin
        ff_model_hyp x;
        ff_model_hyp y;
        x = occ[i].hyps[h];
        y = fresh[i].hyps[h];
        check(
            x.attempt_start == y.attempt_start && x.attempt_last == y.attempt_last &&
                  x.record == y.record && x.made == y.made,
            $sformatf("mode change: occasion %0d hyp %0d differs from a fresh run", i, h));
      end
    end
    check(
        index == 3 && occ[1].hyps[0].first.mode == ModeList && occ[2].hyps[0].first.mode == ModeFlip,
        "mode change: three occasions in two modes");
  endtask

  task automatic test_list_schedule();
    ff_model_occasion occ;
    ff_model_sched sched;
    ff_model_code code;
    int retire_none[$];
    int lfull;
    int finish;
    bit accepted;
    int selects;
    int list_decisions;

    code  = new(4, 40);
    lfull = code.l_full_list;
    check(lfull == 470, $sformatf("L_full(list) of K = 64 at N = 512 is %0d", lfull));

    // the deadline fit at L_full and one cycle less
    occ = list_occasion(1, 4, 40, 73 + lfull - 1);
    void'(ff_model_run_occasion(occ, retire_none));
    check(occ.hyps[0].record.status == StatusSkipped && occ.hyps[0].write_cycle == 73,
          "list attempt one cycle short of the deadline is skipped");
    occ = list_occasion(1, 4, 40, 73 + lfull);
    void'(ff_model_run_occasion(occ, retire_none));
    check(occ.hyps[0].attempt_start == 73 && occ.hyps[0].l_full == lfull, "list attempt fits");

    // late prep in ue: the second prep ends with the first attempt's latest last cycle
    occ = passing_list_occasion(3, 4, 40);
    finish = ff_model_run_occasion(occ, retire_none);
    check(occ.hyps[0].prep_start == 1 && occ.hyps[0].attempt_start == 73, "ue list: first attempt");
    check(occ.hyps[1].prep_start == 471 && occ.hyps[1].set == 1, $sformatf(
          "ue list: second prep in %0d, not 471", occ.hyps[1].prep_start));
    check(occ.hyps[1].attempt_start == 543, "ue list: second attempt in 543");
    check(occ.hyps[2].prep_start == 941 && occ.hyps[2].set == 0, $sformatf(
          "ue list: third prep in %0d, not 941", occ.hyps[2].prep_start));
    check(occ.hyps[2].attempt_start == 1013, "ue list: third attempt");
    foreach (occ.hyps[h]) begin
      ff_record_t r;
      r = occ.hyps[h].record;
      check(
          r.attempts == 1 && r.flip_bit == 0 && r.status == occ.hyps[h].outcome &&
            occ.hyps[h].attempts.size() == 1,
          "list record: one attempt, no flip, RETRIES 8 unused");
      check(occ.hyps[h].attempt_last - occ.hyps[h].ready + 1 <= lfull,
            "list latency within L_full");
    end

    // late prep in ue2: the second goes to core 1, the third waits for core 0 until 471
    occ = passing_list_occasion(4, 4, 40);
    void'(ff_model_run_occasion(occ, retire_none, 2000000, 2));
    foreach (occ.hyps[h]) check(occ.hyps[h].record.status == StatusFound, "ue2 list: found");
    check(occ.hyps[0].core == 0 && occ.hyps[0].prep_start == 1, "ue2 list: first prep");
    check(occ.hyps[1].core == 1 && occ.hyps[1].set == 0 && occ.hyps[1].prep_start == 73,
          "ue2 list: second prep on core 1");
    check(occ.hyps[2].core == 0 && occ.hyps[2].set == 1 && occ.hyps[2].prep_start == 471, $sformatf(
          "ue2 list: third prep on core %0d set %0d in %0d, not core 0 set 1 in 471",
          occ.hyps[2].core,
          occ.hyps[2].set,
          occ.hyps[2].prep_start
          ));
    check(occ.hyps[3].core == 1 && occ.hyps[3].set == 1 && occ.hyps[3].prep_start == 543, $sformatf(
          "ue2 list: fourth prep on core %0d set %0d in %0d, not core 1 set 1 in 543",
          occ.hyps[3].core,
          occ.hyps[3].set,
          occ.hyps[3].prep_start
          ));

    // every list attempt starts in the cycle its set becomes ready, and ends within L_full of it
    for (int trial = 0; trial < 6; trial++) begin
      int cores;
      int started;
      cores = 1 + trial % 2;
      occ = trial < 2 ? passing_list_occasion(12, 8, 140) : list_occasion(
          16, 1 << (trial % 5), $urandom_range(AMin, 84), trial == 5 ? 6000 : ModelCycleMax);
      void'(ff_model_run_occasion(occ, retire_none, 2000000, cores));
      started = 0;
      foreach (occ.hyps[h]) begin
        ff_model_hyp x;
        x = occ.hyps[h];
        if (x.attempt_start < 0) begin
          if (x.ready >= 0 && x.record.status == StatusSkipped)
            check(x.write_cycle == x.ready, "a list hypothesis is skipped in its ready cycle");
          continue;
        end
        started++;
        check(x.attempt_start == x.ready && x.attempt_last - x.ready + 1 <= x.l_full, $sformatf(
              "list trial %0d on %0d core(s): hyp %0d ready %0d, started %0d, last %0d, L_full %0d",
              trial,
              cores,
              h,
              x.ready,
              x.attempt_start,
              x.attempt_last,
              x.l_full
              ));
      end
      check(started > 4, "list occasions start their attempts");
    end

    // the same occasion in SC-flip mode keeps the early prep
    occ = passing_list_occasion(3, 4, 40);
    occ.set.mode = ModeFlip;
    void'(ff_model_run_occasion(occ, retire_none));
    check(occ.hyps[1].prep_start == 73 && occ.hyps[1].l_full == code.l_full,
          "SC-flip keeps the early prep");

    // stepped: selections in t + q, no decisions, and an abort mid attempt
    occ   = list_occasion(2, 8, 64, ModelCycleMax);
    sched = new();
    trace_clear();
    selects = 0;
    list_decisions = 0;
    sched.start(occ);
    for (int x = 0; x < 3000; x++) begin
      sched.step_auto();
      trace(sched);
      if (sched.ev.core[0].decision) list_decisions++;
      check(sched.ev.select == sched.ev.core[0].select, "flat select repeats core 0");
      if (sched.ev.core[0].select) begin
        ff_model_attempt at;
        at = sched.hyps[sched.ev.core[0].hyp].first;
        check(at.decision_cycle(sched.ev.core[0].sel.step
              ) == sched.ev.cycle && sched.ev.core[0].sel == at.selects[selects],
              "selection in cycle t + q");
        selects++;
      end
      if (sched.ev.core[0].attempt_stop) selects = 0;
      if (sched.finish_cycle >= 0 && sched.rob.size() == 0) break;
    end
    check(list_decisions == 0 && decisions == 0, "no decisions in list mode");
    check(starts.size() == 2 && stops.size() == 2, "two list attempts");

    occ = list_occasion(2, 8, 64, ModelCycleMax);
    sched = new();
    finish = run_traced(sched, occ, 200, 9, accepted);
    check(accepted && cut_short.size() == 1 && has_mark(cut_short, 202, 0, 0, 0),
          "abort in a list attempt");
    check_aborted(occ.hyps[0], 202, "abort in a list attempt");
    check(occ.hyps[0].first.aborted && occ.hyps[0].first.last_cycle == 202,
          "list attempt cut in ta");
  endtask

  // every list leaf up to the stop bit selected alike, and the same stop
  function automatic bit same_prefix(ff_model_attempt x, ff_model_attempt z, int count);
    if (x.selects.size() < count || z.selects.size() < count) return 1'b0;
    for (int k = 0; k < count; k++) if (x.selects[k] != z.selects[k]) return 1'b0;
    return 1'b1;
  endfunction

  // y = +100 everywhere: the all-zero path has leaf LLR 100 at bit 0 and 127 elsewhere, and PM 0 until
  // the first plain CRC bit b whose zero-payload value is 1, where its only unflagged child costs 127;
  // any path that left it earlier already paid 127, so the rule acts first at b for LIST_STOP < 127 - b
  task automatic test_list_stop_edge();
    int cases;
    cases = 0;
    for (int a = AMin; a <= 84 && cases < 4; a++) begin
      ff_model_code code;
      ff_model_attempt at;
      ff_rnti_t [NumRnti-1:0] rnti;
      ff_model_llrs_t y;
      bit [23:0] crc;
      int b;
      int reach;
      int offsets[3];
      bit passed;
      string tag;
      code = new(1, a);
      if (!code.valid || code.n != 128) continue;
      crc = crc_of(a, '0);
      b   = -1;
      for (int j = 0; j < code.k && b < 0; j++) begin
        int i;
        i = code.info_bits[j];
        if (code.role[i] >= a + int'(CrcPlainBits) || code.role[i] < a) continue;
        if (crc[code.role[i]-a]) b = i;
      end
      if (b < 0 || b > 120) continue;
      reach = 127 - b;
      tag = $sformatf("stop edge A = %0d, first forced parity at bit %0d", a, b);

      // one RNTI that the all-zero path keeps
      rnti = '0;
      rnti[0].enable = 1'b1;
      for (int i = CrcPlainBits; i < CrcLen; i++) rnti[0].rnti[15-(i-int'(CrcPlainBits))] = crc[i];
      foreach (y[n]) y[n] = n < code.n ? 8'sd100 : 8'sd0;

      // PM = b + LIST_STOP keeps the attempt going
      at = ff_model_decode_list(code, y, rnti, pm_t'(reach));
      passed = at.stop_bit > b || at.stop_reason == ListStopLast;
      check(passed, {tag, ": PM = b + LIST_STOP passes"});
      void'(same_list(at, ref_list_decode(code, y, rnti, pm_t'(reach)), {tag, " at the edge"}));

      // one more stops exactly there, and so does every smaller offset down to 0
      offsets = '{reach - 1, reach / 2, 0};
      foreach (offsets[m]) begin
        int offset;
        ff_model_select_t last;
        bit stopped;
        bit slots;
        offset = offsets[m];
        at = ff_model_decode_list(code, y, rnti, pm_t'(offset));
        last = at.selects[$];
        stopped = at.stop_bit == b && at.stop_reason == ListStopOffset && !at.pass;
        stopped &= at.winner < 0 && at.length == code.list_length(b);
        stopped &= at.list_stop == pm_t'(offset);
        check(stopped, $sformatf(
              "%s: LIST_STOP %0d stops at bit %0d by %s",
              tag,
              offset,
              at.stop_bit,
              at.stop_reason.name()
              ));
        slots = last.slot_pm[0] == 0 && last.slot_flag[0] && last.slot_pm[1] == 127;
        slots &= !last.slot_flag[1] && last.slot_parent[1] == 0 && last.slot_bit[1];
        check(slots, $sformatf("%s: LIST_STOP %0d slots 0 and 1 of the stop", tag, offset));
        for (int k = 0; k + 1 < at.selects.size(); k++)
        check(at.selects[k].slot_pm[0] == 0 && !at.selects[k].slot_flag[0], {
              tag, ": the all-zero path leads up to the stop"});
      end

      // the rule turned off never acts
      at = ff_model_decode_list(code, y, rnti, ModelListStopOff);
      check(at.stop_reason != ListStopOffset && at.stop_bit > b, {tag, ": LIST_STOP 0xFFFF"});
      void'(same_list(at, ref_list_decode(code, y, rnti, ModelListStopOff), {tag, " turned off"}));
      cases++;
    end
    check(cases == 4, "four codes with a forced parity early enough for the reach case");
  endtask

  // with g = min unflagged PM - b at each split or check of the attempt without the rule, the
  // largest g is the smallest offset that never stops it, and one less stops it at that leaf
  function automatic void offset_edge(input ff_model_code code, input ff_model_llrs_t y,
                                      input ff_rnti_t [NumRnti-1:0] rnti, input string name,
                                      inout int edges, inout int last_fails);
    ff_model_attempt unstopped;
    ff_model_attempt at;
    int worst;
    int worst_at;
    bit ok;
    string tag;
    unstopped = ff_model_decode_list(code, y, rnti, ModelListStopOff);
    check(unstopped.stop_reason != ListStopOffset, {name, ": a stop by the offset while off"});
    worst = -1;
    worst_at = -1;
    foreach (unstopped.selects[k]) begin
      ff_model_select_t sel;
      int best;
      sel = unstopped.selects[k];
      if (!sel.split) continue;
      best = -1;
      for (int r = 0; r < NumSlots; r++)
      if (sel.slot_live[r] && !sel.slot_flag[r] && (best < 0 || int'(sel.slot_pm[r]) < best))
        best = int'(sel.slot_pm[r]);
      if (best >= 0 && best - int'(sel.bit_index) > worst) begin
        worst = best - int'(sel.bit_index);
        worst_at = k;
      end
    end
    if (worst < 0) return;
    tag = $sformatf("%s, largest g %0d at selection %0d", name, worst, worst_at);

    at  = ff_model_decode_list(code, y, rnti, pm_t'(worst));
    ok  = at.stop_bit == unstopped.stop_bit && at.pass == unstopped.pass;
    ok &= at.stop_reason == unstopped.stop_reason && at.selects.size() == unstopped.selects.size();
    ok &= same_prefix(at, unstopped, unstopped.selects.size());
    check(ok, {tag, ": the largest g never stops"});
    void'(same_list(at, ref_list_decode(code, y, rnti, pm_t'(worst)), {tag, " at g"}));
    if (worst == 0) return;

    at = ff_model_decode_list(code, y, rnti, pm_t'(worst - 1));
    ok = at.stop_reason == ListStopOffset && !at.pass;
    ok &= at.stop_bit == int'(unstopped.selects[worst_at].bit_index);
    ok &= at.selects.size() == worst_at + 1 && same_prefix(at, unstopped, worst_at + 1);
    ok &= at.length == code.list_length(at.stop_bit);
    check(ok, $sformatf(
          "%s: one less stops at bit %0d by %s", tag, at.stop_bit, at.stop_reason.name()));
    void'(same_list(at, ref_list_decode(code, y, rnti, pm_t'(worst - 1)), {tag, " below g"}));
    edges++;

    // at the last check the rule turns a pass into a failure
    if (unstopped.pass && worst_at == unstopped.selects.size() - 1) begin
      ok = at.stop_bit == code.info_bits[code.k-1] && at.rnti_idx == 0 && at.payload == '0;
      ok &= at.winner < 0 && at.length == code.l_full_list;
      check(ok, {tag, ": FAILED at the last check"});
      last_fails++;
    end
  endfunction

  task automatic test_list_stop_offsets();
    int edges;
    int last_fails;
    int inverted;
    edges = 0;
    last_fails = 0;
    inverted = 0;

    // DCIs in heavy noise and uniform noise
    for (int draw = 0; draw < 200; draw++) begin
      ff_model_code code;
      ff_rnti_t [NumRnti-1:0] rnti;
      bit [AMax-1:0] payload;
      bit u[NMax];
      byte e_llrs[$];
      ff_model_llrs_t y;
      int level;
      int a;
      level = 1 << (draw % 3);
      a = $urandom_range(AMin, 84);
      code = new(level, a);
      random_table(rnti, 1 + draw % 8);
      random_payload(a, payload);
      encode(code, payload, rnti[0].rnti, u, e_llrs, 1 + draw % 3);
      if (draw % 4 == 3) foreach (e_llrs[k]) e_llrs[k] = byte'($urandom_range(0, 62) - 31);
      else add_noise(e_llrs);
      ff_model_rate_recover(code, e_llrs, y);
      offset_edge(code, y, rnti, $sformatf("offset edge L = %0d A = %0d draw %0d", level, a, draw),
                  edges, last_fails);
    end

    // strong channel LLRs of the codeword whose CRC bit 23 is inverted: the DCI's own path keeps its
    // PM of 0 to the end, decides the inverted bit at the last check and is flagged there, so the
    // attempt fails for every offset
    for (int a = AMin; a <= 84 && inverted < 4; a++) begin
      ff_model_code code;
      ff_model_attempt unstopped;
      ff_rnti_t [NumRnti-1:0] rnti;
      bit [AMax-1:0] payload;
      bit u[NMax];
      byte e_llrs[$];
      ff_model_llrs_t y;
      string tag;
      code = new(1, a);
      if (!code.valid) continue;
      random_table(rnti, 1);
      random_payload(a, payload);
      encode(code, payload, rnti[0].rnti, u, e_llrs, 31, a + 23);
      ff_model_rate_recover(code, e_llrs, y);
      tag = $sformatf("CRC bit 23 inverted L = 1 A = %0d", a);
      offset_edge(code, y, rnti, tag, edges, last_fails);
      unstopped = ff_model_decode_list(code, y, rnti, ModelListStopOff);
      check(!unstopped.pass && unstopped.winner < 0 && unstopped.stop_reason == ListStopFlagged, {
            tag, ": FAILED with every slot flagged"});
      check(unstopped.stop_bit == code.info_bits[code.k-1] && unstopped.selects[$].check, {
            tag, ": stops at the last check"});
      foreach (unstopped.selects[k])
      check(unstopped.selects[k].slot_pm[0] == 0, {tag, ": the DCI's path leads with PM 0"});
      check(unstopped.selects[$].slot_bit[0] == u[code.info_bits[code.k-1]], {
            tag, ": the inverted bit decided at the last check"});
      void'(same_list(unstopped, ref_list_decode(code, y, rnti, ModelListStopOff), tag));
      inverted++;
    end
    $display("list early stop: %0d offset edges, %0d of them at a last check that would pass",
             edges, last_fails);
    check(edges >= 20 && inverted == 4, "offset edges, and four codes with CRC bit 23 inverted");
  endtask

  // slots 0 to live - 1 unflagged with PM 0, a zero syndrome and every enabled RNTI in the mask
  function automatic void blank_slots(input ff_rnti_t [NumRnti-1:0] rnti, input int live,
                                      output ff_model_slots_t slots);
    slots.live = live;
    for (int p = 0; p < NumSlots; p++) begin
      slots.pm[p] = 0;
      slots.flag[p] = 1'b0;
      slots.syndrome[p] = '0;
      slots.mask[p] = '0;
      for (int r = 0; r < NumRnti; r++) slots.mask[p][r] = rnti[r].enable;
      slots.payload[p] = '0;
    end
  endfunction

  function automatic void same_slot(input string tag, input ff_model_slots_t slots,
                                    input int parent[NumSlots], input bit value[NumSlots],
                                    input int r, input int p, input int d, input int pm,
                                    input bit flag);
    check(parent[r] == p && value[r] == d[0] && slots.pm[r] == pm && slots.flag[r] == flag,
          $sformatf(
          "%s: slot %0d is parent %0d bit %0d PM %0d flag %0d, expected %0d %0d %0d %0d",
          tag,
          r,
          parent[r],
          value[r],
          slots.pm[r],
          slots.flag[r],
          p,
          d,
          pm,
          flag
          ));
  endfunction

  // the worked examples of List mode and the rules of checks, frozen leaves and the winner, on the
  // model's own selection steps
  task automatic test_list_rules();
    ff_model_slots_t slots;
    ff_rnti_t [NumRnti-1:0] rnti;
    int lambda[NumSlots];
    int parent[NumSlots];
    bit value[NumSlots];
    bit [15:0] x;
    int a;
    a = 40;
    x = 16'h5a3c;
    rnti = '0;
    rnti[0] = '{enable: 1'b1, rnti: x};

    // first example, a split on CRC bit 3
    blank_slots(rnti, 2, slots);
    slots.pm[0:1] = '{5, 7};
    slots.syndrome[1][3] = 1'b1;
    lambda = '{default: 0};
    lambda[0:1] = '{3, -1};
    ff_model_list_split(a, a + 3, lambda, slots, parent, value);
    check(slots.live == 4, "first example: four slots live");
    same_slot("first example", slots, parent, value, 0, 0, 0, 5, 0);
    same_slot("first example", slots, parent, value, 1, 1, 1, 7, 0);
    same_slot("first example", slots, parent, value, 2, 0, 1, 8, 1);
    same_slot("first example", slots, parent, value, 3, 1, 0, 8, 1);
    check(ff_model_list_best(slots) == 0, "first example: slot 0 best");
    check(!ff_model_list_stops(slots, 3, 2) && ff_model_list_stops(slots, 3, 1),
          "first example: within the bound from b + LIST_STOP = 5");

    // second example, a split on a plain CRC bit at b = 200
    blank_slots(rnti, 2, slots);
    slots.pm[0:1] = '{220, 228};
    slots.syndrome[0][5] = 1'b1;
    lambda[0:1] = '{20, -9};
    ff_model_list_split(a, a + 5, lambda, slots, parent, value);
    same_slot("second example", slots, parent, value, 0, 0, 0, 220, 1);
    same_slot("second example", slots, parent, value, 1, 1, 1, 228, 1);
    same_slot("second example", slots, parent, value, 2, 1, 0, 237, 0);
    same_slot("second example", slots, parent, value, 3, 0, 1, 240, 0);
    check(ff_model_list_best(slots) == 2, "second example: slot 2 best");
    check(ff_model_list_stops(slots, 200, 32) && ff_model_list_stops(slots, 200, 36
          ) && !ff_model_list_stops(slots, 200, 37), "second example: stops below LIST_STOP 37");

    // third example, CRC bit 23 checked at b = 511: slot 0 decides 1, against bit 0 of X
    blank_slots(rnti, 2, slots);
    slots.pm[0:1] = '{40, 45};
    lambda[0:1]   = '{-5, 2};
    ff_model_list_check(23, rnti, lambda, slots, value);
    foreach (parent[r]) parent[r] = r;
    check(slots.live == 2 && slots.mask[0] == '0 && slots.mask[1] == 8'b1, "third example: masks");
    same_slot("third example", slots, parent, value, 0, 0, 1, 40, 1);
    same_slot("third example", slots, parent, value, 1, 1, 0, 45, 0);
    check(ff_model_list_best(slots) == 1 && !ff_model_list_stops(slots, 511, 32),
          "third example: slot 1 wins under LIST_STOP 32");

    // the bound applies at a check as at a split: at b = 10 these slots stop below LIST_STOP 35
    check(ff_model_list_stops(slots, 10, 34) && !ff_model_list_stops(slots, 10, 35),
          "third example: bound at PM 45");

    // a frozen leaf after the last split reorders the slots, and a check keeps them in place
    blank_slots(rnti, 3, slots);
    slots.pm[0:2] = '{10, 12, 15};
    lambda[0:2]   = '{-9, 4, -1};
    ff_model_list_frozen(lambda, slots, value);
    check(slots.pm[0:2] == '{19, 12, 16} && value[0:2] == '{0, 0, 0}, "frozen leaf penalties");
    lambda[0:2] = '{7, -3, 6};
    for (int p = 0; p < 3; p++) slots.syndrome[p][20] = x[15-12] ^ (lambda[p] < 0);
    ff_model_list_check(20, rnti, lambda, slots, value);
    check(value[0:2] == '{0, 1, 0} && slots.flag[0:2] == '{0, 0, 0},
          "check after the frozen leaf: hard decisions, no flag");
    check(slots.pm[0:2] == '{19, 12, 16}, "check after the frozen leaf: PM unchanged");
    check(ff_model_list_best(slots) == 1, "winner after the frozen leaf is slot 1");

    // slot 1 loses X at the next check, slot 2 wins over slot 0
    lambda[0:2] = '{5, 5, 5};
    for (int p = 0; p < 3; p++) slots.syndrome[p][21] = x[15-13] ^ (p == 1);
    ff_model_list_check(21, rnti, lambda, slots, value);
    check(slots.flag[0:2] == '{0, 1, 0} && slots.mask[1] == '0, "check flags slot 1");
    check(ff_model_list_best(slots) == 2 && !ff_model_list_stops(slots, 100, 0),
          "winner slot 2 with the smallest unflagged PM");

    // equal PMs go to the lowest slot
    blank_slots(rnti, 4, slots);
    slots.pm[0:3] = '{5, 9, 7, 7};
    slots.flag[0] = 1'b1;
    check(ff_model_list_best(slots) == 2, "tie to the lowest slot");

    // every slot flagged at a check stops the attempt whatever LIST_STOP, and a slot flagged before
    // stays flagged with its mask intact
    rnti[1] = '{enable: 1'b1, rnti: x ^ 16'h0800};
    blank_slots(rnti, 3, slots);
    slots.pm[0:2] = '{4, 6, 9};
    slots.flag[2] = 1'b1;
    lambda[0:2]   = '{-2, 8, 3};
    for (int p = 0; p < 3; p++)
      slots.syndrome[p][12] = (lambda[p] < 0) ^ (p == 2 ? x[15-4] : !x[15-4]);
    ff_model_list_check(12, rnti, lambda, slots, value);
    check(slots.mask[0] == 8'b10 && slots.mask[1] == 8'b10 && slots.mask[2] == 8'b01,
          "check with two RNTIs: masks");
    check(slots.flag[0:2] == '{0, 0, 1}, "check with two RNTIs: one left keeps a slot");
    rnti[1].enable = 1'b0;
    blank_slots(rnti, 3, slots);
    slots.pm[0:2] = '{4, 6, 9};
    slots.flag[2] = 1'b1;
    for (int p = 0; p < 3; p++)
      slots.syndrome[p][12] = (lambda[p] < 0) ^ (p == 2 ? x[15-4] : !x[15-4]);
    ff_model_list_check(12, rnti, lambda, slots, value);
    check(slots.flag[0:2] == '{1, 1, 1} && slots.mask[2] == 8'b1, "check flags every slot");
    check(slots.pm[0:2] == '{4, 6, 9}, "check keeps the PMs");
    check(ff_model_list_best(slots) < 0 && ff_model_list_stops(slots, 500, ModelListStopOff),
          "every slot flagged at a check stops with the rule off");
  endtask

  // a DCI sent under X xor d with X enabled agrees with X except in its last RNTI bits, which every
  // path checks instead of choosing, so the attempt fails; with the sent RNTI enabled it passes
  task automatic test_list_neighbour();
    for (int d = 1; d <= 8; d++) begin
      for (int noisy = 0; noisy < 2; noisy++) begin
        ff_model_code code;
        ff_model_attempt at;
        ff_rnti_t [NumRnti-1:0] rnti;
        bit [AMax-1:0] payload;
        bit u[NMax];
        byte e_llrs[$];
        ff_model_llrs_t y;
        bit [15:0] x;
        bit [15:0] sent;
        pm_t offsets[2];
        int level;
        int a;
        string tag;
        level = 1 << ((d + noisy) % 5);
        a = $urandom_range(AMin, level == 1 ? 84 : AMax);
        code = new(level, a);

        // d = 8 stands for SI-RNTI sent while P-RNTI is enabled
        x = d == 8 ? 16'hfffe : 16'($urandom());
        sent = d == 8 ? 16'hffff : x ^ 16'(d);
        rnti = '0;
        rnti[0] = '{enable: 1'b1, rnti: x};
        random_payload(a, payload);
        encode(code, payload, sent, u, e_llrs, noisy ? 10 : 20);
        if (noisy) add_noise(e_llrs);
        ff_model_rate_recover(code, e_llrs, y);
        tag = $sformatf("neighbour %h of %h L = %0d A = %0d", sent, x, level, a);
        offsets = '{ListStopReset, ModelListStopOff};
        foreach (offsets[m]) begin
          at = ff_model_decode_list(code, y, rnti, offsets[m]);
          check(!at.pass && at.winner < 0 && at.rnti_idx == 0 && at.payload == '0, $sformatf(
                "%s: FAILED at LIST_STOP %0d, stop %0d by %s",
                tag,
                offsets[m],
                at.stop_bit,
                at.stop_reason.name()
                ));
          if (offsets[m] == ModelListStopOff)
            check(at.stop_reason == ListStopFlagged && at.selects[$].check, {
                  tag, ": every slot flagged at a check"});
          void'(same_list(at, ref_list_decode(code, y, rnti, offsets[m]), tag));
        end

        rnti[1] = '{enable: 1'b1, rnti: sent};
        at = ff_model_decode_list(code, y, rnti);
        if (!noisy || at.pass)
          check(at.pass && at.rnti_idx == 1 && at.payload == payload, {
                tag, ": passes with the sent RNTI enabled"});
        void'(same_list(at, ref_list_decode(code, y, rnti, ListStopReset), {tag, " both enabled"}));
      end
    end
  endtask

  // two DCIs whose payloads differ in two bits with CRC columns equal in bits 0 to 7, under RNTIs
  // that cancel the rest of the CRC difference, so their codewords differ only there and both paths
  // can end unflagged; with noise on top, the penalties of the Rate-0 node after the last split at
  // N = 128 can then put the winner below the lowest unflagged slot
  task automatic test_list_reorder();
    int both;
    int reordered;
    both = 0;
    reordered = 0;
    for (int draw = 0; draw < 12000 && reordered < 2; draw++) begin
      ff_model_code code;
      ff_model_attempt at;
      ff_rnti_t [NumRnti-1:0] rnti;
      bit [AMax-1:0] payload[2];
      bit u[NMax];
      byte sent[2][$];
      byte e_llrs[$];
      ff_model_llrs_t y;
      ff_model_select_t split;
      ff_model_select_t last;
      bit [23:0] delta;
      bit [15:0] x;
      int firsts[$];
      int seconds[$];
      int pick;
      int a;
      int lowest;
      int unflagged;
      int last_split;
      bit penalty;
      string tag;
      a = AMin + draw % 32;
      code = new(1, a);
      if (!code.valid) continue;
      last_split = -1;
      foreach (code.info_bits[k])
      if (code.role[code.info_bits[k]] < a + int'(CrcPlainBits)) last_split = code.info_bits[k];
      penalty = 1'b0;
      for (int i = last_split + 1; i < code.info_bits[code.k-1]; i++)
      if (ff_model_rate0_stage(code.sched, code.log_n, i) >= 0) penalty = 1'b1;
      if (!penalty) continue;

      for (int p = 1; p < a; p++)
      for (int q = 0; q < p; q++)
      if (FF_CRC_COL[a+23-p][7:0] == FF_CRC_COL[a+23-q][7:0]) begin
        firsts.push_back(p);
        seconds.push_back(q);
      end
      if (firsts.size() == 0) continue;
      pick = $urandom_range(0, firsts.size() - 1);
      delta = FF_CRC_COL[a+23-firsts[pick]] ^ FF_CRC_COL[a+23-seconds[pick]];
      x = 16'($urandom());
      rnti = '0;
      rnti[0] = '{enable: 1'b1, rnti: x};
      rnti[1] = '{enable: 1'b1, rnti: x};
      for (int i = CrcPlainBits; i < CrcLen; i++)
      rnti[1].rnti[15-(i-int'(CrcPlainBits))] ^= delta[i];
      random_payload(a, payload[0]);
      payload[1] = payload[0];
      payload[1][firsts[pick]] = !payload[1][firsts[pick]];
      payload[1][seconds[pick]] = !payload[1][seconds[pick]];
      encode(code, payload[0], rnti[0].rnti, u, sent[0], 12);
      encode(code, payload[1], rnti[1].rnti, u, sent[1], 12);
      foreach (sent[0][k]) begin
        int value;
        if (sent[0][k] == sent[1][k]) value = int'(sent[0][k]) + int'($urandom_range(0, 28)) - 14;
        else value = int'($urandom_range(0, 12)) - 6;
        e_llrs.push_back(byte'(value));
      end
      ff_model_rate_recover(code, e_llrs, y);
      at = ff_model_decode_list(code, y, rnti, ModelListStopOff);
      if (!at.pass) continue;

      last = at.selects[$];
      lowest = -1;
      unflagged = 0;
      for (int r = 0; r < NumSlots; r++) begin
        if (!last.slot_live[r] || last.slot_flag[r]) continue;
        unflagged++;
        if (lowest < 0) lowest = r;
      end
      if (unflagged < 2) continue;
      both++;
      tag = $sformatf("reorder draw %0d A = %0d", draw, a);
      check(at.payload == payload[at.rnti_idx], {tag, ": the winner's payload"});
      void'(same_list(at, ref_list_decode(code, y, rnti, ModelListStopOff), tag));
      if (at.winner == lowest) continue;

      check(!last.slot_flag[at.winner] && last.slot_pm[at.winner] < last.slot_pm[lowest], {
            tag, ": winner below the lowest unflagged slot"});
      for (int r = 0; r < NumSlots; r++)
      if (last.slot_live[r] && !last.slot_flag[r])
        check(
            last.slot_pm[r] > last.slot_pm[at.winner] || (last.slot_pm[r] == last.slot_pm[at.winner]
              && r >= at.winner),
            $sformatf("%s: slot %0d against the winner", tag, r));
      split = '0;
      foreach (at.selects[k])
      if (at.selects[k].split && !at.selects[k].check) split = at.selects[k];
      check(int'(split.bit_index) == last_split, {tag, ": last split"});
      for (int r = 1; r < NumSlots; r++)
      if (split.slot_live[r])
        check(split.slot_pm[r] >= split.slot_pm[r-1], {tag, ": sorted at the split"});
      reordered++;
    end
    $display("list winner: %0d passes with two unflagged slots, %0d with the winner reordered",
             both, reordered);
    check(reordered == 2, "two winners reordered after the last split");
  endtask

  // the scheduler decodes with the offset of the shadow set
  task automatic test_list_stop_schedule();
    int offset_stops;
    int retire_none[$];
    pm_t offsets[3];
    offset_stops = 0;
    offsets = '{ListStopReset, 0, ModelListStopOff};
    foreach (offsets[m]) begin
      ff_model_occasion occ;
      pm_t offset;
      offset = offsets[m];
      occ = list_occasion(6, 2, 64, ModelCycleMax);
      occ.set.list_stop = offset;
      void'(ff_model_run_occasion(occ, retire_none));
      foreach (occ.hyps[h]) begin
        ff_model_hyp x;
        ff_model_attempt direct;
        bit ok;
        x = occ.hyps[h];
        direct = ff_model_decode_list(x.code, x.y, occ.set.rnti, offset);
        ok = x.first.list_stop == offset && x.first.stop_bit == direct.stop_bit;
        ok &= x.first.stop_reason == direct.stop_reason;
        ok &= x.attempt_last - x.attempt_start + 1 == direct.length;
        check(ok, $sformatf("list occasion at offset %0d: hyp %0d", offset, h));
        if (x.first.stop_reason == ListStopOffset) offset_stops++;
        if (offset == ModelListStopOff)
          check(x.first.stop_reason != ListStopOffset, "occasion without the early stop");
      end
    end
    check(offset_stops > 0, "list occasions stop by the offset");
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
    test_retries();
    test_short_list();
    test_alternation();
    test_write_order();
    test_abort();
    test_abort_dispatch();
    test_abort_full();
    test_shared_rob();
    test_sink_fifo();
    test_sink_window_wait();
    test_sink_ring();
    test_duplicates();
    test_duplicate_occasion();
    test_intake();
    test_list_walk();
    test_list_noiseless();
    test_list_reference();
    test_list_tie();
    test_list_flagged();
    test_list_frozen();
    test_list_schedule();
    test_list_mode_change();
    test_list_stop_edge();
    test_list_stop_offsets();
    test_list_stop_schedule();
    test_list_rules();
    test_list_neighbour();
    test_list_reorder();
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
