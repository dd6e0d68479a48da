`timescale 1ns / 1ps

module tb_rate_rec;

  import ff_pkg::*;
  import ff_model_pkg::*;

  localparam int unsigned WatchdogCycles = 400_000;

  typedef enum int {
    FillRandom,
    FillLowest,
    FillHighest,
    FillStrong
  } fill_e;

  logic clk;
  logic rst_n;
  ff_prep_req_t prep_req;
  logic abort;
  ff_bank_rd_req_t rd_req;
  ff_bank_rd_data_t rd_data;
  ff_chan_wr_t chan_wr;
  logic done;

  ff_rate_rec u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .prep_req_i(prep_req),
      .abort_i   (abort),
      .rd_req_o  (rd_req),
      .rd_data_i (rd_data),
      .chan_wr_o (chan_wr),
      .done_o    (done)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int errors = 0;
  int cases = 0;
  int cycle = 0;
  int seed;
  bit verbose;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("watchdog: no finish after %0d cycles", cycle);
      $finish;
    end
  end

  // two banks answering BankReadLatency cycles after a request
  llr_in_t [PairLlrs-1:0] bank_mem[NumBanks][BankPairs];
  ff_bank_rd_req_t read_pipe[BankReadLatency-1];

  always @(posedge clk) begin
    read_pipe[0] <= rd_req;
    for (int d = 1; d < BankReadLatency - 1; d++) read_pipe[d] <= read_pipe[d-1];
  end

  always @(posedge clk) begin
    ff_bank_rd_req_t issued;
    issued = read_pipe[BankReadLatency-2];
    if (rst_n && issued.valid && issued.addr < BankPairs) begin
      rd_data <= bank_mem[issued.bank][issued.addr];
    end else begin
      // data outside a read is noise
      for (int i = 0; i < PairLlrs; i++) rd_data[i] <= llr_in_t'($urandom);
    end
  end

  // the core's channel set as ff_chan_wr_t defines it
  int chan[NMax];
  int reads_seen;
  int inits_seen;
  int writes_after_done;
  bit busy = 1'b0;
  logic expect_core;
  logic expect_set;
  logic expect_bank;
  int expect_quads;

  always @(posedge clk) begin
    if (rst_n && rd_req.valid) begin
      reads_seen++;
      if (!busy) begin
        $error("bank read outside a prep");
        errors++;
      end
      if (rd_req.bank !== expect_bank) begin
        $error("bank read from bank %0d, expected %0d", rd_req.bank, expect_bank);
        errors++;
      end
    end
    if (rst_n && chan_wr.valid) begin
      if (!busy) begin
        writes_after_done++;
      end
      if (chan_wr.core !== expect_core || chan_wr.set !== expect_set) begin
        $error("channel write to core %0d set %0d, expected %0d %0d", chan_wr.core, chan_wr.set,
               expect_core, expect_set);
        errors++;
      end
      if (chan_wr.init) begin
        inits_seen++;
        foreach (chan[n]) chan[n] = 0;
      end
      for (int q = 0; q < WriteQuads; q++) begin
        if (!chan_wr.quad_en[q]) continue;
        if (chan_wr.quad[q] >= expect_quads) begin
          $error("channel write to quad %0d past N/4 = %0d", chan_wr.quad[q], expect_quads);
          errors++;
        end
        for (int l = 0; l < QuadLlrs; l++) begin
          int n;
          int value;
          n = QuadLlrs * chan_wr.quad[q] + l;
          value = int'(chan_wr.llr[QuadLlrs*q+l]);
          if (chan_wr.accumulate) begin
            value = value + chan[n];
            if (value > LlrMax) value = LlrMax;
            if (value < -LlrMax) value = -LlrMax;
          end
          chan[n] = value;
        end
      end
    end
  end

  // done of the last prep in cycles after its request, and no output in an abort cycle
  int last_done_offset;
  int aborts = 0;

  always @(posedge clk) begin
    if (rst_n && abort && (rd_req.valid || chan_wr.valid || done)) begin
      $error("abort cycle shows read %0d write %0d done %0d", rd_req.valid, chan_wr.valid, done);
      errors++;
    end
  end

  task automatic fill_bank(int bank, fill_e fill);
    for (int p = 0; p < BankPairs; p++) begin
      for (int i = 0; i < PairLlrs; i++) begin
        case (fill)
          FillLowest: bank_mem[bank][p][i] = llr_in_t'(-32);
          FillHighest: bank_mem[bank][p][i] = llr_in_t'(31);
          FillStrong:
          bank_mem[bank][p][i] = $urandom_range(1) ? llr_in_t'($urandom_range(31, 26)) :
              llr_in_t'(-$urandom_range(32, 26));
          default: bank_mem[bank][p][i] = llr_in_t'($urandom);
        endcase
      end
    end
  endtask

  task automatic start_prep(ff_model_code code, int bank, int start_cce);
    expect_core  = 1'($urandom_range(1));
    expect_set   = 1'($urandom_range(1));
    expect_bank  = 1'(bank);
    expect_quads = code.n / QuadLlrs;
    prep_req <= '0;
    prep_req.valid <= 1'b1;
    prep_req.core <= expect_core;
    prep_req.set <= expect_set;
    prep_req.bank <= 1'(bank);
    prep_req.start_cce <= CceWidth'(start_cce);
    prep_req.level <= LevelWidth'(code.level);
    prep_req.log_n <= LogNWidth'(code.log_n);
    prep_req.e <= EWidth'(code.e);
    prep_req.k <= KWidth'(code.k);
    prep_req.a <= AWidth'(code.a);
    prep_req.mode <= code.mode;
  endtask

  // one prep from a freshly filled bank; the next prep may follow P(L) cycles after this start
  task automatic run_case(int level, int a, fill_e fill, bit back_to_back);
    ff_model_code code;
    byte e_llrs[$];
    ff_model_llrs_t expected;
    int bank;
    int start_cce;
    int start_cycle;
    int done_cycle;
    int budget;
    code = new(level, a);
    if (!code.valid) return;
    bank = $urandom_range(1);
    start_cce = $urandom_range(NumCce - level);
    fill_bank(bank, fill);
    fill_bank(1 - bank, FillRandom);
    for (int c = 0; c < level; c++) begin
      for (int p = 0; p < CcePairs; p++) begin
        for (int i = 0; i < PairLlrs; i++) begin
          e_llrs.push_back(byte'(bank_mem[bank][(start_cce+c)*CcePairs+p][i]));
        end
      end
    end
    ff_model_rate_recover(code, e_llrs, expected);

    foreach (chan[n]) chan[n] = 99;
    reads_seen = 0;
    inits_seen = 0;
    writes_after_done = 0;
    busy = 1'b1;
    start_prep(code, bank, start_cce);
    @(posedge clk);
    start_cycle = cycle;
    prep_req <= '0;
    budget = prep_cycles(LevelWidth'(level));
    done_cycle = -1;
    for (int t = 1; t < budget; t++) begin
      @(posedge clk);
      if (done) begin
        if (done_cycle >= 0) begin
          $error("L=%0d A=%0d: second done", level, a);
          errors++;
        end
        done_cycle = cycle - start_cycle;
        last_done_offset = done_cycle;
        busy = 1'b0;
      end
      if (!back_to_back && done_cycle >= 0) break;
    end
    busy = 1'b0;

    if (done_cycle < 0) begin
      $error("L=%0d A=%0d: no done within P(L) - 1 = %0d cycles", level, a, budget - 1);
      errors++;
    end
    if (reads_seen != CcePairs * level) begin
      $error("L=%0d A=%0d: %0d bank reads, expected %0d", level, a, reads_seen, CcePairs * level);
      errors++;
    end
    if (inits_seen != 1) begin
      $error("L=%0d A=%0d: %0d init writes", level, a, inits_seen);
      errors++;
    end
    if (writes_after_done != 0) begin
      $error("L=%0d A=%0d: %0d channel writes after done", level, a, writes_after_done);
      errors++;
    end
    for (int n = 0; n < code.n; n++) begin
      if (chan[n] != int'(expected[n])) begin
        $error("L=%0d A=%0d %s: y_%0d is %0d, expected %0d", level, a, code.mode.name(), n,
               chan[n], expected[n]);
        errors++;
      end
    end
    if (verbose) begin
      $display("L=%0d A=%0d %s fill %s: done after %0d of %0d cycles, y_0 %0d y_%0d %0d", level, a,
               code.mode.name(), fill.name(), done_cycle, budget, chan[0], code.n - 1,
               chan[code.n-1]);
    end
    cases++;
  endtask

  // reset in the middle of a prep; the caller starts the next prep in the first cycle after reset
  task automatic reset_mid_prep(int level, int cut);
    ff_model_code code;
    code = new(level, 40);
    busy = 1'b1;
    start_prep(code, $urandom_range(1), 0);
    @(posedge clk);
    prep_req <= '0;
    repeat (cut) @(posedge clk);
    #0.5 rst_n = 1'b0;
    busy = 1'b0;
    #3 rst_n = 1'b1;
    if (done !== 1'b0 || chan_wr.valid !== 1'b0 || rd_req.valid !== 1'b0) begin
      $error("outputs active in reset");
      errors++;
    end
  endtask

  int corner_a[] = '{12, 23, 24, 40, 64, 70, 71, 84, 85, 140};
  int levels  [] = '{1, 2, 4, 8, 16};

  // an abort cut cycles after the request; returns at the start of the cycle after the abort, where
  // the caller starts the next prep
  task automatic abort_mid_prep(int level, int a, int cut);
    ff_model_code code;
    code = new(level, a);
    fill_bank(0, FillRandom);
    fill_bank(1, FillRandom);
    busy = 1'b1;
    start_prep(code, $urandom_range(1), $urandom_range(NumCce - level));
    @(posedge clk);
    prep_req <= '0;
    repeat (cut - 1) @(posedge clk);
    abort <= 1'b1;
    busy  <= 1'b0;
    @(posedge clk);
    abort <= 1'b0;
    aborts++;
  endtask

  // the done offset of a prep, then aborts across it, at every cycle for a sweep, each followed
  // at once by a prep whose output must be exact
  task automatic abort_cases(int level, int a, bit sweep);
    int done_offset;
    int cuts[$];
    run_case(level, a, FillRandom, 1'b0);
    done_offset = last_done_offset;
    if (sweep) begin
      for (int cut = 1; cut <= done_offset + 1; cut++) cuts.push_back(cut);
    end else begin
      cuts = '{1, 2, 3, done_offset - 1, done_offset, done_offset + 1};
      cuts.push_back($urandom_range(4, done_offset - 2));
    end
    foreach (cuts[i]) begin
      abort_mid_prep(level, a, cuts[i]);
      run_case(levels[$urandom_range(4)], $urandom_range(AMax, AMin), FillRandom, 1'b0);
    end
  endtask


  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    verbose = $test$plusargs("verbose");
    prep_req = '0;
    abort = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // every level and size corner, with random LLRs
    foreach (levels[l]) begin
      foreach (corner_a[i]) run_case(levels[l], corner_a[i], FillRandom, 1'b0);
    end

    // repetition at saturation and at full scale
    foreach (levels[l]) begin
      run_case(levels[l], 40, FillLowest, 1'b0);
      run_case(levels[l], 64, FillHighest, 1'b0);
      run_case(levels[l], 140, FillStrong, 1'b0);
    end

    // preps back to back at the scheduler's pace
    for (int r = 0; r < 40; r++) begin
      run_case(levels[$urandom_range(4)], $urandom_range(AMax, AMin), fill_e'($urandom_range(3)),
               1'b1);
    end

    // reset cuts a prep; a prep starts in the first cycle after reset
    for (int r = 0; r < 6; r++) begin
      reset_mid_prep(levels[$urandom_range(4)], $urandom_range(150));
      run_case(levels[$urandom_range(4)], $urandom_range(AMax, AMin), FillRandom, 1'b0);
    end

    // aborts in every phase: request, reads, drain, shortening fill and done
    foreach (levels[l]) begin
      abort_cases(levels[l], 40, 1'b1);
      abort_cases(levels[l], levels[l] == 1 ? 84 : 140, 1'b0);
    end
    abort_cases(2, 108, 1'b1);

    $display("rate_rec: %0d cases, %0d aborts, %0d errors", cases, aborts, errors);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
