module tb_model_stats;

  import ff_pkg::*;
  import ff_model_pkg::*;

  localparam real RatioTarget = 0.60;
  localparam int OccasionTarget = 78000;
  localparam int OccasionTargetDual = 40000;
  localparam int LatencyTarget = 1200;

  string misses[$];
  mode_e dec_mode;

  task automatic print_full_lengths();
    $display("L_full in cycles by A and L");
    $display("  A     L=1   L=2   L=4   L=8  L=16");
    for (int a = AMin; a <= AMax; a++) begin
      string line;
      line = $sformatf("%3d", a);
      for (int level = 1; level <= 16; level = 2 * level) begin
        ff_model_code code;
        code = new(level, a);
        if (code.valid) line = {line, $sformatf("  %4d", code.full(dec_mode))};
        else line = {line, "     -"};
      end
      $display("%s", line);
    end
  endtask

  function automatic void random_rntis(output ff_rnti_t [NumRnti-1:0] rnti);
    for (int r = 0; r < NumRnti; r++) rnti[r] = '{enable: 1'b1, rnti: 16'($urandom())};
  endfunction

  // mean attempt length over noise-only LLRs, as a share of L_full
  function automatic real noise_ratio(int a, int level, int draws);
    ff_model_code code;
    longint total;
    code  = new(level, a);
    total = 0;
    for (int d = 0; d < draws; d++) begin
      ff_rnti_t [NumRnti-1:0] rnti;
      byte e_llrs[$];
      ff_model_llrs_t y;
      ff_model_attempt at;
      random_rntis(rnti);
      for (int k = 0; k < code.e; k++) e_llrs.push_back(byte'(int'($urandom_range(0, 62)) - 31));
      ff_model_rate_recover(code, e_llrs, y);
      if (dec_mode == ModeList) at = ff_model_decode_list(code, y, rnti);
      else at = ff_model_decode(code, y, rnti, -1, 0);
      total += longint'(at.length);
    end
    return real'(total) / draws / code.full(dec_mode);
  endfunction

  // 64 hypotheses of N = 512 at K = 164 over noise, no deadline
  function automatic int occasion_cycles(input int num_cores, input int retries,
                                         output int latency);
    ff_model_occasion occ;
    int retire_none[$];
    int finish;
    occ = new();
    occ.num_cce = NumCce;
    foreach (occ.llr[i]) occ.llr[i] = byte'(int'($urandom_range(0, 62)) - 31);
    occ.set.deadline = cycle_t'(ModelCycleMax);
    occ.set.retries  = RetryWidth'(retries);
    occ.set.mode     = dec_mode;
    occ.set.size[0]  = '{valid: 1'b1, a: 8'(AMax)};
    for (int r = 0; r < NumRnti; r++) occ.set.rnti[r] = '{enable: 1'b1, rnti: 16'($urandom())};
    for (int c = 0; c < MaxHyp; c++) begin
      int level;
      level = c % 3 == 0 ? 4 : c % 3 == 1 ? 8 : 16;
      occ.set.cand[c] = '{
          level: 5'(level),
          start_cce: 7'((c * level) % (NumCce - level + 1)),
          size_mask: 4'b0001
      };
    end
    finish  = ff_model_run_occasion(occ, retire_none, 2000000, num_cores);

    // from the attempt's input being ready to its last cycle
    latency = 0;
    foreach (occ.hyps[h]) begin
      foreach (occ.hyps[h].attempts[j]) begin
        ff_model_attempt at;
        at = occ.hyps[h].attempts[j];
        if (at.start_cycle >= 0)
          latency = ff_model_max(latency, at.last_cycle - at.ready_cycle + 1);
      end
    end
    return finish;
  endfunction

  initial begin
    #1000000;
    $fatal(1, "watchdog");
  end

  initial begin
    int draws;
    int cycles;
    int latency;
    if (!$value$plusargs("draws=%d", draws)) draws = 4000;
    dec_mode = $test$plusargs("list") ? ModeList : ModeFlip;
    if (dec_mode == ModeList) $display("list mode");
    print_full_lengths();

    $display("noise-only mean attempt length over L_full, T = 0, %0d draws, 8 enabled RNTIs",
             draws);
    for (int i = 0; i < 4; i++) begin
      int  a;
      int  level;
      real ratio;
      a = i < 2 ? 40 : 64;
      level = (i % 2) != 0 ? 8 : 2;
      ratio = noise_ratio(a, level, draws);
      $display("  A = %3d  L = %0d  ratio %.3f  target %.2f", a, level, ratio, RatioTarget);
      if (ratio > RatioTarget)
        misses.push_back($sformatf(
                         "noise-only mean attempt length %.3f of L_full at A = %0d, L = %0d misses the %.2f target",
                         ratio,
                         a,
                         level,
                         RatioTarget
                         ));
    end

    for (int cores = 1; cores <= 2; cores++) begin
      int target;
      target = cores == 1 ? OccasionTarget : OccasionTargetDual;
      cycles = occasion_cycles(cores, 0, latency);
      $display(
          "64 hypotheses at N = 512, A = 140, T = 0, %0d core(s): occasion finished in cycle %0d, target %0d",
          cores, cycles, target);
      if (cycles < 0 || cycles > target)
        misses.push_back($sformatf("the occasion takes %0d cycles on %0d core(s)", cycles, cores));
      for (int retries = 0; retries <= (dec_mode == ModeList ? 0 : 8); retries += 8) begin
        cycles = occasion_cycles(cores, retries, latency);
        $display("  T = %0d, %0d core(s): largest attempt latency %0d cycles, target %0d", retries,
                 cores, latency, LatencyTarget);
        if (latency > LatencyTarget)
          misses.push_back($sformatf(
                           "an attempt takes %0d cycles from ready at T = %0d on %0d core(s)",
                           latency,
                           retries,
                           cores
                           ));
      end
    end

    foreach (misses[i]) $error("%s", misses[i]);
    if (misses.size() == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
