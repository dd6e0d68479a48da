package ff_model_pkg;

  import ff_pkg::*;
  import ff_tables_pkg::*;

  typedef bit [NMax-1:0] ff_model_mask_t;
  typedef byte ff_model_llrs_t[NMax];

  typedef struct packed {
    logic [BitIdxWidth-1:0] bit_index;
    logic                   bit_value;
    logic                   bit_info;
    mag_t                   magnitude;
    int                     step;
  } ff_model_decision_t;

  typedef struct packed {
    logic [TdataWidth-1:0] tdata;
    logic                  tuser;
    logic                  tlast;
    ff_stamp_t             stamp;
  } ff_model_beat_t;

  localparam int ModelSetup = SetupCycles;
  localparam int ModelDrain = DrainCycles;
  localparam int ModelRobDepth = 8;
  localparam int ModelCycleMax = (1 << CycleWidth) - 1;
  localparam int ModelBankLlrs = NumCce * CceLlrs;
  localparam int ModelNever = 32'h7fff_ffff;

  int ff_model_retire_gap = 9;

  function automatic int ff_model_sat(int x);
    if (x > LlrMax) return LlrMax;
    if (x < -LlrMax) return -LlrMax;
    return x;
  endfunction

  function automatic int ff_model_abs(int x);
    return x < 0 ? -x : x;
  endfunction

  function automatic int ff_model_min(int x, int y);
    return x < y ? x : y;
  endfunction

  function automatic int ff_model_max(int x, int y);
    return x > y ? x : y;
  endfunction

  // code length, TS 38.212 clause 5.3.1
  function automatic int ff_model_n(int e, int k);
    int ce;
    int n1;
    int n2;
    ce = $clog2(e);
    if (8 * e <= 9 * (1 << (ce - 1)) && 16 * k < 9 * e) n1 = ce - 1;
    else n1 = ce;
    n2 = $clog2(8 * k);
    return ff_model_max(ff_model_min(ff_model_min(n1, n2), LogNMax), 5);
  endfunction

  function automatic rm_mode_e ff_model_mode(int n, int e, int k);
    if (e >= n) return RmRepetition;
    if (16 * k <= 7 * e) return RmPuncturing;
    return RmShortening;
  endfunction

  // sub-block interleaver, TS 38.212 clause 5.4.1.1
  function automatic int ff_model_jn(int n, int index);
    int part;
    part = n / 32;
    return int'(FF_SUBBLOCK_PATTERN[(32*index)/n]) * part + index % part;
  endfunction

  // pre-frozen and frozen sets, TS 38.212 clause 5.3.1.2 with n_PC = 0
  function automatic void ff_model_sets(input int n, input int e, input int k,
                                        output ff_model_mask_t prefrozen,
                                        output ff_model_mask_t frozen);
    rm_mode_e mode;
    int count;
    int limit;
    mode = ff_model_mode(n, e, k);
    prefrozen = '0;
    if (mode == RmPuncturing) begin
      for (int i = 0; i < n - e; i++) prefrozen[ff_model_jn(n, i)] = 1'b1;
      if (4 * e >= 3 * n) limit = (3 * n - 2 * e + 3) / 4;
      else limit = (9 * n - 4 * e + 15) / 16;
      for (int i = 0; i < limit; i++) prefrozen[i] = 1'b1;
    end else if (mode == RmShortening) begin
      for (int i = e; i < n; i++) prefrozen[ff_model_jn(n, i)] = 1'b1;
    end
    frozen = '1;
    count  = 0;
    for (int i = 1023; i >= 0 && count < k; i--) begin
      int q;
      q = int'(FF_REL_SEQ[i]);
      if (q < n && !prefrozen[q]) begin
        frozen[q] = 1'b0;
        count++;
      end
    end
    for (int i = n; i < NMax; i++) frozen[i] = 1'b0;
  endfunction

  // dci interleaver, TS 38.212 clause 5.3.1.1
  function automatic void ff_model_roles(input int k, output int pi[$]);
    pi.delete();
    for (int m = 0; m < KMax; m++)
    if (int'(FF_DCI_ILV[m]) >= KMax - k) pi.push_back(int'(FF_DCI_ILV[m]) - (KMax - k));
  endfunction

  function automatic bit ff_model_rate0(ff_model_mask_t sched, int stage, int node);
    for (int i = node << stage; i < (node + 1) << stage; i++) if (!sched[i]) return 1'b0;
    return 1'b1;
  endfunction

  // a merge node sits at stage 1 to 5 and has exactly one child that is not Rate-0
  function automatic bit ff_model_merge(ff_model_mask_t sched, int stage, int node);
    if (stage < 1 || stage > 5) return 1'b0;
    return ff_model_rate0(
        sched, stage - 1, 2 * node
    ) != ff_model_rate0(
        sched, stage - 1, 2 * node + 1
    );
  endfunction

  // step cycle number of every decided bit, by walking the schedule leaf by leaf
  function automatic void ff_model_walk(input int log_n, input ff_model_mask_t sched,
                                        output int step[NMax], output int num_steps);
    int n;
    int previous;
    int cycles;
    n = 1 << log_n;
    previous = -1;
    cycles = 0;
    foreach (step[i]) step[i] = 0;
    for (int i = 0; i < n; i++) begin
      int top;
      bit parent_absorbed;
      if (sched[i]) continue;
      if (previous < 0) top = log_n;
      else begin
        top = 0;
        for (int b = 0; b < log_n; b++) if ((((i ^ previous) >> b) & 1) != 0) top = b + 1;
      end

      // the common ancestor has two live children, so the first step is never absorbed
      parent_absorbed = 1'b0;
      for (int s = top - 1; s >= 0; s--) begin
        bit absorbed;
        absorbed = ff_model_merge(sched, s + 1, i >> (s + 1)) && !parent_absorbed;
        if (!absorbed) cycles += ((1 << s) + NumPe - 1) / NumPe;
        parent_absorbed = absorbed;
      end
      step[i]  = cycles;
      previous = i;
    end
    num_steps = cycles;
  endfunction

  class ff_model_code;
    int level;
    int a;
    int k;
    int e;
    int n;
    int log_n;
    rm_mode_e mode;
    bit valid;
    int jn[NMax];
    ff_model_mask_t prefrozen;
    ff_model_mask_t frozen;
    ff_model_mask_t sched;
    int role[NMax];
    int info_bits[$];
    bit [CrcLen-1:0] crc_ones;
    int step[NMax];
    int num_steps;
    int l_full;

    function new(int level, int a);
      int pi[$];
      int free_count;
      this.level = level;
      this.a = a;
      k = a + CrcLen;
      e = CceLlrs * level;
      valid = level inside {1, 2, 4, 8, 16} && a >= AMin && a <= AMax;
      foreach (role[i]) role[i] = -1;
      foreach (jn[i]) jn[i] = 0;
      foreach (step[i]) step[i] = 0;
      prefrozen = '0;
      frozen = '0;
      sched = '0;
      crc_ones = '0;
      num_steps = 0;
      l_full = 0;
      n = 0;
      log_n = 0;
      mode = RmRepetition;
      if (!valid) return;

      log_n = ff_model_n(e, k);
      n = 1 << log_n;
      mode = ff_model_mode(n, e, k);
      for (int i = 0; i < n; i++) jn[i] = ff_model_jn(n, i);
      ff_model_sets(n, e, k, prefrozen, frozen);
      free_count = 0;
      for (int i = 0; i < n; i++) if (!prefrozen[i]) free_count++;
      if (free_count < k) begin
        valid = 1'b0;
        return;
      end

      // schedule mask
      if (n == NMax) begin
        ff_model_mask_t pre4, frozen4, pre8, frozen8;
        ff_model_sets(n, CceLlrs * 4, k, pre4, frozen4);
        ff_model_sets(n, CceLlrs * 8, k, pre8, frozen8);
        sched = frozen4 & frozen8;
      end else begin
        sched = frozen;
      end

      // roles of the information and crc bits
      ff_model_roles(k, pi);
      for (int i = 0; i < n; i++) begin
        if (!frozen[i]) begin
          role[i] = pi[info_bits.size()];
          info_bits.push_back(i);
        end
      end
      crc_ones = FF_CRC_ONES[a];

      ff_model_walk(log_n, sched, step, num_steps);
      l_full = ModelSetup + step[info_bits[info_bits.size()-1]] + ModelDrain;
    endfunction
  endclass

  // rate recovery, "Channel LLRs"
  function automatic void ff_model_rate_recover(input ff_model_code code, input byte e_llrs[$],
                                                output ff_model_llrs_t y);
    int n;
    int e;
    n = code.n;
    e = code.e;
    foreach (y[i]) y[i] = 0;
    case (code.mode)
      RmRepetition: begin
        int sum[NMax];
        foreach (sum[i]) sum[i] = 0;
        for (int i = 0; i < e; i++) sum[i%n] = ff_model_sat(sum[i%n] + int'(e_llrs[i]));
        for (int i = 0; i < n; i++) y[i] = byte'(sum[i]);
      end
      RmPuncturing: begin
        for (int i = n - e; i < n; i++) y[i] = e_llrs[i-n+e];
      end
      default: begin
        for (int i = 0; i < n; i++) y[i] = i < e ? e_llrs[i] : byte'(LlrMax);
      end
    endcase
  endfunction

  function automatic void ff_model_root(input ff_model_code code, input ff_model_llrs_t y,
                                        output ff_model_llrs_t alpha);
    foreach (alpha[i]) alpha[i] = 0;
    for (int i = 0; i < code.n; i++) alpha[code.jn[i]] = y[i];
  endfunction

  class ff_model_attempt;
    ff_model_decision_t decisions[$];
    int llr[NMax];
    int stop_bit;
    int steps;
    int length;
    bit pass;
    bit [NumRnti-1:0] rnti_mask;
    int rnti_idx;
    bit [AMax-1:0] payload;
    int flip_bit;
    int flip_idx[$];
    int flip_mag[$];

    function new();
      foreach (llr[i]) llr[i] = 0;
      stop_bit = 0;
      steps = 0;
      length = 0;
      pass = 1'b0;
      rnti_mask = '0;
      rnti_idx = 0;
      payload = '0;
      flip_bit = -1;
    endfunction

    function void offer(int index, int magnitude, int depth);
      int position;
      if (depth == 0) return;
      position = flip_mag.size();
      for (int i = flip_mag.size() - 1; i >= 0; i--) if (flip_mag[i] > magnitude) position = i;
      if (position >= depth) return;
      flip_idx.insert(position, index);
      flip_mag.insert(position, magnitude);
      if (flip_idx.size() > depth) begin
        void'(flip_idx.pop_back());
        void'(flip_mag.pop_back());
      end
    endfunction
  endclass

  // one attempt of order-1 sc-flip with the distributed crc
  function automatic ff_model_attempt ff_model_decode(
      input ff_model_code code, input ff_model_llrs_t y, input ff_rnti_t [NumRnti-1:0] rnti,
      input int flip_bit, input int depth);
    ff_model_attempt at;
    int alpha[LogNMax+1][NMax];
    bit left_sums[LogNMax+1][NMax];
    bit node_sums[NMax];
    ff_model_llrs_t root;
    bit [CrcLen-1:0] syndrome;
    int info_count;
    int n;
    int log_n;

    at = new();
    at.flip_bit = flip_bit;
    n = code.n;
    log_n = code.log_n;
    if (!code.valid) return at;

    ff_model_root(code, y, root);
    for (int i = 0; i < n; i++) alpha[log_n][i] = int'(root[i]);
    for (int r = 0; r < NumRnti; r++) at.rnti_mask[r] = rnti[r].enable;
    syndrome   = code.crc_ones;
    info_count = 0;

    for (int i = 0; i < n; i++) begin
      int top;
      int leaf;
      bit value;
      bit info;
      int width;

      // leaf llr
      if (i == 0) top = log_n;
      else begin
        top = 1;
        while (((i >> (top - 1)) & 1) == 0) top++;
      end
      for (int s = top; s >= 1; s--) begin
        int half;
        half = 1 << (s - 1);
        for (int m = 0; m < half; m++) begin
          int x;
          int z;
          x = alpha[s][m];
          z = alpha[s][m+half];
          if (s == top && i != 0) begin
            alpha[s-1][m] = left_sums[s-1][m] ? ff_model_sat(z - x) : ff_model_sat(z + x);
          end else begin
            int magnitude;
            magnitude = ff_model_min(ff_model_abs(x), ff_model_abs(z));
            alpha[s-1][m] = ((x < 0) != (z < 0)) ? -magnitude : magnitude;
          end
        end
      end
      leaf = alpha[0][0];
      at.llr[i] = leaf;
      info = !code.frozen[i];
      value = info && leaf < 0;
      if (info && i == flip_bit) value = !value;

      // partial sums
      node_sums[0] = value;
      width = 1;
      for (int s = 0; s < log_n; s++) begin
        if (((i >> s) & 1) == 0) begin
          for (int m = 0; m < width; m++) left_sums[s][m] = node_sums[m];
          break;
        end
        for (int m = 0; m < width; m++) begin
          node_sums[m+width] = node_sums[m];
          node_sums[m] = left_sums[s][m] ^ node_sums[m];
        end
        width = 2 * width;
      end

      // decision record, skipped leaves of rate-0 nodes are not reported
      if (!code.sched[i]) begin
        ff_model_decision_t d;
        d.bit_index = BitIdxWidth'(i);
        d.bit_value = value;
        d.bit_info = info;
        d.magnitude = mag_t'(ff_model_abs(leaf));
        d.step = code.step[i];
        at.decisions.push_back(d);
      end
      if (!info) continue;

      if (flip_bit < 0) at.offer(i, ff_model_abs(leaf), depth);
      begin
        int role;
        bit stop;
        stop = 1'b0;
        role = code.role[i];
        if (role < code.a) begin
          at.payload[role] = value;
          if (value) syndrome ^= FF_CRC_COL[code.a+23-role];
        end else begin
          int c;
          bit parity;
          c = role - code.a;
          parity = syndrome[c] ^ value;
          if (c < CrcPlainBits) begin
            stop = parity;
          end else begin
            for (int r = 0; r < NumRnti; r++)
            if (at.rnti_mask[r] && rnti[r].rnti[15-(c-CrcPlainBits)] != parity)
              at.rnti_mask[r] = 1'b0;
            stop = at.rnti_mask == '0;
          end
        end
        info_count++;
        if (stop || info_count == code.k) begin
          at.stop_bit = i;
          at.steps = code.step[i];
          at.length = ModelSetup + at.steps + ModelDrain;
          at.pass = !stop;
          if (at.pass) begin
            for (int r = NumRnti - 1; r >= 0; r--) if (at.rnti_mask[r]) at.rnti_idx = r;
          end
          return at;
        end
      end
    end
    return at;
  endfunction

  class ff_model_hyp;
    int index;
    int cand;
    int size_idx;
    int level;
    int start_cce;
    int a;
    bit size_valid;
    bit valid;
    ff_model_code code;
    ff_model_llrs_t y;
    ff_model_attempt first;

    int set;
    int prep_start;
    int ready;
    int attempt_start;
    int attempt_last;
    int write_cycle;
    longint write_time;
    bit written;
    ff_record_t record;

    function new();
      set = 0;
      prep_start = -1;
      ready = -1;
      attempt_start = -1;
      attempt_last = -1;
      write_cycle = -1;
      write_time = -1;
      written = 1'b0;
      record = '0;
    endfunction
  endclass

  class ff_model_occasion;
    logic [OccWidth-1:0] number;
    int num_cce;
    ff_stamp_t stamp;
    byte llr[ModelBankLlrs];
    bit [2:0] err;
    ff_set_t set;
    ff_model_hyp hyps[$];

    function new();
      number = '0;
      num_cce = 0;
      stamp = '0;
      err = '0;
      set = '0;
      foreach (llr[i]) llr[i] = 0;
    endfunction

    function int hyp_count();
      int count;
      count = 0;
      for (int c = 0; c < NumCand; c++)
      for (int z = 0; z < NumSizes; z++) if (set.cand[c].size_mask[z]) count++;
      return count;
    endfunction

    // hypotheses in candidate order, then by size index
    function void expand();
      hyps.delete();
      for (int c = 0; c < NumCand; c++) begin
        for (int z = 0; z < NumSizes; z++) begin
          ff_model_hyp h;
          if (!set.cand[c].size_mask[z]) continue;
          h = new();
          h.index = hyps.size();
          h.cand = c;
          h.size_idx = z;
          h.level = int'(set.cand[c].level);
          h.start_cce = int'(set.cand[c].start_cce);
          h.a = int'(set.size[z].a);
          h.size_valid = set.size[z].valid;
          h.code = new(h.level, h.a);
          h.valid = h.size_valid && h.code.valid && h.start_cce + h.level <= num_cce;
          foreach (h.y[i]) h.y[i] = 0;
          if (h.valid) begin
            byte e_llrs[$];
            int  depth;
            for (int i = 0; i < h.code.e; i++) e_llrs.push_back(llr[CceLlrs*h.start_cce+i]);
            ff_model_rate_recover(h.code, e_llrs, h.y);
            depth   = ff_model_min(int'(set.retries), MaxRetries);
            h.first = ff_model_decode(h.code, h.y, set.rnti, -1, depth);
          end
          hyps.push_back(h);
        end
      end
    endfunction

    function ff_record_t record(ff_model_hyp h, status_e status, int completion);
      ff_record_t r;
      r = '0;
      r.status = status;
      r.occasion = number;
      r.hyp = HypWidth'(h.index);
      r.size_idx = SizeIdxWidth'(h.size_idx);
      r.level = set.cand[h.cand].level;
      r.start_cce = set.cand[h.cand].start_cce;
      r.a = set.size[h.size_idx].a;
      r.slot = stamp.slot;
      r.symbol = stamp.symbol;
      r.cycle = CycleWidth'(completion);
      if (status inside {StatusFound, StatusFailed}) begin
        r.attempts = 4'd1;
        r.stop_bit = BitIdxWidth'(h.first.stop_bit);
      end
      if (status == StatusFound) begin
        r.rnti_idx = RntiIdxWidth'(h.first.rnti_idx);
        for (int j = 0; j < h.a; j++) r.payload[j] = h.first.payload[j];
      end
      return r;
    endfunction
  endclass

  class ff_model_events;
    bit running;
    int cycle;
    logic [OccWidth-1:0] occasion;
    bit occ_start;
    bit prep_start;
    int prep_hyp;
    ff_record_t writes[$];
    bit attempt_start;
    int hyp;
    bit decision;
    ff_model_decision_t dec;
    bit decision_free;
    bit attempt_stop;
    bit pass;
    int stop_bit;
    bit bank_release;
    bit finished;
    bit retire;
    ff_record_t retired;

    function void clear();
      running = 1'b0;
      cycle = 0;
      occ_start = 1'b0;
      prep_start = 1'b0;
      prep_hyp = 0;
      writes.delete();
      attempt_start = 1'b0;
      hyp = 0;
      decision = 1'b0;
      dec = '0;
      decision_free = 1'b0;
      attempt_stop = 1'b0;
      pass = 1'b0;
      stop_bit = 0;
      bank_release = 1'b0;
      finished = 1'b0;
      retire = 1'b0;
      retired = '0;
    endfunction
  endclass

  class ff_model_sched;
    ff_model_events ev;
    ff_model_hyp rob[$];
    longint now;

    ff_model_occasion occ;
    ff_model_hyp hyps[$];
    bit active;
    longint start_time;
    int deadline;
    int prep_next;
    int prep_earliest;
    int set_free[NumSets];
    int next_set;
    ff_model_hyp ready[$];
    bit core_busy;
    ff_model_hyp current;
    int decision_next;
    int core_next;
    int written_count;
    int last_write;
    bit any_valid;
    int bank_release_cycle;
    int finish_cycle;
    int last_retire_cycle;
    bit finish_seen;
    bit start_pending;
    longint next_auto;

    function new();
      ev = new();
      ev.clear();
      now = 0;
      active = 1'b0;
      finish_seen = 1'b1;
      start_pending = 1'b0;
      next_auto = 0;
    endfunction

    function int occasion_cycle();
      return int'(now - start_time);
    endfunction

    function bit finished_at(int x);
      if (!active) return 1'b1;
      if (hyps.size() == 0) return x >= 2;
      return written_count == hyps.size() && last_write < x;
    endfunction

    function bit can_start();
      return finished_at(occasion_cycle());
    endfunction

    function void start(ff_model_occasion o);
      if (!can_start())
        $error("model: occasion %0d started before the previous one finished", o.number);
      occ = o;
      occ.expand();
      hyps = occ.hyps;
      active = 1'b1;
      start_time = now;
      deadline = int'(occ.set.deadline);
      prep_next = 0;
      prep_earliest = 1;
      foreach (set_free[i]) set_free[i] = 0;
      next_set = 0;
      ready.delete();
      core_busy = 1'b0;
      core_next = 0;
      written_count = 0;
      last_write = -1;
      bank_release_cycle = -1;
      finish_cycle = -1;
      last_retire_cycle = -1;
      finish_seen = 1'b0;
      any_valid = 1'b0;
      foreach (hyps[i]) if (hyps[i].valid) any_valid = 1'b1;
      start_pending = 1'b1;
    endfunction

    function void write(ff_model_hyp h, status_e status, int x, int completion);
      h.record = occ.record(h, status, completion);
      h.written = 1'b1;
      h.write_cycle = x;
      h.write_time = now;
      written_count++;
      last_write = x;
      ev.writes.push_back(h.record);
    endfunction

    function void step(bit retire);
      int x;
      int counter;
      ev.clear();
      ev.occ_start = start_pending;
      start_pending = 1'b0;
      x = occasion_cycle();
      counter = ff_model_min(x, ModelCycleMax);

      if (active) begin
        ev.occasion = occ.number;
        ev.cycle = counter;
        ev.running = !finished_at(x);
        if (!ev.running && !finish_seen) begin
          ev.finished  = 1'b1;
          finish_seen  = 1'b1;
          finish_cycle = x;
        end
      end

      if (active && ev.running) begin
        // attempt end
        if (core_busy && x == current.attempt_last + 1) begin
          write(current, current.first.pass ? StatusFound : StatusFailed, x, ff_model_min(
                current.attempt_last, ModelCycleMax));
          set_free[current.set] = x;
          core_busy = 1'b0;
        end

        // dispatch
        if (!core_busy && ready.size() > 0 && ready[0].ready <= x && core_next <= x) begin
          ff_model_hyp h;
          h = ready.pop_front();
          if (counter + h.code.l_full <= deadline) begin
            core_busy = 1'b1;
            current = h;
            h.attempt_start = x;
            h.attempt_last = x + h.first.length - 1;
            decision_next = 0;
          end else begin
            write(h, StatusSkipped, x, counter);
            set_free[h.set] = x + 1;
            core_next = x + 1;
          end
        end

        // prep stage
        if (prep_next < hyps.size() && x >= prep_earliest && rob.size() < ModelRobDepth) begin
          ff_model_hyp h;
          bit taken;
          h = hyps[prep_next];
          taken = 1'b1;
          if (!h.valid) begin
            rob.push_back(h);
            write(h, StatusInvalid, x, counter);
            prep_earliest = x + 1;
          end else if (counter > deadline) begin
            rob.push_back(h);
            write(h, StatusSkipped, x, counter);
            prep_earliest = x + 1;
          end else if (set_free[next_set] <= x) begin
            rob.push_back(h);
            h.set = next_set;
            set_free[next_set] = ModelNever;
            next_set = 1 - next_set;
            h.prep_start = x;
            h.ready = x + prep_cycles(LevelWidth'(h.level));
            ready.push_back(h);
            prep_earliest = h.ready;
            ev.prep_start = 1'b1;
            ev.prep_hyp   = h.index;
          end else begin
            taken = 1'b0;
          end
          if (taken) begin
            prep_next++;
            if (prep_next == hyps.size() && any_valid) bank_release_cycle = prep_earliest - 1;
          end
        end
        if (!any_valid && x == 1) bank_release_cycle = 1;
        if (x == bank_release_cycle) ev.bank_release = 1'b1;

        // attempt in flight
        if (core_busy) begin
          int stop_cycle;
          stop_cycle = current.attempt_start + 1 + current.first.steps;
          ev.hyp = current.index;
          if (x == current.attempt_start) ev.attempt_start = 1'b1;
          if (decision_next < current.first.decisions.size() &&
              current.attempt_start + 1 + current.first.decisions[decision_next].step == x) begin
            ev.decision = 1'b1;
            ev.dec = current.first.decisions[decision_next];
            decision_next++;
          end
          if (x > stop_cycle) ev.decision_free = 1'b1;
          if (x == current.attempt_last) begin
            ev.attempt_stop = 1'b1;
            ev.pass = current.first.pass;
            ev.stop_bit = current.first.stop_bit;
          end
        end
      end

      // retire into the sink
      if (retire) begin
        if (rob.size() == 0 || !rob[0].written || rob[0].write_time >= now) begin
          $error("model: retire with no written record at the head of the reorder buffer");
        end else begin
          ff_model_hyp h;
          h = rob.pop_front();
          ev.retire = 1'b1;
          ev.retired = h.record;
          if (active && h.index == hyps.size() - 1 && h.record.occasion == occ.number)
            last_retire_cycle = x;
        end
      end
      now++;
    endfunction

    // the sink takes a record at most every ff_model_retire_gap cycles
    function bit auto_retire();
      if (rob.size() == 0 || !rob[0].written || rob[0].write_time >= now || now < next_auto)
        return 1'b0;
      next_auto = now + longint'(ff_model_retire_gap);
      return 1'b1;
    endfunction

    function void step_auto();
      step(auto_retire());
    endfunction
  endclass

  // one occasion from an empty reorder buffer; retire cycles are occasion cycles
  function automatic int ff_model_run_occasion(
      input ff_model_occasion occ, input int retire_cycles[$], input int max_cycles = 2000000);
    ff_model_sched sched;
    bit automatic_sink;
    int next;
    sched = new();
    automatic_sink = retire_cycles.size() == 0;
    next = 0;
    sched.start(occ);
    for (int x = 0; x < max_cycles; x++) begin
      bit retire;
      if (automatic_sink) retire = sched.auto_retire();
      else begin
        retire = next < retire_cycles.size() && retire_cycles[next] == x;
        if (retire) next++;
      end
      sched.step(retire);
      if (sched.finish_cycle >= 0 && (sched.rob.size() == 0 || !automatic_sink && next == retire_cycles.size()))
        return sched.finish_cycle;
    end
    $error("model: occasion %0d did not finish within %0d cycles", occ.number, max_cycles);
    return -1;
  endfunction

  class ff_model_intake;
    bit filling;
    int beats;
    bit overflow;
    logic [OccWidth-1:0] next_number;
    bit [3:0] err;
    ff_model_occasion current;
    ff_model_occasion closed[$];

    function new();
      reset();
    endfunction

    function void reset();
      filling = 1'b0;
      beats = 0;
      overflow = 1'b0;
      next_number = '0;
      err = '0;
      current = null;
      closed.delete();
    endfunction

    function void open(ff_stamp_t stamp);
      current = new();
      current.number = next_number;
      current.stamp = stamp;
      next_number++;
      beats = 0;
      overflow = 1'b0;
      filling = 1'b1;
    endfunction

    function void write(logic [TdataWidth-1:0] tdata);
      if (BeatLlrs * beats >= ModelBankLlrs) begin
        if (!overflow) begin
          err[1] = 1'b1;
          current.err[1] = 1'b1;
        end
        overflow = 1'b1;
      end else begin
        for (int i = 0; i < BeatLlrs; i++) begin
          int m;
          m = BeatLlrs * beats + i;
          if (m < ModelBankLlrs) current.llr[m] = byte'($signed(tdata[LlrInWidth*i+:LlrInWidth]));
        end
      end
      beats++;
    endfunction

    function void close();
      int whole;
      int rest;
      whole = (BeatLlrs * beats) / CceLlrs;
      rest = BeatLlrs * beats - CceLlrs * whole;
      current.num_cce = ff_model_min(NumCce, whole);
      if (rest >= BeatLlrs && whole < NumCce) begin
        err[0] = 1'b1;
        current.err[0] = 1'b1;
      end
      for (int i = CceLlrs * current.num_cce; i < ModelBankLlrs; i++) current.llr[i] = 0;
      closed.push_back(current);
      filling = 1'b0;
    endfunction

    function void push(logic [TdataWidth-1:0] tdata, bit tuser, bit tlast, ff_stamp_t stamp);
      err = '0;
      if (!filling && !tuser) begin
        err[3] = 1'b1;
        return;
      end
      if (filling && tuser) begin
        err[2] = 1'b1;
        current.err[2] = 1'b1;
        close();
      end
      if (!filling) open(stamp);
      write(tdata);
      if (tlast) close();
    endfunction
  endclass

  function automatic void ff_model_intake_run(
      input ff_model_beat_t beats[$], output ff_model_occasion occs[$], output bit [3:0] errs[$]);
    ff_model_intake intake;
    intake = new();
    errs.delete();
    foreach (beats[i]) begin
      intake.push(beats[i].tdata, beats[i].tuser, beats[i].tlast, beats[i].stamp);
      errs.push_back(intake.err);
    end
    occs = intake.closed;
  endfunction

endpackage
