`timescale 1ns / 1ps

module tb_list_state;

  import ff_pkg::*;
  import ff_tables_pkg::*;
  import list_ref_pkg::*;

  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned Attempts = 60;
  localparam int unsigned LeafSpan = NMax;

  logic clk;
  logic rst_n;
  logic start;
  logic halt;

  // per-slot CRC state under test
  logic [KWidth-1:0] k;
  logic [AWidth-1:0] a;
  logic [CrcLen-1:0] crc_ones;
  logic [KMax-1:0][RoleWidth-1:0] roles;
  ff_rnti_t [NumRnti-1:0] rnti;
  logic split;
  logic [NumSlots-1:0][1:0] child_fail;
  logic check;
  logic last;
  logic crc_select;
  logic [NumSlots-1:0][SlotIdxWidth-1:0] slot_parent;
  logic [NumSlots-1:0] slot_bit;
  logic [SlotIdxWidth-1:0] winner;
  logic [RntiIdxWidth-1:0] rnti_idx;
  logic [AMax-1:0] payload;

  ff_crc u_crc (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .start_i      (start),
      .list_i       (1'b1),
      .halt_i       (halt),
      .k_i          (k),
      .a_i          (a),
      .crc_ones_i   (crc_ones),
      .roles_i      (roles),
      .rnti_i       (rnti),
      .bit_valid_i  (1'b0),
      .bit_i        (1'b0),
      .stop_o       (),
      .pass_o       (),
      .split_i      (split),
      .child_fail_o (child_fail),
      .check_o      (check),
      .last_o       (last),
      .select_i     (crc_select),
      .slot_parent_i(slot_parent),
      .slot_bit_i   (slot_bit),
      .winner_i     (winner),
      .rnti_idx_o   (rnti_idx),
      .payload_o    (payload)
  );

  // per-slot partial sums under test
  logic leaf_valid;
  logic [BitIdxWidth-1:0] leaf_index;
  logic sums_select;
  logic [NumSlots-1:0][NMax-2:0] beta;
  logic path_bit;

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
      .select_i     (sums_select),
      .slot_parent_i(slot_parent),
      .slot_bit_i   (slot_bit),
      .beta_o       (beta)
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

  // reference paths: every decided bit of every slot
  path_t paths[NumSlots];
  int count;
  int attempt_a;
  int attempt_k;
  int role_of[KMax];
  bit [NumRnti-1:0] enabled;
  rnti_values_t rnti_value;

  // stimulus
  int splits_checked;
  int checks_checked;
  int checks_at_eight;
  int frozen_checked;
  int back_to_back;
  int first_at_four;
  int passes_seen;
  int plain_fails;
  int mask_fails;
  int halts_seen;
  int full_width;

  task automatic idle_inputs();
    start = 1'b0;
    halt = 1'b0;
    split = 1'b0;
    crc_select = 1'b0;
    leaf_valid = 1'b0;
    leaf_index = '0;
    sums_select = 1'b0;
    winner = '0;
    for (int r = 0; r < NumSlots; r++) begin
      slot_parent[r] = SlotIdxWidth'($urandom);
      slot_bit[r] = 1'(r);
    end
  endtask

  task automatic next_cycle();
    @(posedge clk);
    #0.1;
    idle_inputs();
  endtask

  task automatic setup_attempt();
    int order[$];
    int crc_last;
    attempt_a = $urandom_range(AMax, AMin);
    if ($urandom_range(3) == 0) attempt_a = AMax;
    attempt_k = attempt_a + CrcLen;
    for (int i = 0; i < attempt_k; i++) order.push_back(i);
    order.shuffle();
    // the last bit in order is a crc bit, as in every interleaver pattern
    crc_last = attempt_a + $urandom_range(CrcLen - 1);
    foreach (order[i]) begin
      if (order[i] == crc_last) begin
        order[i] = order[attempt_k-1];
        order[attempt_k-1] = crc_last;
        break;
      end
    end
    for (int i = 0; i < KMax; i++) begin
      role_of[i] = i < attempt_k ? order[i] : $urandom_range(255);
      roles[i]   = RoleWidth'(role_of[i]);
    end
    k = KWidth'(attempt_k);
    a = AWidth'(attempt_a);
    crc_ones = FF_CRC_ONES[attempt_a];
    do begin
      enabled = NumRnti'($urandom);
    end while (enabled == '0);
    if ($urandom_range(3) == 0) enabled = '1;
    for (int r = 0; r < NumRnti; r++) begin
      rnti_value[r] = RntiWidth'($urandom);
      // neighbours that share most bits keep the mask from emptying early
      if (r > 0 && $urandom_range(1))
        rnti_value[r] = rnti_value[r-1] ^ (RntiWidth'(1) << $urandom_range(3));
      rnti[r] = '{enable: enabled[r], rnti: rnti_value[r]};
    end
    count = 1;
    for (int r = 0; r < NumSlots; r++) start_path(paths[r], enabled);
  endtask

  task automatic check_split(int order_idx);
    int role;
    role = role_of[order_idx];
    if (last !== (order_idx == attempt_k - 1)) begin
      $error("cycle %0d: split %0d last %b", cycle, order_idx, last);
      errors++;
    end
    if (check !== (role >= attempt_a + CrcPlainBits)) begin
      $error("cycle %0d: split %0d role %0d (A %0d) check %b", cycle, order_idx, role, attempt_a,
             check);
      errors++;
    end
    if (role >= attempt_a + CrcPlainBits) checks_checked++;
    for (int p = 0; p < count; p++) begin
      for (int d = 0; d < 2; d++) begin
        bit want;
        want = child_fails(paths[p], attempt_a, rnti_value, role, d[0]);
        if (want && role >= attempt_a + CrcPlainBits) mask_fails++;
        else if (want) plain_fails++;
        if (child_fail[p][d] !== want) begin
          $error("cycle %0d: split %0d role %0d (A %0d) slot %0d bit %0d fail %b, expected %b",
                 cycle, order_idx, role, attempt_a, p, d, child_fail[p][d], want);
          errors++;
        end
      end
    end
    splits_checked++;
  endtask

  // new slots from random parents among the live ones, or in place with a random bit at a check
  task automatic draw_selection(bit is_split, int role, int index, output int new_count,
                                inout int winner_slot);
    path_t next[NumSlots];
    bit is_check;
    is_check = is_split && role >= attempt_a + CrcPlainBits;
    if (is_check && count == NumSlots) checks_at_eight++;
    new_count = is_split && !is_check ? (2 * count > NumSlots ? NumSlots : 2 * count) : count;
    for (int r = 0; r < new_count; r++) begin
      int parent;
      bit decided;
      parent = is_split && !is_check ? $urandom_range(count - 1) : r;
      decided = is_split ? 1'($urandom) : 1'b0;
      slot_parent[r] = SlotIdxWidth'(parent);
      slot_bit[r] = decided;
      next[r] = child_path(paths[parent], attempt_a, rnti_value, is_split, role, index, decided);
    end
    for (int r = 0; r < new_count; r++) paths[r] = next[r];
    if (is_split) winner_slot = $urandom_range(new_count - 1);
    winner = SlotIdxWidth'(winner_slot);
    count  = new_count;
  endtask

  task automatic check_state(int index, bit is_split, int winner_slot);
    int lowest;
    for (int r = 0; r < count; r++) begin
      bit [NMax-2:0] want;
      want = partial_sums(paths[r], index);
      if (beta[r] !== want) begin
        $error("cycle %0d: leaf %0d slot %0d partial sums differ in %0d entries", cycle, index, r,
               $countones(beta[r] ^ want));
        errors++;
      end
    end
    // the winner's fields follow a split only
    if (!is_split) return;
    for (int j = 0; j < attempt_a; j++) begin
      if (payload[j] !== paths[winner_slot].payload[j]) begin
        $error("cycle %0d: winner %0d payload bit %0d is %b", cycle, winner_slot, j, payload[j]);
        errors++;
        break;
      end
    end
    lowest = lowest_rnti(paths[winner_slot]);
    if (lowest >= 0 && rnti_idx !== RntiIdxWidth'(lowest)) begin
      $error("cycle %0d: winner %0d rnti %0d, expected %0d", cycle, winner_slot, rnti_idx, lowest);
      errors++;
    end
    if (lowest >= 0) passes_seen++;
  endtask

  task automatic attempt(int halt_at);
    int index;
    int order_idx;
    int winner_slot;
    int new_count;
    int gap;

    setup_attempt();
    start = 1'b1;
    next_cycle();
    // the first split comes no earlier than the fourth cycle after start
    gap = $urandom_range(1) ? 3 : $urandom_range(7, 3);
    if (gap == 3) first_at_four++;
    repeat (gap) next_cycle();
    index = $urandom_range(7);
    order_idx = 0;
    winner_slot = 0;
    while (order_idx < attempt_k && index < LeafSpan) begin
      bit is_split;
      int role;
      // a split needs as many leaves left as there are bits to come
      is_split = $urandom_range(3) != 0 || LeafSpan - index <= attempt_k - order_idx;
      role = is_split ? role_of[order_idx] : 0;
      leaf_valid = 1'b1;
      leaf_index = BitIdxWidth'(index);
      split = is_split;
      #0.5;
      if (is_split) check_split(order_idx);
      if (halt_at == order_idx) begin
        halt = 1'b1;
        halts_seen++;
        repeat (4) next_cycle();
        return;
      end
      next_cycle();
      next_cycle();
      draw_selection(is_split, role, index, new_count, winner_slot);
      sums_select = 1'b1;
      crc_select  = is_split;
      next_cycle();
      #0.5;
      check_state(index, is_split, winner_slot);
      if (!is_split) frozen_checked++;
      if (count == NumSlots) full_width++;
      if (is_split) order_idx++;
      if ($urandom_range(1)) begin
        back_to_back++;
        #0.1;
      end else begin
        repeat ($urandom_range(1, 3)) next_cycle();
      end
      if (LeafSpan - index - 1 <= attempt_k - order_idx) index++;
      else index += $urandom_range(1, 2);
    end
    repeat (2) next_cycle();
  endtask

  initial begin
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

    for (int n = 0; n < Attempts; n++) begin
      int halt_at;
      halt_at = $urandom_range(9) == 0 ? int'($urandom_range(40)) : -1;
      if (n == 5) halt_at = 0;
      if (n == 6) halt_at = 3;
      attempt(halt_at);
      repeat ($urandom_range(2)) next_cycle();
    end

    $display(
        "splits %0d (checks %0d, %0d with eight paths), frozen leaves %0d, back to back %0d, first split at t + 4 %0d",
        splits_checked, checks_checked, checks_at_eight, frozen_checked, back_to_back,
        first_at_four);
    $display("failing children %0d by parity and %0d by mask, winners with an RNTI %0d, halts %0d",
             plain_fails, mask_fails, passes_seen, halts_seen);
    if (splits_checked == 0 || checks_checked == 0 || checks_at_eight == 0 ||
        frozen_checked == 0 || back_to_back == 0 || first_at_four == 0 ||
        plain_fails == 0 || mask_fails == 0 || passes_seen == 0 || halts_seen == 0 ||
        full_width == 0) begin
      $error("a case of the test plan was not reached");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
