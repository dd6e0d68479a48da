module tb_sc_core;
  import ff_pkg::*;
  import ff_model_pkg::*;

  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned RepeatLimit = 4;

  logic clk;
  logic rst_n;
  ff_chan_wr_t chan_wr;
  ff_setup_wr_t setup_wr;
  ff_rnti_t [NumRnti-1:0] rnti;
  logic [RetryWidth-1:0] retries;
  ff_attempt_req_t attempt_req;
  ff_attempt_rsp_t attempt_rsp;
  ff_core_mon_t mon;

  ff_sc_core #(
      .CoreId(0)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .chan_wr_i    (chan_wr),
      .setup_wr_i   (setup_wr),
      .rnti_i       (rnti),
      .retries_i    (retries),
      .attempt_req_i(attempt_req),
      .attempt_rsp_o(attempt_rsp),
      .mon_o        (mon)
  );

  initial clk = 1'b0;
  always #1ns clk = !clk;

  int cycle;
  int errors;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > int'(WatchdogCycles)) begin
      $fatal(1, "watchdog: no progress after %0d cycles", cycle);
    end
  end

  // cases read from the vector file
  int case_level[$];
  int case_a[$];
  ff_rnti_t [NumRnti-1:0] case_rnti[$];
  int case_base[$];
  byte llr_flat[$];
  ff_model_code case_code[$];
  ff_model_attempt case_expect[$];
  ff_model_attempt case_retry[$];

  task automatic read_cases(input string path);
    int fd;
    int count;
    string word;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    forever begin
      int level;
      int a;
      ff_rnti_t [NumRnti-1:0] table_entries;
      count = $fscanf(fd, "%s", word);
      if (count != 1 || word == "end") break;
      count = $fscanf(fd, "%d %d", level, a);
      for (int r = 0; r < NumRnti; r++) begin
        int enable;
        int value;
        count = $fscanf(fd, "%d %h", enable, value);
        table_entries[r].enable = enable[0];
        table_entries[r].rnti = value[RntiWidth-1:0];
      end
      case_level.push_back(level);
      case_a.push_back(a);
      case_rnti.push_back(table_entries);
      case_base.push_back(llr_flat.size());
      for (int i = 0; i < CceLlrs * level; i++) begin
        int value;
        count = $fscanf(fd, "%d", value);
        llr_flat.push_back(byte'(value));
      end
    end
    $fclose(fd);
  endtask

  // expected results from the reference model
  task automatic predict(input int c);
    ff_model_code code;
    ff_model_attempt expect_attempt;
    ff_model_llrs_t y;
    byte e_llrs[$];
    code = new(case_level[c], case_a[c]);
    if (!code.valid)
      $fatal(1, "case %0d: L %0d A %0d is not a valid code", c, case_level[c], case_a[c]);
    for (int i = 0; i < code.e; i++) e_llrs.push_back(llr_flat[case_base[c]+i]);
    ff_model_rate_recover(code, e_llrs, y);
    expect_attempt = ff_model_decode(code, y, case_rnti[c], -1, MaxRetries);
    case_code.push_back(code);
    case_expect.push_back(expect_attempt);
    if (!expect_attempt.pass && expect_attempt.flip_idx.size() > 0) begin
      case_retry.push_back(ff_model_decode(code, y, case_rnti[c], expect_attempt.flip_idx[0], 0));
    end else begin
      case_retry.push_back(null);
    end
  endtask

  // input set loading, in the pattern of rate recovery
  task automatic chan_write(
      input bit set, input bit init, input bit accumulate, input logic [WriteQuads-1:0] quad_en,
      input logic [WriteQuads-1:0][QuadWidth-1:0] quad, input llr_t [PairLlrs-1:0] llr);
    @(posedge clk);
    chan_wr <= '0;
    chan_wr.valid <= 1'b1;
    chan_wr.set <= set;
    chan_wr.init <= init;
    chan_wr.accumulate <= accumulate;
    chan_wr.quad_en <= quad_en;
    chan_wr.quad <= quad;
    chan_wr.llr <= llr;
    if ($urandom_range(0, 3) == 0) begin
      @(posedge clk);
      chan_wr <= '0;
      chan_wr.core <= 1'b1;
      chan_wr.valid <= 1'b1;
    end
    @(posedge clk);
    chan_wr <= '0;
  endtask

  task automatic load_chan(input int c, input bit set);
    ff_model_code code;
    int n;
    int e;
    bit first;
    code  = case_code[c];
    n     = code.n;
    e     = code.e;
    first = 1'b1;
    for (int k = 0; k < e; k += PairLlrs) begin
      int start;
      logic [WriteQuads-1:0][QuadWidth-1:0] quad;
      llr_t [PairLlrs-1:0] llr;
      if (code.mode == RmRepetition) start = k % n;
      else if (code.mode == RmPuncturing) start = k + n - e;
      else start = k;
      for (int w = 0; w < WriteQuads; w++) begin
        quad[w] = QuadWidth'((start / QuadLlrs + w) % (n / QuadLlrs));
      end
      for (int j = 0; j < PairLlrs; j++) llr[j] = llr_t'(llr_flat[case_base[c]+k+j]);
      chan_write(set, first, code.mode == RmRepetition, '1, quad, llr);
      first = 1'b0;
    end
    if (code.mode == RmShortening) begin
      for (int q = e / QuadLlrs; q < n / QuadLlrs; q += WriteQuads) begin
        logic [WriteQuads-1:0][QuadWidth-1:0] quad;
        logic [WriteQuads-1:0] quad_en;
        llr_t [PairLlrs-1:0] llr;
        for (int w = 0; w < WriteQuads; w++) begin
          quad[w] = QuadWidth'(q + w);
          quad_en[w] = q + w < n / QuadLlrs;
        end
        for (int j = 0; j < PairLlrs; j++) llr[j] = llr_t'(LlrMax);
        chan_write(set, 1'b0, 1'b0, quad_en, quad, llr);
      end
    end
  endtask

  task automatic setup_write(input bit set, input setup_field_e field, input int index,
                             input logic [SetupDataWidth-1:0] data);
    @(posedge clk);
    setup_wr <= '0;
    setup_wr.valid <= 1'b1;
    setup_wr.set <= set;
    setup_wr.field <= field;
    setup_wr.index <= SetupIdxWidth'(index);
    setup_wr.data <= data;
    if ($urandom_range(0, 2) == 0) begin
      @(posedge clk);
      setup_wr <= '0;
      setup_wr.valid <= 1'b1;
      setup_wr.core <= 1'b1;
    end
    @(posedge clk);
    setup_wr <= '0;
  endtask

  task automatic load_setup(input int c, input bit set);
    ff_model_code code;
    int pi[$];
    ff_setup_param_t param;
    code = case_code[c];
    for (int w = 0; w < MaskWords; w++) begin
      setup_write(set, SetupFrozen, w, code.frozen[w*SetupDataWidth+:SetupDataWidth]);
      setup_write(set, SetupSched, w, code.sched[w*SetupDataWidth+:SetupDataWidth]);
    end
    ff_model_roles(code.k, pi);
    for (int w = 0; w < RoleWords; w++) begin
      logic [SetupDataWidth-1:0] data;
      data = '0;
      for (int r = 0; r < RolesPerWord; r++) begin
        if (w * RolesPerWord + r < code.k)
          data[r*RoleWidth+:RoleWidth] = RoleWidth'(pi[w*RolesPerWord+r]);
      end
      setup_write(set, SetupRole, w, data);
    end
    param = '0;
    param.log_n = LogNWidth'(code.log_n);
    param.k = AWidth'(code.k);
    param.a = AWidth'(code.a);
    param.crc_ones = code.crc_ones;
    param.l_full = LenWidth'(code.l_full);
    setup_write(set, SetupParam, 0, SetupDataWidth'(param));
  endtask

  task automatic load_set(input int c, input bit set);
    fork
      load_chan(c, set);
      load_setup(c, set);
    join
  endtask

  // attempts
  int expect_case [$];
  bit expect_retry[$];
  int sent;
  int finished;

  task automatic run_attempt(input int c, input bit set, input bit retry);
    expect_case.push_back(c);
    expect_retry.push_back(retry);
    @(posedge clk);
    rnti <= case_rnti[c];
    attempt_req <= '0;
    attempt_req.valid <= 1'b1;
    attempt_req.set <= set;
    attempt_req.seq <= SeqWidth'(c);
    attempt_req.hyp <= HypWidth'(c);
    attempt_req.retry <= RetryWidth'(retry);
    @(posedge clk);
    attempt_req <= '0;
    sent++;
    while (finished < sent) @(negedge clk);
  endtask

  // monitor and scoreboard
  bit active;
  bit current_retry;
  int retries_done;
  int current;
  int start_cycle;
  int next_decision;
  int passes;
  int early_stops;
  int checked_decisions;

  always @(negedge clk) begin
    if (rst_n) begin
      int offset;
      if (mon.attempt_start) begin
        if (active) begin
          $error("attempt started while case %0d runs", current);
          errors++;
        end
        current = expect_case.pop_front();
        current_retry = expect_retry.pop_front();
        active = 1'b1;
        start_cycle = cycle;
        next_decision = 0;
        if (mon.hyp != HypWidth'(current) || mon.retry != RetryWidth'(current_retry)) begin
          $error("case %0d: attempt start shows hyp %0d retry %0d", current, mon.hyp, mon.retry);
          errors++;
        end
      end

      if (active) begin
        ff_model_attempt at;
        int stop_offset;
        int last_offset;
        at = current_retry ? case_retry[current] : case_expect[current];
        offset = cycle - start_cycle;
        stop_offset = 1 + at.steps;
        last_offset = at.length - 1;

        if (mon.decision && offset <= stop_offset) begin
          if (next_decision >= at.decisions.size()) begin
            $error("case %0d: extra decision of bit %0d at offset %0d", current, mon.bit_index,
                   offset);
            errors++;
          end else begin
            ff_model_decision_t d;
            d = at.decisions[next_decision];
            if (offset != 1 + d.step || mon.bit_index != d.bit_index || mon.bit_value != d.bit_value
                || mon.bit_info != d.bit_info || mon.magnitude != d.magnitude) begin
              $error(
                  "case %0d: decision %0d got bit %0d value %0d info %0d mag %0d at offset %0d, model bit %0d value %0d info %0d mag %0d at offset %0d",
                  current, next_decision, mon.bit_index, mon.bit_value, mon.bit_info, mon.magnitude,
                  offset, d.bit_index, d.bit_value, d.bit_info, d.magnitude, 1 + d.step);
              errors++;
            end
            next_decision++;
            checked_decisions++;
          end
        end else if (!mon.decision && next_decision < at.decisions.size()
                     && offset == 1 + at.decisions[next_decision].step) begin
          $error("case %0d: decision of bit %0d missing at offset %0d", current,
                 at.decisions[next_decision].bit_index, offset);
          errors++;
          next_decision++;
        end

        if (attempt_rsp.valid || mon.attempt_stop) begin
          logic [AMax-1:0] payload;
          logic [BitIdxWidth-1:0] flip_bit;
          logic next_flip;
          payload   = at.pass ? at.payload : '0;
          flip_bit  = current_retry ? BitIdxWidth'(at.flip_bit) : '0;
          next_flip = case_expect[current].flip_idx.size() > int'(current_retry);
          if (!attempt_rsp.valid || !mon.attempt_stop || offset != last_offset) begin
            $error("case %0d: stop at offset %0d (rsp %0d mon %0d), model last offset %0d",
                   current, offset, attempt_rsp.valid, mon.attempt_stop, last_offset);
            errors++;
          end
          if (attempt_rsp.pass != at.pass || attempt_rsp.stop_bit != BitIdxWidth'(at.stop_bit)
              || attempt_rsp.rnti_idx != RntiIdxWidth'(at.rnti_idx)
              || attempt_rsp.payload != payload || attempt_rsp.seq != SeqWidth'(current)
              || attempt_rsp.retry != RetryWidth'(current_retry)
              || attempt_rsp.flip_bit != flip_bit || attempt_rsp.next_flip != next_flip) begin
            $error(
                "case %0d: response pass %0d stop %0d rnti %0d, model pass %0d stop %0d rnti %0d%s",
                current, attempt_rsp.pass, attempt_rsp.stop_bit, attempt_rsp.rnti_idx, at.pass,
                at.stop_bit, at.rnti_idx,
                attempt_rsp.payload != payload ? ", payload differs" : "");
            errors++;
          end
          if (mon.pass != at.pass || mon.stop_bit != BitIdxWidth'(at.stop_bit)) begin
            $error("case %0d: monitor pass %0d stop %0d", current, mon.pass, mon.stop_bit);
            errors++;
          end
          if (next_decision != at.decisions.size()) begin
            $error("case %0d: %0d of %0d decisions seen", current, next_decision,
                   at.decisions.size());
            errors++;
          end
          $display("case %0d%s: L %0d A %0d N %0d %s at bit %0d, %0d cycles (full %0d)%s", current,
                   current_retry ? $sformatf(" retry 1 flipping bit %0d", at.flip_bit) : "",
                   case_level[current], case_a[current], case_code[current].n,
                   at.pass ? "pass" : "fail", at.stop_bit, at.length, case_code[current].l_full,
                   at.pass ? $sformatf(", rnti %0d", at.rnti_idx) : "");
          if (at.pass) passes++;
          if (current_retry) retries_done++;
          if (at.length < case_code[current].l_full) early_stops++;
          active = 1'b0;
          finished++;
        end else if (offset >= last_offset) begin
          $error("case %0d: no stop by offset %0d", current, offset);
          errors++;
          active = 1'b0;
          finished++;
        end
      end else if (mon.decision || attempt_rsp.valid) begin
        $error("decision or response outside an attempt");
        errors++;
      end
    end
  end

  initial begin
    string path;
    int num_cases;
    errors = 0;
    cycle = 0;
    sent = 0;
    finished = 0;
    active = 1'b0;
    passes = 0;
    early_stops = 0;
    checked_decisions = 0;
    rst_n = 1'b0;
    chan_wr = '0;
    setup_wr = '0;
    rnti = '0;
    retries = RetryWidth'(MaxRetries);
    retries_done = 0;
    attempt_req = '0;

    if (!$value$plusargs("vectors=%s", path)) path = "sc_core_vectors.txt";
    read_cases(path);
    num_cases = case_level.size();
    for (int c = 0; c < num_cases; c++) predict(c);

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    for (int round = 0; round < 2; round++) begin
      load_set(0, 1'b0);
      for (int c = 0; c < num_cases; c++) begin
        fork
          begin
            run_attempt(c, 1'(c), 1'b0);
            if (round == 1 && case_retry[c] != null) run_attempt(c, 1'(c), 1'b1);
          end
          if (c + 1 < num_cases) load_set(c + 1, 1'(c + 1));
        join
        if (round == 1) repeat ($urandom_range(0, RepeatLimit)) @(posedge clk);
      end
      if (round == 0) begin
        // back to back on one set: the same case again right after its own stop
        run_attempt(num_cases - 1, 1'((num_cases - 1)), 1'b0);
      end
    end

    // reset in mid-attempt, then the same set again from idle
    load_set(0, 1'b0);
    expect_case.push_back(0);
    expect_retry.push_back(1'b0);
    @(posedge clk);
    rnti <= case_rnti[0];
    attempt_req <= '0;
    attempt_req.valid <= 1'b1;
    attempt_req.hyp <= '0;
    @(posedge clk);
    attempt_req <= '0;
    repeat (20) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    active = 1'b0;
    expect_case.delete();
    expect_retry.delete();
    rst_n <= 1'b1;
    load_set(0, 1'b0);
    run_attempt(0, 1'b0, 1'b0);

    repeat (5) @(posedge clk);
    if (passes == 0 || early_stops == 0) begin
      $error("cases lack a pass (%0d) or an early stop (%0d)", passes, early_stops);
      errors++;
    end
    $display("%0d attempts (%0d retries), %0d decisions checked, %0d passes, %0d early stops",
             finished, retries_done, checked_decisions, passes, early_stops);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
