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
    logic [BitIdxWidth-1:0]                bit_index;
    logic                                  split;
    logic                                  check;
    logic [NumSlots-1:0]                   slot_live;
    logic [NumSlots-1:0][SlotIdxWidth-1:0] slot_parent;
    logic [NumSlots-1:0]                   slot_bit;
    logic [NumSlots-1:0]                   slot_flag;
    pm_t [NumSlots-1:0]                    slot_pm;
    llr_t [NumSlots-1:0]                   leaf_llr;
    int                                    step;
  } ff_model_select_t;

  // why a list attempt stopped
  typedef enum int {
    ListStopNone,
    ListStopLast,
    ListStopFlagged,
    ListStopOffset
  } ff_model_list_stop_e;

  // list_stop value that turns the early stop off
  localparam pm_t ModelListStopOff = pm_t'('1);

  typedef struct packed {
    logic [TdataWidth-1:0] tdata;
    logic                  tuser;
    logic                  tlast;
    ff_stamp_t             stamp;
  } ff_model_beat_t;

  localparam int ModelSetup = 1;
  localparam int ModelDrain = 1;
  localparam int ModelRobDepth = 8;
  localparam int ModelCycleMax = (1 << CycleWidth) - 1;
  localparam int ModelBankLlrs = NumCce * CceLlrs;
  localparam int ModelNever = 32'h7fff_ffff;
  localparam int ModelPairStageMax = 5;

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

  function automatic bit ff_model_rate1(ff_model_mask_t sched, int stage, int node);
    for (int i = node << stage; i < (node + 1) << stage; i++) if (sched[i]) return 1'b0;
    return 1'b1;
  endfunction

  // a pair node is not the root, sits at stage 1 to 5 and is neither Rate-0 nor Rate-1
  function automatic bit ff_model_pair(ff_model_mask_t sched, int log_n, int stage, int node);
    if (stage < 1 || stage > ModelPairStageMax || stage >= log_n) return 1'b0;
    return !ff_model_rate0(sched, stage, node) && !ff_model_rate1(sched, stage, node);
  endfunction

  // step cycle number of every decided bit, and whether its step is absorbed, by walking the schedule
  // leaf by leaf
  function automatic void ff_model_walk(input int log_n, input ff_model_mask_t sched,
                                        output int step[NMax], output bit paired[NMax],
                                        output int num_steps);
    int n;
    int previous;
    int cycles;
    n = 1 << log_n;
    previous = -1;
    cycles = 0;
    foreach (step[i]) step[i] = 0;
    foreach (paired[i]) paired[i] = 1'b0;
    for (int i = 0; i < n; i++) begin
      int top;
      bit parent_absorbed;
      if (sched[i]) continue;
      if (previous < 0) top = log_n;
      else begin
        top = 0;
        for (int b = 0; b < log_n; b++) if ((((i ^ previous) >> b) & 1) != 0) top = b + 1;
      end

      // the first step below the common ancestor is a g step with a live left sibling or a step out
      // of the root, and is never absorbed whatever the step into the ancestor was
      parent_absorbed = 1'b0;
      for (int s = top - 1; s >= 0; s--) begin
        int node;
        bit first_out;
        bit absorbed;
        node = i >> s;
        first_out = (node & 1) == 0 || ff_model_rate0(sched, s, node ^ 1);
        absorbed = ff_model_pair(sched, log_n, s + 1, node >> 1) && first_out && !parent_absorbed;
        if (!absorbed) cycles += ((1 << s) + NumPe - 1) / NumPe;
        parent_absorbed = absorbed;
      end
      step[i]   = cycles;
      paired[i] = parent_absorbed;
      previous  = i;
    end
    num_steps = cycles;
  endfunction

  // largest node that starts at leaf i and covers only leaves of the schedule mask, -1 for none
  function automatic int ff_model_rate0_stage(ff_model_mask_t sched, int log_n, int i);
    int stage;
    if (!sched[i]) return -1;
    for (stage = 0; stage < log_n; stage++) begin
      if ((i & ((2 << stage) - 1)) != 0) break;
      if (!ff_model_rate0(sched, stage + 1, i >> (stage + 1))) break;
    end
    return stage;
  endfunction

  // list mode: step cycle number of the cycle in which each list leaf up to last_leaf is decided,
  // and the step cycles up to the second selection cycle of last_leaf
  function automatic void ff_model_list_walk(input int log_n, input ff_model_mask_t sched,
                                             input int last_leaf, output int list_step[NMax],
                                             output int num_steps);
    int previous;
    int cycles;
    int i;
    previous = -1;
    cycles   = 0;
    foreach (list_step[j]) list_step[j] = 0;
    i = 0;
    while (i <= last_leaf) begin
      int stage;
      int top;
      stage = sched[i] ? ff_model_rate0_stage(sched, log_n, i) : 0;

      // rate-0 nodes before the first list leaf are skipped
      if (sched[i] && previous < 0) begin
        i += 1 << stage;
        continue;
      end
      if (previous < 0) top = log_n;
      else begin
        top = 0;
        for (int b = 0; b < log_n; b++) if ((((i ^ previous) >> b) & 1) != 0) top = b + 1;
      end

      // all 64 elements on slot 0 up to the first list leaf, eight a slot after it
      for (int s = top - 1; s >= stage; s--) begin
        if (previous < 0) cycles += ((1 << s) + NumPe - 1) / NumPe;
        else cycles += ((1 << s) + SlotPe - 1) / SlotPe;
      end
      if (!sched[i]) begin
        list_step[i] = cycles;
        cycles += SelectCycles;
      end
      previous = i;
      i += 1 << stage;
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
    bit paired[NMax];
    int num_steps;
    int l_full;

    // list mode
    int b0;
    int list_step[NMax];
    int list_num_steps;
    int l_full_list;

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
      foreach (paired[i]) paired[i] = 1'b0;
      prefrozen = '0;
      frozen = '0;
      sched = '0;
      crc_ones = '0;
      num_steps = 0;
      l_full = 0;
      b0 = -1;
      foreach (list_step[i]) list_step[i] = 0;
      list_num_steps = 0;
      l_full_list = 0;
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

      ff_model_walk(log_n, sched, step, paired, num_steps);
      l_full = ModelSetup + step[info_bits[info_bits.size()-1]] + ModelDrain;

      for (int i = n - 1; i >= 0; i--) if (!sched[i]) b0 = i;
      ff_model_list_walk(log_n, sched, info_bits[info_bits.size()-1], list_step, list_num_steps);
      l_full_list = ModelSetup + list_num_steps + ModelDrain;
    endfunction

    function int full(mode_e dec_mode);
      return dec_mode == ModeList ? l_full_list : l_full;
    endfunction

    // list attempt stopping at list leaf stop_bit
    function int list_length(int stop_bit);
      return ModelSetup + list_step[stop_bit] + SelectCycles + ModelDrain;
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

    // list mode
    mode_e mode;
    ff_model_select_t selects[$];
    int winner;
    pm_t list_stop;
    ff_model_list_stop_e stop_reason;

    // filled by the scheduler
    int retry;
    int core;
    int ready_cycle;
    int start_cycle;
    int last_cycle;
    bit aborted;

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
      mode = ModeFlip;
      winner = -1;
      list_stop = ListStopReset;
      stop_reason = ListStopNone;
      retry = 0;
      core = 0;
      ready_cycle = -1;
      start_cycle = -1;
      last_cycle = -1;
      aborted = 1'b0;
    endfunction

    // cycle of step cycle q, counted from 1
    function int decision_cycle(int q);
      return start_cycle + ModelSetup + q - 1;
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

  // slots of a list attempt, apart from their node LLRs and partial sums
  typedef struct {
    int live;
    int pm[NumSlots];
    bit flag[NumSlots];
    bit [CrcLen-1:0] syndrome[NumSlots];
    bit [NumRnti-1:0] mask[NumSlots];
    bit [AMax-1:0] payload[NumSlots];
  } ff_model_slots_t;

  // slot 0 alone, as at the start of a list attempt
  function automatic void ff_model_list_start(
      input ff_model_code code, input ff_rnti_t [NumRnti-1:0] rnti, output ff_model_slots_t slots);
    slots.live = 1;
    for (int p = 0; p < NumSlots; p++) begin
      slots.pm[p] = 0;
      slots.flag[p] = 1'b0;
      slots.syndrome[p] = code.crc_ones;
      slots.mask[p] = '0;
      for (int r = 0; r < NumRnti; r++) slots.mask[p][r] = rnti[r].enable;
      slots.payload[p] = '0;
    end
  endfunction

  // list leaf in the frozen set: 0 in every slot, with its penalty
  function automatic void ff_model_list_frozen(
      input int lambda[NumSlots], inout ff_model_slots_t slots, output bit value[NumSlots]);
    for (int p = 0; p < NumSlots; p++) value[p] = 1'b0;
    for (int p = 0; p < slots.live; p++) slots.pm[p] += ff_model_max(0, -lambda[p]);
  endfunction

  // split on payload bit a_role (role < a) or plain CRC bit role - a: both children of every slot,
  // ranked by path metric and then candidate index, whatever the flags
  function automatic void ff_model_list_split(
      input int a, input int role, input int lambda[NumSlots], inout ff_model_slots_t slots,
      output int parent[NumSlots], output bit value[NumSlots]);
    int cand_pm[2*NumSlots];
    bit cand_flag[2*NumSlots];
    bit [CrcLen-1:0] cand_syndrome[2*NumSlots];
    bit [AMax-1:0] cand_payload[2*NumSlots];
    int live;

    if (role >= a + int'(CrcPlainBits))
      $fatal(1, "list split on CRC bit %0d, which is a check", role - a);
    live = slots.live;
    for (int p = 0; p < live; p++) begin
      for (int d = 0; d < 2; d++) begin
        int c;
        bit fail;
        c = 2 * p + d;
        cand_pm[c] = slots.pm[p] + ((d != 0) != (lambda[p] < 0) ? ff_model_abs(lambda[p]) : 0);
        cand_syndrome[c] = slots.syndrome[p];
        cand_payload[c] = slots.payload[p];
        fail = 1'b0;
        if (role < a) begin
          cand_payload[c][role] = d[0];
          if (d != 0) cand_syndrome[c] ^= FF_CRC_COL[a+23-role];
        end else fail = slots.syndrome[p][role-a] ^ d[0];
        cand_flag[c] = slots.flag[p] | fail;
      end
    end

    slots.live = ff_model_min(NumSlots, 2 * live);
    for (int r = 0; r < NumSlots; r++) begin
      parent[r] = r;
      value[r]  = 1'b0;
    end
    begin
      bit [NumRnti-1:0] old_mask[NumSlots];
      old_mask = slots.mask;
      for (int c = 0; c < 2 * live; c++) begin
        int rank;
        rank = 0;
        for (int o = 0; o < 2 * live; o++)
        if (cand_pm[o] < cand_pm[c] || (cand_pm[o] == cand_pm[c] && o < c)) rank++;
        if (rank >= NumSlots) continue;
        parent[rank] = c / 2;
        value[rank] = c[0];
        slots.pm[rank] = cand_pm[c];
        slots.flag[rank] = cand_flag[c];
        slots.syndrome[rank] = cand_syndrome[c];
        slots.mask[rank] = old_mask[c/2];
        slots.payload[rank] = cand_payload[c];
      end
    end
  endfunction

  // check of CRC bit crc_bit >= 8: every slot keeps its own hard decision at no cost and stays in
  // place, and is flagged when its RNTI mask empties
  function automatic void ff_model_list_check(
      input int crc_bit, input ff_rnti_t [NumRnti-1:0] rnti, input int lambda[NumSlots],
      inout ff_model_slots_t slots, output bit value[NumSlots]);
    if (crc_bit < int'(CrcPlainBits) || crc_bit >= CrcLen)
      $fatal(1, "list check on CRC bit %0d", crc_bit);
    for (int p = 0; p < NumSlots; p++) value[p] = 1'b0;
    for (int p = 0; p < slots.live; p++) begin
      bit parity;
      value[p] = lambda[p] < 0;
      parity   = slots.syndrome[p][crc_bit] ^ value[p];
      for (int r = 0; r < NumRnti; r++)
      if (rnti[r].rnti[15-(crc_bit-int'(CrcPlainBits))] != parity) slots.mask[p][r] = 1'b0;
      if (slots.mask[p] == '0) slots.flag[p] = 1'b1;
    end
  endfunction

  // unflagged slot with the smallest PM, ties to the lowest slot, or -1 when every slot is flagged
  function automatic int ff_model_list_best(input ff_model_slots_t slots);
    int best;
    best = -1;
    for (int p = 0; p < slots.live; p++)
    if (!slots.flag[p] && (best < 0 || slots.pm[p] < slots.pm[best])) best = p;
    return best;
  endfunction

  // early stop after the selection of a split or a check at bit index b
  function automatic bit ff_model_list_stops(input ff_model_slots_t slots, input int b,
                                             input pm_t list_stop);
    int best;
    best = ff_model_list_best(slots);
    return best < 0 || slots.pm[best] > b + int'(list_stop);
  endfunction

  // slot fields of a selection
  function automatic void ff_model_list_fields(
      input ff_model_slots_t slots, input int parent[NumSlots], input bit value[NumSlots],
      inout ff_model_select_t sel);
    sel.slot_live = '0;
    sel.slot_parent = '0;
    sel.slot_bit = '0;
    sel.slot_flag = '0;
    sel.slot_pm = '0;
    for (int r = 0; r < slots.live; r++) begin
      sel.slot_live[r] = 1'b1;
      sel.slot_parent[r] = SlotIdxWidth'(parent[r]);
      sel.slot_bit[r] = value[r];
      sel.slot_flag[r] = slots.flag[r];
      sel.slot_pm[r] = pm_t'(slots.pm[r]);
    end
  endfunction

  // one list attempt of CA-SCL with eight slots: splits on payload and plain CRC bits, with failing
  // children flagged and kept, and checks on the CRC bits that the RNTI scrambles
  function automatic ff_model_attempt ff_model_decode_list(
      input ff_model_code code, input ff_model_llrs_t y, input ff_rnti_t [NumRnti-1:0] rnti,
      input pm_t list_stop = ListStopReset);
    ff_model_attempt at;
    int alpha[NumSlots][LogNMax+1][NMax];
    bit left_sums[NumSlots][LogNMax+1][NMax];
    ff_model_slots_t slots;
    int info_count;
    int penalty_from;
    ff_model_llrs_t root;
    int n;
    int log_n;

    at = new();
    at.mode = ModeList;
    at.list_stop = list_stop;
    n = code.n;
    log_n = code.log_n;
    if (!code.valid) return at;

    ff_model_root(code, y, root);
    for (int i = 0; i < n; i++) alpha[0][log_n][i] = int'(root[i]);
    ff_model_list_start(code, rnti, slots);
    info_count   = 0;

    // leaves of rate-0 nodes before this index are skipped without a penalty
    penalty_from = code.b0;

    for (int i = 0; i < n; i++) begin
      int top;
      int lambda[NumSlots];
      int stage;
      bit list_leaf;
      bit value[NumSlots];

      if (i == 0) top = log_n;
      else begin
        top = 1;
        while (((i >> (top - 1)) & 1) == 0) top++;
      end
      for (int p = 0; p < NumSlots; p++) begin
        lambda[p] = 0;
        value[p]  = 1'b0;
      end
      for (int p = 0; p < slots.live; p++) begin
        for (int s = top; s >= 1; s--) begin
          int half;
          half = 1 << (s - 1);
          for (int m = 0; m < half; m++) begin
            int x;
            int z;
            x = alpha[p][s][m];
            z = alpha[p][s][m+half];
            if (s == top && i != 0) begin
              alpha[p][s-1][m] = left_sums[p][s-1][m] ? ff_model_sat(z - x) : ff_model_sat(z + x);
            end else begin
              int magnitude;
              magnitude = ff_model_min(ff_model_abs(x), ff_model_abs(z));
              alpha[p][s-1][m] = ((x < 0) != (z < 0)) ? -magnitude : magnitude;
            end
          end
        end
        lambda[p] = alpha[p][0][0];
      end

      // the step into a rate-0 node after the first list leaf, with its penalty
      stage = ff_model_rate0_stage(code.sched, log_n, i);
      if (stage >= 0 && i > penalty_from) begin
        for (int p = 0; p < slots.live; p++)
        for (int m = 0; m < (1 << stage); m++) slots.pm[p] += ff_model_max(0, -alpha[p][stage][m]);
        penalty_from = i + (1 << stage) - 1;
      end

      list_leaf = !code.sched[i];
      if (list_leaf) begin
        ff_model_select_t sel;
        int parent[NumSlots];
        sel = '0;
        sel.bit_index = BitIdxWidth'(i);
        sel.step = code.list_step[i] + SelectCycles;
        for (int p = 0; p < slots.live; p++) sel.leaf_llr[p] = llr_t'(lambda[p]);
        for (int p = 0; p < NumSlots; p++) parent[p] = p;

        if (code.frozen[i]) ff_model_list_frozen(lambda, slots, value);
        else begin
          int role;
          role = code.role[i];
          sel.split = 1'b1;
          sel.check = role >= code.a + int'(CrcPlainBits);
          if (sel.check) ff_model_list_check(role - code.a, rnti, lambda, slots, value);
          else begin
            int new_alpha[NumSlots][LogNMax+1][NMax];
            bit new_sums [NumSlots][LogNMax+1][NMax];
            ff_model_list_split(code.a, role, lambda, slots, parent, value);
            for (int r = 0; r < slots.live; r++) begin
              new_alpha[r] = alpha[parent[r]];
              new_sums[r]  = left_sums[parent[r]];
            end
            for (int r = 0; r < slots.live; r++) begin
              alpha[r] = new_alpha[r];
              left_sums[r] = new_sums[r];
            end
          end
          info_count++;
        end
        ff_model_list_fields(slots, parent, value, sel);
        at.selects.push_back(sel);
      end

      // partial sums of every live slot
      for (int p = 0; p < slots.live; p++) begin
        bit node_sums[NMax];
        int width;
        node_sums[0] = value[p];
        width = 1;
        for (int s = 0; s < log_n; s++) begin
          if (((i >> s) & 1) == 0) begin
            for (int m = 0; m < width; m++) left_sums[p][s][m] = node_sums[m];
            break;
          end
          for (int m = 0; m < width; m++) begin
            node_sums[m+width] = node_sums[m];
            node_sums[m] = left_sums[p][s][m] ^ node_sums[m];
          end
          width = 2 * width;
        end
      end

      // stop after the selection of a split or a check
      if (list_leaf && !code.frozen[i]) begin
        int best;
        bit stops;
        best  = ff_model_list_best(slots);
        stops = ff_model_list_stops(slots, i, list_stop);
        if (stops || info_count == code.k) begin
          at.stop_bit = i;
          at.steps = code.list_step[i] + SelectCycles;
          at.length = ModelSetup + at.steps + ModelDrain;
          at.pass = !stops;
          at.stop_reason = best < 0 ? ListStopFlagged : stops ? ListStopOffset : ListStopLast;
          if (at.pass) begin
            at.winner = best;
            at.rnti_mask = slots.mask[best];
            for (int r = NumRnti - 1; r >= 0; r--) if (at.rnti_mask[r]) at.rnti_idx = r;
            at.payload = slots.payload[best];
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
    mode_e mode;
    int l_full;
    ff_model_code code;
    ff_model_llrs_t y;
    ff_model_attempt first;
    ff_model_attempt attempts[$];
    status_e outcome;

    int made;
    int core;
    int set;
    int prep_start;
    int ready;
    int pending_ready;
    int attempt_start;
    int attempt_last;
    int write_cycle;
    longint write_time;
    bit written;
    ff_record_t record;
    ff_record_t sink_record;

    function new();
      outcome = StatusNone;
      mode = ModeFlip;
      l_full = 0;
      made = 0;
      core = 0;
      set = 0;
      prep_start = -1;
      ready = -1;
      pending_ready = -1;
      attempt_start = -1;
      attempt_last = -1;
      write_cycle = -1;
      write_time = -1;
      written = 1'b0;
      record = '0;
      sink_record = '0;
    endfunction

    // first attempt, then retry j with list entry j up to a pass, T retries or the end of the list
    function void plan(ff_rnti_t [NumRnti-1:0] rnti, int depth, pm_t list_stop);
      attempts.delete();

      // a list hypothesis has one attempt
      if (mode == ModeList) begin
        first = ff_model_decode_list(code, y, rnti, list_stop);
        attempts.push_back(first);
        outcome = first.pass ? StatusFound : StatusFailed;
        return;
      end

      first = ff_model_decode(code, y, rnti, -1, depth);
      attempts.push_back(first);
      outcome = first.pass ? StatusFound : StatusFailed;

      // the list never holds more than T entries
      for (int j = 1; j <= first.flip_idx.size() && outcome == StatusFailed; j++) begin
        ff_model_attempt at;
        at = ff_model_decode(code, y, rnti, first.flip_idx[j-1], 0);
        at.retry = j;
        attempts.push_back(at);
        if (at.pass) outcome = StatusFound;
      end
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

    function int retries();
      return ff_model_min(int'(set.retries), MaxRetries);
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
          h.mode = set.mode;
          h.l_full = h.code.full(set.mode);
          h.valid = h.size_valid && h.code.valid && h.start_cce + h.level <= num_cce;
          foreach (h.y[i]) h.y[i] = 0;
          if (h.valid) begin
            byte e_llrs[$];
            for (int i = 0; i < h.code.e; i++) e_llrs.push_back(llr[CceLlrs*h.start_cce+i]);
            ff_model_rate_recover(h.code, e_llrs, h.y);
            h.plan(set.rnti, retries(), set.list_stop);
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
      if (status inside {StatusFound, StatusFailed, StatusRetriesCut} && h.attempts.size() != 0)
      begin
        ff_model_attempt last;
        int count;

        // a caller outside the scheduler gets the first attempt
        count = h.made == 0 ? 1 : ff_model_min(h.made, h.attempts.size());
        last = h.attempts[count-1];
        r.attempts = 4'(count);
        r.stop_bit = BitIdxWidth'(last.stop_bit);
        if (last.flip_bit > 0) r.flip_bit = BitIdxWidth'(last.flip_bit);
        if (status == StatusFound) begin
          r.rnti_idx = RntiIdxWidth'(last.rnti_idx);
          for (int j = 0; j < h.a; j++) r.payload[j] = last.payload[j];
        end
      end
      return r;
    endfunction
  endclass

  // duplicate check between the reorder buffer and the sink
  class ff_model_dup;
    int entries;
    ff_record_t kept[$];

    function new(int entries = 16);
      this.entries = entries;
      reset();
    endfunction

    function void reset();
      kept.delete();
    endfunction

    function bit overlaps(ff_record_t x, ff_record_t y);
      int x_first;
      int y_first;
      x_first = int'(x.start_cce);
      y_first = int'(y.start_cce);
      return x_first <= y_first + int'(y.level) - 1 && y_first <= x_first + int'(x.level) - 1;
    endfunction

    // hypothesis 0 starts every occasion that has records, and occasion numbers repeat
    function ff_record_t apply(ff_record_t r);
      if (r.hyp == 0) kept.delete();
      if (r.status != StatusFound) return r;

      foreach (kept[i]) begin
        if (kept[i].size_idx == r.size_idx && kept[i].rnti_idx == r.rnti_idx &&
            kept[i].payload == r.payload && kept[i].level != r.level && overlaps(
                kept[i], r
            )) begin
          r.status   = StatusDuplicate;
          r.kept_hyp = kept[i].hyp;
          return r;
        end
      end
      if (kept.size() >= entries) begin
        r.unchecked = 1'b1;
        return r;
      end
      kept.push_back(r);
      return r;
    endfunction
  endclass

  typedef struct {
    bit busy;
    int hyp;
    int retry;
    bit attempt_start;
    bit decision;
    ff_model_decision_t dec;
    bit decision_free;
    bit attempt_stop;
    bit pass;
    int stop_bit;
    bit attempt_abort;
    bit list;
    bit select;
    ff_model_select_t sel;
  } ff_model_core_events_t;

  class ff_model_events;
    bit running;
    int cycle;
    logic [OccWidth-1:0] occasion;
    bit occ_start;
    bit occ_abort;
    bit prep_start;
    int prep_hyp;
    int prep_core;
    int prep_set;
    ff_record_t writes[$];
    bit record_write;
    int record_hyp;
    ff_model_core_events_t core[MaxCores];
    bit bank_release;
    bit finished;
    bit retire;
    ff_record_t retired;
    ff_record_t retired_rob;

    // core 0
    bit attempt_start;
    int hyp;
    int retry;
    bit decision;
    ff_model_decision_t dec;
    bit decision_free;
    bit attempt_stop;
    bit pass;
    int stop_bit;
    bit attempt_abort;
    bit select;
    ff_model_select_t sel;

    function void clear();
      running = 1'b0;
      cycle = 0;
      occ_start = 1'b0;
      occ_abort = 1'b0;
      prep_start = 1'b0;
      prep_hyp = 0;
      prep_core = 0;
      prep_set = 0;
      writes.delete();
      record_write = 1'b0;
      record_hyp   = 0;
      foreach (core[c]) begin
        core[c].busy = 1'b0;
        core[c].hyp = 0;
        core[c].retry = 0;
        core[c].attempt_start = 1'b0;
        core[c].decision = 1'b0;
        core[c].dec = '0;
        core[c].decision_free = 1'b0;
        core[c].attempt_stop = 1'b0;
        core[c].pass = 1'b0;
        core[c].stop_bit = 0;
        core[c].attempt_abort = 1'b0;
        core[c].list = 1'b0;
        core[c].select = 1'b0;
        core[c].sel = '0;
      end
      bank_release = 1'b0;
      finished = 1'b0;
      retire = 1'b0;
      retired = '0;
      retired_rob = '0;
      mirror();
    endfunction

    function void mirror();
      attempt_start = core[0].attempt_start;
      hyp = core[0].hyp;
      retry = core[0].retry;
      decision = core[0].decision;
      dec = core[0].dec;
      decision_free = core[0].decision_free;
      attempt_stop = core[0].attempt_stop;
      pass = core[0].pass;
      stop_bit = core[0].stop_bit;
      attempt_abort = core[0].attempt_abort;
      select = core[0].select;
      sel = core[0].sel;
    endfunction
  endclass

  class ff_model_sched;
    int num_cores;
    ff_model_events ev;
    ff_model_dup dup;
    ff_model_hyp rob[$];
    longint now;

    ff_model_occasion occ;
    ff_model_hyp hyps[$];
    bit active;
    longint start_time;
    int deadline;
    int prep_next;
    int prep_earliest;
    int release_plan;
    bit released;
    bit any_valid;
    int written_count;
    int last_write;

    // input sets and cores
    ff_model_hyp holder[MaxCores][NumSets];
    int set_free[MaxCores][NumSets];
    bit core_busy[MaxCores];
    int core_next[MaxCores];
    ff_model_hyp current[MaxCores];
    ff_model_attempt running[MaxCores];
    int decision_next[MaxCores];

    // abort
    bit aborting;
    longint abort_time;
    ff_model_occasion abort_target;

    int abort_cycle;
    int bank_release_cycle;
    int finish_cycle;
    int last_retire_cycle;
    bit finish_seen;
    bit start_pending;
    longint next_auto;

    // records of this cycle in the monitor's order, and the unshown ABORTED ones of ta
    ff_record_t attempt_writes[$];
    ff_record_t dispatch_writes[$];
    ff_record_t prep_writes[$];
    ff_record_t hidden_writes[$];

    function new(int num_cores = 1);
      this.num_cores = ff_model_max(1, ff_model_min(num_cores, MaxCores));
      ev = new();
      ev.clear();
      dup = new(16);
      now = 0;
      active = 1'b0;
      aborting = 1'b0;
      abort_time = -1;
      abort_target = null;
      abort_cycle = -1;
      bank_release_cycle = -1;
      finish_cycle = -1;
      last_retire_cycle = -1;
      finish_seen = 1'b1;
      start_pending = 1'b0;
      next_auto = 0;
      clear_units();
    endfunction

    function void clear_units();
      for (int c = 0; c < MaxCores; c++) begin
        for (int s = 0; s < NumSets; s++) begin
          holder[c][s]   = null;
          set_free[c][s] = 0;
        end
        core_busy[c] = 1'b0;
        core_next[c] = 0;
        current[c] = null;
        running[c] = null;
        decision_next[c] = 0;
      end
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
      release_plan = -1;
      released = 1'b0;
      clear_units();
      aborting = 1'b0;
      abort_cycle = -1;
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

    // an ABORT write in this cycle, before step()
    function bit abort(logic [OccWidth-1:0] occasion);
      if (!active || occ.number != occasion || start_time >= now) return 1'b0;
      if (finished_at(occasion_cycle())) return 1'b0;
      if (aborting || (abort_time >= 0 && abort_target == occ)) return 1'b1;
      abort_time   = now + longint'(AbortLatency);
      abort_target = occ;
      return 1'b1;
    endfunction

    function void write(ff_model_hyp h, status_e status, int x, int completion,
                        ref ff_record_t queue[$]);
      h.record = occ.record(h, status, completion);
      h.written = 1'b1;
      h.write_cycle = x;
      h.write_time = now;
      written_count++;
      last_write = x;
      queue.push_back(h.record);
    endfunction

    function void release_bank(int x);
      if (released) return;
      released = 1'b1;
      bank_release_cycle = x;
      ev.bank_release = 1'b1;
    endfunction

    function void free_set(ff_model_hyp h, int from);
      holder[h.core][h.set] = null;
      set_free[h.core][h.set] = from;
      h.pending_ready = -1;
    endfunction

    function bit set_is_free(int c, int s, int x);
      return holder[c][s] == null && set_free[c][s] <= x;
    endfunction

    // list mode: a prep of length cycles into a free set of core c in cycle x ends no earlier than
    // the latest last cycle of an attempt running from the core's other set
    function bit late_prep_ok(int c, int x, int cycles);
      for (int s = 0; s < NumSets; s++) begin
        ff_model_hyp other;
        if (!set_is_free(c, s, x)) continue;
        other = holder[c][1-s];
        if (set_is_free(c, 1 - s, x)) return 1'b1;
        if (other != null && other.attempt_start >= 0 && other.attempt_start < x &&
            x + cycles >= other.attempt_start + other.l_full)
          return 1'b1;
      end
      return 1'b0;
    endfunction

    // the attempt whose last cycle was x - 1
    function void attempt_end(int c, int x);
      ff_model_hyp h;
      ff_model_attempt at;
      h = current[c];
      at = running[c];
      core_busy[c] = 1'b0;
      if (at.pass) begin
        write(h, StatusFound, x, ff_model_min(at.last_cycle, ModelCycleMax), attempt_writes);
        free_set(h, x);
      end else if (h.made < h.attempts.size()) begin
        h.pending_ready = x;
      end else begin
        write(h, StatusFailed, x, ff_model_min(at.last_cycle, ModelCycleMax), attempt_writes);
        free_set(h, x);
      end
    endfunction

    function void take_abort(int x, int counter);
      aborting = 1'b1;
      abort_cycle = x;
      ev.occ_abort = 1'b1;
      for (int c = 0; c < num_cores; c++) begin
        if (core_busy[c]) begin
          running[c].aborted = 1'b1;
          running[c].last_cycle = x;
          current[c].attempt_last = x;
          core_busy[c] = 1'b0;
          ev.core[c].busy = 1'b1;
          ev.core[c].hyp = current[c].index;
          ev.core[c].retry = running[c].retry;
          ev.core[c].attempt_abort = 1'b1;
          ev.core[c].list = running[c].mode == ModeList;
          ev.core[c].decision_free = running[c].mode != ModeList;
        end
        core_next[c] = x + 1;
      end
      foreach (hyps[i]) begin
        ff_model_hyp h;
        h = hyps[i];
        if (h.written || holder[h.core][h.set] != h) continue;
        write(h, StatusAborted, x, counter, hidden_writes);
        free_set(h, x + 1);
      end

      // a prep in flight ends in ta
      if (prep_earliest > x) prep_earliest = x + 1;
      release_bank(x);
    endfunction

    function void dispatch(int c, int x, int counter);
      ff_model_hyp h;
      if (core_busy[c] || core_next[c] > x) return;
      h = null;
      for (int s = 0; s < NumSets; s++) begin
        ff_model_hyp candidate;
        candidate = holder[c][s];
        if (candidate == null || candidate.pending_ready < 0 || candidate.pending_ready > x)
          continue;
        if (h == null || candidate.pending_ready < h.pending_ready ||
            (candidate.pending_ready == h.pending_ready && candidate.index < h.index))
          h = candidate;
      end
      if (h == null) return;

      if (longint'(x) + longint'(h.l_full) <= longint'(deadline)) begin
        ff_model_attempt at;
        at = h.attempts[h.made];
        at.core = c;
        at.ready_cycle = h.pending_ready;
        at.start_cycle = x;
        at.last_cycle = x + at.length - 1;
        if (h.made == 0) h.attempt_start = x;
        h.attempt_last = at.last_cycle;
        h.made++;
        h.pending_ready = -1;
        core_busy[c] = 1'b1;
        current[c] = h;
        running[c] = at;
        decision_next[c] = 0;
      end else begin
        write(h, h.made == 0 ? StatusSkipped : StatusRetriesCut, x, counter, dispatch_writes);
        free_set(h, x + 1);
        core_next[c] = x + 1;
      end
    endfunction

    function void prep(int x, int counter);
      ff_model_hyp h;
      if (prep_next >= hyps.size() || x < prep_earliest || rob.size() >= ModelRobDepth) return;
      h = hyps[prep_next];
      if (aborting) begin
        write(h, StatusAborted, x, counter, prep_writes);
        prep_earliest = x + 1;
      end else if (!h.valid) begin
        write(h, StatusInvalid, x, counter, prep_writes);
        prep_earliest = x + 1;
      end else if (counter > deadline) begin
        write(h, StatusSkipped, x, counter, prep_writes);
        prep_earliest = x + 1;
      end else begin
        int best_core;
        int best_free;
        best_core = -1;
        best_free = 0;
        for (int c = 0; c < num_cores; c++) begin
          int free_sets;
          free_sets = 0;
          for (int s = 0; s < NumSets; s++) free_sets += set_is_free(c, s, x);
          if (h.mode == ModeList && !late_prep_ok(c, x, int'(prep_cycles(LevelWidth'(h.level)))))
            continue;
          if (free_sets > best_free) begin
            best_core = c;
            best_free = free_sets;
          end
        end
        if (best_core < 0) return;
        h.core = best_core;
        h.set = set_is_free(best_core, 0, x) ? 0 : 1;
        holder[h.core][h.set] = h;
        set_free[h.core][h.set] = ModelNever;
        h.prep_start = x;
        h.ready = x + prep_cycles(LevelWidth'(h.level));
        h.pending_ready = h.ready;
        prep_earliest = h.ready;
        ev.prep_start = 1'b1;
        ev.prep_hyp = h.index;
        ev.prep_core = h.core;
        ev.prep_set = h.set;
      end
      rob.push_back(h);
      prep_next++;
      if (prep_next == hyps.size()) release_plan = prep_earliest - 1;
    endfunction

    function void core_events(int c, int x);
      ff_model_attempt at;
      if (!core_busy[c]) return;
      at = running[c];
      ev.core[c].busy = 1'b1;
      ev.core[c].hyp = current[c].index;
      ev.core[c].retry = at.retry;
      if (x == at.start_cycle) ev.core[c].attempt_start = 1'b1;
      if (at.mode == ModeList) begin
        ev.core[c].list = 1'b1;
        if (decision_next[c] < at.selects.size() && at.decision_cycle(
                at.selects[decision_next[c]].step
            ) == x) begin
          ev.core[c].select = 1'b1;
          ev.core[c].sel = at.selects[decision_next[c]];
          decision_next[c]++;
        end
      end else if (decision_next[c] < at.decisions.size()) begin
        ff_model_decision_t upcoming;
        upcoming = at.decisions[decision_next[c]];
        if (at.decision_cycle(upcoming.step) == x) begin
          ev.core[c].decision = 1'b1;
          ev.core[c].dec = upcoming;
          decision_next[c]++;
        end
      end
      if (at.mode != ModeList && x > at.decision_cycle(at.steps)) ev.core[c].decision_free = 1'b1;
      if (x == at.last_cycle) begin
        ev.core[c].attempt_stop = 1'b1;
        ev.core[c].pass = at.pass;
        ev.core[c].stop_bit = at.stop_bit;
      end
    endfunction

    function void step(bit retire);
      int x;
      int counter;
      ev.clear();
      attempt_writes.delete();
      dispatch_writes.delete();
      prep_writes.delete();
      hidden_writes.delete();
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
        for (int c = 0; c < num_cores; c++)
        if (core_busy[c] && x == running[c].last_cycle + 1) attempt_end(c, x);

        if (abort_time == now && abort_target == occ && !aborting) take_abort(x, counter);

        if (!aborting) for (int c = 0; c < num_cores; c++) dispatch(c, x, counter);

        prep(x, counter);

        if (!any_valid && x == 1) release_bank(x);
        if (x == release_plan) release_bank(x);

        for (int c = 0; c < num_cores; c++) core_events(c, x);
      end
      if (abort_time == now) begin
        abort_time   = -1;
        abort_target = null;
      end

      // retire into the duplicate check
      if (retire) begin
        if (rob.size() == 0 || !rob[0].written || rob[0].write_time >= now) begin
          $error("model: retire with no written record at the head of the reorder buffer");
        end else begin
          ff_model_hyp h;
          h = rob.pop_front();
          ev.retire = 1'b1;
          ev.retired_rob = h.record;
          ev.retired = dup.apply(h.record);
          h.sink_record = ev.retired;
          if (active && hyps.size() != 0 && h == hyps[hyps.size()-1]) last_retire_cycle = x;
        end
      end

      foreach (attempt_writes[i]) ev.writes.push_back(attempt_writes[i]);
      foreach (dispatch_writes[i]) ev.writes.push_back(dispatch_writes[i]);
      foreach (prep_writes[i]) ev.writes.push_back(prep_writes[i]);
      ev.record_write = ev.writes.size() != 0;
      if (ev.record_write) ev.record_hyp = int'(ev.writes[0].hyp);
      foreach (hidden_writes[i]) ev.writes.push_back(hidden_writes[i]);
      ev.mirror();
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

  // duplicate check and sink timing, predicted from the sink's port events
  localparam logic [11:0] ModelWindowBase = 12'h200;
  localparam int ModelFifoRecords = 32;
  localparam int ModelRingStaged = 2;

  class ff_model_sink;
    bit ring;
    longint now;

    // duplicate check: one record, offered from the second cycle after its retire
    bit dup_full;
    longint dup_offer;
    int takes;

    // fifo writer and level, and the level as a register read in its setup cycle returns it
    int level;
    bit writer_full;
    int words;
    bit apb_setup;
    int setup_level;

    // ring staging and the responses discarded after an error
    int staged;
    int discard;
    longint issued;
    longint responses;
    bit aw_pending;

    function new(bit ring = 1'b0);
      this.ring = ring;
      now = 0;
      dup_full = 1'b0;
      dup_offer = 0;
      takes = 0;
      level = 0;
      writer_full = 1'b0;
      words = 0;
      apb_setup = 1'b0;
      setup_level = 0;
      staged = 0;
      discard = 0;
      issued = 0;
      responses = 0;
      aw_pending = 1'b0;
    endfunction

    // the reorder buffer's head may retire in this cycle
    function bit retire_due(ff_model_sched sched);
      return !dup_full && sched.rob.size() != 0 && sched.rob[0].written &&
          sched.rob[0].write_time < sched.now;
    endfunction

    // first access cycle of a window read, in which the read is served ahead of the writer
    function bit window_first(ff_apb_req_t req);
      return apb_setup && req.psel === 1'b1 && req.penable === 1'b1 && req.pwrite === 1'b0 &&
          req.paddr[11:5] == ModelWindowBase[11:5];
    endfunction

    function bit can_take();
      if (ring) return staged < ModelRingStaged;
      return !writer_full;
    endfunction

    function void fifo_cycle(ff_apb_req_t req);
      bit read;
      bit complete;
      bit pop;
      read = window_first(req);
      complete = 1'b0;
      if (writer_full && level < ModelFifoRecords && !read) begin
        words++;
        if (words == RecordWords) begin
          complete = 1'b1;
          writer_full = 1'b0;
        end
      end
      pop = read && req.paddr[4:2] == 3'd7 && level != 0;
      level += int'(complete) - int'(pop);
    endfunction

    function void ring_cycle(ff_axi_req_t req, ff_axi_rsp_t rsp);
      if (req.aw_valid === 1'b1 && !aw_pending) issued++;
      aw_pending = req.aw_valid === 1'b1 && rsp.aw_ready !== 1'b1;
      if (req.b_ready === 1'b1 && rsp.b_valid === 1'b1) begin
        if (discard != 0) discard--;
        else if (rsp.b_resp[1] === 1'b0) staged--;
        else discard = int'(issued - responses - 1);
        responses++;
      end
    endfunction

    function string state();
      string check;
      check = !dup_full ? "check empty" : dup_offer < now ? "check offering" : "check holding";
      if (ring)
        return $sformatf("%s, %0d staged, %0d responses to discard", check, staged, discard);
      return $sformatf("%s, writer %0d at word %0d, level %0d", check, writer_full, words, level);
    endfunction

    // one cycle: the retire, then the take and the sink's own events of the cycle
    function void step(ff_model_sched sched, ff_apb_req_t apb_req, ff_axi_req_t axi_req,
                       ff_axi_rsp_t axi_rsp);
      bit retire;
      bit take;
      retire = retire_due(sched);
      sched.step(retire);
      take = dup_full && dup_offer <= now && can_take();
      if (apb_req.psel === 1'b1 && apb_req.penable !== 1'b1) setup_level = ring ? 0 : level;
      if (ring) ring_cycle(axi_req, axi_rsp);
      else fifo_cycle(apb_req);
      apb_setup = apb_req.psel === 1'b1 && apb_req.penable !== 1'b1;
      if (take) begin
        dup_full = 1'b0;
        takes++;
        if (ring) staged++;
        else begin
          writer_full = 1'b1;
          words = 0;
        end
      end
      if (retire) begin
        dup_full  = 1'b1;
        dup_offer = now + 2;
      end
      now++;
    endfunction
  endclass

  // one occasion from an empty reorder buffer; retire cycles are occasion cycles
  function automatic int ff_model_run_occasion(
      input ff_model_occasion occ, input int retire_cycles[$], input int max_cycles = 2000000,
      input int num_cores = 1);
    ff_model_sched sched;
    bit automatic_sink;
    int next;
    sched = new(num_cores);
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
