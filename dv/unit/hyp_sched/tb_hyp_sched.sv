`timescale 1ns / 1ps

module tb_hyp_sched #(
    parameter int Cores = 1
);

  import ff_pkg::*;

  localparam ff_cfg_t Cfg = (Cores == 2) ? CfgUe2 : CfgUe;
  localparam int WatchdogCycles = 1_500_000;
  localparam int ErrorLimit = 100;
  localparam int NoCycle = -1;
  localparam int Never = 32'h7fff_ffff;
  localparam int CycleMax = (1 << CycleWidth) - 1;
  localparam int MaxAttempts = MaxRetries + 1;
  localparam int RobDepth = 8;

  // scripted behaviour of the prep units and the cores, per hypothesis and attempt (1 is the
  // first attempt, j + 1 is retry j)
  class hyp_plan;
    int l_full[MaxHyp];
    int list_len[MaxHyp];
    int rnti_idx[MaxHyp];
    bit [AMax-1:0] payload[MaxHyp];
    int length[MaxHyp][MaxAttempts+1];
    bit pass[MaxHyp][MaxAttempts+1];
    int stop_bit[MaxHyp][MaxAttempts+1];
    int flip_bit[MaxHyp][MaxAttempts+1];

    function new();
      for (int h = 0; h < MaxHyp; h++) begin
        l_full[h]   = 100;
        list_len[h] = 0;
        rnti_idx[h] = 0;
        payload[h]  = '0;
        for (int j = 0; j <= MaxAttempts; j++) begin
          length[h][j]   = 100;
          pass[h][j]     = 1'b0;
          stop_bit[h][j] = 0;
          flip_bit[h][j] = 0;
        end
      end
    endfunction

    // first attempt only
    function void set_hyp(int h, int full, int len, bit found);
      l_full[h]   = full;
      rnti_idx[h] = found ? (h % NumRnti) : 0;
      for (int j = 0; j < AMax; j++) payload[h][j] = ((j * 5 + h) % 3) == 0;
      set_attempt(h, 1, len, found, 0);
      stop_bit[h][1] = (7 * h + len) & 9'h1ff;
    endfunction

    function void set_attempt(int h, int j, int len, bit found, int flip);
      length[h][j]   = len;
      pass[h][j]     = found;
      stop_bit[h][j] = (11 * h + 3 * j + len) & 9'h1ff;
      flip_bit[h][j] = (j == 1) ? 0 : flip;
    endfunction
  endclass

  // one hypothesis as the specification expands it
  typedef struct {
    int cand;
    int size_idx;
    int level;
    int start_cce;
    int a;
    bit invalid;
  } hyp_t;

  class rob_entry;
    int         hyp;
    int         alloc;
    int         written;
    bit         shown;
    bit         last;
    ff_record_t record;
  endclass

  function automatic int prep_length(int level);
    return ((9 * level > 64) ? 9 * level : 64) + 8;
  endfunction

  function automatic int log_n_of(int level);
    return (level == 1) ? 7 : ((level == 2) ? 8 : 9);
  endfunction

  function automatic rm_mode_e mode_of(int level, int k);
    int e;
    e = 108 * level;
    if (e >= (1 << log_n_of(level))) return RmRepetition;
    if (16 * k <= 7 * e) return RmPuncturing;
    return RmShortening;
  endfunction

  function automatic bit [AMax-1:0] low_bits(int a);
    bit [AMax-1:0] mask;
    mask = '0;
    for (int j = 0; j < AMax; j++) mask[j] = j < a;
    return mask;
  endfunction

  // hypotheses in CAND order and by ascending size index, with the validity rules
  function automatic void expand(input ff_set_t s, input int num_cce, output hyp_t hyps[$]);
    hyps = {};
    for (int c = 0; c < NumCand; c++) begin
      for (int z = 0; z < NumSizes; z++) begin
        if (s.cand[c].size_mask[z]) begin
          hyp_t h;
          h.cand = c;
          h.size_idx = z;
          h.level = int'(s.cand[c].level);
          h.start_cce = int'(s.cand[c].start_cce);
          h.a = int'(s.size[z].a);
          h.invalid = !(h.level inside {1, 2, 4, 8, 16}) || (h.start_cce + h.level > num_cce)
              || !s.size[z].valid || (h.level == 1 && h.a + 24 > 108);
          hyps.push_back(h);
        end
      end
    end
  endfunction

  // cycle model of the scheduler: occasion start, prep stage, input sets, dispatch with flip
  // retries, abort and the reorder buffer, stepped once a cycle
  class sched_model;
    int cores;

    // occasion
    bit active;
    int number;
    int start;
    int deadline;
    int retries;
    bit list_mode;
    int bank;
    ff_stamp_t stamp;
    hyp_t hyps[$];
    hyp_plan plan;
    rob_entry entries[MaxHyp];
    bit released;
    bit aborted;
    int abort_at;
    bit any_valid;

    // prep stage
    int next_hyp;
    int earliest;
    bit in_prep;
    int prep_hyp;
    int prep_core;
    int prep_set;
    int prep_last;

    // input sets and cores
    bit holds[MaxCores][NumSets];
    int set_hyp[MaxCores][NumSets];
    int free_from[MaxCores][NumSets];
    int ready_since[MaxCores][NumSets];
    int next_attempt[MaxCores][NumSets];
    int last_stop[MaxCores][NumSets];
    int last_flip[MaxCores][NumSets];
    bit running[MaxCores];
    int run_set[MaxCores];
    int run_start[MaxCores];
    int run_end[MaxCores];
    int run_attempt[MaxCores];

    // reorder buffer across occasions
    rob_entry rob[$];
    int allocs;

    // events of the cycle
    bit ev_start;
    bit ev_prep;
    int ev_prep_hyp;
    int ev_prep_core;
    int ev_prep_set;
    bit ev_attempt[MaxCores];
    int ev_attempt_hyp[MaxCores];
    int ev_attempt_retry[MaxCores];
    int ev_attempt_set[MaxCores];
    int ev_verdict_write[MaxCores];
    int ev_end_write[MaxCores];
    int ev_prep_write;
    bit ev_release;
    bit ev_abort;
    bit ev_rec_valid;
    bit ev_retire;
    rob_entry ev_retired;
    bit ev_rob_empty;
    rob_entry ev_writes[$];

    // counts of what happened, for the tests' own checks
    int seen_retry;
    int seen_cut;
    int seen_skip;
    int seen_abort;
    int seen_abort_record;
    int seen_tie;
    int seen_double_verdict;
    int seen_late_wait;
    int seen_late_tie;

    function new(int num_cores);
      cores = num_cores;
      active = 1'b0;
      allocs = 0;
      seen_retry = 0;
      seen_cut = 0;
      seen_skip = 0;
      seen_abort = 0;
      seen_abort_record = 0;
      seen_tie = 0;
      seen_double_verdict = 0;
      seen_late_wait = 0;
      seen_late_tie = 0;
      for (int c = 0; c < MaxCores; c++) begin
        running[c] = 1'b0;
        for (int s = 0; s < NumSets; s++) holds[c][s] = 1'b0;
      end
    endfunction

    function int occ_cycle(int x);
      return (x - start > CycleMax) ? CycleMax : x - start;
    endfunction

    function bit finished_at(int x);
      if (!active) return 1'b1;
      if (hyps.size() == 0) return x - start >= 2;
      foreach (hyps[h]) begin
        if (entries[h] == null || entries[h].written == NoCycle || entries[h].written >= x)
          return 1'b0;
      end
      return 1'b1;
    endfunction

    function bit can_start(int x);
      return finished_at(x);
    endfunction

    function bit abortable(int x);
      return active && x > start && !finished_at(x);
    endfunction

    function bit set_free(int c, int s, int x);
      return !holds[c][s] || free_from[c][s] <= x;
    endfunction

    function void start_occasion(int x, int occ_number, int bank_index, int num_cce,
                                 ff_stamp_t occ_stamp, ff_set_t s, hyp_plan p);
      active = 1'b1;
      number = occ_number;
      bank = bank_index;
      start = x;
      deadline = int'(s.deadline);
      retries = int'(s.retries);
      list_mode = s.mode == ModeList;
      stamp = occ_stamp;
      plan = p;
      expand(s, num_cce, hyps);
      any_valid = 1'b0;
      foreach (hyps[h]) if (!hyps[h].invalid) any_valid = 1'b1;
      for (int h = 0; h < MaxHyp; h++) entries[h] = null;
      released = 1'b0;
      aborted  = 1'b0;
      abort_at = NoCycle;
      next_hyp = 0;
      earliest = x + 1;
      in_prep  = 1'b0;
      for (int c = 0; c < MaxCores; c++) begin
        running[c] = 1'b0;
        for (int k = 0; k < NumSets; k++) holds[c][k] = 1'b0;
      end
      ev_start = 1'b1;
    endfunction

    function void release_bank();
      if (!released) begin
        released   = 1'b1;
        ev_release = 1'b1;
      end
    endfunction

    function void allocate(int x, int h);
      rob_entry e;
      e = new();
      e.hyp = h;
      e.alloc = allocs++;
      e.written = NoCycle;
      e.shown = 1'b0;
      e.last = h == hyps.size() - 1;
      e.record = '0;
      e.record.occasion = OccWidth'(number);
      e.record.hyp = HypWidth'(h);
      e.record.size_idx = SizeIdxWidth'(hyps[h].size_idx);
      e.record.level = LevelWidth'(hyps[h].level);
      e.record.start_cce = CceWidth'(hyps[h].start_cce);
      e.record.a = AWidth'(hyps[h].a);
      e.record.slot = stamp.slot;
      e.record.symbol = stamp.symbol;
      entries[h] = e;
      rob.push_back(e);
    endfunction

    function void write(int x, int h, status_e status, int attempts, int stop, int flip,
                        int completion, bit shown);
      rob_entry e;
      e = entries[h];
      if (e.written != NoCycle) $error("model: second record for hypothesis %0d", h);
      e.written = x;
      e.shown = shown;
      e.record.status = status;
      e.record.attempts = 4'(attempts);
      e.record.stop_bit = BitIdxWidth'(stop);
      e.record.flip_bit = BitIdxWidth'(flip);
      e.record.cycle = cycle_t'(completion);
      if (status == StatusFound) begin
        e.record.rnti_idx = RntiIdxWidth'(plan.rnti_idx[h]);
        e.record.payload  = plan.payload[h] & low_bits(hyps[h].a);
      end
      ev_writes.push_back(e);
    endfunction

    // verdict of the attempt whose last cycle was x - 1
    function void verdict(int x, int c);
      int s;
      int h;
      int j;
      s = run_set[c];
      h = set_hyp[c][s];
      j = run_attempt[c];
      running[c] = 1'b0;
      if (plan.pass[h][j] || list_mode || j > retries || j > plan.list_len[h]) begin
        write(x, h, plan.pass[h][j] ? StatusFound : StatusFailed, j, plan.stop_bit[h][j],
              plan.flip_bit[h][j], occ_cycle(x - 1), 1'b1);
        ev_verdict_write[c] = h;
        free_from[c][s] = x;
      end else begin
        ready_since[c][s] = x;
        next_attempt[c][s] = j + 1;
        last_stop[c][s] = plan.stop_bit[h][j];
        last_flip[c][s] = plan.flip_bit[h][j];
        seen_retry++;
      end
    endfunction

    function void abort(int x);
      aborted  = 1'b1;
      abort_at = x;
      ev_abort = 1'b1;
      seen_abort++;
      for (int c = 0; c < cores; c++) begin
        running[c] = 1'b0;
        for (int s = 0; s < NumSets; s++) begin
          if (!set_free(c, s, x)) begin
            write(x, set_hyp[c][s], StatusAborted, 0, 0, 0, occ_cycle(x), 1'b0);
            free_from[c][s]   = x + 1;
            ready_since[c][s] = NoCycle;
            seen_abort_record++;
          end
        end
      end
      if (in_prep) begin
        in_prep  = 1'b0;
        earliest = x + 1;
      end
      release_bank();
    endfunction

    // the oldest ready set, and on a tie the earlier hypothesis
    function void dispatch(int x, int c);
      int s;
      int h;
      int j;
      if (running[c]) return;
      s = -1;
      for (int k = 0; k < NumSets; k++) begin
        if (holds[c][k] && free_from[c][k] == Never && ready_since[c][k] != NoCycle
            && ready_since[c][k] <= x) begin
          if (s < 0) begin
            s = k;
          end else begin
            if (ready_since[c][k] == ready_since[c][s]) seen_tie++;
            if (ready_since[c][k] < ready_since[c][s]
                || (ready_since[c][k] == ready_since[c][s] && set_hyp[c][k] < set_hyp[c][s])) begin
              s = k;
            end
          end
        end
      end
      if (s < 0) return;
      h = set_hyp[c][s];
      j = next_attempt[c][s];
      ready_since[c][s] = NoCycle;
      if (occ_cycle(x) + plan.l_full[h] <= deadline) begin
        running[c] = 1'b1;
        run_set[c] = s;
        run_attempt[c] = j;
        run_start[c] = x;
        run_end[c] = x + plan.length[h][j] - 1;
        ev_attempt[c] = 1'b1;
        ev_attempt_hyp[c] = h;
        ev_attempt_retry[c] = j - 1;
        ev_attempt_set[c] = s;
      end else begin
        write(x, h, (j == 1) ? StatusSkipped : StatusRetriesCut, j - 1, last_stop[c][s],
              last_flip[c][s], occ_cycle(x), 1'b1);
        ev_end_write[c] = h;
        free_from[c][s] = x + 1;
        if (j == 1) seen_skip++;
        else seen_cut++;
      end
    endfunction

    function void prep_done(int x);
      ready_since[prep_core][prep_set] = x + 1;
      next_attempt[prep_core][prep_set] = 1;
      in_prep = 1'b0;
      earliest = x + 1;
      if (prep_hyp == hyps.size() - 1) release_bank();
    endfunction

    // list occasions: a core with one free set takes the prep of h in x only when its other
    // set runs an attempt that started before x and may last until x + P(L_h) - 1 at the latest
    function bit late_ok(int c, int h, int x);
      int other;
      other = set_free(c, 0, x) ? 1 : 0;
      if (!running[c] || run_set[c] != other || run_start[c] >= x) return 1'b0;
      return x + prep_length(hyps[h].level) >= run_start[c] + plan.l_full[set_hyp[c][other]];
    endfunction

    function void decide(int x);
      int h;
      int n;
      int free_sets[MaxCores];
      h = next_hyp;
      n = occ_cycle(x);
      if (aborted || hyps[h].invalid || n > deadline) begin
        allocate(x, h);
        if (aborted) write(x, h, StatusAborted, 0, 0, 0, n, 1'b1);
        else if (hyps[h].invalid) write(x, h, StatusInvalid, 0, 0, 0, n, 1'b1);
        else write(x, h, StatusSkipped, 0, 0, 0, n, 1'b1);
        ev_prep_write = h;
        next_hyp++;
        earliest = x + 1;
        if (h == hyps.size() - 1) release_bank();
        return;
      end
      for (int c = 0; c < MaxCores; c++) begin
        free_sets[c] = 0;
        if (c < cores) for (int s = 0; s < NumSets; s++) free_sets[c] += int'(set_free(c, s, x));
      end
      if (list_mode) begin
        for (int c = 0; c < cores; c++) begin
          if (free_sets[c] == 1 && !late_ok(c, h, x)) begin
            free_sets[c] = 0;
            seen_late_wait++;
          end
        end
        if (cores == 2 && free_sets[0] == 1 && free_sets[1] == 1 && running[0] && running[1])
          seen_late_tie++;
      end
      if (free_sets[0] + free_sets[1] == 0) return;
      allocate(x, h);
      prep_core = (free_sets[1] > free_sets[0]) ? 1 : 0;
      prep_set = set_free(prep_core, 0, x) ? 0 : 1;
      prep_hyp = h;
      prep_last = x + prep_length(hyps[h].level) - 1;
      in_prep = 1'b1;
      holds[prep_core][prep_set] = 1'b1;
      set_hyp[prep_core][prep_set] = h;
      free_from[prep_core][prep_set] = Never;
      ready_since[prep_core][prep_set] = NoCycle;
      last_stop[prep_core][prep_set] = 0;
      last_flip[prep_core][prep_set] = 0;
      next_hyp++;
      ev_prep = 1'b1;
      ev_prep_hyp = h;
      ev_prep_core = prep_core;
      ev_prep_set = prep_set;
    endfunction

    function void clear_events();
      ev_start = 1'b0;
      ev_prep = 1'b0;
      ev_release = 1'b0;
      ev_abort = 1'b0;
      ev_prep_write = NoCycle;
      ev_retire = 1'b0;
      ev_retired = null;
      ev_writes = {};
      for (int c = 0; c < MaxCores; c++) begin
        ev_attempt[c] = 1'b0;
        ev_verdict_write[c] = NoCycle;
        ev_end_write[c] = NoCycle;
      end
    endfunction

    // one cycle; abort_hit is the abort request of the previous cycle
    function void step(int x, bit rec_ready, ff_occ_ref_t abort_prev);
      int verdicts;
      ev_rob_empty = rob.size() == 0;
      if (active && x > start) begin
        verdicts = 0;
        for (int c = 0; c < cores; c++) begin
          if (running[c] && run_end[c] == x - 1) begin
            verdict(x, c);
            verdicts++;
          end
        end
        if (verdicts > 1) seen_double_verdict++;

        if (abort_prev.valid && int'(abort_prev.occasion) == number && !aborted && !finished_at(
                x
            )) begin
          abort(x);
        end

        if (!aborted) for (int c = 0; c < cores; c++) dispatch(x, c);

        if (in_prep && prep_last == x) prep_done(x);

        if (!in_prep && next_hyp < hyps.size() && x >= earliest && rob.size() < RobDepth) begin
          decide(x);
        end

        if (x - start == 1 && !any_valid) release_bank();
      end

      ev_rec_valid = rob.size() > 0 && rob[0].written != NoCycle && rob[0].written < x;
      if (ev_rec_valid && rec_ready) begin
        ev_retire  = 1'b1;
        ev_retired = rob.pop_front();
      end
    endfunction
  endclass

  logic clk_i;
  logic rst_ni;

  logic armed;
  logic quiesce;
  logic occ_start;
  ff_set_t working;
  ff_set_t shadow;
  logic running;
  logic drained;
  logic [OccWidth-1:0] occasion;
  logic occ_empty;
  ff_occ_ref_t abort_req;
  ff_occ_ref_t abortable;
  logic abort;
  ff_bank_info_t bank_full;
  logic bank_take;
  ff_bank_release_t bank_release;
  ff_prep_req_t prep_req;
  logic rate_done;
  logic frozen_done;
  logic [LenWidth-1:0] l_full;
  ff_attempt_req_t [MaxCores-1:0] attempt_req;
  ff_attempt_rsp_t [MaxCores-1:0] attempt_rsp;
  ff_rec_t rec;
  logic rec_valid;
  logic rec_ready;
  ff_sched_mon_t mon;

  ff_hyp_sched #(
      .Cfg(Cfg)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .armed_i       (armed),
      .quiesce_i     (quiesce),
      .occ_start_o   (occ_start),
      .shadow_i      (shadow),
      .running_o     (running),
      .drained_o     (drained),
      .occasion_o    (occasion),
      .occ_empty_o   (occ_empty),
      .abort_req_i   (abort_req),
      .abortable_o   (abortable),
      .abort_o       (abort),
      .bank_full_i   (bank_full),
      .bank_take_o   (bank_take),
      .bank_release_o(bank_release),
      .prep_req_o    (prep_req),
      .rate_done_i   (rate_done),
      .frozen_done_i (frozen_done),
      .l_full_i      (l_full),
      .attempt_req_o (attempt_req),
      .attempt_rsp_i (attempt_rsp),
      .rec_o         (rec),
      .rec_valid_o   (rec_valid),
      .rec_ready_i   (rec_ready),
      .mon_o         (mon)
  );

  initial clk_i = 1'b0;
  always #1 clk_i = !clk_i;

  int errors = 0;
  int checks = 0;
  int now = 0;
  string test_name;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", now, what);
      // a broken design can fail every cycle, and the log would then outlast any time-out
      if (errors >= ErrorLimit) $fatal(1, "stopping after %0d errors", errors);
    end
  endfunction

  always @(posedge clk_i) now <= now + 1;

  // register file stand-in: shadow set latched at occasion start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) shadow <= '0;
    else if (occ_start) shadow <= working;
  end

  // inputs for the next cycle, computed at the falling edge
  logic armed_next;
  logic quiesce_next;
  logic rec_ready_next;
  ff_occ_ref_t abort_req_next;
  ff_bank_info_t bank_full_next;
  logic rate_done_q;
  logic frozen_done_q;
  logic rate_done_next;
  logic frozen_done_next;
  logic [LenWidth-1:0] l_full_next;
  ff_attempt_rsp_t [MaxCores-1:0] rsp_q;
  ff_attempt_rsp_t [MaxCores-1:0] rsp_next;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed <= 1'b0;
      quiesce <= 1'b0;
      rec_ready <= 1'b0;
      abort_req <= '0;
      rate_done_q <= 1'b0;
      frozen_done_q <= 1'b0;
      l_full <= '0;
      rsp_q <= '0;
      bank_full <= '0;
    end else begin
      bank_full <= bank_full_next;
      armed <= armed_next;
      quiesce <= quiesce_next;
      rec_ready <= rec_ready_next;
      abort_req <= abort_req_next;
      rate_done_q <= rate_done_next;
      frozen_done_q <= frozen_done_next;
      l_full <= l_full_next;
      rsp_q <= rsp_next;
    end
  end

  // the prep units and the cores drop their work in the cycle an abort takes effect; with
  // verdict_in_abort set, the core stand-ins keep a verdict up in that cycle instead
  bit verdict_in_abort = 1'b0;

  assign rate_done   = rate_done_q && !abort;
  assign frozen_done = frozen_done_q && !abort;

  for (genvar c = 0; c < MaxCores; c++) begin : gen_rsp
    always_comb begin
      attempt_rsp[c] = rsp_q[c];
      if (abort && !verdict_in_abort) attempt_rsp[c].valid = 1'b0;
    end
  end

  // test controls
  bit arm_request = 1'b0;
  bit quiesce_request = 1'b0;
  int sink_mode = 0;  // 0 always ready, 1 random, 2 only in occasion cycles 50 mod 100, 3 held
  int sink_percent = 100;
  int sink_hold = 0;
  bit prep_random = 1'b0;
  int abort_write_at = NoCycle;
  int abort_write_occ = 0;
  int abort_percent = 0;

  // stream stand-in: occasions waiting for their bank
  typedef struct {
    int        number;
    int        num_cce;
    ff_stamp_t stamp;
  } occ_t;

  occ_t pending[$];
  hyp_plan plans[$];
  hyp_plan running_plan;
  int next_number = 0;
  bit [NumBanks-1:0] bank_owned = '0;
  int bank_owner[NumBanks];
  bit occ_released[256];

  function automatic ff_bank_info_t next_full();
    ff_bank_info_t info;
    info = '0;
    if (pending.size() > 0 && !bank_owned[pending[0].number%2]) begin
      info.valid = 1'b1;
      info.bank = 1'(pending[0].number % 2);
      info.occasion = OccWidth'(pending[0].number);
      info.num_cce = CceWidth'(pending[0].num_cce);
      info.stamp = pending[0].stamp;
    end
    return info;
  endfunction

  // reference model in lockstep
  sched_model model = new(Cores);
  ff_occ_ref_t abort_prev = '0;

  // prep and core stand-ins
  int rate_at = NoCycle;
  int frozen_at = NoCycle;
  int prep_l_full = 0;
  int core_end[MaxCores];
  ff_attempt_rsp_t core_rsp[MaxCores];

  // per occasion (number mod LogOccasions), in occasion cycles
  localparam int LogOccasions = 8;
  int log_prep[LogOccasions][MaxHyp];
  int log_prep_core[LogOccasions][MaxHyp];
  int log_attempt[LogOccasions][MaxHyp][MaxAttempts+1];
  int log_attempt_core[LogOccasions][MaxHyp];
  int log_write[LogOccasions][MaxHyp];
  int log_retire[LogOccasions][MaxHyp];
  ff_record_t log_record[LogOccasions][MaxHyp];
  int log_release[LogOccasions];
  int log_start[LogOccasions];
  int log_empty[LogOccasions];
  int log_finish[LogOccasions];
  int log_abort[LogOccasions];

  // slot of every allocation, to read the write cycle of each record off the slot's done flag
  rob_entry slot_entry[RobDepth];
  logic [RobDepth-1:0] done_seen = '0;
  bit [RobDepth-1:0] model_written;

  function automatic int log_index(int number);
    return number % LogOccasions;
  endfunction

  function automatic void clear_log(int o);
    for (int h = 0; h < MaxHyp; h++) begin
      log_prep[o][h] = NoCycle;
      log_prep_core[o][h] = NoCycle;
      log_attempt_core[o][h] = NoCycle;
      for (int j = 0; j <= MaxAttempts; j++) log_attempt[o][h][j] = NoCycle;
      log_write[o][h]  = NoCycle;
      log_retire[o][h] = NoCycle;
      log_record[o][h] = '0;
    end
    log_release[o] = NoCycle;
    log_start[o]   = NoCycle;
    log_empty[o]   = NoCycle;
    log_finish[o]  = NoCycle;
    log_abort[o]   = NoCycle;
  endfunction

  function automatic int expected_record_hyp();
    for (int c = 0; c < MaxCores; c++)
    if (model.ev_verdict_write[c] != NoCycle) return model.ev_verdict_write[c];
    for (int c = 0; c < MaxCores; c++)
    if (model.ev_end_write[c] != NoCycle) return model.ev_end_write[c];
    return model.ev_prep_write;
  endfunction

  always @(negedge clk_i) begin
    if (rst_ni) begin
      bit expect_start;
      bit retire;
      int o;
      int expect_hyp;

      // occasion start in the first allowed cycle
      expect_start = armed && bank_full.valid && !quiesce && model.can_start(now);
      check(occ_start == expect_start, $sformatf(
            "occasion start %0b, expected %0b", occ_start, expect_start));
      check(bank_take == occ_start, "bank take differs from occasion start");
      model.clear_events();
      if (model.active && model.finished_at(now) && log_finish[log_index(model.number)] == NoCycle)
        log_finish[log_index(model.number)] = model.occ_cycle(now);
      if (expect_start && pending.size() > 0) begin
        occ_t p;
        p = pending.pop_front();
        running_plan = plans.pop_front();
        model.start_occasion(now, p.number, p.number % 2, p.num_cce, p.stamp, working,
                             running_plan);
        if ($test$plusargs("trace"))
          $display(
              "cycle %0d: occasion %0d starts with %0d hypotheses", now, p.number, model.hyps.size()
          );
        occ_released[p.number] = 1'b0;
        bank_owned[p.number%2] = 1'b1;
        bank_owner[p.number%2] = p.number;
        clear_log(log_index(p.number));
        log_start[log_index(p.number)] = now;
      end

      retire = rec_valid && rec_ready;
      model.step(now, rec_ready, abort_prev);
      abort_prev = abort_req;
      o = log_index(model.number);

      // occasion state
      check(running == (model.ev_start || (model.active && !model.finished_at(now))), $sformatf(
            "running %0b", running));
      check(drained == (!running && model.ev_rob_empty), "drained flag");
      if (model.active) begin
        check(int'(mon.cycle) == model.occ_cycle(now), $sformatf(
              "occasion cycle %0d, expected %0d", mon.cycle, model.occ_cycle(now)));
        check(int'(mon.occasion) == model.number, "occasion number");
      end
      check(mon.occ_start == occ_start, "monitor occasion start");
      check(occ_empty == (model.active && now - model.start == 1 && model.hyps.size() == 0),
            "empty occasion pulse");
      check(abortable.valid == model.abortable(now), $sformatf(
            "abortable %0b, expected %0b", abortable.valid, model.abortable(now)));
      if (abortable.valid) check(int'(abortable.occasion) == model.number, "abortable occasion");
      check(abort == model.ev_abort, $sformatf("abort %0b, expected %0b", abort, model.ev_abort));
      check(mon.occ_abort == abort, "monitor abort");
      if (abort) log_abort[o] = model.occ_cycle(now);

      // prep requests
      check(prep_req.valid == model.ev_prep, $sformatf(
            "prep start %0b, expected %0b", prep_req.valid, model.ev_prep));
      check(mon.prep_start == prep_req.valid, "monitor prep start");
      if (prep_req.valid && model.ev_prep) begin
        hyp_t h;
        h = model.hyps[model.ev_prep_hyp];
        check(int'(mon.prep_hyp) == model.ev_prep_hyp, $sformatf(
              "prep of hypothesis %0d, expected %0d", mon.prep_hyp, model.ev_prep_hyp));
        check(
            int'(prep_req.level) == h.level && int'(prep_req.e) == 108 * h.level
              && int'(prep_req.k) == h.a + 24 && int'(prep_req.a) == h.a
              && int'(prep_req.log_n) == log_n_of(
            h.level) && prep_req.mode == mode_of(h.level, h.a + 24), $sformatf(
            "prep code parameters of hypothesis %0d", model.ev_prep_hyp));
        check(int'(prep_req.start_cce) == h.start_cce, "prep start CCE");
        check(prep_req.dec_mode == (model.list_mode ? ModeList : ModeFlip), "prep decoding mode");
        check(int'(prep_req.bank) == model.bank, "prep bank");
        check(int'(prep_req.core) == model.ev_prep_core && int'(prep_req.set) == model.ev_prep_set,
              $sformatf(
              "prep into core %0d set %0d, expected core %0d set %0d",
              prep_req.core,
              prep_req.set,
              model.ev_prep_core,
              model.ev_prep_set
              ));
        log_prep[o][model.ev_prep_hyp] = model.occ_cycle(now);
        log_prep_core[o][model.ev_prep_hyp] = model.ev_prep_core;
      end

      // attempts
      for (int c = 0; c < MaxCores; c++) begin
        check(
            attempt_req[c].valid == model.ev_attempt[c], $sformatf(
            "core %0d attempt start %0b, expected %0b", c, attempt_req[c].valid, model.ev_attempt[c]
            ));
        if (attempt_req[c].valid && model.ev_attempt[c]) begin
          check(
              int'(attempt_req[c].hyp) == model.ev_attempt_hyp[c]
                  && int'(attempt_req[c].retry) == model.ev_attempt_retry[c],
              $sformatf(
              "core %0d attempt of hypothesis %0d retry %0d, expected %0d retry %0d",
              c,
              attempt_req[c].hyp,
              attempt_req[c].retry,
              model.ev_attempt_hyp[c],
              model.ev_attempt_retry[c]
              ));
          check(int'(attempt_req[c].set) == model.ev_attempt_set[c], "attempt set");
          check(model.occ_cycle(now) + model.plan.l_full[model.ev_attempt_hyp[c]] <= model.deadline,
                "attempt does not fit the deadline");
          log_attempt[o][model.ev_attempt_hyp[c]][model.ev_attempt_retry[c]+1] =
              model.occ_cycle(now);
          log_attempt_core[o][model.ev_attempt_hyp[c]] = c;
        end
      end

      // records written into the reorder buffer, read off the slots' done flags a cycle later
      for (int i = 0; i < RobDepth; i++) begin
        bit written_before;
        written_before = slot_entry[i] != null && slot_entry[i].written != NoCycle
            && slot_entry[i].written < now;
        if (dut.u_rob.done_q[i] && !done_seen[i]) begin
          check(written_before && slot_entry[i].written == now - 1, $sformatf(
                "slot %0d written in cycle %0d, expected %0d",
                i,
                now - 1,
                (slot_entry[i] == null) ? NoCycle : slot_entry[i].written
                ));
        end
        if (!dut.u_rob.done_q[i] && written_before && !model_written[i]) begin
          check(1'b0, $sformatf(
                "record of hypothesis %0d not written in cycle %0d",
                slot_entry[i].hyp,
                slot_entry[i].written
                ));
        end
        if (written_before) model_written[i] = 1'b1;
      end
      done_seen = dut.u_rob.done_q;
      foreach (model.rob[i]) begin
        if (slot_entry[model.rob[i].alloc%RobDepth] != model.rob[i]) begin
          slot_entry[model.rob[i].alloc%RobDepth] = model.rob[i];
          model_written[model.rob[i].alloc%RobDepth] = 1'b0;
        end
      end
      foreach (model.ev_writes[i]) log_write[o][model.ev_writes[i].hyp] = model.occ_cycle(now);
      expect_hyp = expected_record_hyp();
      check(mon.record_write == (expect_hyp != NoCycle), $sformatf(
            "monitor record write %0b", mon.record_write));
      if (mon.record_write && expect_hyp != NoCycle) begin
        check(int'(mon.record_hyp) == expect_hyp, $sformatf(
              "monitor record of hypothesis %0d, expected %0d", mon.record_hyp, expect_hyp));
      end

      // bank release
      check(bank_release.valid == model.ev_release, $sformatf(
            "bank release %0b, expected %0b", bank_release.valid, model.ev_release));
      if (bank_release.valid) begin
        check(
            bank_owned[bank_release.bank] && bank_owner[bank_release.bank] == int'(bank_release.occasion),
            "release of a bank the occasion does not own");
        check(!occ_released[bank_release.occasion], "second release by one occasion");
        occ_released[bank_release.occasion] = 1'b1;
        log_release[log_index(bank_release.occasion)] = model.occ_cycle(now);
      end

      // retire into the sink
      check(mon.retire == retire, "monitor retire");
      check(rec_valid == model.ev_rec_valid, $sformatf(
            "record valid %0b, expected %0b", rec_valid, model.ev_rec_valid));
      if (retire && model.ev_retire) begin
        check(rec.record == model.ev_retired.record, $sformatf(
              "record of hypothesis %0d: %h, expected %h",
              model.ev_retired.hyp,
              rec.record,
              model.ev_retired.record
              ));
        check(rec.last == model.ev_retired.last, "last flag of the record");
        log_retire[log_index(rec.record.occasion)][rec.record.hyp] = now;
        log_record[log_index(rec.record.occasion)][rec.record.hyp] = rec.record;
      end
      if (occ_empty) log_empty[o] = model.occ_cycle(now);

      // stand-ins for the next cycle
      armed_next   = (armed && !occ_start) || arm_request;
      arm_request  = 1'b0;
      quiesce_next = quiesce_request;

      if (bank_release.valid) bank_owned[bank_release.bank] = 1'b0;
      bank_full_next = next_full();

      case (sink_mode)
        0: rec_ready_next = 1'b1;
        1: rec_ready_next = $urandom_range(99) < sink_percent;
        2: rec_ready_next = model.active && ((now + 1 - model.start) % 100 == 50);
        default: rec_ready_next = now + 1 - model.start >= sink_hold;
      endcase

      // register file stand-in for ABORT: accepted when the occasion named started before
      // the access cycle and has not finished in it
      abort_req_next = '0;
      if (abort_percent > 0 && model.abortable(
              now
          ) && abort_write_at == NoCycle && $urandom_range(
              9999
          ) < abort_percent) begin
        abort_write_at  = now;
        abort_write_occ = ($urandom_range(3) == 0) ? model.number + 1 : model.number;
      end
      if (abort_write_at == now) begin
        if (abortable.valid && int'(abortable.occasion) == (abort_write_occ % 256)) begin
          abort_req_next.valid = 1'b1;
          abort_req_next.occasion = OccWidth'(abort_write_occ);
        end
        abort_write_at = NoCycle;
      end

      if (prep_req.valid) begin
        int p;
        p = prep_length(int'(prep_req.level));
        rate_at = now +
            (prep_random ? $urandom_range(p - 1, 1) : CcePairs * int'(prep_req.level) + 2);
        frozen_at = now + (prep_random ? $urandom_range(p - 1, 1) : p - 1);
        prep_l_full = running_plan.l_full[mon.prep_hyp];
      end
      if (abort) begin
        rate_at   = NoCycle;
        frozen_at = NoCycle;
      end
      rate_done_next = now + 1 == rate_at;
      frozen_done_next = now + 1 == frozen_at;
      l_full_next = frozen_done_next ? LenWidth'(prep_l_full) : LenWidth'($urandom);

      for (int c = 0; c < MaxCores; c++) begin
        if (abort) core_end[c] = NoCycle;
        if (attempt_req[c].valid) begin
          int h;
          int j;
          h = int'(attempt_req[c].hyp);
          j = int'(attempt_req[c].retry) + 1;
          core_end[c] = now + running_plan.length[h][j] - 1;
          core_rsp[c] = '0;
          core_rsp[c].seq = attempt_req[c].seq;
          core_rsp[c].pass = running_plan.pass[h][j];
          core_rsp[c].rnti_idx = running_plan.pass[h][j] ?
              RntiIdxWidth'(running_plan.rnti_idx[h]) : '0;
          core_rsp[c].stop_bit = BitIdxWidth'(running_plan.stop_bit[h][j]);
          core_rsp[c].retry = attempt_req[c].retry;
          core_rsp[c].flip_bit = BitIdxWidth'(running_plan.flip_bit[h][j]);
          core_rsp[c].next_flip = shadow.mode == ModeFlip && j <= running_plan.list_len[h]
              && j <= int'(shadow.retries);
          core_rsp[c].payload = running_plan.pass[h][j] ? running_plan.payload[h] : '0;
        end
        rsp_next[c] = '0;
        if (now + 1 == core_end[c]) begin
          rsp_next[c] = core_rsp[c];
          rsp_next[c].valid = 1'b1;
        end
      end
    end
  end

  // watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk_i);
    $error("watchdog: no end after %0d cycles", WatchdogCycles);
    $finish;
  end

  // test steps
  task automatic reset_dut();
    rst_ni = 1'b0;
    working = '0;
    armed_next = 1'b0;
    quiesce_next = 1'b0;
    rec_ready_next = 1'b0;
    abort_req_next = '0;
    rate_done_next = 1'b0;
    frozen_done_next = 1'b0;
    l_full_next = '0;
    rsp_next = '0;
    bank_full_next = '0;
    for (int c = 0; c < MaxCores; c++) core_end[c] = NoCycle;
    repeat (3) @(posedge clk_i);
    #0.5 rst_ni = 1'b1;
  endtask

  task automatic queue_occasion(int num_cce, ff_stamp_t stamp);
    occ_t o;
    o.number = next_number;
    o.num_cce = num_cce;
    o.stamp = stamp;
    next_number = (next_number + 1) % 256;
    pending.push_back(o);
  endtask

  // the working set changes only while nothing is armed, as the register file enforces
  task automatic arm(ff_set_t set, hyp_plan plan);
    do @(negedge clk_i); while (armed || arm_request);
    working = set;
    plans.push_back(plan);
    arm_request = 1'b1;
  endtask

  task automatic wait_drained(int limit = 1_000_000);
    int waited;
    waited = 0;
    do begin
      @(posedge clk_i);
      waited++;
    end while (!(drained && !armed && pending.size() == 0 && plans.size() == 0) && waited < limit);
    check(waited < limit, "occasions did not drain");
    repeat (4) @(posedge clk_i);
  endtask

  // an ABORT write in occasion cycle w of the next or running occasion
  task automatic abort_in_cycle(int number, int w);
    do @(negedge clk_i); while (!(model.active && model.number == number));
    abort_write_at  = model.start + w;
    abort_write_occ = number;
    while (now <= model.start + w) @(negedge clk_i);
  endtask

  // one occasion from the stream to the last record, with an ABORT write in occasion cycle
  // abort_cycle when it is given; o is the occasion's log index
  task automatic run_occasion(output int o, input int num_cce, input ff_set_t set,
                              input hyp_plan plan, input int abort_cycle = NoCycle,
                              input ff_stamp_t stamp = '0);
    int number;
    number = next_number;
    o = log_index(number);
    queue_occasion(num_cce, stamp);
    arm(set, plan);
    if (abort_cycle != NoCycle) abort_in_cycle(number, abort_cycle);
    wait_drained();
  endtask

  function automatic ff_set_t empty_set();
    ff_set_t s;
    s = '0;
    s.deadline = '1;
    s.rnti[0] = '{enable: 1'b1, rnti: 16'h1234};
    return s;
  endfunction

  function automatic void set_cand(ref ff_set_t s, input int c, input int level, input int start,
                                   input logic [NumSizes-1:0] mask);
    s.cand[c].level = LevelWidth'(level);
    s.cand[c].start_cce = CceWidth'(start);
    s.cand[c].size_mask = mask;
  endfunction

  function automatic void set_size(ref ff_set_t s, input int z, input bit valid, input int a);
    s.size[z].valid = valid;
    s.size[z].a = AWidth'(a);
  endfunction

  // mixed set of the directed tests: h3, h4, h6 and h7 are invalid
  function automatic ff_set_t mixed_set(int deadline);
    ff_set_t s;
    s = empty_set();
    s.deadline = cycle_t'(deadline);
    set_size(s, 0, 1'b1, 40);
    set_size(s, 1, 1'b1, 100);
    set_size(s, 2, 1'b0, 64);
    set_size(s, 3, 1'b1, 20);
    set_cand(s, 0, 1, 0, 4'b0001);
    set_cand(s, 1, 2, 2, 4'b0011);
    set_cand(s, 2, 1, 5, 4'b0010);
    set_cand(s, 3, 3, 0, 4'b0001);
    set_cand(s, 4, 8, 8, 4'b0101);
    set_cand(s, 5, 16, 90, 4'b1000);
    set_cand(s, 6, 16, 16, 4'b1000);
    return s;
  endfunction

  function automatic hyp_plan mixed_plan();
    hyp_plan p;
    p = new();
    p.set_hyp(0, 100, 100, 1'b1);
    p.set_hyp(1, 60, 50, 1'b0);
    p.set_hyp(2, 80, 80, 1'b1);
    p.set_hyp(5, 200, 200, 1'b0);
    p.set_hyp(8, 30, 30, 1'b1);
    return p;
  endfunction

  typedef struct packed {
    status_e status;
    int prep;
    int attempt;
    int completion;
    int write;
  } hyp_timeline_t;

  // the mixed set under the mixed plan with no deadline, in occasion cycles
  localparam hyp_timeline_t MixedTimeline[9] = '{
      '{StatusFound, 1, 73, 172, 173},
      '{StatusFailed, 73, 173, 222, 223},
      '{StatusFound, 173, 245, 324, 325},
      '{StatusInvalid, NoCycle, NoCycle, 245, 245},
      '{StatusInvalid, NoCycle, NoCycle, 246, 246},
      '{StatusFailed, 247, 327, 526, 527},
      '{StatusInvalid, NoCycle, NoCycle, 327, 327},
      '{StatusInvalid, NoCycle, NoCycle, 328, 328},
      '{StatusFound, 329, 527, 556, 557}
  };

  // n hypotheses at L = 2 with A = 40, one a candidate
  function automatic ff_set_t level2_set(int n, int retries, int deadline);
    ff_set_t s;
    s = empty_set();
    s.retries = RetryWidth'(retries);
    s.deadline = cycle_t'(deadline);
    set_size(s, 0, 1'b1, 40);
    for (int c = 0; c < n; c++) set_cand(s, c, 2, 2 * c, 4'b0001);
    return s;
  endfunction

  // expected outcome of one hypothesis of occasion log o, in occasion cycles
  task automatic expect_hyp(int o, int h, status_e status, int prep, int attempt, int completion,
                            int write, int attempts = -1);
    ff_record_t r;
    r = log_record[o][h];
    if (attempts < 0) attempts = (status inside {StatusFound, StatusFailed}) ? 1 : 0;
    check(r.status == status, $sformatf(
          "occasion log %0d hypothesis %0d status %s, expected %s",
          o,
          h,
          r.status.name(),
          status.name()
          ));
    check(log_prep[o][h] == prep, $sformatf(
          "hypothesis %0d prep at %0d, expected %0d", h, log_prep[o][h], prep));
    check(log_attempt[o][h][1] == attempt, $sformatf(
          "hypothesis %0d attempt at %0d, expected %0d", h, log_attempt[o][h][1], attempt));
    check(int'(r.cycle) == completion, $sformatf(
          "hypothesis %0d completion %0d, expected %0d", h, r.cycle, completion));
    check(log_write[o][h] == write, $sformatf(
          "hypothesis %0d written at %0d, expected %0d", h, log_write[o][h], write));
    check(int'(r.attempts) == attempts, $sformatf(
          "hypothesis %0d attempts %0d, expected %0d", h, r.attempts, attempts));
  endtask

  // hypotheses first to last of the mixed set as they run with no deadline
  task automatic expect_mixed(int o, int first, int last);
    for (int h = first; h <= last; h++) begin
      expect_hyp(o, h, MixedTimeline[h].status, MixedTimeline[h].prep, MixedTimeline[h].attempt,
                 MixedTimeline[h].completion, MixedTimeline[h].write);
    end
  endtask

  task automatic expect_attempt(int o, int h, int j, int cycle);
    check(log_attempt[o][h][j] == cycle, $sformatf(
          "hypothesis %0d attempt %0d at %0d, expected %0d", h, j, log_attempt[o][h][j], cycle));
  endtask

  task automatic expect_retire(int o, int h, int cycle);
    check(log_retire[o][h] - log_start[o] == cycle, $sformatf(
          "hypothesis %0d retired at %0d, expected %0d", h, log_retire[o][h] - log_start[o], cycle
          ));
  endtask

  task automatic expect_occasion(int o, int release_cycle, int finish_cycle);
    check(log_release[o] == release_cycle, $sformatf(
          "occasion log %0d bank release at %0d, expected %0d", o, log_release[o], release_cycle));
    check(log_finish[o] == finish_cycle, $sformatf(
          "occasion log %0d finish at %0d, expected %0d", o, log_finish[o], finish_cycle));
  endtask

  task automatic test_basic();
    int o;
    hyp_plan p;
    p = mixed_plan();
    run_occasion(o, 40, mixed_set(32'hFFFFF), p, NoCycle, '{slot: 8'd17, symbol: 4'd3});
    expect_mixed(o, 0, 8);
    expect_retire(o, 0, 174);
    expect_retire(o, 1, 224);
    expect_retire(o, 2, 326);
    expect_retire(o, 3, 327);
    expect_retire(o, 4, 328);
    expect_retire(o, 5, 528);
    expect_retire(o, 6, 529);
    expect_retire(o, 7, 530);
    expect_retire(o, 8, 558);
    expect_occasion(o, 480, 558);
    check(log_record[o][0].slot == 8'd17 && log_record[o][0].symbol == 4'd3, "record stamp");
    check(log_record[o][2].payload == (p.payload[2] & ((AMax'(1) << 100) - 1)),
          "payload of a found record is cut at A");
    check(log_record[o][1].payload == '0 && log_record[o][1].rnti_idx == '0,
          "failed record payload");
    check(log_record[o][0].rnti_idx == 3'd0 && log_record[o][2].rnti_idx == 3'd2, "RNTI index");
    check(log_record[o][1].stop_bit == 9'd57, "stop bit");
    check(
        log_record[o][5].level == 5'd8 && log_record[o][5].start_cce == 7'd8
          && log_record[o][5].a == 8'd40 && log_record[o][5].size_idx == 2'd0,
        "hypothesis fields of the record");
    check(log_record[o][7].level == 5'd16 && log_record[o][7].start_cce == 7'd90,
          "invalid record fields");
  endtask

  // dispatch skip at 327 meets the invalid record of h6, and h8 is skipped at dispatch
  task automatic test_deadline_dispatch();
    int o;
    run_occasion(o, 40, mixed_set(400), mixed_plan());
    expect_mixed(o, 0, 4);
    expect_hyp(o, 5, StatusSkipped, 247, NoCycle, 327, 327);
    expect_mixed(o, 6, 7);
    expect_hyp(o, 8, StatusSkipped, 329, NoCycle, 481, 481);
    expect_occasion(o, 480, 482);
  endtask

  // the counter passes the deadline before h8 is decided
  task automatic test_deadline_counter();
    int o;
    run_occasion(o, 40, mixed_set(300), mixed_plan());
    expect_mixed(o, 0, 1);
    expect_hyp(o, 2, StatusSkipped, 173, NoCycle, 245, 245);
    expect_mixed(o, 3, 4);
    expect_hyp(o, 5, StatusSkipped, 247, NoCycle, 327, 327);
    expect_mixed(o, 6, 7);
    expect_hyp(o, 8, StatusSkipped, NoCycle, NoCycle, 329, 329);
    expect_occasion(o, 329, 330);
  endtask

  // deadline 0: every valid hypothesis is skipped at its decision from cycle 1
  task automatic test_deadline_zero();
    int o;
    run_occasion(o, 40, mixed_set(0), mixed_plan());
    expect_hyp(o, 0, StatusSkipped, NoCycle, NoCycle, 1, 1);
    expect_hyp(o, 3, StatusInvalid, NoCycle, NoCycle, 4, 4);
    expect_hyp(o, 8, StatusSkipped, NoCycle, NoCycle, 9, 9);
    expect_occasion(o, 9, 10);
  endtask

  // deadline 173: h0 fits exactly, h2 is decided with the counter equal to the deadline
  task automatic test_deadline_edge();
    int o;
    run_occasion(o, 40, mixed_set(173), mixed_plan());
    expect_mixed(o, 0, 0);
    expect_hyp(o, 1, StatusSkipped, 73, NoCycle, 173, 173);
    expect_hyp(o, 2, StatusSkipped, 173, NoCycle, 245, 245);
    expect_mixed(o, 3, 4);
    expect_hyp(o, 5, StatusSkipped, NoCycle, NoCycle, 247, 247);
    expect_hyp(o, 6, StatusInvalid, NoCycle, NoCycle, 248, 248);
    expect_hyp(o, 7, StatusInvalid, NoCycle, NoCycle, 249, 249);
    expect_hyp(o, 8, StatusSkipped, NoCycle, NoCycle, 250, 250);
    expect_occasion(o, 250, 251);
  endtask

  // validity edges: K = 108 and 109 at L = 1, s + L = C and C + 1, L = 0 and 16
  task automatic test_validity();
    ff_set_t s;
    hyp_plan p;
    int o;
    s = empty_set();
    set_size(s, 0, 1'b1, 84);
    set_size(s, 1, 1'b1, 85);
    set_cand(s, 0, 1, 9, 4'b0011);
    set_cand(s, 1, 2, 9, 4'b0001);
    set_cand(s, 2, 0, 0, 4'b0001);
    set_cand(s, 3, 16, 0, 4'b0001);
    p = new();
    p.set_hyp(0, 50, 10, 1'b1);
    run_occasion(o, 10, s, p);
    expect_hyp(o, 0, StatusFound, 1, 73, 82, 83);
    for (int h = 1; h < 5; h++) expect_hyp(o, h, StatusInvalid, NoCycle, NoCycle, 72 + h, 72 + h);
    expect_occasion(o, 76, 84);
  endtask

  task automatic expect_position(int o, int h, int level, int start_cce, int size_idx, int a);
    ff_record_t r;
    r = log_record[o][h];
    check(
        int'(r.level) == level && int'(r.start_cce) == start_cce && int'(r.size_idx) == size_idx
            && int'(r.a) == a,
        $sformatf(
        "hypothesis %0d is L %0d, CCE %0d, size %0d, A %0d; expected %0d, %0d, %0d, %0d",
        h,
        r.level,
        r.start_cce,
        r.size_idx,
        r.a,
        level,
        start_cce,
        size_idx,
        a
        ));
  endtask

  task automatic expect_first_invalid(int o);
    expect_hyp(o, 0, StatusInvalid, NoCycle, NoCycle, 1, 1);
    check(log_prep[o][1] == 2, $sformatf("hypothesis 1 prep at %0d, expected 2", log_prep[o][1]));
  endtask

  // an invalid first hypothesis ends in cycle 1, and the next one is found from its own candidate
  // when that has a second size, and from the next candidate when it has not
  task automatic test_first_invalid();
    ff_set_t s;
    hyp_plan p;
    int o;

    s = empty_set();
    set_size(s, 0, 1'b0, 40);
    set_size(s, 1, 1'b1, 64);
    set_size(s, 2, 1'b1, 20);
    set_cand(s, 0, 4, 0, 4'b0011);
    set_cand(s, 1, 2, 4, 4'b0110);
    p = new();
    p.set_hyp(1, 80, 60, 1'b1);
    p.set_hyp(2, 80, 50, 1'b0);
    p.set_hyp(3, 80, 40, 1'b1);
    run_occasion(o, 10, s, p);
    expect_first_invalid(o);
    expect_position(o, 0, 4, 0, 0, 40);
    expect_position(o, 1, 4, 0, 1, 64);
    expect_position(o, 2, 2, 4, 1, 64);
    expect_position(o, 3, 2, 4, 2, 20);

    s = empty_set();
    set_size(s, 0, 1'b1, 40);
    set_size(s, 1, 1'b0, 64);
    set_size(s, 2, 1'b1, 20);
    set_cand(s, 0, 2, 0, 4'b0010);
    set_cand(s, 1, 4, 4, 4'b0101);
    p = new();
    p.set_hyp(1, 80, 60, 1'b0);
    p.set_hyp(2, 80, 50, 1'b1);
    run_occasion(o, 10, s, p);
    expect_first_invalid(o);
    expect_position(o, 0, 2, 0, 1, 64);
    expect_position(o, 1, 4, 4, 0, 40);
    expect_position(o, 2, 4, 4, 2, 20);
  endtask

  // twelve invalid hypotheses at L = 3, then one found at L = 2
  function automatic ff_set_t stall_set(ref hyp_plan p);
    ff_set_t s;
    s = empty_set();
    set_size(s, 0, 1'b1, 40);
    for (int c = 0; c < 12; c++) set_cand(s, c, 3, 0, 4'b0001);
    set_cand(s, 12, 2, 0, 4'b0001);
    p = new();
    p.set_hyp(12, 70, 40, 1'b1);
    return s;
  endfunction

  // a sink that takes a record only in occasion cycles 50 mod 100 stalls the ninth decision
  task automatic test_rob_full();
    ff_set_t s;
    hyp_plan p;
    int o;
    s = stall_set(p);
    sink_mode = 2;
    run_occasion(o, 8, s, p);
    sink_mode = 0;
    for (int h = 0; h < 8; h++) expect_hyp(o, h, StatusInvalid, NoCycle, NoCycle, h + 1, h + 1);
    for (int h = 8; h < 12; h++) begin
      expect_hyp(o, h, StatusInvalid, NoCycle, NoCycle, 100 * (h - 8) + 51, 100 * (h - 8) + 51);
    end
    expect_hyp(o, 12, StatusFound, 451, 523, 562, 563);
    for (int h = 0; h < 13; h++) expect_retire(o, h, 100 * h + 50);
    expect_occasion(o, 522, 564);
  endtask

  // a sink held past the counter's saturation: later decisions see 0xFFFFF
  task automatic test_saturation();
    ff_set_t s;
    hyp_plan p;
    int o;
    int hold;
    hold = 1_100_000;
    s = stall_set(p);
    sink_mode = 3;
    sink_hold = hold;
    o = log_index(next_number);
    queue_occasion(8, '0);
    arm(s, p);
    wait_drained(1_300_000);
    sink_mode = 0;
    for (int h = 0; h < 8; h++) expect_hyp(o, h, StatusInvalid, NoCycle, NoCycle, h + 1, h + 1);
    for (int h = 8; h < 12; h++) begin
      check(log_record[o][h].status == StatusInvalid && log_record[o][h].cycle == '1, $sformatf(
            "hypothesis %0d decided after saturation: cycle %h", h, log_record[o][h].cycle));
    end
    check(log_prep[o][12] == CycleMax, "prep after saturation");
    check(log_record[o][12].status == StatusSkipped && log_record[o][12].cycle == '1,
          "dispatch after saturation is skipped");
    for (int h = 0; h < 12; h++) expect_retire(o, h, hold + h);
    expect_retire(o, 12, hold + 5 + 72 + 1);
  endtask

  // back-to-back occasions: a normal one, an empty one, an all-invalid one, then one held by quiesce
  task automatic test_back_to_back();
    ff_set_t s_normal;
    ff_set_t s_invalid;
    hyp_plan p;
    hyp_plan p_none;
    int o;
    s_normal = empty_set();
    set_size(s_normal, 1, 1'b1, 64);
    set_cand(s_normal, 3, 4, 4, 4'b0010);
    set_cand(s_normal, 9, 2, 0, 4'b0010);
    p = new();
    p.set_hyp(0, 120, 90, 1'b1);
    p.set_hyp(1, 100, 20, 1'b0);
    s_invalid = empty_set();
    set_size(s_invalid, 0, 1'b1, 100);
    set_cand(s_invalid, 0, 1, 0, 4'b0001);
    set_cand(s_invalid, 1, 4, 10, 4'b0001);

    o = log_index(next_number);
    for (int i = 0; i < 4; i++) queue_occasion(12, '{slot: 8'(i), symbol: 4'(i)});
    arm(s_normal, p);
    p_none = new();
    arm(empty_set(), p_none);
    arm(s_invalid, p_none);
    while (pending.size() > 1) @(posedge clk_i);
    quiesce_request = 1'b1;
    arm(s_normal, p);
    repeat (400) @(posedge clk_i);
    check(pending.size() == 1, "an occasion started under quiesce");
    quiesce_request = 1'b0;
    wait_drained();

    // h0: prep 1..72, attempt 73..162; h1: prep 73..144, attempt 163..182
    expect_hyp(o, 0, StatusFound, 1, 73, 162, 163);
    expect_hyp(o, 1, StatusFailed, 73, 163, 182, 183);
    expect_occasion(o, 144, 184);
    check(log_start[(o+1)%LogOccasions] - log_start[o] == 184, "empty occasion start");
    check(log_empty[(o+1)%LogOccasions] == 1, "empty occasion pulse");
    expect_occasion((o + 1) % LogOccasions, 1, 2);
    check(log_start[(o+2)%LogOccasions] - log_start[(o+1)%LogOccasions] == 2,
          "all-invalid occasion start");
    expect_hyp((o + 2) % LogOccasions, 0, StatusInvalid, NoCycle, NoCycle, 1, 1);
    expect_hyp((o + 2) % LogOccasions, 1, StatusInvalid, NoCycle, NoCycle, 2, 2);
    expect_occasion((o + 2) % LogOccasions, 1, 3);
    check(log_start[(o+3)%LogOccasions] - log_start[(o+2)%LogOccasions] > 400,
          "quiesce did not hold the occasion");
    expect_hyp((o + 3) % LogOccasions, 1, StatusFailed, 73, 163, 182, 183);
    expect_occasion((o + 3) % LogOccasions, 144, 184);
  endtask

  // T = 3: h0 passes on retry 2, h1 fails its only retry, and the core alternates between them.
  // h0: attempts 73..132, 133..182, 213..252; h1: prep 73..144, attempts 183..212, 253..282
  task automatic test_retry();
    hyp_plan p;
    int o;
    p = new();
    p.set_hyp(0, 100, 60, 1'b0);
    p.list_len[0] = 3;
    p.rnti_idx[0] = 2;
    p.set_attempt(0, 2, 50, 1'b0, 17);
    p.set_attempt(0, 3, 40, 1'b1, 33);
    p.set_hyp(1, 100, 30, 1'b0);
    p.list_len[1] = 1;
    p.set_attempt(1, 2, 30, 1'b0, 5);
    run_occasion(o, 8, level2_set(2, 3, 32'hFFFFF), p);
    expect_hyp(o, 0, StatusFound, 1, 73, 252, 253, 3);
    expect_attempt(o, 0, 2, 133);
    expect_attempt(o, 0, 3, 213);
    expect_hyp(o, 1, StatusFailed, 73, 183, 282, 283, 2);
    expect_attempt(o, 1, 2, 253);
    expect_occasion(o, 144, 284);
    check(log_record[o][0].flip_bit == 9'd33 && log_record[o][0].stop_bit == 9'(p.stop_bit[0][3]),
          "flipped and stop bit of the passing retry");
    check(log_record[o][0].rnti_idx == 3'd2, "RNTI index of the passing retry");
    check(log_record[o][1].flip_bit == 9'd5 && log_record[o][1].payload == '0,
          "flipped bit of the last failed retry");
  endtask

  // a failed first attempt ends in cycle 144 as h1's prep does: the retry of h0 goes first
  task automatic test_tie();
    hyp_plan p;
    int o;
    p = new();
    p.set_hyp(0, 100, 72, 1'b0);
    p.list_len[0] = 2;
    p.set_attempt(0, 2, 20, 1'b1, 9);
    p.set_hyp(1, 100, 30, 1'b1);
    run_occasion(o, 8, level2_set(2, 2, 32'hFFFFF), p);
    expect_hyp(o, 0, StatusFound, 1, 73, 164, 165, 2);
    expect_attempt(o, 0, 2, 145);
    expect_hyp(o, 1, StatusFound, 73, 165, 194, 195);
    check(model.seen_tie > 0, "no tie between two ready sets");
  endtask

  // deadline 240: retry 1 of h0 fits at 133 (233), retry 2 at 183 does not and is cut;
  // deadline 233 lets retry 1 fit exactly and cuts retry 2 in the same way
  task automatic test_cut();
    hyp_plan p;
    int o;
    p = new();
    p.set_hyp(0, 100, 60, 1'b0);
    p.list_len[0] = 3;
    p.set_attempt(0, 2, 50, 1'b0, 21);
    p.set_attempt(0, 3, 40, 1'b1, 22);
    for (int d = 0; d < 2; d++) begin
      run_occasion(o, 8, level2_set(1, 3, (d == 0) ? 240 : 233), p);
      expect_hyp(o, 0, StatusRetriesCut, 1, 73, 183, 183, 2);
      expect_attempt(o, 0, 2, 133);
      check(log_record[o][0].flip_bit == 9'd21 && log_record[o][0].stop_bit == 9'(p.stop_bit[0][2]),
            "stop and flipped bit of a cut hypothesis");
      expect_occasion(o, 72, 184);
    end
    run_occasion(o, 8, level2_set(1, 3, 232), p);
    expect_hyp(o, 0, StatusRetriesCut, 1, 73, 133, 133, 1);
    check(model.seen_cut >= 3, "retries cut");
  endtask

  // T = 8 with a full flip list and no pass: nine attempts, then FAILED
  task automatic test_all_retries();
    hyp_plan p;
    int o;
    p = new();
    p.set_hyp(0, 50, 30, 1'b0);
    p.list_len[0] = 8;
    for (int j = 2; j <= MaxAttempts; j++) p.set_attempt(0, j, 20 + j, 1'b0, 100 + j);
    run_occasion(o, 8, level2_set(1, 8, 32'hFFFFF), p);
    check(log_record[o][0].status == StatusFailed && log_record[o][0].attempts == 4'd9,
          "nine attempts of T = 8");
    check(log_record[o][0].flip_bit == 9'd109, "flipped bit of retry 8");
  endtask

  // abort of an occasion in each phase; h0 and h1 at L = 2, h2 at L = 16, h3 at L = 2
  function automatic ff_set_t abort_set(int retries);
    ff_set_t s;
    s = level2_set(2, retries, 32'hFFFFF);
    set_cand(s, 2, 16, 20, 4'b0001);
    set_cand(s, 3, 2, 40, 4'b0001);
    return s;
  endfunction

  function automatic hyp_plan abort_plan();
    hyp_plan p;
    p = new();
    p.set_hyp(0, 120, 60, 1'b0);
    p.list_len[0] = 2;
    p.set_attempt(0, 2, 50, 1'b1, 12);
    p.set_hyp(1, 100, 100, 1'b1);
    p.set_hyp(2, 300, 200, 1'b0);
    p.set_hyp(3, 100, 40, 1'b1);
    return p;
  endfunction

  // in the first prep: ABORT in cycle 20, effect in 22, every hypothesis ABORTED from 22 on
  task automatic test_abort_prep();
    int o;
    run_occasion(o, 60, abort_set(2), abort_plan(), 20);
    check(log_abort[o] == 22, $sformatf("abort at %0d, expected 22", log_abort[o]));
    expect_hyp(o, 0, StatusAborted, 1, NoCycle, 22, 22);
    for (int h = 1; h < 4; h++) expect_hyp(o, h, StatusAborted, NoCycle, NoCycle, 22 + h, 22 + h);
    expect_occasion(o, 22, 26);
  endtask

  // in an attempt with the next prep in flight: h0's first attempt runs 73..132 and h1's prep
  // 73..144; ABORT in 100 ends both in 102
  task automatic test_abort_attempt();
    int o;
    run_occasion(o, 60, abort_set(2), abort_plan(), 100);
    expect_hyp(o, 0, StatusAborted, 1, 73, 102, 102);
    expect_hyp(o, 1, StatusAborted, 73, NoCycle, 102, 102);
    expect_hyp(o, 2, StatusAborted, NoCycle, NoCycle, 103, 103);
    expect_hyp(o, 3, StatusAborted, NoCycle, NoCycle, 104, 104);
    expect_occasion(o, 102, 105);
  endtask

  // h0's first attempt ends in 132 and leads to a retry: ABORT in 131 takes effect in 133,
  // when retry 1 is ready, so h0 is ABORTED; ABORT in 132 ends retry 1, started in 133
  task automatic test_abort_retry();
    int o;
    for (int w = 131; w <= 132; w++) begin
      run_occasion(o, 60, abort_set(2), abort_plan(), w);
      check(log_abort[o] == w + 2, "abort cycle");
      expect_hyp(o, 0, StatusAborted, 1, 73, w + 2, w + 2);
      check(log_attempt[o][0][2] == ((w == 131) ? NoCycle : 133), "retry start before the abort");
      expect_hyp(o, 1, StatusAborted, 73, NoCycle, w + 2, w + 2);
    end
  endtask

  // verdicts next to the abort: h1's only attempt runs 153..201 and passes; an abort taking
  // effect in 202 keeps it, one taking effect in 201 ends it without a verdict, and h2 is in
  // its prep from 153
  task automatic test_abort_verdict();
    hyp_plan p;
    int o;
    p = abort_plan();
    p.set_attempt(0, 2, 20, 1'b1, 12);
    p.set_hyp(1, 100, 49, 1'b1);
    for (int w = 200; w >= 199; w--) begin
      for (int keep = 0; keep < 2; keep++) begin
        verdict_in_abort = keep;
        run_occasion(o, 60, abort_set(2), p, w);
        verdict_in_abort = 1'b0;
        expect_hyp(o, 0, StatusFound, 1, 73, 152, 153, 2);
        if (w == 200) begin
          expect_hyp(o, 1, StatusFound, 73, 153, 201, 202);
        end else begin
          expect_hyp(o, 1, StatusAborted, 73, 153, 201, 201);
        end
        expect_hyp(o, 2, StatusAborted, 153, NoCycle, w + 2, w + 2);
      end
    end
  endtask

  // after the last prep, T = 0: h2 (L = 16) runs from 297 and h3 is ready from 369; the bank
  // went back at the end of h3's prep in 368 and the abort does not release it again, and the
  // next occasion in the other bank is untouched
  task automatic test_abort_last();
    int o;
    int number;
    number = next_number;
    o = log_index(number);
    queue_occasion(60, '0);
    queue_occasion(60, '0);
    arm(abort_set(0), abort_plan());
    abort_in_cycle(number, 400);
    arm(abort_set(0), abort_plan());
    wait_drained();
    expect_hyp(o, 0, StatusFailed, 1, 73, 132, 133);
    expect_hyp(o, 1, StatusFound, 73, 145, 244, 245);
    expect_hyp(o, 2, StatusAborted, 145, 297, 402, 402);
    expect_hyp(o, 3, StatusAborted, 297, NoCycle, 402, 402);
    expect_occasion(o, 368, 403);
    expect_hyp((o + 1) % LogOccasions, 1, StatusFound, 73, 145, 244, 245);
  endtask

  // a second ABORT of an occasion that is being aborted is accepted and has no effect, and an
  // ABORT of an occasion in its last record's write cycle is accepted without effect
  task automatic test_abort_twice();
    int o;
    int number;
    ff_set_t s;
    hyp_plan p;
    number = next_number;
    o = log_index(number);
    s = abort_set(2);
    for (int c = 4; c < 40; c++) set_cand(s, c, 0, 0, 4'b0001);
    queue_occasion(60, '0);
    sink_mode = 2;
    arm(s, abort_plan());
    abort_in_cycle(number, 10);
    abort_in_cycle(number, 13);
    wait_drained();
    sink_mode = 0;
    check(model.seen_abort >= 1 && log_abort[o] == 12, "first abort");
    for (int h = 4; h < 40; h++) check(log_record[o][h].status == StatusAborted, "aborted record");

    p = new();
    p.set_hyp(0, 100, 50, 1'b1);
    for (int w = 123; w >= 122; w--) begin
      run_occasion(o, 60, level2_set(1, 0, 32'hFFFFF), p, w);
      expect_hyp(o, 0, StatusFound, 1, 73, 122, 123);
      check(log_abort[o] == NoCycle, "abort of a finished occasion took effect");
    end
  endtask

  // with the prep stage waiting for a free set: h0's retry runs 133..182, h1 is ready from 145
  // and h2 waits from 145; an abort in 152 ends all three in that cycle
  task automatic test_abort_waiting();
    int o;
    run_occasion(o, 60, abort_set(2), abort_plan(), 150);
    expect_hyp(o, 0, StatusAborted, 1, 73, 152, 152);
    expect_attempt(o, 0, 2, 133);
    expect_hyp(o, 1, StatusAborted, 73, NoCycle, 152, 152);
    expect_hyp(o, 2, StatusAborted, NoCycle, NoCycle, 152, 152);
    expect_hyp(o, 3, StatusAborted, NoCycle, NoCycle, 153, 153);
    expect_occasion(o, 152, 154);
  endtask

  // no skip or cut in ta: h0 fails in 73..132 and its retry, ready in 133, misses DEADLINE 232,
  // so ABORT in 131 meets the cut in 133; in the second plan h0 passes in 73..200 and h1, ready
  // since 145, misses DEADLINE 300 in 201, where ABORT in 199 takes effect. Each plan runs once
  // without the abort first.
  task automatic test_abort_dispatch();
    hyp_plan p;
    int o;
    int number;
    p = new();
    p.set_hyp(0, 100, 60, 1'b0);
    p.list_len[0] = 1;
    for (int aborted = 0; aborted < 2; aborted++) begin
      number = next_number;
      o = log_index(number);
      queue_occasion(8, '0);
      arm(level2_set(2, 1, 232), p);
      if (aborted) abort_in_cycle(number, 131);
      wait_drained();
      if (aborted) begin
        check(log_abort[o] == 133, $sformatf("abort at %0d, expected 133", log_abort[o]));
        expect_hyp(o, 0, StatusAborted, 1, 73, 133, 133);
        expect_hyp(o, 1, StatusAborted, 73, NoCycle, 133, 133);
        expect_occasion(o, 133, 134);
      end else begin
        expect_hyp(o, 0, StatusRetriesCut, 1, 73, 133, 133, 1);
        expect_hyp(o, 1, StatusSkipped, 73, NoCycle, 145, 145);
      end
    end

    p = new();
    p.set_hyp(0, 100, 128, 1'b1);
    p.set_hyp(1, 150, 50, 1'b0);
    for (int aborted = 0; aborted < 2; aborted++) begin
      number = next_number;
      o = log_index(number);
      queue_occasion(8, '0);
      arm(level2_set(2, 0, 300), p);
      if (aborted) abort_in_cycle(number, 199);
      wait_drained();
      expect_hyp(o, 0, StatusFound, 1, 73, 200, 201);
      expect_hyp(o, 1, aborted ? StatusAborted : StatusSkipped, 73, NoCycle, 201, 201);
      expect_occasion(o, 144, 202);
      if (aborted)
        check(log_abort[o] == 201, $sformatf("abort at %0d, expected 201", log_abort[o]));
    end
  endtask

  // records of an earlier occasion hold slots of the shared reorder buffer: occasion A writes eight
  // INVALID records in cycles 1 to 8 and finishes, B starts in A's cycle 9 with the sink held until
  // B's cycle 50, so B's h0 is decided in 51, the cycle after the first of A's records retires, and
  // every record of A retires before B's first
  task automatic test_rob_shared();
    ff_set_t s_invalid;
    hyp_plan p;
    hyp_plan p_none;
    int oa;
    int ob;
    s_invalid = empty_set();
    set_size(s_invalid, 0, 1'b1, 40);
    for (int c = 0; c < RobDepth; c++) set_cand(s_invalid, c, 3, 0, 4'b0001);
    p = new();
    p.set_hyp(0, 100, 50, 1'b1);
    p.set_hyp(1, 100, 50, 1'b0);
    p_none = new();
    oa = log_index(next_number);
    ob = log_index(next_number + 1);
    queue_occasion(8, '0);
    queue_occasion(8, '0);
    sink_mode = 3;
    sink_hold = 50;
    arm(s_invalid, p_none);
    arm(level2_set(2, 0, 32'hFFFFF), p);
    wait_drained();
    sink_mode = 0;
    check(log_start[ob] - log_start[oa] == 9, $sformatf(
          "second occasion starts in cycle %0d of the first, expected 9",
          log_start[ob] - log_start[oa]
          ));
    for (int h = 0; h < RobDepth; h++) begin
      expect_hyp(oa, h, StatusInvalid, NoCycle, NoCycle, h + 1, h + 1);
      check(log_retire[oa][h] - log_start[ob] == 50 + h, $sformatf(
            "first occasion's hypothesis %0d retired in cycle %0d of the second",
            h,
            log_retire[oa][h] - log_start[ob]
            ));
    end
    expect_hyp(ob, 0, StatusFound, 51, 123, 172, 173);
    check(log_retire[ob][0] > log_retire[oa][RobDepth-1], "records of the second occasion first");
  endtask

  // two cores: preps go to the core with more free sets, core 0 on a tie, and verdicts of both
  // cores in cycle 216 are written together in 217
  task automatic test_dual();
    hyp_plan p;
    int o;
    p = new();
    p.set_hyp(0, 200, 144, 1'b1);
    p.set_hyp(1, 100, 72, 1'b1);
    p.set_hyp(2, 100, 50, 1'b1);
    p.set_hyp(3, 100, 50, 1'b0);
    p.set_hyp(4, 100, 50, 1'b1);
    run_occasion(o, 12, level2_set(5, 1, 32'hFFFFF), p);
    for (int h = 0; h < 5; h++) begin
      check(log_prep_core[o][h] == h % 2 && log_attempt_core[o][h] == h % 2, $sformatf(
            "hypothesis %0d on core %0d, expected %0d", h, log_attempt_core[o][h], h % 2));
    end
    expect_hyp(o, 0, StatusFound, 1, 73, 216, 217);
    expect_hyp(o, 1, StatusFound, 73, 145, 216, 217);
    expect_hyp(o, 2, StatusFound, 145, 217, 266, 267);
    expect_hyp(o, 3, StatusFailed, 217, 289, 338, 339);
    expect_hyp(o, 4, StatusFound, 289, 361, 410, 411);
    expect_occasion(o, 360, 412);
    check(model.seen_double_verdict > 0, "no verdicts of both cores in one cycle");
  endtask

  // the same occasion aborted in cycle 182: h0 and h1 run on both cores and h2 is in its prep
  // into core 0, so three held sets get ABORTED in one cycle
  task automatic test_dual_abort();
    hyp_plan p;
    int o;
    p = new();
    p.set_hyp(0, 200, 144, 1'b1);
    p.set_hyp(1, 100, 72, 1'b1);
    for (int h = 2; h < 5; h++) p.set_hyp(h, 100, 50, 1'b1);
    run_occasion(o, 12, level2_set(5, 1, 32'hFFFFF), p, 180);
    expect_hyp(o, 0, StatusAborted, 1, 73, 182, 182);
    expect_hyp(o, 1, StatusAborted, 73, 145, 182, 182);
    expect_hyp(o, 2, StatusAborted, 145, NoCycle, 182, 182);
    expect_hyp(o, 3, StatusAborted, NoCycle, NoCycle, 183, 183);
    expect_hyp(o, 4, StatusAborted, NoCycle, NoCycle, 184, 184);
    expect_occasion(o, 182, 185);
  endtask

  // random sets, outcomes, flip lists, sink stalls, prep latencies and aborts against the model
  function automatic ff_set_t random_set(ref hyp_plan p, input int num_cce);
    ff_set_t s;
    int hyps;
    s = empty_set();
    for (int z = 0; z < NumSizes; z++)
    set_size(s, z, $urandom_range(9) != 0, $urandom_range(AMax, AMin));
    hyps = 0;
    for (int c = 0; c < NumCand; c++) begin
      logic [NumSizes-1:0] mask;
      int level;
      mask = ($urandom_range(3) == 0) ? 4'($urandom) : 4'b0000;
      if (hyps + $countones(mask) > MaxHyp) mask = '0;
      hyps += $countones(mask);
      case ($urandom_range(
          11
      ))
        0: level = $urandom_range(31);
        1, 2: level = 1;
        3, 4: level = 2;
        5, 6: level = 4;
        7, 8: level = 8;
        default: level = 16;
      endcase
      set_cand(s, c, level, $urandom_range(num_cce + 2), mask);
    end
    s.retries = RetryWidth'(($urandom_range(2) == 0) ? 0 : $urandom_range(MaxRetries));
    p = new();
    for (int h = 0; h < MaxHyp; h++) begin
      int full;
      full = $urandom_range(1100, 40);
      p.set_hyp(h, full, $urandom_range(full, 5), $urandom_range(3) == 0);
      p.list_len[h] = $urandom_range(MaxRetries);
      for (int j = 2; j <= MaxAttempts; j++) begin
        p.set_attempt(h, j, $urandom_range(full, 5), $urandom_range(4) == 0, $urandom_range(511, 1
                      ));
      end
    end
    case ($urandom_range(
        3
    ))
      0: s.deadline = cycle_t'($urandom_range(3000));
      1: s.deadline = cycle_t'($urandom_range(20000));
      default: s.deadline = '1;
    endcase
    return s;
  endfunction

  // few short hypotheses at L = 1 and 2 with long flip lists and deadlines near the work
  // they hold, so that retries alternate, meet preps and get cut
  function automatic ff_set_t retry_set(ref hyp_plan p);
    ff_set_t s;
    int n;
    s = empty_set();
    set_size(s, 0, 1'b1, $urandom_range(84, AMin));
    set_size(s, 1, 1'b1, $urandom_range(84, AMin));
    n = $urandom_range(8, 1);
    for (int c = 0; c < n; c++)
    set_cand(s, c, $urandom_range(2, 1), 2 * c, 4'($urandom_range(3, 1)));
    s.retries = RetryWidth'($urandom_range(MaxRetries, 1));
    p = new();
    for (int h = 0; h < MaxHyp; h++) begin
      int full;
      full = $urandom_range(150, 40);
      p.set_hyp(h, full, $urandom_range(full, 5), $urandom_range(7) == 0);
      p.list_len[h] = $urandom_range(MaxRetries);
      for (int j = 2; j <= MaxAttempts; j++) begin
        p.set_attempt(h, j, $urandom_range(full, 5), $urandom_range(7) == 0, $urandom_range(511, 1
                      ));
      end
    end
    s.deadline = cycle_t'($urandom_range(3000, 200));
    return s;
  endfunction

  task automatic test_random(int occasions, bit dense = 1'b0);
    sink_mode   = 1;
    prep_random = 1'b1;
    for (int i = 0; i < occasions; i++) begin
      ff_set_t s;
      hyp_plan p;
      int num_cce;
      num_cce = $urandom_range(NumCce, 1);
      s = dense ? retry_set(p) : random_set(p, num_cce);
      sink_percent = $urandom_range(100, 5);
      abort_percent = ($urandom_range(2) == 0) ? $urandom_range(20, 1) : 0;
      verdict_in_abort = $urandom_range(1);
      queue_occasion(num_cce, '{slot: 8'($urandom), symbol: 4'($urandom)});
      arm(s, p);
    end
    wait_drained(4_000_000);
    sink_mode = 0;
    prep_random = 1'b0;
    abort_percent = 0;
    verdict_in_abort = 1'b0;
  endtask

  // reset while an occasion runs and records wait for a slow sink, then a fresh occasion
  task automatic test_reset(int occasions);
    for (int i = 0; i < occasions; i++) begin
      ff_set_t s;
      hyp_plan p;
      int num_cce;
      int wait_cycles;
      num_cce = $urandom_range(NumCce, 1);
      s = random_set(p, num_cce);
      sink_mode = 1;
      sink_percent = 10;
      prep_random = 1'b1;
      queue_occasion(num_cce, '0);
      arm(s, p);
      wait_cycles = $urandom_range(3000, 1);
      repeat (wait_cycles) @(posedge clk_i);
      #0.3 rst_ni = 1'b0;
      model = new(Cores);
      abort_prev = '0;
      pending.delete();
      plans.delete();
      bank_owned = '0;
      next_number = 0;
      rate_at = NoCycle;
      frozen_at = NoCycle;
      for (int c = 0; c < MaxCores; c++) core_end[c] = NoCycle;
      for (int k = 0; k < RobDepth; k++) slot_entry[k] = null;
      done_seen = '0;
      model_written = '0;
      arm_request = 1'b0;
      abort_write_at = NoCycle;
      sink_mode = 0;
      prep_random = 1'b0;
      repeat (2) @(posedge clk_i);
      #0.5 rst_ni = 1'b1;
      check(!running && drained && !rec_valid && !abortable.valid,
            "state left over from before the reset");
      if (Cores == 1) test_basic();
      else test_dual();
    end
  endtask

  // n hypotheses at L = 16 with A = 40 in either decoding mode
  function automatic ff_set_t level16_set(int n, mode_e mode, int retries);
    ff_set_t s;
    s = empty_set();
    s.mode = mode;
    s.retries = RetryWidth'(retries);
    set_size(s, 0, 1'b1, 40);
    for (int c = 0; c < n; c++) set_cand(s, c, 16, 16 * c, 4'b0001);
    return s;
  endfunction

  task automatic expect_prep(int o, int h, int core, int prep, int attempt);
    check(log_prep[o][h] == prep && log_prep_core[o][h] == core, $sformatf(
          "hypothesis %0d prep at %0d on core %0d, expected %0d on core %0d",
          h,
          log_prep[o][h],
          log_prep_core[o][h],
          prep,
          core
          ));
    check(log_attempt[o][h][1] == attempt, $sformatf(
          "hypothesis %0d attempt at %0d, expected %0d", h, log_attempt[o][h][1], attempt));
  endtask

  // one core, P = 152: the prep of h1 ends in the last cycle that h0 may run (153 + 900 - 152),
  // and h2 waits for neither bound once h1 has ended early and both sets are free
  task automatic test_list_late();
    hyp_plan p;
    int o;
    p = new();
    p.set_hyp(0, 900, 900, 1'b1);
    p.set_hyp(1, 900, 300, 1'b0);
    p.set_hyp(2, 500, 500, 1'b1);
    p.list_len[1] = MaxRetries;
    run_occasion(o, 48, level16_set(3, ModeList, MaxRetries), p);
    expect_prep(o, 0, 0, 1, 153);
    expect_prep(o, 1, 0, 153 + 900 - 152, 1053);
    expect_prep(o, 2, 0, 1353, 1505);
    expect_hyp(o, 1, StatusFailed, 901, 1053, 1352, 1353);
    expect_hyp(o, 2, StatusFound, 1353, 1505, 2004, 2005);

    // the same occasion in SC-flip mode keeps the early prep and retries h1
    p.list_len[1] = 0;
    run_occasion(o, 48, level16_set(3, ModeFlip, MaxRetries), p);
    expect_prep(o, 0, 0, 1, 153);
    expect_prep(o, 1, 0, 153, 1053);
    expect_prep(o, 2, 0, 1053, 1353);

    // the deadline fit of a list attempt uses its L_full: h0 fits at 153 + 900 exactly
    p = new();
    p.set_hyp(0, 900, 900, 1'b1);
    p.set_hyp(1, 900, 900, 1'b1);
    run_occasion(o, 48, level16_set(2, ModeList, 0), p);
    begin
      ff_set_t s;
      s = level16_set(2, ModeList, 0);
      s.deadline = cycle_t'(1053);
      run_occasion(o, 48, s, p);
      expect_hyp(o, 0, StatusFound, 1, 153, 1052, 1053);
      expect_hyp(o, 1, StatusSkipped, 901, NoCycle, 1053, 1053);
      s.deadline = cycle_t'(1052);
      run_occasion(o, 48, s, p);
      expect_hyp(o, 0, StatusSkipped, 1, NoCycle, 153, 153);
    end
    check(model.seen_late_wait > 0, "no prep held back by the list rule");
  endtask

  // two cores: h2 may go to either core from 901 and goes to core 0, h3 finds core 1 with both
  // sets free while core 0 starts h2, and h4 waits for core 0's bound before core 1's
  task automatic test_list_dual();
    hyp_plan p;
    int o;
    p = new();
    p.set_hyp(0, 900, 900, 1'b1);
    p.set_hyp(1, 748, 748, 1'b0);
    p.set_hyp(2, 900, 900, 1'b1);
    p.set_hyp(3, 900, 900, 1'b0);
    p.set_hyp(4, 500, 500, 1'b1);
    run_occasion(o, 96, level16_set(5, ModeList, 0), p);
    expect_prep(o, 0, 0, 1, 153);
    expect_prep(o, 1, 1, 153, 305);
    expect_prep(o, 2, 0, 901, 1053);
    expect_prep(o, 3, 1, 1053, 1205);
    expect_prep(o, 4, 0, 1053 + 900 - 152, 1953);
    check(model.seen_late_tie > 0, "no tie of two cores under the list rule");
  endtask

  // random occasions of both modes back to back
  task automatic test_list_random(int occasions);
    sink_mode   = 1;
    prep_random = 1'b1;
    for (int i = 0; i < occasions; i++) begin
      ff_set_t s;
      hyp_plan p;
      int num_cce;
      num_cce = $urandom_range(NumCce, 1);
      s = random_set(p, num_cce);
      s.mode = ($urandom_range(3) == 0) ? ModeFlip : ModeList;
      sink_percent = $urandom_range(100, 5);
      abort_percent = ($urandom_range(3) == 0) ? $urandom_range(20, 1) : 0;
      queue_occasion(num_cce, '{slot: 8'($urandom), symbol: 4'($urandom)});
      arm(s, p);
    end
    wait_drained(4_000_000);
    sink_mode = 0;
    prep_random = 1'b0;
    abort_percent = 0;
    check(model.seen_late_wait > 0, "no prep held back by the list rule");
  endtask

  initial begin
    for (int o = 0; o < LogOccasions; o++) clear_log(o);
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    reset_dut();

    // directed tests with cycle figures of one core
    if (Cores == 1) begin
      if (test_name inside {"all", "basic"}) test_basic();
      if (test_name inside {"all", "deadline"}) begin
        test_deadline_dispatch();
        test_deadline_counter();
        test_deadline_zero();
        test_deadline_edge();
      end
      if (test_name inside {"all", "basic"}) test_validity();
      if (test_name inside {"all", "first_invalid"}) test_first_invalid();
      if (test_name inside {"all", "rob_full"}) test_rob_full();
      if (test_name inside {"all", "back_to_back"}) test_back_to_back();
      if (test_name inside {"all", "retry"}) begin
        test_retry();
        test_tie();
        test_cut();
        test_all_retries();
      end
      if (test_name inside {"all", "abort"}) begin
        test_abort_prep();
        test_abort_attempt();
        test_abort_retry();
        test_abort_verdict();
        test_abort_last();
        test_abort_twice();
        test_abort_waiting();
      end
      if (test_name inside {"all", "abort_dispatch"}) test_abort_dispatch();
      if (test_name inside {"all", "rob_shared"}) test_rob_shared();
      if (test_name == "saturation") test_saturation();
      if (test_name inside {"all", "list_late"}) test_list_late();
    end else begin
      if (test_name inside {"all", "dual"}) begin
        test_dual();
        test_dual_abort();
      end
      if (test_name inside {"all", "list_dual"}) test_list_dual();
    end

    if (test_name inside {"all", "random"}) test_random(12);
    if (test_name inside {"all", "retry_random"}) test_random(30, 1'b1);
    if (test_name inside {"all", "reset"}) test_reset(3);
    if (test_name inside {"all", "list_random"}) test_list_random(12);
    check(model.rob.size() == 0, "model reorder buffer not empty at the end");
    $display("seen: %0d retries, %0d cuts, %0d dispatch skips, %0d ties", model.seen_retry,
             model.seen_cut, model.seen_skip, model.seen_tie);
    $display("seen: %0d aborts with %0d held records, %0d cycles with verdicts of both cores",
             model.seen_abort, model.seen_abort_record, model.seen_double_verdict);
    $display("seen: %0d list preps held back, %0d list ties", model.seen_late_wait,
             model.seen_late_tie);
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
