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
  pm_t list_stop_offset;
  ff_attempt_req_t attempt_req;
  logic abort;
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
      .list_stop_i  (list_stop_offset),
      .attempt_req_i(attempt_req),
      .abort_i      (abort),
      .attempt_rsp_o(attempt_rsp),
      .mon_o        (mon)
  );

  initial clk = 1'b0;
  always #1ns clk = !clk;

  int cycle;
  int errors;
  int watchdog_limit;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      $fatal(1, "watchdog: no progress after %0d cycles", cycle);
    end
  end

  // cases read from the vector file, each with the attempts of the generator's decoder
  int retries_t;
  int case_level[$];
  int case_a[$];
  ff_rnti_t [NumRnti-1:0] case_rnti[$];
  int case_base[$];
  byte llr_flat[$];
  ff_model_code case_code[$];

  int py_base[$];
  int py_count[$];
  int py_flip[$];
  bit py_pass[$];
  int py_stop[$];
  int py_rnti[$];
  logic [AMax-1:0] py_payload[$];
  int py_dec_base[$];
  int py_dec_count[$];
  int py_dec_index[$];
  int py_dec_value[$];
  int py_dec_info[$];
  int py_dec_mag[$];

  // list cases: the generator's one attempt and every selection, slots of selection i at 8 i + r;
  // a case of both modes has the attempts of each
  bit case_list[$];
  bit case_both[$];
  int case_stop_offset[$];
  bit list_pass[$];
  int list_stop[$];
  int list_rnti[$];
  logic [AMax-1:0] list_payload[$];
  int list_length[$];
  int list_full[$];
  int sel_base[$];
  int sel_count[$];
  int sel_bit[$];
  int sel_offset[$];
  int sel_live[$];
  int sel_parent[$];
  int sel_value[$];
  int sel_pm[$];
  int sel_flag[$];

  // attempts of each case from the reference model, first attempt then retry j in order
  ff_model_attempt model_att[$];
  int model_base[$];
  int model_count[$];

  task automatic read_cases(input string path);
    int fd;
    int count;
    string word;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    retries_t = MaxRetries;
    forever begin
      count = $fscanf(fd, "%s", word);
      if (count != 1 || word == "end") break;
      if (word == "retries") begin
        count = $fscanf(fd, "%d", retries_t);
      end else if (word == "case") begin
        int level;
        int a;
        int list_mode;
        int offset;
        ff_rnti_t [NumRnti-1:0] table_entries;
        count = $fscanf(fd, "%d %d %d %d", level, a, list_mode, offset);
        for (int r = 0; r < NumRnti; r++) begin
          int enable;
          int value;
          count = $fscanf(fd, "%d %h", enable, value);
          table_entries[r].enable = enable[0];
          table_entries[r].rnti = value[RntiWidth-1:0];
        end
        case_level.push_back(level);
        case_a.push_back(a);
        case_list.push_back(list_mode == 1);
        case_both.push_back(list_mode == 2);
        case_stop_offset.push_back(offset);
        list_pass.push_back(1'b0);
        list_stop.push_back(0);
        list_rnti.push_back(0);
        list_payload.push_back('0);
        list_length.push_back(0);
        list_full.push_back(0);
        sel_base.push_back(sel_bit.size());
        sel_count.push_back(0);
        case_rnti.push_back(table_entries);
        case_base.push_back(llr_flat.size());
        py_base.push_back(py_flip.size());
        py_count.push_back(0);
        for (int i = 0; i < CceLlrs * level; i++) begin
          int value;
          count = $fscanf(fd, "%d", value);
          llr_flat.push_back(byte'(value));
        end
      end else if (word == "attempt") begin
        int flip;
        int pass;
        int stop;
        int rnti_idx;
        logic [AMax-1:0] payload;
        int decisions;
        count = $fscanf(fd, "%d %d %d %d %h %d", flip, pass, stop, rnti_idx, payload, decisions);
        py_flip.push_back(flip);
        py_pass.push_back(pass[0]);
        py_stop.push_back(stop);
        py_rnti.push_back(rnti_idx);
        py_payload.push_back(payload);
        py_dec_base.push_back(py_dec_index.size());
        py_dec_count.push_back(decisions);
        for (int d = 0; d < decisions; d++) begin
          int index;
          int value;
          int info;
          int magnitude;
          count = $fscanf(fd, "%d %d %d %d", index, value, info, magnitude);
          py_dec_index.push_back(index);
          py_dec_value.push_back(value);
          py_dec_info.push_back(info);
          py_dec_mag.push_back(magnitude);
        end
        py_count[py_count.size()-1]++;
      end else if (word == "list") begin
        int c;
        int pass;
        logic [AMax-1:0] payload;
        c = case_list.size() - 1;
        count = $fscanf(
            fd,
            "%d %d %d %h %d %d %d",
            pass,
            list_stop[c],
            list_rnti[c],
            payload,
            list_length[c],
            list_full[c],
            sel_count[c]
        );
        list_pass[c] = pass[0];
        list_payload[c] = payload;
      end else if (word == "select") begin
        int index;
        int offset;
        int live;
        count = $fscanf(fd, "%d %d %d", index, offset, live);
        sel_bit.push_back(index);
        sel_offset.push_back(offset);
        sel_live.push_back(live);
        for (int r = 0; r < NumSlots; r++) begin
          int parent;
          int value;
          int pm;
          int flag;
          parent = 0;
          value = 0;
          pm = 0;
          flag = 0;
          if (r < live) count = $fscanf(fd, "%d %d %d %d", parent, value, pm, flag);
          sel_parent.push_back(parent);
          sel_value.push_back(value);
          sel_pm.push_back(pm);
          sel_flag.push_back(flag);
        end
      end else begin
        $fatal(1, "unknown word %s in %s", word, path);
      end
    end
    $fclose(fd);
  endtask

  // the model's list attempt of a case of both modes, checked against the generator's
  task automatic predict_list(input int c, input ff_model_code code, input ff_model_llrs_t y);
    ff_model_attempt at;
    at = ff_model_decode_list(code, y, case_rnti[c], pm_t'(case_stop_offset[c]));
    if (at.pass != list_pass[c] || at.stop_bit != list_stop[c] || at.length != list_length[c] ||
        code.l_full_list != list_full[c] || at.selects.size() != sel_count[c] ||
        (at.pass && (at.rnti_idx != list_rnti[c] || at.payload != list_payload[c]))) begin
      $error(
          "case %0d: model list pass %0d stop %0d length %0d full %0d, generator %0d %0d %0d %0d",
          c, at.pass, at.stop_bit, at.length, code.l_full_list, list_pass[c], list_stop[c],
          list_length[c], list_full[c]);
      errors++;
      return;
    end
    for (int i = 0; i < sel_count[c]; i++) begin
      ff_model_select_t m;
      int e;
      bit same;
      m = at.selects[i];
      e = sel_base[c] + i;
      same = m.bit_index == BitIdxWidth'(sel_bit[e]) && m.step == sel_offset[e];
      for (int r = 0; r < NumSlots; r++) begin
        int k;
        k = NumSlots * e + r;
        if (m.slot_live[r] != (r < sel_live[e]) ||
            m.slot_parent[r] != SlotIdxWidth'(sel_parent[k]) || m.slot_bit[r] != sel_value[k][0] ||
            m.slot_pm[r] != pm_t'(sel_pm[k]) || m.slot_flag[r] != sel_flag[k][0]) begin
          same = 1'b0;
        end
      end
      if (!same) begin
        $error("case %0d: model and generator differ at selection %0d (bit %0d)", c, i, sel_bit[e]);
        errors++;
        break;
      end
    end
  endtask

  // the model's attempts of one case, checked against the generator's
  task automatic predict(input int c);
    ff_model_code code;
    ff_model_attempt first;
    ff_model_llrs_t y;
    byte e_llrs[$];
    code = new(case_level[c], case_a[c]);
    if (!code.valid)
      $fatal(1, "case %0d: L %0d A %0d is not a valid code", c, case_level[c], case_a[c]);
    for (int i = 0; i < code.e; i++) e_llrs.push_back(llr_flat[case_base[c]+i]);
    ff_model_rate_recover(code, e_llrs, y);
    case_code.push_back(code);

    // a list case has one attempt, which the generator's list decoder predicts
    if (case_list[c] || case_both[c]) begin
      if (sel_bit.size() < sel_base[c] + sel_count[c] || list_length[c] < 4) begin
        $error("case %0d: list attempt incomplete in the vectors", c);
        errors++;
      end else if (case_both[c]) begin
        predict_list(c, code, y);
      end
    end
    if (case_list[c]) begin
      model_base.push_back(model_att.size());
      model_count.push_back(1);
      return;
    end

    model_base.push_back(model_att.size());
    first = ff_model_decode(code, y, case_rnti[c], -1, retries_t);
    model_att.push_back(first);
    for (int j = 1; j <= retries_t && j <= first.flip_idx.size() && !model_att[$].pass; j++) begin
      model_att.push_back(ff_model_decode(code, y, case_rnti[c], first.flip_idx[j-1], 0));
    end
    model_count.push_back(model_att.size() - model_base[c]);

    if (model_count[c] != py_count[c]) begin
      $error("case %0d: the model makes %0d attempts, the generator %0d", c, model_count[c],
             py_count[c]);
      errors++;
      return;
    end
    for (int j = 0; j < model_count[c]; j++) begin
      ff_model_attempt at;
      int p;
      at = model_att[model_base[c]+j];
      p  = py_base[c] + j;
      if (at.flip_bit != py_flip[p] || at.pass != py_pass[p] || at.stop_bit != py_stop[p] ||
          (at.pass && (at.rnti_idx != py_rnti[p] || at.payload != py_payload[p])) ||
          at.decisions.size() != py_dec_count[p]) begin
        $error("case %0d attempt %0d: model flip %0d pass %0d stop %0d, generator %0d %0d %0d", c,
               j, at.flip_bit, at.pass, at.stop_bit, py_flip[p], py_pass[p], py_stop[p]);
        errors++;
        continue;
      end
      for (int d = 0; d < py_dec_count[p]; d++) begin
        ff_model_decision_t m;
        int q;
        m = at.decisions[d];
        q = py_dec_base[p] + d;
        if (m.bit_index != py_dec_index[q] || m.bit_value != py_dec_value[q] ||
            m.bit_info != py_dec_info[q] || m.magnitude != py_dec_mag[q]) begin
          $error("case %0d attempt %0d decision %0d: model and generator differ", c, j, d);
          errors++;
          break;
        end
      end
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

  function automatic logic [SetupDataWidth-1:0] param_word(input int c, input bit list);
    ff_setup_param_t param;
    ff_model_code code;
    code = case_code[c];
    param = '0;
    param.log_n = LogNWidth'(code.log_n);
    param.k = AWidth'(code.k);
    param.a = AWidth'(code.a);
    param.crc_ones = code.crc_ones;
    param.l_full = LenWidth'(list ? list_full[c] : code.l_full);
    param.dec_mode = list ? ModeList : ModeFlip;
    return SetupDataWidth'(param);
  endfunction

  task automatic load_setup(input int c, input bit set, input bit list);
    ff_model_code code;
    int pi[$];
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
    setup_write(set, SetupParam, 0, param_word(c, list));
  endtask

  task automatic load_set(input int c, input bit set, input int list = -1);
    fork
      load_chan(c, set);
      load_setup(c, set, list < 0 ? case_list[c] : list[0]);
    join
  endtask

  // attempts
  int expect_case [$];
  int expect_retry[$];
  int expect_abort[$];
  bit expect_list [$];
  int expect_set  [$];
  int expect_gap  [$];
  int sent;
  int finished;

  // gap: cycles from the last cycle of the attempt before (ta for an aborted one) to the start, 0
  // when the start cycle is not checked
  task automatic expect_attempt(input int c, input int retry, input int abort_at, input bit list,
                                input bit set, input int gap);
    expect_case.push_back(c);
    expect_retry.push_back(retry);
    expect_abort.push_back(abort_at);
    expect_list.push_back(list);
    expect_set.push_back(int'(set));
    expect_gap.push_back(gap);
  endtask

  function automatic int chain_length(input int c);
    return model_count[c];
  endfunction

  // an attempt from the next posedge, or from this one when chained right after an abort; an
  // abort at offset abort_at (1 or more) is raised in that cycle of the attempt, and the task
  // returns at the start of the cycle after it
  task automatic run_attempt(input int c, input bit set, input int retry, input int abort_at = -1,
                             input bit chained = 1'b0);
    expect_attempt(c, retry, abort_at, case_list[c], set, 0);
    if (!chained) @(posedge clk);
    rnti <= case_rnti[c];
    list_stop_offset <= pm_t'(case_stop_offset[c]);
    attempt_req <= '0;
    attempt_req.valid <= 1'b1;
    attempt_req.set <= set;
    attempt_req.seq <= SeqWidth'(c);
    attempt_req.hyp <= HypWidth'(c);
    attempt_req.retry <= RetryWidth'(retry);
    @(posedge clk);
    attempt_req <= '0;
    sent++;
    if (abort_at > 0) begin
      repeat (abort_at - 1) @(posedge clk);
      abort <= 1'b1;
      @(posedge clk);
      abort <= 1'b0;
    end
    while (finished < sent) @(negedge clk);
  endtask

  // every attempt of up to two hypotheses at a time, one per set, alternating between the sets
  // while both hold one and loading a free set while the other runs
  task automatic run_chains(input int first_case, input int last_case);
    int slot_case [NumSets];
    int slot_next [NumSets];
    int next_case;
    int turn;
    slot_case = '{-1, -1};
    slot_next = '{0, 0};
    next_case = first_case;
    load_set(next_case, 1'b0);
    slot_case[0] = next_case;
    next_case++;
    turn = 0;
    while (slot_case[0] >= 0 || slot_case[1] >= 0) begin
      int s;
      int other;
      int c;
      int j;
      bit load;
      s = (slot_case[turn] >= 0) ? turn : 1 - turn;
      other = 1 - s;
      c = slot_case[s];
      j = slot_next[s];
      load = (slot_case[other] < 0) && (next_case <= last_case);
      if (load) begin
        slot_case[other] = next_case;
        slot_next[other] = 0;
        next_case++;
      end
      fork
        run_attempt(c, 1'(s), j);
        if (load) load_set(slot_case[other], 1'(other));
      join
      if (j + 1 < chain_length(c)) slot_next[s] = j + 1;
      else slot_case[s] = -1;
      turn = other;
      repeat ($urandom_range(0, RepeatLimit)) @(posedge clk);
    end
  endtask

  // an abort during the attempt on set 1 while set 0 holds a pending retry, which must still
  // decode exactly in the first cycle after the abort; cut picks the abort offset: the first step
  // cycle, the cycle that would have been the last, or one in between
  task automatic abort_pair(input int a_case, input int b_case, input int cut);
    int length;
    int offset;
    int next_a;
    int next_b;
    load_set(a_case, 1'b0);
    load_set(b_case, 1'b1);
    run_attempt(a_case, 1'b0, 0);

    length = model_att[model_base[b_case]].length;
    case (cut)
      0: offset = 1;
      1: offset = length - 1;
      default: offset = $urandom_range(2, length - 2);
    endcase
    run_attempt(b_case, 1'b1, 0, offset);
    run_attempt(a_case, 1'b0, chain_length(a_case) > 1 ? 1 : 0, -1, 1'b1);
    next_a = chain_length(a_case) > 1 ? 2 : 1;

    // the list of set 1 is built again by a complete first attempt
    run_attempt(b_case, 1'b1, 0);
    next_b = 1;

    // an aborted retry leaves its own list as it was
    if (next_a < chain_length(a_case)) begin
      length = model_att[model_base[a_case]+next_a].length;
      run_attempt(a_case, 1'b0, next_a, $urandom_range(2, length - 1));
      if (next_b < chain_length(b_case)) begin
        run_attempt(b_case, 1'b1, next_b, -1, 1'b1);
        next_b++;
      end else begin
        run_attempt(b_case, 1'b1, 0, -1, 1'b1);
      end
    end

    while (next_a < chain_length(
        a_case
    ) || next_b < chain_length(
        b_case
    )) begin
      if (next_a < chain_length(a_case)) begin
        run_attempt(a_case, 1'b0, next_a);
        next_a++;
      end
      if (next_b < chain_length(b_case)) begin
        run_attempt(b_case, 1'b1, next_b);
        next_b++;
      end
    end

    // an abort of an idle core changes nothing
    @(posedge clk);
    abort <= 1'b1;
    @(posedge clk);
    abort <= 1'b0;
  endtask

  // an aborted prep into set 0: writes up to the cycle before the abort of the attempt on set 1,
  // then the full prep of c_case, whose attempts must be exact
  task automatic abort_prep(input int c_case, input int b_case, input int junk_case);
    int length;
    int offset;
    int writes;
    load_set(b_case, 1'b1);
    length = model_att[model_base[b_case]].length;
    offset = $urandom_range(12, length - 1);
    writes = 8;
    fork
      run_attempt(b_case, 1'b1, 0, offset);
      begin
        @(posedge clk);
        repeat (offset - writes) @(posedge clk);
        for (int w = 0; w < writes; w++) begin
          chan_wr <= '0;
          chan_wr.valid <= 1'b1;
          chan_wr.set <= 1'b0;
          chan_wr.init <= w == 0;
          chan_wr.accumulate <= 1'b1;
          chan_wr.quad_en <= '1;
          for (int q = 0; q < WriteQuads; q++) chan_wr.quad[q] <= QuadWidth'(WriteQuads * w + q);
          for (int j = 0; j < PairLlrs; j++) begin
            chan_wr.llr[j] <= llr_t'(llr_flat[case_base[junk_case]+PairLlrs*w+j]);
          end
          setup_wr <= '0;
          setup_wr.valid <= 1'b1;
          setup_wr.set <= 1'b0;
          setup_wr.field <= setup_field_e'(w % 3);
          setup_wr.index <= SetupIdxWidth'(w % MaskWords);
          setup_wr.data <= {$urandom, $urandom};
          @(posedge clk);
        end
        chan_wr  <= '0;
        setup_wr <= '0;
      end
    join
    load_set(c_case, 1'b0);
    for (int j = 0; j < chain_length(c_case); j++) run_attempt(c_case, 1'b0, j);
  endtask

  // an abort of a list attempt on set 0, at its first step cycle, its last cycle, the second
  // selection cycle of one of its leaves or any other cycle, followed at once by the attempt of
  // other_case on set 1 and then by the list attempt again in full
  task automatic abort_list(input int l_case, input int other_case, input int cut);
    int length;
    int offset;
    load_set(l_case, 1'b0);
    load_set(other_case, 1'b1);
    length = list_length[l_case];
    case (cut)
      0: offset = 1;
      1: offset = length - 1;
      2: offset = sel_offset[sel_base[l_case]+$urandom_range(0, sel_count[l_case]-1)];
      default: offset = $urandom_range(2, length - 2);
    endcase
    run_attempt(l_case, 1'b0, 0, offset);
    run_attempt(other_case, 1'b1, 0, -1, 1'b1);
    run_attempt(l_case, 1'b0, 0);
  endtask

  // starts at a checked gap in the other mode than the last attempt of the same case on the same
  // set: right after that attempt (to SC-flip, to list), right after its abort, or right after an
  // attempt on the other set
  int same_set_changes[2];
  int abort_changes[2];
  int other_set_changes;

  // both modes on one instance, with the parameter word of a set rewritten for the other mode and
  // every attempt at the earliest cycle: a set is free from the cycle after the last cycle of its
  // attempt (or ta), and the parameter word may be written in the cycle before the start that reads
  // it, as the parameter word ends the prep of a set
  task automatic write_param(input int c, input bit set, input bit list);
    setup_wr <= '0;
    setup_wr.valid <= 1'b1;
    setup_wr.set <= set;
    setup_wr.field <= SetupParam;
    setup_wr.index <= '0;
    setup_wr.data <= param_word(c, list);
    @(posedge clk);
    setup_wr <= '0;
  endtask

  function automatic int predicted_length(input int c, input int retry, input bit list);
    return list ? list_length[c] : model_att[model_base[c]+retry].length;
  endfunction

  // an attempt from the current cycle, gap cycles after the end of the attempt before (0 leaves the
  // start unchecked), aborted at offset abort_at when that is 1 or more; set rewrite_set, when 0 or
  // 1, gets the parameter word of rewrite_case in mode rewrite_list in the predicted last cycle of
  // the attempt; returns in the cycle after the last cycle, or after ta
  task automatic launch(input int c, input bit set, input int retry, input bit list, input int gap,
                        input int abort_at = -1, input int rewrite_set = -1,
                        input int rewrite_case = 0, input bit rewrite_list = 1'b0);
    int length;
    length = predicted_length(c, retry, list);
    expect_attempt(c, retry, abort_at, list, set, gap);
    rnti <= case_rnti[c];
    list_stop_offset <= pm_t'(case_stop_offset[c]);
    attempt_req <= '0;
    attempt_req.valid <= 1'b1;
    attempt_req.set <= set;
    attempt_req.seq <= SeqWidth'(c);
    attempt_req.hyp <= HypWidth'(c);
    attempt_req.retry <= RetryWidth'(retry);
    sent++;
    fork
      begin
        @(posedge clk);
        attempt_req <= '0;
        if (abort_at > 0) begin
          repeat (abort_at - 1) @(posedge clk);
          abort <= 1'b1;
          @(posedge clk);
          abort <= 1'b0;
        end
        while (finished < sent) @(posedge clk);
      end
      if (rewrite_set >= 0) begin
        repeat (length - 1) @(posedge clk);
        write_param(rewrite_case, 1'(rewrite_set), rewrite_list);
      end
    join
  endtask

  // every attempt of case c in one mode on one set, back to back, the first one gap cycles after
  // the attempt before and the rewrite in the last one
  task automatic visit(input int c, input bit set, input bit list, input int gap,
                       input int rewrite_set = -1, input int rewrite_case = 0,
                       input bit rewrite_list = 1'b0);
    int count;
    count = list ? 1 : chain_length(c);
    for (int j = 0; j < count; j++) begin
      if (j + 1 < count) launch(c, set, j, list, j == 0 ? gap : 1);
      else launch(c, set, j, list, j == 0 ? gap : 1, -1, rewrite_set, rewrite_case, rewrite_list);
    end
  endtask

  // abort offsets: the first step cycle, the cycle that would have been the last, a decision or
  // second selection cycle, or any other
  function automatic int abort_offset(input int c, input int retry, input bit list, input int cut);
    int length;
    ff_model_attempt at;
    length = predicted_length(c, retry, list);
    case (cut)
      0: return 1;
      1: return length - 1;
      2: begin
        if (list) return sel_offset[sel_base[c]+$urandom_range(0, sel_count[c]-1)];
        at = model_att[model_base[c]+retry];
        return ModelSetup - 1 + at.decisions[$urandom_range(0, at.decisions.size()-1)].step;
      end
      default: return $urandom_range(2, length - 2);
    endcase
  endfunction

  task automatic run_modes(input int num_cases);
    int budget;
    budget = 0;
    for (int c = 0; c < num_cases; c++) begin
      for (int j = 0; j < chain_length(c); j++) budget += 6 * predicted_length(c, j, 1'b0);
      budget += 6 * list_full[c] + 2000;
    end
    watchdog_limit = cycle + budget;

    // each case on one set in its first mode, then in the other and back, with the parameter word
    // rewritten in the cycle after each last attempt; the first mode alternates every two cases
    for (int c = 0; c < num_cases; c++) begin
      bit set;
      bit first;
      set   = 1'(c);
      first = 1'((c / 2) % 2);
      load_set(c, set, first);
      @(posedge clk);
      visit(c, set, first, 0);
      write_param(c, set, !first);
      visit(c, set, !first, 2);
      write_param(c, set, first);
      visit(c, set, first, 2);
    end

    // pairs of cases on the two sets, each attempt in the cycle after the last one on the other
    // set, which rewrites the idle set for its next mode in its last cycle
    for (int c = 0; c + 1 < num_cases; c += 2) begin
      bit first;
      first = 1'((c / 2) % 2);
      load_set(c, 1'b0, first);
      load_set(c + 1, 1'b1, !first);
      @(posedge clk);
      visit(c, 1'b0, first, 0);
      visit(c + 1, 1'b1, !first, 1, 0, c, !first);
      visit(c, 1'b0, !first, 1, 1, c + 1, first);
      visit(c + 1, 1'b1, first, 1);
    end

    // an SC-flip attempt aborted (retry 1 for odd cases that have one), the list attempt on the
    // same set after it, that attempt aborted, and every SC-flip attempt after that
    for (int c = 0; c < num_cases; c++) begin
      bit set;
      int retry;
      set   = 1'(c + 1);
      retry = (c % 2 == 1 && chain_length(c) > 1) ? 1 : 0;
      load_set(c, set, 1'b0);
      @(posedge clk);
      if (retry != 0) launch(c, set, 0, 1'b0, 0);
      launch(c, set, retry, 1'b0, retry != 0 ? 1 : 0, abort_offset(c, retry, 1'b0, c % 4));
      write_param(c, set, 1'b1);
      launch(c, set, 0, 1'b1, 2);
      launch(c, set, 0, 1'b1, 1, abort_offset(c, 0, 1'b1, (c + 1) % 4));
      write_param(c, set, 1'b0);
      visit(c, set, 1'b0, 2);
    end

    $display(
        "mode changes on one set: %0d to list and %0d to SC-flip after an attempt, %0d and %0d after an abort, %0d after an attempt on the other set, by cycle %0d",
        same_set_changes[1], same_set_changes[0], abort_changes[1], abort_changes[0],
        other_set_changes, cycle);
    if (same_set_changes[0] == 0 || same_set_changes[1] == 0 || abort_changes[0] == 0 ||
        abort_changes[1] == 0 || other_set_changes == 0) begin
      $error("a kind of mode change was not seen at its earliest start");
      errors++;
    end
  endtask

  // monitor and scoreboard
  bit active;
  int current_retry;
  int current_abort;
  int retries_done;
  int aborts_done;
  int current;
  int start_cycle;
  int next_decision;
  int passes;
  int early_stops;
  int bound_stops;

  // a failed list attempt whose last selection still holds an unflagged slot was ended by the
  // early-stop bound
  function automatic bit bound_stop(input int c);
    int last;
    last = sel_base[c] + sel_count[c] - 1;
    if (sel_count[c] == 0) return 1'b0;
    for (int r = 0; r < sel_live[last]; r++) begin
      if (sel_flag[NumSlots*last+r] == 0) return 1'b1;
    end
    return 1'b0;
  endfunction
  int checked_decisions;
  int next_select;
  int checked_selections;
  int list_attempts;

  // mode of the attempt, its set, and the end of the one before with the mode last used on each set
  bit current_list;
  int current_set;
  int last_end;
  int last_set;
  bit last_aborted;
  bit set_used[NumSets];
  bit set_list[NumSets];
  int set_case[NumSets];

  function automatic void end_attempt(input bit aborted);
    active = 1'b0;
    finished++;
    last_end = cycle;
    last_set = current_set;
    last_aborted = aborted;
    set_used[current_set] = 1'b1;
    set_list[current_set] = current_list;
    set_case[current_set] = current;
  endfunction

  function automatic void check_start();
    int gap;
    current_list = expect_list.pop_front();
    current_set = expect_set.pop_front();
    gap = expect_gap.pop_front();
    if (gap <= 0) return;
    if (last_end < 0 || cycle - last_end != gap) begin
      $error("case %0d: %s attempt starts %0d cycles after the last attempt ended, due after %0d",
             current, current_list ? "list" : "SC-flip", cycle - last_end, gap);
      errors++;
    end else if (set_used[current_set] && set_case[current_set] == current &&
                 set_list[current_set] != current_list) begin
      if (last_set != current_set) other_set_changes++;
      else if (last_aborted) abort_changes[current_list]++;
      else same_set_changes[current_list]++;
    end
  endfunction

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
        current_abort = expect_abort.pop_front();
        check_start();
        active = 1'b1;
        start_cycle = cycle;
        next_decision = 0;
        next_select = 0;
        if (mon.hyp != HypWidth'(current) || mon.retry != RetryWidth'(current_retry)) begin
          $error("case %0d: attempt start shows hyp %0d retry %0d", current, mon.hyp, mon.retry);
          errors++;
        end
      end

      if (active && current_list) begin
        int last_offset;
        offset = cycle - start_cycle;
        last_offset = list_length[current] - 1;

        if (current_abort > 0 && offset == current_abort && current_abort <= last_offset) begin
          if (!mon.attempt_abort || attempt_rsp.valid || mon.attempt_stop || mon.list_select) begin
            $error("case %0d: list abort at offset %0d shows abort %0d rsp %0d stop %0d select %0d",
                   current, offset, mon.attempt_abort, attempt_rsp.valid, mon.attempt_stop,
                   mon.list_select);
            errors++;
          end
          $display("case %0d: list attempt aborted at offset %0d of %0d", current, offset,
                   list_length[current]);
          aborts_done++;
          end_attempt(1'b1);
        end else begin
          if (mon.attempt_abort || mon.decision) begin
            $error("case %0d: list attempt shows abort %0d or decision %0d at offset %0d", current,
                   mon.attempt_abort, mon.decision, offset);
            errors++;
          end

          if (mon.list_select) begin
            if (next_select >= sel_count[current]) begin
              $error("case %0d: extra selection of bit %0d at offset %0d", current, mon.bit_index,
                     offset);
              errors++;
            end else begin
              int e;
              bit slots_ok;
              e = sel_base[current] + next_select;
              slots_ok = 1'b1;
              for (int r = 0; r < NumSlots; r++) begin
                int k;
                k = NumSlots * e + r;
                if (mon.slot_live[r] != (r < sel_live[e]) ||
                    mon.slot_parent[r] != SlotIdxWidth'(sel_parent[k]) ||
                    mon.slot_bit[r] != sel_value[k][0] || mon.slot_pm[r] != pm_t'(sel_pm[k]) ||
                    mon.slot_flag[r] != sel_flag[k][0]) begin
                  slots_ok = 1'b0;
                end
              end
              if (offset != sel_offset[e] || mon.bit_index != BitIdxWidth'(sel_bit[e]) ||
                  !slots_ok) begin
                $error(
                    "case %0d: selection %0d of bit %0d at offset %0d, generator bit %0d at offset %0d%s",
                    current, next_select, mon.bit_index, offset, sel_bit[e], sel_offset[e],
                    slots_ok ? "" : ", slots differ");
                for (int r = 0; r < NumSlots; r++) begin
                  int k;
                  k = NumSlots * e + r;
                  $display(
                      "  slot %0d: live %0d parent %0d bit %0d pm %0d flag %0d, generator %0d %0d %0d %0d %0d",
                      r, mon.slot_live[r], mon.slot_parent[r], mon.slot_bit[r], mon.slot_pm[r],
                      mon.slot_flag[r], r < sel_live[e], sel_parent[k], sel_value[k], sel_pm[k],
                      sel_flag[k]);
                end
                errors++;
              end
              checked_selections++;
            end
            next_select++;
          end else if (next_select < sel_count[current] &&
                       offset == sel_offset[sel_base[current]+next_select]) begin
            $error("case %0d: selection of bit %0d missing at offset %0d", current,
                   sel_bit[sel_base[current]+next_select], offset);
            errors++;
            next_select++;
          end else if (mon.slot_live != '0 || mon.slot_pm != '0) begin
            $error("case %0d: slot fields shown without a selection at offset %0d", current,
                   offset);
            errors++;
          end

          if (attempt_rsp.valid || mon.attempt_stop) begin
            logic [AMax-1:0] payload;
            payload = list_pass[current] ? list_payload[current] : '0;
            if (!attempt_rsp.valid || !mon.attempt_stop || offset != last_offset) begin
              $error(
                  "case %0d: list stop at offset %0d (rsp %0d mon %0d), generator last offset %0d",
                  current, offset, attempt_rsp.valid, mon.attempt_stop, last_offset);
              errors++;
            end
            if (attempt_rsp.pass != list_pass[current] ||
                attempt_rsp.stop_bit != BitIdxWidth'(list_stop[current]) ||
                attempt_rsp.rnti_idx != RntiIdxWidth'(list_pass[current] ? list_rnti[current] : 0) ||
                attempt_rsp.payload != payload || attempt_rsp.seq != SeqWidth'(current) ||
                attempt_rsp.retry != '0 || attempt_rsp.flip_bit != '0 || attempt_rsp.next_flip) begin
              $error(
                  "case %0d: list response pass %0d stop %0d rnti %0d retry %0d flip %0d next %0d, generator pass %0d stop %0d rnti %0d%s",
                  current, attempt_rsp.pass, attempt_rsp.stop_bit, attempt_rsp.rnti_idx,
                  attempt_rsp.retry, attempt_rsp.flip_bit, attempt_rsp.next_flip,
                  list_pass[current], list_stop[current], list_rnti[current],
                  attempt_rsp.payload != payload ? ", payload differs" : "");
              errors++;
            end
            if (mon.pass != list_pass[current] ||
                mon.stop_bit != BitIdxWidth'(list_stop[current])) begin
              $error("case %0d: monitor pass %0d stop %0d", current, mon.pass, mon.stop_bit);
              errors++;
            end
            if (next_select != sel_count[current]) begin
              $error("case %0d: %0d of %0d selections seen", current, next_select,
                     sel_count[current]);
              errors++;
            end
            if (current_abort > 0 && current_abort <= last_offset) begin
              $error("case %0d: verdict although an abort was due at offset %0d", current,
                     current_abort);
              errors++;
            end
            $display("case %0d: list L %0d A %0d N %0d %s at bit %0d, %0d cycles (full %0d)%s",
                     current, case_level[current], case_a[current], case_code[current].n,
                     list_pass[current] ? "pass" : "fail", list_stop[current],
                     list_length[current], list_full[current], list_pass[current] ? $sformatf
                     (", rnti %0d", list_rnti[current]) : "");
            if (list_pass[current]) passes++;
            if (list_length[current] < list_full[current]) early_stops++;
            if (!list_pass[current] && bound_stop(current)) bound_stops++;
            list_attempts++;
            end_attempt(1'b0);
          end else if (offset >= last_offset) begin
            $error("case %0d: no list stop by offset %0d", current, offset);
            errors++;
            end_attempt(1'b0);
          end
        end
      end else if (active) begin
        ff_model_attempt at;
        ff_model_attempt first;
        int stop_offset;
        int last_offset;
        int p;
        at = model_att[model_base[current]+current_retry];
        first = model_att[model_base[current]];
        p = py_base[current] + current_retry;
        offset = cycle - start_cycle;
        stop_offset = ModelSetup - 1 + at.steps;
        last_offset = at.length - 1;

        if (current_abort > 0 && offset == current_abort && current_abort <= last_offset) begin
          // decisions of the abort cycle belong to no attempt
          if (!mon.attempt_abort || attempt_rsp.valid || mon.attempt_stop) begin
            $error("case %0d: abort at offset %0d shows abort %0d rsp %0d stop %0d", current,
                   offset, mon.attempt_abort, attempt_rsp.valid, mon.attempt_stop);
            errors++;
          end
          $display("case %0d%s: aborted at offset %0d of %0d", current,
                   current_retry != 0 ? $sformatf(" retry %0d", current_retry) : "", offset,
                   at.length);
          aborts_done++;
          end_attempt(1'b1);
        end else begin
          if (mon.attempt_abort) begin
            $error("case %0d: abort shown at offset %0d", current, offset);
            errors++;
          end

          if (mon.decision && offset <= stop_offset) begin
            if (next_decision >= at.decisions.size()) begin
              $error("case %0d: extra decision of bit %0d at offset %0d", current, mon.bit_index,
                     offset);
              errors++;
            end else begin
              ff_model_decision_t d;
              int q;
              d = at.decisions[next_decision];
              q = py_dec_base[p] + next_decision;
              if (offset != ModelSetup - 1 + d.step || mon.bit_index != d.bit_index ||
                  mon.bit_value != d.bit_value || mon.bit_info != d.bit_info ||
                  mon.magnitude != d.magnitude) begin
                $error(
                    "case %0d: decision %0d got bit %0d value %0d info %0d mag %0d at offset %0d, model bit %0d value %0d info %0d mag %0d at offset %0d",
                    current, next_decision, mon.bit_index, mon.bit_value, mon.bit_info,
                    mon.magnitude, offset, d.bit_index, d.bit_value, d.bit_info, d.magnitude,
                    ModelSetup - 1 + d.step);
                errors++;
              end
              if (next_decision < py_dec_count[p] &&
                  (mon.bit_index != py_dec_index[q] || mon.bit_value != py_dec_value[q] ||
                   mon.bit_info != py_dec_info[q] || mon.magnitude != py_dec_mag[q])) begin
                $error("case %0d: decision %0d differs from the generator's", current,
                       next_decision);
                errors++;
              end
              next_decision++;
              checked_decisions++;
            end
          end else if (!mon.decision && next_decision < at.decisions.size()
                       && offset == ModelSetup - 1 + at.decisions[next_decision].step) begin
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
            flip_bit  = current_retry != 0 ? BitIdxWidth'(at.flip_bit) : '0;
            next_flip = (first.flip_idx.size() > current_retry) && (current_retry < retries_t);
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
                  "case %0d retry %0d: response pass %0d stop %0d rnti %0d flip %0d next %0d, model pass %0d stop %0d rnti %0d flip %0d next %0d%s",
                  current, current_retry, attempt_rsp.pass, attempt_rsp.stop_bit,
                  attempt_rsp.rnti_idx, attempt_rsp.flip_bit, attempt_rsp.next_flip, at.pass,
                  at.stop_bit, at.rnti_idx, flip_bit, next_flip,
                  attempt_rsp.payload != payload ? ", payload differs" : "");
              errors++;
            end
            if (attempt_rsp.pass != py_pass[p] || attempt_rsp.stop_bit != BitIdxWidth'(py_stop[p])
                || (py_pass[p] && (attempt_rsp.rnti_idx != RntiIdxWidth'(py_rnti[p])
                                   || attempt_rsp.payload != py_payload[p]))
                || (current_retry != 0 && attempt_rsp.flip_bit != BitIdxWidth'(py_flip[p]))) begin
              $error("case %0d retry %0d: response differs from the generator's", current,
                     current_retry);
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
            if (current_abort > 0 && current_abort <= last_offset) begin
              $error("case %0d: verdict although an abort was due at offset %0d", current,
                     current_abort);
              errors++;
            end
            $display("case %0d%s: L %0d A %0d N %0d %s at bit %0d, %0d cycles (full %0d)%s",
                     current, current_retry != 0 ? $sformatf(" retry %0d flipping bit %0d",
                                                             current_retry, at.flip_bit) : "",
                     case_level[current], case_a[current], case_code[current].n,
                     at.pass ? "pass" : "fail", at.stop_bit, at.length, case_code[current].l_full,
                     at.pass ? $sformatf(", rnti %0d", at.rnti_idx) : "");
            if (at.pass) passes++;
            if (current_retry != 0) retries_done++;
            if (at.length < case_code[current].l_full) early_stops++;
            end_attempt(1'b0);
          end else if (offset >= last_offset) begin
            $error("case %0d: no stop by offset %0d", current, offset);
            errors++;
            end_attempt(1'b0);
          end
        end
      end else if (mon.decision || attempt_rsp.valid || mon.attempt_abort || mon.list_select) begin
        $error("decision, selection, response or abort outside an attempt");
        errors++;
      end
    end
  end

  // the single-mode tests: first attempts, chains, aborts and a reset
  task automatic run_flow(input int num_cases);
    int listed[$];

    // first attempts, each set loaded while the other decodes
    load_set(0, 1'b0);
    for (int c = 0; c < num_cases; c++) begin
      fork
        run_attempt(c, 1'(c), 0);
        if (c + 1 < num_cases) load_set(c + 1, 1'(c + 1));
      join
    end

    // back to back on one set: the same case again right after its own stop
    run_attempt(num_cases - 1, 1'((num_cases - 1)), 0);

    // every attempt of every case, retries of the two sets interleaved
    run_chains(0, num_cases - 1);

    // aborts, on hypotheses with retries where there are enough
    for (int c = 0; c < num_cases; c++) begin
      if (!case_list[c] && chain_length(c) > 2) listed.push_back(c);
    end
    for (int c = 0; c < num_cases && listed.size() < 6; c++) begin
      if (!case_list[c] && chain_length(c) <= 2) listed.push_back(c);
    end
    for (int i = 0; i + 1 < listed.size(); i += 2) begin
      abort_pair(listed[i], listed[i+1], i / 2);
    end
    abort_prep(listed[0], listed[1], listed[2]);

    // aborts of list attempts, each followed by an attempt of the other mode where there is one
    begin
      int list_cases[$];
      for (int c = 0; c < num_cases; c++) begin
        if (case_list[c]) list_cases.push_back(c);
      end
      for (int i = 0; i < list_cases.size() && i < 8; i++) begin
        abort_list(list_cases[i],
                   (i % 2 == 0 && listed.size() > 0) ? listed[i%listed.size()] :
                   list_cases[(i+1)%list_cases.size()],
                   i % 4);
      end
    end

    // reset in mid-attempt, then the same set again from idle
    load_set(0, 1'b0);
    expect_attempt(0, 0, -1, case_list[0], 1'b0, 0);
    @(posedge clk);
    rnti <= case_rnti[0];
    list_stop_offset <= pm_t'(case_stop_offset[0]);
    attempt_req <= '0;
    attempt_req.valid <= 1'b1;
    attempt_req.hyp <= '0;
    @(posedge clk);
    attempt_req <= '0;
    repeat (20) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    active   = 1'b0;
    last_end = -1;
    expect_case.delete();
    expect_retry.delete();
    expect_abort.delete();
    expect_list.delete();
    expect_set.delete();
    expect_gap.delete();
    rst_n <= 1'b1;
    load_set(0, 1'b0);
    run_attempt(0, 1'b0, 0);
  endtask

  initial begin
    string path;
    int num_cases;
    errors = 0;
    watchdog_limit = WatchdogCycles;
    cycle = 0;
    sent = 0;
    finished = 0;
    active = 1'b0;
    last_end = -1;
    set_used = '{default: 1'b0};
    same_set_changes = '{default: 0};
    abort_changes = '{default: 0};
    other_set_changes = 0;
    passes = 0;
    early_stops = 0;
    bound_stops = 0;
    checked_decisions = 0;
    checked_selections = 0;
    list_attempts = 0;
    retries_done = 0;
    aborts_done = 0;
    rst_n = 1'b0;
    chan_wr = '0;
    setup_wr = '0;
    rnti = '0;
    list_stop_offset = '0;
    abort = 1'b0;
    attempt_req = '0;

    if (!$value$plusargs("vectors=%s", path)) path = "sc_core_vectors.txt";
    read_cases(path);
    retries   = RetryWidth'(retries_t);
    num_cases = case_level.size();
    for (int c = 0; c < num_cases; c++) predict(c);

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    if (case_both.sum() with (int'(item)) > 0) run_modes(num_cases);
    else run_flow(num_cases);

    repeat (5) @(posedge clk);
    if (passes == 0 || early_stops == 0 || aborts_done == 0) begin
      $error("cases lack a pass (%0d), an early stop (%0d) or an abort (%0d)", passes, early_stops,
             aborts_done);
      errors++;
    end
    $display(
        "%0d attempts (%0d retries, %0d aborted), %0d decisions checked, %0d passes, %0d early stops",
        finished, retries_done, aborts_done, checked_decisions, passes, early_stops);
    if ((case_list.sum() with (int'(item))) + (case_both.sum() with (int'(item))) > 0) begin
      $display("%0d list attempts, %0d selections checked, %0d ended by the early-stop bound",
               list_attempts, checked_selections, bound_stops);
      if (list_attempts == 0 || checked_selections == 0 || bound_stops == 0) begin
        $error("list cases given but no list attempt, selection or stop by the bound checked");
        errors++;
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
