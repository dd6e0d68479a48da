`timescale 1ns / 1ps

module tb_list;

  import ff_pkg::*;
  import list_ref_pkg::*;

  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned PenaltyWidth = 10;
  localparam int unsigned Attempts = 400;
  localparam int PenaltyMax = 8 * LlrMax;
  // keeps every path metric below the 16-bit range that the decoding rule guarantees
  localparam int PmBudget = 60_000;
  // path metrics must reach well into the upper half of the range
  localparam int PeakTarget = 45_000;

  logic clk;
  logic rst_n;
  logic start;
  logic halt;
  logic penalty_valid;
  logic [NumSlots-1:0][PenaltyWidth-1:0] penalty;
  logic leaf_valid;
  logic leaf_split;
  logic leaf_check;
  logic leaf_last;
  llr_t [NumSlots-1:0] leaf_llr;
  logic [NumSlots-1:0][1:0] child_fail;
  logic [BitIdxWidth-1:0] leaf_index;
  pm_t list_stop;
  logic select;
  logic [NumSlots-1:0] slot_live;
  logic [NumSlots-1:0][SlotIdxWidth-1:0] slot_parent;
  logic [NumSlots-1:0] slot_bit;
  logic [NumSlots-1:0] slot_flag;
  pm_t [NumSlots-1:0] slot_pm;
  logic stop;
  logic pass;
  logic [SlotIdxWidth-1:0] winner;

  ff_list u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .start_i        (start),
      .halt_i         (halt),
      .penalty_valid_i(penalty_valid),
      .penalty_i      (penalty),
      .leaf_valid_i   (leaf_valid),
      .leaf_split_i   (leaf_split),
      .leaf_check_i   (leaf_check),
      .leaf_last_i    (leaf_last),
      .leaf_index_i   (leaf_index),
      .leaf_llr_i     (leaf_llr),
      .child_fail_i   (child_fail),
      .list_stop_i    (list_stop),
      .select_o       (select),
      .slot_live_o    (slot_live),
      .slot_parent_o  (slot_parent),
      .slot_bit_o     (slot_bit),
      .slot_flag_o    (slot_flag),
      .slot_pm_o      (slot_pm),
      .stop_o         (stop),
      .pass_o         (pass),
      .winner_o       (winner)
  );

  ff_list_props u_list_props (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .start_i        (start),
      .halt_i         (halt),
      .penalty_valid_i(penalty_valid),
      .penalty_i      (penalty),
      .leaf_valid_i   (leaf_valid),
      .leaf_split_i   (leaf_split),
      .leaf_check_i   (leaf_check),
      .leaf_last_i    (leaf_last),
      .leaf_index_i   (leaf_index),
      .leaf_llr_i     (leaf_llr),
      .child_fail_i   (child_fail),
      .list_stop_i    (list_stop),
      .select_o       (select),
      .slot_live_o    (slot_live),
      .slot_parent_o  (slot_parent),
      .slot_bit_o     (slot_bit),
      .slot_flag_o    (slot_flag),
      .slot_pm_o      (slot_pm),
      .stop_o         (stop),
      .pass_o         (pass),
      .winner_o       (winner),
      .pm_i           (u_dut.pm_q),
      .pm_charged_i   (u_dut.pm_charged),
      .leaf_i         (u_dut.leaf_q),
      .child_pm_i     (u_dut.child_pm),
      .leaf_penalty_i (u_dut.penalty)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  int cycle = 0;
  int errors = 0;
  int seed = 1;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  // reference path metrics
  metrics_t paths;

  // expected selections, checked in the cycle they are due
  outcome_t due[$];
  int selections;
  int checked_stops;
  int peak_pm;

  always @(negedge clk) begin
    if (rst_n) begin
      if (due.size() > 0 && due[0].cycle == cycle) begin
        outcome_t want;
        want = due.pop_front();
        check_select(want);
      end else if (select !== 1'b0 || stop !== 1'b0 || pass !== 1'b0) begin
        $error("cycle %0d: select %b stop %b pass %b with no selection due", cycle, select, stop,
               pass);
        errors++;
      end
    end
  end

  function automatic void check_select(outcome_t want);
    bit bad;
    bad = select !== 1'b1 || slot_live !== want.live || stop !== want.stop ||
        pass !== want.pass || (want.pass && winner !== SlotIdxWidth'(want.winner));
    for (int r = 0; r < NumSlots; r++) begin
      if (slot_parent[r] !== SlotIdxWidth'(want.parent[r]) || slot_bit[r] !== want.decided[r] ||
          slot_flag[r] !== want.flag[r] || slot_pm[r] !== pm_t'(want.pm[r])) begin
        bad = 1'b1;
      end
    end
    selections++;
    if (want.stop) checked_stops++;
    for (int r = 0; r < NumSlots; r++) begin
      if (want.pm[r] > peak_pm) peak_pm = want.pm[r];
    end
    if (bad) begin
      errors++;
      $error("cycle %0d: selection live %b stop %b pass %b winner %0d, expected %b %b %b %0d",
             cycle, slot_live, stop, pass, winner, want.live, want.stop, want.pass, want.winner);
      for (int r = 0; r < NumSlots; r++) begin
        $display("  slot %0d: parent %0d bit %0d flag %0d pm %0d, expected %0d %0d %0d %0d", r,
                 slot_parent[r], slot_bit[r], slot_flag[r], slot_pm[r], want.parent[r],
                 want.decided[r], want.flag[r], want.pm[r]);
      end
    end
  endfunction

  // stimulus
  typedef enum int {
    StyleRandom,
    StyleTies,
    StyleFlagged,
    StyleFrozen,
    StyleHeavy
  } style_e;

  int counts_at_split[NumSlots+1];
  int tie_selections;
  int end_ties;
  int all_flagged_stops;
  int passes;
  int failed_last;
  int frozen_leaves;
  int penalty_before_leaf;
  int halts[3];
  int dead_slot_garbage;

  // checks: live counts, flags raised, stops, passes and winners out of slot order
  int checks_at_count[NumSlots+1];
  int check_flags_raised;
  int check_zero_llr;
  int check_rule_stops;
  int check_flagged_stops;
  int check_passes;
  int check_later_winners;
  int check_unsorted_winners;
  int check_end_ties;

  // early stop: the offset of the running attempt, the index of the next leaf and its split count
  int stop_offset;
  int next_index;
  int split_count;
  int rule_stops_first;
  int rule_stops_mid;
  int rule_stops_last;
  int edge_passes;
  int edge_continues;
  int edge_stops;
  int frozen_above;
  int wide_bound_selections;
  outcome_t last_outcome;

  task automatic idle_inputs();
    start = 1'b0;
    halt = 1'b0;
    penalty_valid = 1'b0;
    penalty = '0;
    leaf_valid = 1'b0;
    leaf_split = 1'b0;
    leaf_check = 1'b0;
    leaf_last = 1'b0;
    leaf_llr = '0;
    leaf_index = '0;
    child_fail = '0;
  endtask

  task automatic next_cycle();
    @(posedge clk);
    #0.1;
    idle_inputs();
  endtask

  function automatic int draw_llr(style_e style);
    case (style)
      StyleTies:  return int'($urandom_range(4)) - 2;
      StyleHeavy: return int'($urandom_range(2 * LlrMax)) - LlrMax;
      default: begin
        if ($urandom_range(7) == 0) return int'($urandom_range(6)) - 3;
        return int'($urandom_range(2 * LlrMax)) - LlrMax;
      end
    endcase
  endfunction

  function automatic int path_peak();
    int peak;
    peak = 0;
    for (int p = 0; p < paths.count; p++) begin
      if (paths.pm[p] > peak) peak = paths.pm[p];
    end
    return peak;
  endfunction

  // one rate-0 step cycle
  task automatic send_penalty(style_e style);
    int amount[NumSlots];
    int most;
    most = style == StyleHeavy ? PenaltyMax : (style == StyleTies ? 2 : 64);
    if (path_peak() + most + LlrMax > PmBudget) most = 0;
    penalty_valid = 1'b1;
    for (int p = 0; p < NumSlots; p++) begin
      amount[p] = $urandom_range(most);
      if (style == StyleTies && $urandom_range(1)) amount[p] = 1;
      if (p < paths.count) begin
        penalty[p] = PenaltyWidth'(amount[p]);
        paths.pm[p] += amount[p];
      end else begin
        penalty[p] = PenaltyWidth'($urandom_range(PenaltyMax));
        dead_slot_garbage++;
      end
    end
  endtask

  // one leaf and its two selection cycles; returns 1 when the attempt ended at it
  task automatic send_leaf(style_e style, bit split, bit check, bit last, int fail_percent,
                           int halt_at, output bit ended);
    int llr[NumSlots];
    bit [1:0] fail[NumSlots];

    for (int p = 0; p < NumSlots; p++) begin
      llr[p]  = draw_llr(style);
      fail[p] = '0;
      for (int d = 0; d < 2; d++) fail[p][d] = $urandom_range(99) < fail_percent;
    end
    drive_leaf(llr, fail, split, check, last, halt_at, ended);
  endtask

  // smallest metric of the unflagged live slots of an outcome, -1 when every slot is flagged
  function automatic int open_minimum(outcome_t want);
    int least;
    least = -1;
    for (int r = 0; r < NumSlots; r++) begin
      if (want.live[r] && !want.flag[r] && (least < 0 || want.pm[r] < least)) least = want.pm[r];
    end
    return least;
  endfunction

  task automatic drive_leaf(int llr[NumSlots], bit [1:0] fail[NumSlots], bit split, bit check,
                            bit last, int halt_at, output bit ended);
    outcome_t want;
    metrics_t prior;
    int tied;
    int index;
    int bound;
    int least;

    for (int p = 0; p < NumSlots; p++) begin
      leaf_llr[p]   = llr_t'(llr[p]);
      child_fail[p] = fail[p];
    end
    index = next_index;
    next_index = index + 1 + int'($urandom_range(2));
    if (next_index > NMax - 1) next_index = NMax - 1;
    leaf_index = BitIdxWidth'(index);
    list_stop = pm_t'(stop_offset);
    leaf_valid = 1'b1;
    leaf_split = split;
    leaf_check = check;
    leaf_last = last;

    // ties among the candidates that compete for a slot
    tied = 0;
    if (check) begin
      checks_at_count[paths.count]++;
    end else if (split) begin
      counts_at_split[paths.count]++;
      for (int x = 0; x < 2 * paths.count; x++) begin
        for (int y = x + 1; y < 2 * paths.count; y++) begin
          if (paths.pm[x/2] + leaf_penalty(
                  x % 2, llr[x/2]
              ) == paths.pm[y/2] + leaf_penalty(
                  y % 2, llr[y/2]
              ))
            tied = 1;
        end
      end
    end else begin
      frozen_leaves++;
    end

    prior = paths;
    want = select_leaf(paths, split, check, last, llr, fail, index, stop_offset);
    want.cycle = cycle + 2;
    if (halt_at == 0) halt = 1'b1;
    if (halt_at < 0) due.push_back(want);
    next_cycle();
    if (halt_at == 1) halt = 1'b1;
    next_cycle();
    if (halt_at == 2) halt = 1'b1;
    next_cycle();

    ended = halt_at >= 0 || want.stop;
    if (halt_at >= 0) begin
      halts[halt_at]++;
      return;
    end
    if (tied) tie_selections++;
    if (want.stop && want.pass) passes++;
    least = open_minimum(want);
    if (want.stop && !want.pass && !last && least < 0) all_flagged_stops++;
    if (want.stop && !want.pass && last && least < 0) failed_last++;
    if (last && want.pass) begin
      for (int r = 0; r < paths.count; r++) begin
        if (r != want.winner && !want.flag[r] && want.pm[r] == want.pm[want.winner]) end_ties++;
      end
    end

    // early-stop cases
    bound = index + stop_offset;
    if (!split && (least < 0 || least > bound)) frozen_above++;
    if (split && want.stop && !want.pass && least >= 0) begin
      if (last) rule_stops_last++;
      else if (split_count == 0) rule_stops_first++;
      else rule_stops_mid++;
    end
    if (check) count_check(prior, llr, want, least);
    if (split && want.pass && want.pm[want.winner] == bound) edge_passes++;
    if (split && !want.stop && least == bound) edge_continues++;
    if (split && want.stop && !want.pass && least == bound + 1) edge_stops++;
    if (split && (!want.stop || want.pass) && least > (bound & ListStopOff)) begin
      wide_bound_selections++;
    end
    if (split) split_count++;
    last_outcome = want;
  endtask

  task automatic count_check(metrics_t prior, int llr[NumSlots], outcome_t want, int least);
    int first_clear;
    first_clear = -1;
    for (int p = 0; p < prior.count; p++) begin
      if (llr[p] == 0) check_zero_llr++;
      if (!prior.flag[p] && want.flag[p]) check_flags_raised++;
      if (!want.flag[p] && first_clear < 0) first_clear = p;
    end
    if (want.stop && !want.pass && least >= 0) check_rule_stops++;
    if (want.stop && !want.pass && least < 0) check_flagged_stops++;
    if (!want.pass) return;
    check_passes++;
    if (want.winner != 0) check_later_winners++;
    if (want.winner != first_clear) check_unsorted_winners++;
    for (int r = want.winner + 1; r < prior.count; r++) begin
      if (!want.flag[r] && want.pm[r] == want.pm[want.winner]) check_end_ties++;
    end
  endtask

  task automatic begin_attempt(int offset, int first_index);
    start_metrics(paths);
    stop_offset = offset;
    next_index = first_index;
    split_count = 0;
    start = 1'b1;
    list_stop = pm_t'(offset);
  endtask

  // splits, then checks, each after its frozen leaves and rate-0 steps
  task automatic attempt(style_e style, int splits, int checks, int halt_leaf, int offset);
    bit ended;
    int fail_percent;
    int leaves;
    begin_attempt(offset, $urandom_range(60));
    next_cycle();
    repeat ($urandom_range(3)) next_cycle();
    leaves = splits + checks;
    for (int k = 0; k < leaves; k++) begin
      bit check;
      check = k >= splits;

      // frozen leaves and rate-0 steps before the leaf, more of them before the checks so that
      // the slots leave metric order
      while ($urandom_range(
          99
      ) < (style == StyleFrozen || (check && k == splits) ? 60 : 20)) begin
        repeat ($urandom_range(
            2
        )) begin
          send_penalty(style);
          next_cycle();
        end
        send_leaf(style, 1'b0, 1'b0, 1'b0, 0, -1, ended);
        if (ended) return;
      end
      repeat ($urandom_range(3)) next_cycle();
      repeat ($urandom_range(
          style == StyleHeavy ? 12 : 3
      )) begin
        send_penalty(style);
        next_cycle();
      end
      if ($urandom_range(1)) begin
        send_penalty(style);
        penalty_before_leaf++;
        next_cycle();
      end
      if (check) begin
        fail_percent = 6;
        if (style == StyleFlagged) fail_percent = k == leaves - 1 ? 90 : 30;
        if (style == StyleTies) fail_percent = 2;
      end else begin
        fail_percent = k + 24 >= splits ? 40 : 0;
        if (style == StyleFlagged) fail_percent = k + 3 >= splits ? 95 : 50;
        if (style == StyleTies) fail_percent = k + 4 >= splits ? 15 : 0;
        if (checks > 0) fail_percent = fail_percent / 4;
      end
      send_leaf(style, 1'b1, check, k == leaves - 1, fail_percent,
                k == halt_leaf ? int'($urandom_range(2)) : -1, ended);
      if (ended) return;
    end
  endtask

  // rate-0 penalty on slot 0 alone
  task automatic send_slot0_penalty(int amount);
    penalty_valid = 1'b1;
    penalty[0] = PenaltyWidth'(amount);
    paths.pm[0] += amount;
    next_cycle();
  endtask

  // one split with the same llr in every slot and fail flags on slot 0 only
  task automatic send_edge_split(int index, int llr, bit [1:0] fail0, bit last, output bit ended);
    int llrs[NumSlots];
    bit [1:0] fails[NumSlots];
    for (int p = 0; p < NumSlots; p++) begin
      llrs[p]  = llr;
      fails[p] = p == 0 ? fail0 : 2'b00;
    end
    next_index = index;
    drive_leaf(llrs, fails, 1'b1, 1'b0, last, -1, ended);
  endtask

  task automatic expect_running(bit ended, string name);
    if (ended) begin
      $error("directed case %s ended the attempt", name);
      errors++;
    end
  endtask

  task automatic expect_end(bit ended, bit passed, string name);
    if (!ended || last_outcome.pass != passed) begin
      $error("directed case %s: ended %0d pass %0d, expected an end with pass %0d", name, ended,
             last_outcome.pass, passed);
      errors++;
    end
    repeat (2) next_cycle();
  endtask

  // metrics placed on and next to the bound b + LIST_STOP; every case ends at its last leaf
  task automatic edge_cases();
    bit ended;
    int llrs[NumSlots];
    bit [1:0] fails[NumSlots];

    // above the bound from the first split on; the frozen leaf before it must not stop
    begin_attempt(32, 10);
    next_cycle();
    send_slot0_penalty(73);
    for (int p = 0; p < NumSlots; p++) begin
      llrs[p]  = 20;
      fails[p] = 2'b00;
    end
    drive_leaf(llrs, fails, 1'b0, 1'b0, 1'b0, -1, ended);
    expect_running(ended, "frozen leaf above the bound");
    send_edge_split(40, 20, 2'b00, 1'b0, ended);
    expect_end(ended, 1'b0, "first split");

    // on the bound at a split, one above it at the next
    begin_attempt(5, 0);
    next_cycle();
    send_slot0_penalty(15);
    send_edge_split(10, 9, 2'b00, 1'b0, ended);
    expect_running(ended, "metric on the bound");
    penalty_valid = 1'b1;
    penalty[0] = PenaltyWidth'(2);
    penalty[1] = PenaltyWidth'(2);
    paths.pm[0] += 2;
    paths.pm[1] += 2;
    next_cycle();
    send_edge_split(11, 9, 2'b00, 1'b0, ended);
    expect_end(ended, 1'b0, "one above the bound");

    // last split on the bound and one above it
    for (int above = 0; above < 2; above++) begin
      begin_attempt(100, 0);
      next_cycle();
      send_slot0_penalty(300 + above);
      send_edge_split(200, 50, 2'b00, 1'b1, ended);
      expect_end(ended, above == 0, "last split");
    end

    // the flagged candidate is within the bound, the clear one on it or just above it
    for (int above = 0; above < 2; above++) begin
      begin_attempt(100, 0);
      next_cycle();
      send_slot0_penalty(250);
      send_edge_split(200, 50 + above, 2'b01, 1'b1, ended);
      expect_end(ended, above == 0, "flagged below the bound");
    end

    // the smallest bound there is
    begin_attempt(0, 0);
    next_cycle();
    send_edge_split(0, 5, 2'b00, 1'b1, ended);
    expect_end(ended, 1'b1, "zero bound");

    // rule off with the largest index, where a 16-bit bound would wrap
    begin_attempt(ListStopOff, 0);
    next_cycle();
    repeat (60) send_slot0_penalty(1000);
    send_edge_split(NMax - 1, -100, 2'b00, 1'b1, ended);
    expect_end(ended, 1'b1, "rule off");
  endtask

  // slots 0 to count - 1 live at metric 0 and unflagged, from splits on zero LLRs
  task automatic grow_slots(int offset, int count);
    bit ended;
    int llrs[NumSlots];
    bit [1:0] fails[NumSlots];
    begin_attempt(offset, 0);
    next_cycle();
    for (int p = 0; p < NumSlots; p++) begin
      llrs[p]  = 0;
      fails[p] = 2'b00;
    end
    for (int live = 1; live < count; live *= 2) begin
      drive_leaf(llrs, fails, 1'b1, 1'b0, 1'b0, -1, ended);
      expect_running(ended, "growth split");
    end
  endtask

  // rate-0 penalties that raise slot p to metric target[p]
  task automatic charge_slots(int target[NumSlots]);
    penalty_valid = 1'b1;
    for (int p = 0; p < paths.count; p++) begin
      penalty[p]  = PenaltyWidth'(target[p] - paths.pm[p]);
      paths.pm[p] = target[p];
    end
    next_cycle();
  endtask

  task automatic send_directed(int index, int llr[NumSlots], bit [1:0] fail[NumSlots], bit check,
                               bit last, output bit ended);
    next_index = index;
    drive_leaf(llr, fail, 1'b1, check, last, -1, ended);
  endtask

  // the reference outcome of the last leaf against the slots worked out by hand
  task automatic expect_slots(string name, int count, int parent[NumSlots], int decided[NumSlots],
                              int pm[NumSlots], bit flag[NumSlots], bit stopped, bit passed,
                              int won);
    bit bad;
    bad = last_outcome.stop != stopped || last_outcome.pass != passed ||
        (passed && last_outcome.winner != won);
    for (int r = 0; r < NumSlots; r++) begin
      if (last_outcome.live[r] != (r < count)) bad = 1'b1;
      if (r < count && (last_outcome.parent[r] != parent[r] ||
                        last_outcome.decided[r] != decided[r][0] ||
                        last_outcome.pm[r] != pm[r] || last_outcome.flag[r] != flag[r])) begin
        bad = 1'b1;
      end
    end
    if (bad) begin
      $error("directed case %s: the reference differs from the worked slots", name);
      errors++;
    end
  endtask

  // the worked examples of list mode and the check rules at their edges
  task automatic check_cases();
    bit ended;
    int llrs[NumSlots];
    bit [1:0] fails[NumSlots];
    int target[NumSlots];

    // CRC bit i < 8 at a split, the tie of candidates 1 and 2 at 8
    grow_slots(ListStopOff, 2);
    charge_slots('{5, 7, 0, 0, 0, 0, 0, 0});
    llrs  = '{3, -1, 0, 0, 0, 0, 0, 0};
    fails = '{2'b10, 2'b01, 2'b00, 2'b00, 2'b00, 2'b00, 2'b00, 2'b00};
    send_directed(100, llrs, fails, 1'b0, 1'b0, ended);
    expect_running(ended, "first example");
    expect_slots("first example", 4, '{0, 1, 0, 1, 0, 0, 0, 0}, '{0, 1, 1, 0, 0, 0, 0, 0},
                 '{5, 7, 8, 8, 0, 0, 0, 0}, '{0, 0, 1, 1, 0, 0, 0, 0}, 1'b0, 1'b0, 0);
    repeat (2) next_cycle();

    // the stop with unflagged slots above the bound of 232, and none with LIST_STOP at 37
    for (int offset = 32; offset <= 37; offset += 5) begin
      grow_slots(offset, 2);
      charge_slots('{220, 228, 0, 0, 0, 0, 0, 0});
      llrs  = '{20, -9, 0, 0, 0, 0, 0, 0};
      fails = '{2'b01, 2'b10, 2'b00, 2'b00, 2'b00, 2'b00, 2'b00, 2'b00};
      send_directed(200, llrs, fails, 1'b0, 1'b0, ended);
      expect_slots("second example", 4, '{0, 1, 1, 0, 0, 0, 0, 0}, '{0, 1, 0, 1, 0, 0, 0, 0},
                   '{220, 228, 237, 240, 0, 0, 0, 0}, '{1, 1, 0, 0, 0, 0, 0, 0}, offset == 32, 1'b0,
                   0);
      if (offset == 32) expect_end(ended, 1'b0, "second example");
      else expect_running(ended, "second example within the bound");
    end
    repeat (2) next_cycle();

    // the last check, slot 0 flagged by its own hard decision and slot 1 the winner
    grow_slots(32, 2);
    charge_slots('{40, 45, 0, 0, 0, 0, 0, 0});
    llrs  = '{-5, 2, 0, 0, 0, 0, 0, 0};
    fails = '{2'b10, 2'b00, 2'b00, 2'b00, 2'b00, 2'b00, 2'b00, 2'b00};
    send_directed(511, llrs, fails, 1'b1, 1'b1, ended);
    expect_slots("third example", 2, '{0, 1, 0, 0, 0, 0, 0, 0}, '{1, 0, 0, 0, 0, 0, 0, 0},
                 '{40, 45, 0, 0, 0, 0, 0, 0}, '{1, 0, 0, 0, 0, 0, 0, 0}, 1'b1, 1'b1, 1);
    expect_end(ended, 1'b1, "third example");

    // every slot flagged at a check, each by the child of its hard decision alone
    grow_slots(ListStopOff, 8);
    charge_slots('{3, 9, 1, 4, 7, 2, 8, 5});
    for (int p = 0; p < NumSlots; p++) begin
      llrs[p]  = p % 3 == 0 ? -1 - p : p;
      fails[p] = llrs[p] < 0 ? 2'b10 : 2'b01;
    end
    send_directed(300, llrs, fails, 1'b1, 1'b0, ended);
    expect_slots("all flagged at a check", 8, '{0, 1, 2, 3, 4, 5, 6, 7}, '{1, 0, 0, 1, 0, 0, 1, 0},
                 '{3, 9, 1, 4, 7, 2, 8, 5}, '{1, 1, 1, 1, 1, 1, 1, 1}, 1'b1, 1'b0, 0);
    expect_end(ended, 1'b0, "all flagged at a check");

    // the bound of 110 at a check: slot 3 on it goes on, then one above it stops
    for (int above = 0; above < 2; above++) begin
      grow_slots(10, 8);
      target = '{50, 111, 112, 110 + above, 115, 118, 113, 114};
      charge_slots(target);
      for (int p = 0; p < NumSlots; p++) begin
        llrs[p]  = p % 2 ? -3 : 3;
        fails[p] = p == 0 ? 2'b11 : (p % 2 ? 2'b01 : 2'b10);
      end
      send_directed(100, llrs, fails, 1'b1, 1'b0, ended);
      expect_slots("bound at a check", 8, '{0, 1, 2, 3, 4, 5, 6, 7}, '{0, 1, 0, 1, 0, 1, 0, 1},
                   target, '{1, 0, 0, 0, 0, 0, 0, 0}, above == 1, 1'b0, 0);
      if (above) expect_end(ended, 1'b0, "one above the bound at a check");
      else expect_running(ended, "on the bound at a check");
    end
    repeat (2) next_cycle();

    // the smallest unflagged metric tied in slots 2 and 5 at the last check, with a flagged slot
    // below them and the slots out of order
    grow_slots(32, 8);
    target = '{20, 10, 20, 26, 31, 20, 24, 21};
    charge_slots(target);
    for (int p = 0; p < NumSlots; p++) begin
      llrs[p]  = p % 2 ? -4 : 0;
      fails[p] = p < 2 ? (p % 2 ? 2'b10 : 2'b01) : (p % 2 ? 2'b01 : 2'b10);
    end
    send_directed(480, llrs, fails, 1'b1, 1'b1, ended);
    expect_slots("tie at the last check", 8, '{0, 1, 2, 3, 4, 5, 6, 7}, '{0, 1, 0, 1, 0, 1, 0, 1},
                 target, '{1, 1, 0, 0, 0, 0, 0, 0}, 1'b1, 1'b1, 2);
    expect_end(ended, 1'b1, "tie at the last check");
  endtask

  // every input style, every halt phase and every final live count is asked for at least once
  initial begin
    style_e style;
    int splits;
    int checks;
    int halt_leaf;
    int offset;
    int random_peak;

    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    idle_inputs();
    list_stop = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    next_cycle();

    for (int n = 0; n < Attempts; n++) begin
      style = style_e'(n % 5);
      // CRC bits 8 to 23 end most attempts, and a quarter end at a split
      checks = n % 4 == 3 ? 0 : (n < 20 ? n % 16 + 1 : $urandom_range(1, 16));
      splits = n < 20 ? n % 5 + int'(checks == 0) : $urandom_range(1, 40);
      halt_leaf = -1;
      if (n >= 20 && n < 26) halt_leaf = 0;
      else if (n >= 26 && n < 32) halt_leaf = splits + checks - 1;
      else if ($urandom_range(15) == 0) halt_leaf = $urandom_range(splits + checks - 1);
      // early stop off, anywhere in its range, or close to the metrics
      case (n % 3)
        0: offset = ListStopOff;
        1: offset = $urandom_range(ListStopOff);
        default: offset = $urandom_range(256);
      endcase
      attempt(style, splits, checks, halt_leaf, offset);
      repeat ($urandom_range(2)) next_cycle();
    end
    random_peak = peak_pm;
    edge_cases();
    check_cases();
    repeat (4) next_cycle();

    if (due.size() != 0) begin
      $error("%0d selections never checked", due.size());
      errors++;
    end
    $display(
        "selections %0d, stops %0d, passes %0d, all-flagged stops %0d, failed at the last bit %0d",
        selections, checked_stops, passes, all_flagged_stops, failed_last);
    $display("splits at live count 1 %0d, 2 %0d, 4 %0d, 8 %0d, tied selections %0d, end ties %0d",
             counts_at_split[1], counts_at_split[2], counts_at_split[4], counts_at_split[8],
             tie_selections, end_ties);
    $display("frozen leaves %0d, penalty right before a leaf %0d, halts in c %0d, c+1 %0d, c+2 %0d",
             frozen_leaves, penalty_before_leaf, halts[0], halts[1], halts[2]);
    $display("largest path metric %0d, %0d before the directed cases", peak_pm, random_peak);
    $display(
        "early stops at the first split %0d, later %0d, at the last %0d, frozen leaves above %0d",
        rule_stops_first, rule_stops_mid, rule_stops_last, frozen_above);
    $display("on the bound: passes %0d, kept on %0d, one above %0d; bound past 16 bits %0d",
             edge_passes, edge_continues, edge_stops, wide_bound_selections);
    $display("checks at live count 1 %0d, 2 %0d, 4 %0d, 8 %0d, on a zero LLR %0d, flags raised %0d",
             checks_at_count[1], checks_at_count[2], checks_at_count[4], checks_at_count[8],
             check_zero_llr, check_flags_raised);
    $display(
        "checks: stops by the bound %0d, all flagged %0d, passes %0d, later winners %0d, out of order %0d, end ties %0d",
        check_rule_stops, check_flagged_stops, check_passes, check_later_winners,
        check_unsorted_winners, check_end_ties);
    if (counts_at_split[1] == 0 || counts_at_split[2] == 0 || counts_at_split[4] == 0 ||
        counts_at_split[8] == 0 || tie_selections == 0 || end_ties == 0 || passes == 0 ||
        all_flagged_stops == 0 || failed_last == 0 || frozen_leaves == 0 ||
        penalty_before_leaf == 0 || halts[0] == 0 || halts[1] == 0 || halts[2] == 0 ||
        dead_slot_garbage == 0 || random_peak < PeakTarget || rule_stops_first == 0 ||
        rule_stops_mid == 0 || rule_stops_last == 0 || frozen_above == 0 || edge_passes == 0 ||
        edge_continues == 0 || edge_stops == 0 || wide_bound_selections == 0 ||
        checks_at_count[1] == 0 || checks_at_count[2] == 0 || checks_at_count[4] == 0 ||
        checks_at_count[8] == 0 || check_zero_llr == 0 || check_flags_raised == 0 ||
        check_rule_stops == 0 || check_flagged_stops == 0 || check_passes == 0 ||
        check_later_winners == 0 || check_unsorted_winners == 0 || check_end_ties == 0) begin
      $error("a case of the test plan was not reached");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
