`timescale 1ns / 1ps

module tb_frozen;

  import ff_pkg::*;
  import ff_model_pkg::*;

  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned DoneLimit = PrepFloorCycles + PrepTailCycles - 1;

  logic clk;
  logic rst_n;
  ff_prep_req_t prep_req;
  logic abort;
  ff_setup_wr_t setup_wr;
  logic done;
  logic [LenWidth-1:0] l_full;

  ff_frozen u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .prep_req_i(prep_req),
      .abort_i   (abort),
      .setup_wr_o(setup_wr),
      .done_o    (done),
      .l_full_o  (l_full)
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

  // list mode length, by the walk of the list decoder over the schedule mask: a Rate-0 child is
  // skipped while no list leaf (leaf outside the mask) has been reached, and every other child is
  // stepped into, at 64 elements up to and including the step into the first list leaf and at 8
  // a path after it; every list leaf takes two selection cycles, and the attempt ends with the
  // second selection cycle of the last information or CRC bit, then one drain cycle
  localparam int ListSelectCycles = 2;
  localparam int ListWideElements = 64;
  localparam int ListPathElements = 8;

  int walk_cycles;
  bit walk_listed;
  int walk_stop;

  function automatic bit rate0_node(ff_model_code code, int stage, int index);
    for (int i = index << stage; i < (index + 1) << stage; i++) if (!code.sched[i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void walk(ff_model_code code, int stage, int index, int stop);
    if (stage == 0) begin
      if (!code.sched[index]) begin
        walk_cycles += ListSelectCycles;
        walk_listed = 1'b1;
        if (index == stop) walk_stop = walk_cycles;
      end
      return;
    end
    for (int side = 0; side < 2; side++) begin
      int child;
      bit zero;
      int elements;
      child = 2 * index + side;
      zero  = rate0_node(code, stage - 1, child);
      if (walk_stop >= 0) return;
      if (zero && !walk_listed) continue;
      elements = walk_listed ? ListPathElements : ListWideElements;
      walk_cycles += ((1 << (stage - 1)) + elements - 1) / elements;
      if (!zero) walk(code, stage - 1, child, stop);
    end
  endfunction

  function automatic int list_l_full(ff_model_code code);
    int last;
    last = -1;
    for (int i = 0; i < code.n; i++) if (!code.frozen[i]) last = i;
    walk_cycles = 0;
    walk_listed = 1'b0;
    walk_stop   = -1;
    walk(code, code.log_n, 0, last);
    return walk_stop + 2;
  endfunction

  // with +list, three preps in four run in list mode
  bit list_runs;
  int list_cases = 0;

  function automatic mode_e next_mode();
    return (list_runs && cases % 4 != 3) ? ModeList : ModeFlip;
  endfunction

  function automatic int expected_l_full(ff_model_code code, mode_e mode);
    return (mode == ModeList) ? list_l_full(code) : code.l_full;
  endfunction

  // setup words captured from the port
  logic [SetupDataWidth-1:0] frozen_word[MaskWords];
  logic [SetupDataWidth-1:0] sched_word[MaskWords];
  logic [SetupDataWidth-1:0] role_word[RoleWords];
  logic [SetupDataWidth-1:0] param_word;
  int frozen_count[MaskWords];
  int sched_count[MaskWords];
  int role_count[RoleWords];
  int param_count;
  logic expect_core;
  logic expect_set;
  bit capturing = 1'b0;

  task automatic clear_capture();
    for (int w = 0; w < MaskWords; w++) begin
      frozen_count[w] = 0;
      sched_count[w]  = 0;
    end
    for (int w = 0; w < RoleWords; w++) role_count[w] = 0;
    param_count = 0;
  endtask

  always @(posedge clk) begin
    if (rst_n && setup_wr.valid) begin
      if (!capturing) begin
        $error("setup write outside a prep: field %0d index %0d", setup_wr.field, setup_wr.index);
        errors++;
      end else begin
        if (setup_wr.core !== expect_core || setup_wr.set !== expect_set) begin
          $error("setup write to core %0d set %0d, expected %0d %0d", setup_wr.core, setup_wr.set,
                 expect_core, expect_set);
          errors++;
        end
        case (setup_wr.field)
          SetupFrozen: begin
            if (setup_wr.index < MaskWords) begin
              frozen_word[setup_wr.index] = setup_wr.data;
              frozen_count[setup_wr.index]++;
            end else begin
              $error("frozen word index %0d", setup_wr.index);
              errors++;
            end
          end
          SetupSched: begin
            if (setup_wr.index < MaskWords) begin
              sched_word[setup_wr.index] = setup_wr.data;
              sched_count[setup_wr.index]++;
            end else begin
              $error("schedule word index %0d", setup_wr.index);
              errors++;
            end
          end
          SetupRole: begin
            if (setup_wr.index < RoleWords) begin
              role_word[setup_wr.index] = setup_wr.data;
              role_count[setup_wr.index]++;
            end else begin
              $error("role word index %0d", setup_wr.index);
              errors++;
            end
          end
          default: begin
            if (setup_wr.index != 0) begin
              $error("parameter word index %0d", setup_wr.index);
              errors++;
            end
            param_word = setup_wr.data;
            param_count++;
          end
        endcase
      end
    end
  end

  task automatic check_case(ff_model_code code, int done_cycle, mode_e mode);
    int pi[$];
    int role_words;
    int l_full_expected;
    ff_setup_param_t param;
    ff_model_roles(code.k, pi);
    l_full_expected = expected_l_full(code, mode);
    role_words = (code.k + RolesPerWord - 1) / RolesPerWord;

    if (done_cycle > DoneLimit) begin
      $error("L=%0d A=%0d: done %0d cycles after start, limit %0d", code.level, code.a, done_cycle,
             DoneLimit);
      errors++;
    end
    if (l_full !== LenWidth'(l_full_expected)) begin
      $error("L=%0d A=%0d %s: l_full %0d, expected %0d", code.level, code.a, mode.name(), l_full,
             l_full_expected);
      errors++;
    end

    for (int w = 0; w < MaskWords; w++) begin
      if (frozen_count[w] != 1 || sched_count[w] != 1) begin
        $error("L=%0d A=%0d: mask word %0d written %0d/%0d times", code.level, code.a, w,
               frozen_count[w], sched_count[w]);
        errors++;
        continue;
      end
      for (int j = 0; j < SetupDataWidth; j++) begin
        int i;
        i = SetupDataWidth * w + j;
        if (i >= code.n) continue;
        if (frozen_word[w][j] !== code.frozen[i]) begin
          $error("L=%0d A=%0d: frozen bit %0d is %b, expected %b", code.level, code.a, i,
                 frozen_word[w][j], code.frozen[i]);
          errors++;
        end
        if (sched_word[w][j] !== code.sched[i]) begin
          $error("L=%0d A=%0d: schedule bit %0d is %b, expected %b", code.level, code.a, i,
                 sched_word[w][j], code.sched[i]);
          errors++;
        end
      end
    end

    for (int w = 0; w < RoleWords; w++) begin
      if (role_count[w] != (w < role_words ? 1 : 0)) begin
        $error("L=%0d A=%0d: role word %0d written %0d times", code.level, code.a, w,
               role_count[w]);
        errors++;
      end
    end
    for (int r = 0; r < code.k; r++) begin
      logic [RoleWidth-1:0] role;
      role = role_word[r/RolesPerWord][RoleWidth*(r%RolesPerWord)+:RoleWidth];
      if (role_count[r/RolesPerWord] == 1 && role !== RoleWidth'(pi[r])) begin
        $error("L=%0d A=%0d: role %0d is %0d, expected %0d", code.level, code.a, r, role, pi[r]);
        errors++;
      end
    end

    param = ff_setup_param_t'(param_word);
    if (param_count != 1) begin
      $error("L=%0d A=%0d: parameter word written %0d times", code.level, code.a, param_count);
      errors++;
    end else if (param.log_n !== LogNWidth'(code.log_n) || param.k !== AWidth'(code.k) ||
                 param.a !== AWidth'(code.a) || param.crc_ones !== code.crc_ones ||
                 param.l_full !== LenWidth'(l_full_expected) || param.dec_mode !== mode ||
                 param.rsvd !== '0) begin
      $error("L=%0d A=%0d: parameter word %h (log_n %0d k %0d a %0d crc %h l_full %0d)", code.level,
             code.a, param_word, code.log_n, code.k, code.a, code.crc_ones, code.l_full);
      errors++;
    end
  endtask

  // one prep; gap is the number of idle cycles after done before returning
  task automatic run_case(int level, int a, int gap);
    ff_model_code code;
    int start_cycle;
    int waited;
    mode_e mode;
    code = new(level, a);
    if (!code.valid) return;
    mode = next_mode();
    if (mode == ModeList) list_cases++;
    clear_capture();
    expect_core = 1'($urandom_range(1));
    expect_set  = 1'($urandom_range(1));
    capturing   = 1'b1;
    prep_req <= '0;
    prep_req.valid <= 1'b1;
    prep_req.core <= expect_core;
    prep_req.set <= expect_set;
    prep_req.bank <= 1'($urandom_range(1));
    prep_req.start_cce <= CceWidth'($urandom_range(NumCce - level));
    prep_req.level <= LevelWidth'(level);
    prep_req.log_n <= LogNWidth'(code.log_n);
    prep_req.e <= EWidth'(code.e);
    prep_req.k <= KWidth'(code.k);
    prep_req.a <= AWidth'(a);
    prep_req.mode <= code.mode;
    prep_req.dec_mode <= mode;
    @(posedge clk);
    start_cycle = cycle;
    prep_req <= '0;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!done && waited < 4 * DoneLimit);
    if (!done) begin
      $error("L=%0d A=%0d: no done", level, a);
      errors++;
    end
    check_case(code, cycle - start_cycle, mode);
    last_done_offset = cycle - start_cycle;
    if (verbose) begin
      $display("L=%0d A=%0d N=%0d mode=%s %s l_full=%0d done after %0d cycles", level, a, code.n,
               code.mode.name(), mode.name(), l_full, cycle - start_cycle);
    end
    cases++;
    repeat (gap) @(posedge clk);
    capturing = 1'b0;
  endtask

  // reset in the middle of a prep, then a prep in the first cycle after reset
  task automatic reset_mid_prep(int level, int a, int cut);
    ff_model_code code;
    code = new(level, a);
    prep_req <= '0;
    prep_req.valid <= 1'b1;
    prep_req.level <= LevelWidth'(level);
    prep_req.log_n <= LogNWidth'(code.log_n);
    prep_req.e <= EWidth'(code.e);
    prep_req.k <= KWidth'(code.k);
    prep_req.a <= AWidth'(a);
    prep_req.mode <= code.mode;
    prep_req.dec_mode <= next_mode();
    capturing   = 1'b1;
    expect_core = 1'b0;
    expect_set  = 1'b0;
    @(posedge clk);
    prep_req <= '0;
    repeat (cut) @(posedge clk);
    #0.5 rst_n = 1'b0;
    capturing = 1'b0;
    #3 rst_n = 1'b1;
    if (done !== 1'b0 || setup_wr.valid !== 1'b0) begin
      $error("outputs active in reset");
      errors++;
    end
  endtask

  int corner_a[] = '{12, 23, 24, 40, 64, 70, 71, 84, 85, 140};
  int levels[] = '{1, 2, 4, 8, 16};

  // no output in an abort cycle
  int last_done_offset;
  int aborts = 0;

  always @(posedge clk) begin
    if (rst_n && abort && (setup_wr.valid || done)) begin
      $error("abort cycle shows setup write %0d done %0d", setup_wr.valid, done);
      errors++;
    end
  end

  // an abort cut cycles after the request; returns at the start of the cycle after the abort, where
  // the caller starts the next prep
  task automatic abort_mid_prep(int level, int a, int cut);
    ff_model_code code;
    code = new(level, a);
    expect_core = 1'($urandom_range(1));
    expect_set = 1'($urandom_range(1));
    capturing = 1'b1;
    prep_req <= '0;
    prep_req.valid <= 1'b1;
    prep_req.core <= expect_core;
    prep_req.set <= expect_set;
    prep_req.level <= LevelWidth'(level);
    prep_req.log_n <= LogNWidth'(code.log_n);
    prep_req.e <= EWidth'(code.e);
    prep_req.k <= KWidth'(code.k);
    prep_req.a <= AWidth'(a);
    prep_req.mode <= code.mode;
    prep_req.dec_mode <= next_mode();
    @(posedge clk);
    prep_req <= '0;
    repeat (cut - 1) @(posedge clk);
    abort <= 1'b1;
    capturing <= 1'b0;
    @(posedge clk);
    abort <= 1'b0;
    aborts++;
  endtask

  // the done offset of a prep, then aborts across it, at every cycle for a sweep, each followed
  // at once by a prep whose output must be exact
  task automatic abort_cases(int level, int a, bit sweep);
    int done_offset;
    int cuts[$];
    run_case(level, a, 0);
    done_offset = last_done_offset;
    if (sweep) begin
      for (int cut = 1; cut <= done_offset + 1; cut++) cuts.push_back(cut);
    end else begin
      cuts = '{1, 2, 3, done_offset - 2, done_offset - 1, done_offset, done_offset + 1};
      for (int i = 0; i < 4; i++) cuts.push_back($urandom_range(4, done_offset - 3));
    end
    foreach (cuts[i]) begin
      abort_mid_prep(level, a, cuts[i]);
      run_case(levels[$urandom_range(4)], $urandom_range(AMax, AMin), 0);
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    verbose = $test$plusargs("verbose");
    list_runs = $test$plusargs("list");
    prep_req = '0;
    abort = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // corners: A = 12 .. 140, the L = 1 shortening limit and both sides of 16 K = 7 E
    foreach (levels[l]) begin
      foreach (corner_a[i]) run_case(levels[l], corner_a[i], 0);
    end

    // every size at every level, random order and gaps
    for (int pass = 0; pass < 645; pass++) begin
      int level;
      int a;
      level = levels[$urandom_range(4)];
      a = (pass < 129) ? pass + AMin : $urandom_range(AMax, AMin);
      run_case(level, a, $urandom_range(3));
      if (pass < 129) begin
        foreach (levels[l]) run_case(levels[l], a, 0);
      end
    end

    // reset cuts a prep; the next prep starts in the first cycle after reset
    for (int r = 0; r < 8; r++) begin
      reset_mid_prep(levels[$urandom_range(4)], $urandom_range(84, AMin), $urandom_range(60));
      run_case(levels[$urandom_range(4)], $urandom_range(AMax, AMin), 0);
    end

    // aborts in every stage: derive, scan and roles, mask words, length, parameter word and done
    foreach (levels[l]) begin
      abort_cases(levels[l], 40, 1'b1);
      abort_cases(levels[l], levels[l] == 1 ? 84 : 140, 1'b0);
    end

    $display("frozen: %0d cases, %0d in list mode, %0d aborts, %0d errors", cases, list_cases,
             aborts, errors);
    if (list_runs && list_cases == 0) begin
      $error("no prep in list mode");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
