`timescale 1ns / 1ps

module tb_list_chain;

  import ff_pkg::*;
  import ff_tables_pkg::*;
  import list_ref_pkg::*;

  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned Attempts = 40;
  localparam int unsigned PenaltyWidth = 10;

  logic clk;
  logic rst_n;
  logic start;

  // leaf and step inputs, as the traversal gives them
  logic penalty_valid;
  logic [NumSlots-1:0][PenaltyWidth-1:0] penalty;
  logic leaf_valid;
  logic leaf_split;
  logic [BitIdxWidth-1:0] leaf_index;
  llr_t [NumSlots-1:0] leaf_llr;

  // set of the attempt
  logic [KWidth-1:0] k;
  logic [AWidth-1:0] a;
  logic [CrcLen-1:0] crc_ones;
  logic [KMax-1:0][RoleWidth-1:0] roles;
  ff_rnti_t [NumRnti-1:0] rnti;

  // between the three units
  logic [NumSlots-1:0][1:0] child_fail;
  logic check;
  logic last;
  logic split_1_q;
  logic split_2_q;
  logic select;
  logic [NumSlots-1:0] slot_live;
  logic [NumSlots-1:0][SlotIdxWidth-1:0] slot_parent;
  logic [NumSlots-1:0] slot_bit;
  logic [NumSlots-1:0] slot_flag;
  pm_t [NumSlots-1:0] slot_pm;
  logic stop;
  logic pass;
  logic [SlotIdxWidth-1:0] winner;
  logic [RntiIdxWidth-1:0] rnti_idx;
  logic [AMax-1:0] payload;
  logic [NumSlots-1:0][NMax-2:0] beta;
  logic path_bit;

  ff_list u_list (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .start_i        (start),
      .halt_i         (1'b0),
      .penalty_valid_i(penalty_valid),
      .penalty_i      (penalty),
      .leaf_valid_i   (leaf_valid),
      .leaf_split_i   (leaf_split),
      .leaf_check_i   (check && leaf_split),
      .leaf_last_i    (last && leaf_split),
      .leaf_index_i   (leaf_index),
      .leaf_llr_i     (leaf_llr),
      .child_fail_i   (child_fail),
      .list_stop_i    (pm_t'(ListStopOff)),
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
      .halt_i         (1'b0),
      .penalty_valid_i(penalty_valid),
      .penalty_i      (penalty),
      .leaf_valid_i   (leaf_valid),
      .leaf_split_i   (leaf_split),
      .leaf_check_i   (check && leaf_split),
      .leaf_last_i    (last && leaf_split),
      .leaf_index_i   (leaf_index),
      .leaf_llr_i     (leaf_llr),
      .child_fail_i   (child_fail),
      .list_stop_i    (pm_t'(ListStopOff)),
      .select_o       (select),
      .slot_live_o    (slot_live),
      .slot_parent_o  (slot_parent),
      .slot_bit_o     (slot_bit),
      .slot_flag_o    (slot_flag),
      .slot_pm_o      (slot_pm),
      .stop_o         (stop),
      .pass_o         (pass),
      .winner_o       (winner),
      .pm_i           (u_list.pm_q),
      .pm_charged_i   (u_list.pm_charged),
      .leaf_i         (u_list.leaf_q),
      .child_pm_i     (u_list.child_pm),
      .leaf_penalty_i (u_list.penalty)
  );

  ff_crc u_crc (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .start_i      (start),
      .list_i       (1'b1),
      .halt_i       (1'b0),
      .k_i          (k),
      .a_i          (a),
      .crc_ones_i   (crc_ones),
      .roles_i      (roles),
      .rnti_i       (rnti),
      .bit_valid_i  (1'b0),
      .bit_i        (1'b0),
      .stop_o       (),
      .pass_o       (),
      .split_i      (leaf_valid && leaf_split),
      .child_fail_o (child_fail),
      .check_o      (check),
      .last_o       (last),
      .select_i     (select && split_2_q),
      .slot_parent_i(slot_parent),
      .slot_bit_i   (slot_bit),
      .winner_i     (winner),
      .rnti_idx_o   (rnti_idx),
      .payload_o    (payload)
  );

  // the one-path inputs of SC-flip stay idle
  ff_psum u_sums (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .start_i      (start),
      .decide_i     (1'b0),
      .index_i      ('0),
      .hard_i       (1'b0),
      .frozen_i     (1'b0),
      .flip_en_i    (1'b0),
      .flip_index_i ('0),
      .bit_o        (path_bit),
      .leaf_valid_i (leaf_valid),
      .leaf_index_i (leaf_index),
      .select_i     (select),
      .slot_parent_i(slot_parent),
      .slot_bit_i   (slot_bit),
      .beta_o       (beta)
  );

  // frozen leaves leave the crc state alone, so its selection follows splits only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_1_q <= 1'b0;
      split_2_q <= 1'b0;
    end else begin
      split_1_q <= leaf_valid && leaf_split;
      split_2_q <= split_1_q;
    end
  end

  initial clk = 1'b0;
  always #1 clk = !clk;

  int cycle = 0;
  int errors = 0;
  int seed = 1;
  int selects_seen = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
    if (rst_n && select) selects_seen++;
  end

  // reference state of the attempt
  metrics_t metrics;
  path_t paths[NumSlots];
  int attempt_a;
  int attempt_k;
  int role_of[KMax];
  bit sent[KMax];
  rnti_values_t rnti_value;
  path_t message;

  int selects_due;
  int passes;
  int passes_as_sent;
  int flagged_stops;
  int last_failures;
  int splits_at_eight;
  int checks_seen;
  int neighbour_attempts;
  int neighbour_fails;

  task automatic idle_inputs();
    start = 1'b0;
    penalty_valid = 1'b0;
    penalty = '0;
    leaf_valid = 1'b0;
    leaf_split = 1'b0;
    leaf_index = '0;
    leaf_llr = '0;
  endtask

  task automatic next_cycle();
    @(posedge clk);
    #0.1;
    idle_inputs();
  endtask

  // a payload protected by its crc, scrambled with one of the enabled RNTIs, or with an RNTI that
  // differs from one of them in its last three bits alone when neighbour is set
  task automatic setup_attempt(bit neighbour, output int sent_rnti);
    int order[$];
    bit [NumRnti-1:0] enabled;
    bit [CrcLen-1:0] parity;
    logic [RntiWidth-1:0] scrambler;

    attempt_a = $urandom_range(AMax, AMin);
    attempt_k = attempt_a + CrcLen;
    // bit order of the DCI interleaver, which puts every crc bit after the payload bits it covers
    for (int m = 0; m < KMax; m++) begin
      if (int'(FF_DCI_ILV[m]) >= KMax - attempt_k)
        order.push_back(int'(FF_DCI_ILV[m]) - (KMax - attempt_k));
    end
    for (int i = 0; i < KMax; i++) begin
      role_of[i] = i < attempt_k ? order[i] : 0;
      roles[i]   = RoleWidth'(role_of[i]);
    end
    k = KWidth'(attempt_k);
    a = AWidth'(attempt_a);
    crc_ones = FF_CRC_ONES[attempt_a];

    do begin
      enabled = NumRnti'($urandom);
    end while (enabled == '0);
    do begin
      sent_rnti = $urandom_range(NumRnti - 1);
    end while (!enabled[sent_rnti]);
    for (int r = 0; r < NumRnti; r++) begin
      rnti_value[r] = RntiWidth'($urandom);
      rnti[r] = '{enable: enabled[r], rnti: rnti_value[r]};
    end
    scrambler = rnti_value[sent_rnti];
    if (neighbour) begin
      scrambler ^= RntiWidth'($urandom_range(7, 1));
      for (int r = 0; r < NumRnti; r++) begin
        if (enabled[r] && rnti_value[r] == scrambler) scrambler ^= RntiWidth'(8);
      end
    end

    start_path(message, enabled);
    for (int j = 0; j < attempt_a; j++) message.payload[j] = 1'($urandom);
    parity = crc_parity(message, attempt_a);
    for (int i = 0; i < attempt_k; i++) begin
      int role;
      role = role_of[i];
      if (role < attempt_a) sent[i] = message.payload[role];
      else if (role - attempt_a < CrcPlainBits) sent[i] = parity[role-attempt_a];
      else sent[i] = parity[role-attempt_a] ^ scrambler[15-(role-attempt_a-CrcPlainBits)];
    end

    start_metrics(metrics);
    for (int r = 0; r < NumSlots; r++) start_path(paths[r], enabled);
  endtask

  function automatic int channel_llr(bit value, int noise_percent);
    int magnitude;
    if ($urandom_range(99) < noise_percent) return int'($urandom_range(2 * LlrMax)) - LlrMax;
    magnitude = $urandom_range(LlrMax);
    return value ? -magnitude : magnitude;
  endfunction

  task automatic check_selection(outcome_t want);
    bit bad;
    bad = select !== 1'b1 || slot_live !== want.live || stop !== want.stop ||
        pass !== want.pass || (want.pass && winner !== SlotIdxWidth'(want.winner));
    for (int r = 0; r < NumSlots; r++) begin
      if (slot_parent[r] !== SlotIdxWidth'(want.parent[r]) || slot_bit[r] !== want.decided[r] ||
          slot_flag[r] !== want.flag[r] || slot_pm[r] !== pm_t'(want.pm[r])) begin
        bad = 1'b1;
      end
    end
    if (bad) begin
      $error("cycle %0d: selection live %b stop %b pass %b winner %0d, expected %b %b %b %0d",
             cycle, slot_live, stop, pass, winner, want.live, want.stop, want.pass, want.winner);
      errors++;
    end
  endtask

  task automatic check_paths(outcome_t want, int index);
    for (int r = 0; r < metrics.count; r++) begin
      if (beta[r] !== partial_sums(paths[r], index)) begin
        $error("cycle %0d: leaf %0d slot %0d partial sums differ", cycle, index, r);
        errors++;
      end
    end
    if (want.pass) begin
      for (int j = 0; j < attempt_a; j++) begin
        if (payload[j] !== paths[want.winner].payload[j]) begin
          $error("cycle %0d: payload bit %0d of winner %0d is %b", cycle, j, want.winner,
                 payload[j]);
          errors++;
          break;
        end
      end
      if (rnti_idx !== RntiIdxWidth'(lowest_rnti(paths[want.winner]))) begin
        $error("cycle %0d: rnti %0d, expected %0d", cycle, rnti_idx, lowest_rnti(paths[want.winner]
               ));
        errors++;
      end
    end
  endtask

  // one attempt, leaf by leaf, until the decoding rule stops it
  task automatic attempt(int noise_percent, bit neighbour);
    int sent_rnti;
    int index;
    int order_idx;
    setup_attempt(neighbour, sent_rnti);
    start = 1'b1;
    next_cycle();
    repeat (3) next_cycle();
    index = $urandom_range(7);
    order_idx = 0;
    forever begin
      bit is_split;
      bit is_check;
      int role;
      int llr[NumSlots];
      bit [1:0] fail[NumSlots];
      outcome_t want;
      path_t next[NumSlots];
      int rate0_steps;

      // rate-0 steps, which cost every path the same so that the one sent keeps its rank
      rate0_steps = $urandom_range(2);
      repeat (rate0_steps) begin
        int amount;
        amount = $urandom_range(40);
        penalty_valid = 1'b1;
        for (int p = 0; p < NumSlots; p++) begin
          penalty[p] = PenaltyWidth'(amount);
          if (p < metrics.count) metrics.pm[p] += amount;
        end
        next_cycle();
      end

      is_split = $urandom_range(3) != 0 || NMax - index <= attempt_k - order_idx;
      role = is_split ? role_of[order_idx] : 0;
      is_check = is_split && role >= attempt_a + CrcPlainBits;
      for (int p = 0; p < NumSlots; p++) begin
        llr[p] = channel_llr(is_split ? sent[order_idx] : 1'b0, noise_percent);
        leaf_llr[p] = llr_t'(llr[p]);
        for (int d = 0; d < 2; d++) begin
          fail[p][d] = is_split && p < metrics.count &&
              child_fails(paths[p], attempt_a, rnti_value, role, d[0]);
        end
      end
      leaf_valid = 1'b1;
      leaf_split = is_split;
      leaf_index = BitIdxWidth'(index);
      if (is_split && metrics.count == NumSlots) splits_at_eight++;
      #0.5;
      if (is_split && check !== is_check) begin
        $error("cycle %0d: split %0d role %0d check %b", cycle, order_idx, role, check);
        errors++;
      end
      if (is_check) checks_seen++;

      want = select_leaf(
          metrics,
          is_split,
          is_check,
          is_split && order_idx == attempt_k - 1,
          llr,
          fail,
          index,
          ListStopOff
      );
      for (int r = 0; r < metrics.count; r++) begin
        next[r] = child_path(paths[want.parent[r]], attempt_a, rnti_value, is_split, role, index,
                             want.decided[r]);
      end
      for (int r = 0; r < metrics.count; r++) paths[r] = next[r];
      selects_due++;

      next_cycle();
      next_cycle();
      #0.5;
      check_selection(want);
      next_cycle();
      #0.5;
      check_paths(want, index);

      if (want.stop) begin
        if (want.pass) passes++;
        if (want.pass && lowest_rnti(
                paths[want.winner]
            ) == sent_rnti && paths[want.winner].payload == message.payload)
          passes_as_sent++;
        if (!want.pass && order_idx < attempt_k - 1) flagged_stops++;
        if (!want.pass && order_idx == attempt_k - 1) last_failures++;
        if (neighbour) begin
          neighbour_attempts++;
          if (!want.pass) neighbour_fails++;
          if (want.pass && paths[want.winner].payload == message.payload) begin
            $error("cycle %0d: the payload sent under a neighbour RNTI passed under RNTI %0d",
                   cycle, lowest_rnti(paths[want.winner]));
            errors++;
          end
        end
        next_cycle();
        return;
      end
      if (is_split) order_idx++;
      if (NMax - index - 1 <= attempt_k - order_idx) index++;
      else index += $urandom_range(1, 2);
      #0.1;
      if ($urandom_range(1)) next_cycle();
    end
  endtask

  initial begin
    int noise_levels[4] = '{0, 3, 15, 100};

    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    idle_inputs();
    k = '0;
    a = '0;
    crc_ones = '0;
    roles = '0;
    rnti = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    next_cycle();

    for (int n = 0; n < Attempts; n++) attempt(noise_levels[n%4], n % 8 == 4 || n % 8 == 5);
    repeat (4) next_cycle();

    $display(
        "passes %0d (%0d with the payload and RNTI sent), stops with every path flagged %0d, failures at the last bit %0d",
        passes, passes_as_sent, flagged_stops, last_failures);
    $display("selections %0d of %0d, splits with eight paths %0d, checks %0d", selects_seen,
             selects_due, splits_at_eight, checks_seen);
    $display("sent under a neighbour RNTI %0d, failed %0d", neighbour_attempts, neighbour_fails);
    if (selects_seen != selects_due) begin
      $error("%0d selections seen, %0d expected", selects_seen, selects_due);
      errors++;
    end
    if (passes_as_sent == 0 || flagged_stops == 0 || splits_at_eight == 0 || checks_seen == 0 ||
        neighbour_fails == 0) begin
      $error("a case of the test plan was not reached");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
