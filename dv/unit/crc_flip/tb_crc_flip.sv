module tb_crc_flip;
  timeunit 1ns; timeprecision 100ps;

  import ff_pkg::*;
  import ff_tables_pkg::*;

  localparam int unsigned CrcPoly = 24'hb2b117;
  localparam int unsigned WatchdogCycles = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  initial #1 rst_n = 1'b0;
  int errors = 0;
  int seed = 1;

  always #5 clk = ~clk;

  // crc under test
  logic                                       crc_start;
  logic     [      KWidth-1:0]                crc_k;
  logic     [      AWidth-1:0]                crc_a;
  logic     [      CrcLen-1:0]                crc_ones;
  logic     [        KMax-1:0][RoleWidth-1:0] crc_roles;
  ff_rnti_t [     NumRnti-1:0]                crc_rnti;
  logic                                       crc_bit_valid;
  logic                                       crc_bit;
  logic                                       crc_stop;
  logic                                       crc_pass;
  logic     [RntiIdxWidth-1:0]                crc_rnti_idx;
  logic     [        AMax-1:0]                crc_payload;

  ff_crc u_crc (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .start_i      (crc_start),
      .list_i       (1'b0),
      .halt_i       (1'b0),
      .k_i          (crc_k),
      .a_i          (crc_a),
      .crc_ones_i   (crc_ones),
      .roles_i      (crc_roles),
      .rnti_i       (crc_rnti),
      .bit_valid_i  (crc_bit_valid),
      .bit_i        (crc_bit),
      .stop_o       (crc_stop),
      .pass_o       (crc_pass),
      .split_i      (1'b0),
      .child_fail_o (),
      .last_o       (),
      .select_i     (1'b0),
      .slot_parent_i('0),
      .slot_bit_i   ('0),
      .winner_i     ('0),
      .rnti_idx_o   (crc_rnti_idx),
      .payload_o    (crc_payload)
  );

  // flip list under test
  logic                   flip_clear;
  logic [ RetryWidth-1:0] flip_depth;
  logic                   flip_insert;
  logic [BitIdxWidth-1:0] flip_index;
  mag_t                   flip_magnitude;
  logic [ RetryWidth-1:0] flip_select;
  logic                   flip_select_valid;
  logic [BitIdxWidth-1:0] flip_select_index;

  ff_flip u_flip (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .clear_i       (flip_clear),
      .depth_i       (flip_depth),
      .insert_i      (flip_insert),
      .index_i       (flip_index),
      .magnitude_i   (flip_magnitude),
      .select_i      (flip_select),
      .select_valid_o(flip_select_valid),
      .select_index_o(flip_select_index)
  );

  // watchdog
  int cycles = 0;
  always @(posedge clk) begin
    cycles++;
    if (cycles > WatchdogCycles) begin
      fail("watchdog expired");
      $finish;
    end
  end

  task automatic fail(input string msg);
    errors++;
    $error("%s", msg);
  endtask

  task automatic step();
    @(posedge clk);
    #1;
  endtask

  // crc24c of a bit string, p_0 first (TS 38.212 clause 5.1)
  function automatic logic [23:0] crc24c(input logic bits[$]);
    logic [23:0] r;
    logic fb;
    r = '0;
    foreach (bits[i]) begin
      fb = r[23] ^ bits[i];
      r  = r << 1;
      if (fb) r = r ^ 24'(CrcPoly);
    end
    return r;
  endfunction

  // crc bit i of the 24-ones-prefixed payload, i = 0 first
  function automatic logic crc_bit_of(input logic [23:0] r, input int i);
    return r[23-i];
  endfunction

  function automatic logic [23:0] crc_of_payload(input logic [AMax-1:0] payload, input int a);
    logic bits[$];
    logic [23:0] r;
    logic [23:0] out;
    for (int i = 0; i < 24; i++) bits.push_back(1'b1);
    for (int j = 0; j < a; j++) bits.push_back(payload[j]);
    r = crc24c(bits);
    for (int i = 0; i < 24; i++) out[i] = crc_bit_of(r, i);
    return out;
  endfunction

  // one attempt of ff_crc against the clause 7.3.2 check
  task automatic crc_case(input int a, input int error_count, input bit cut);
    int k;
    int pi[$];
    logic [AMax-1:0] payload;
    logic [23:0] parity_bits;
    logic [15:0] true_rnti;
    logic c[$];
    logic u[$];
    logic [AMax-1:0] rx_payload;
    logic [23:0] rx_crc;
    logic [NumRnti-1:0] mask;
    int exp_stop;
    bit exp_pass;
    int exp_rnti;
    logic [AMax-1:0] exp_payload;
    logic [23:0] ones_crc;
    int cut_at;
    int gap;

    k = a + CrcLen;
    for (int m = 0; m < KMax; m++) begin
      if (int'(FF_DCI_ILV[m]) >= KMax - k) pi.push_back(int'(FF_DCI_ILV[m]) - (KMax - k));
    end
    if (pi.size() != k) fail($sformatf("interleaver length %0d for K %0d", pi.size(), k));

    payload = '0;
    for (int j = 0; j < a; j++) payload[j] = 1'($urandom_range(1));
    true_rnti = 16'($urandom);

    // rnti table, some near misses of the true rnti
    for (int r = 0; r < NumRnti; r++) begin
      crc_rnti[r].enable = 1'($urandom_range(3) != 0);
      unique case ($urandom_range(
          3
      ))
        0: crc_rnti[r].rnti = true_rnti;
        1: crc_rnti[r].rnti = true_rnti ^ (16'd1 << $urandom_range(15));
        2: crc_rnti[r].rnti = true_rnti ^ (16'd1 << $urandom_range(3));
        default: crc_rnti[r].rnti = 16'($urandom);
      endcase
    end
    if ($urandom_range(1) == 1) begin
      crc_rnti[$urandom_range(NumRnti-1)] = '{enable: 1'b1, rnti: true_rnti};
    end

    // transmitted bits c
    parity_bits = crc_of_payload(payload, a);
    for (int j = 0; j < a; j++) c.push_back(payload[j]);
    for (int i = 0; i < 24; i++) begin
      c.push_back(i < 8 ? parity_bits[i] : parity_bits[i] ^ true_rnti[15-(i-8)]);
    end

    // decisions in bit order, with errors
    for (int kk = 0; kk < k; kk++) u.push_back(c[pi[kk]]);
    for (int e = 0; e < error_count; e++) begin
      int pos = $urandom_range(k - 1);
      u[pos] = ~u[pos];
    end

    // expected verdict
    rx_payload = '0;
    for (int kk = 0; kk < k; kk++) if (pi[kk] < a) rx_payload[pi[kk]] = u[kk];
    rx_crc = crc_of_payload(rx_payload, a);
    for (int r = 0; r < NumRnti; r++) mask[r] = crc_rnti[r].enable;
    exp_stop = k - 1;
    exp_pass = 1'b0;
    exp_payload = '0;
    for (int kk = 0; kk < k; kk++) begin
      logic parity;
      if (pi[kk] < a) begin
        exp_payload[pi[kk]] = u[kk];
      end else begin
        int i = pi[kk] - a;
        parity = rx_crc[i] ^ u[kk];
        if (i < 8) begin
          if (parity) begin
            exp_stop = kk;
            break;
          end
        end else begin
          for (int r = 0; r < NumRnti; r++) begin
            if (crc_rnti[r].rnti[15-(i-8)] != parity) mask[r] = 1'b0;
          end
          if (mask == '0) begin
            exp_stop = kk;
            break;
          end
        end
      end
      if (kk == k - 1) exp_pass = 1'b1;
    end
    exp_rnti = 0;
    for (int r = NumRnti - 1; r >= 0; r--) if (mask[r]) exp_rnti = r;

    // the ones constant, computed here and compared with the table
    begin
      logic bits[$];
      logic [23:0] r;
      for (int i = 0; i < 24; i++) bits.push_back(1'b1);
      for (int j = 0; j < a; j++) bits.push_back(1'b0);
      r = crc24c(bits);
      for (int i = 0; i < 24; i++) ones_crc[i] = crc_bit_of(r, i);
      if (ones_crc != FF_CRC_ONES[a]) begin
        fail($sformatf("FF_CRC_ONES[%0d] %h, expected %h", a, FF_CRC_ONES[a], ones_crc));
      end
    end

    // drive the attempt
    crc_k = KWidth'(k);
    crc_a = AWidth'(a);
    crc_ones = ones_crc;
    crc_roles = '0;
    for (int kk = 0; kk < k; kk++) crc_roles[kk] = RoleWidth'(pi[kk]);
    crc_start = 1'b1;
    step();
    crc_start = 1'b0;
    if (crc_stop || crc_pass) fail($sformatf("state not cleared at start"));
    repeat (2 + $urandom_range(2)) step();
    if (crc_payload != '0) fail($sformatf("payload not cleared before the first bit"));

    cut_at = cut ? $urandom_range(k - 1) : k + 4;
    for (int kk = 0; kk < k + 4; kk++) begin
      if (kk == cut_at) return;
      gap = ($urandom_range(3) == 0) ? $urandom_range(3) : 0;
      repeat (gap) begin
        step();
        if (crc_stop != (kk > exp_stop)) fail($sformatf("stop %0b before bit %0d", crc_stop, kk));
      end
      crc_bit_valid = 1'b1;
      crc_bit = kk < k ? u[kk] : 1'($urandom_range(1));
      step();
      crc_bit_valid = 1'b0;
      if (crc_stop != (kk >= exp_stop)) begin
        fail($sformatf("A %0d: stop %0b after bit %0d, stop bit %0d", a, crc_stop, kk, exp_stop));
      end
    end

    if (crc_pass != exp_pass)
      fail($sformatf("A %0d: pass %0b, expected %0b", a, crc_pass, exp_pass));
    if (exp_pass && crc_rnti_idx != RntiIdxWidth'(exp_rnti)) begin
      fail($sformatf("A %0d: rnti index %0d, expected %0d", a, crc_rnti_idx, exp_rnti));
    end
    if (crc_payload != exp_payload) begin
      fail($sformatf("A %0d: payload %h, expected %h", a, crc_payload, exp_payload));
    end
    if (error_count == 0 && !exp_pass) begin
      for (int r = 0; r < NumRnti; r++) begin
        if (crc_rnti[r].enable && crc_rnti[r].rnti == true_rnti) begin
          fail($sformatf("A %0d: clean codeword with its rnti enabled failed", a));
          break;
        end
      end
    end
  endtask

  int passes = 0;
  int fails = 0;

  task automatic crc_tests(input int count);
    for (int n = 0; n < count; n++) begin
      int a = $urandom_range(AMin, AMax);
      int err = ($urandom_range(2) == 0) ? 0 : $urandom_range(1, 3);
      bit cut = $urandom_range(9) == 0;
      if (n < 2 * (AMax - AMin + 1) && n % 2 == 0) a = AMin + n / 2;
      crc_case(a, err, cut);
      if (crc_pass) passes++;
      else fails++;
      repeat ($urandom_range(2)) step();
    end
  endtask

  // flip list against a stable sort
  typedef struct {
    int index;
    int magnitude;
  } flip_entry_t;

  task automatic flip_check(input flip_entry_t ref_list[$], input int depth, input int when);
    for (int r = 0; r <= MaxRetries + 1; r++) begin
      bit exp_valid = (r >= 1) && (r <= depth) && (r <= ref_list.size());
      flip_select = RetryWidth'(r);
      #0.1;
      if (flip_select_valid != exp_valid) begin
        fail($sformatf(
             "flip %0d: entry %0d valid %0b, expected %0b", when, r, flip_select_valid, exp_valid));
      end else if (exp_valid && flip_select_index != BitIdxWidth'(ref_list[r-1].index)) begin
        fail($sformatf(
             "flip %0d: entry %0d index %0d, expected %0d",
             when,
             r,
             flip_select_index,
             ref_list[r-1].index
             ));
      end
    end
  endtask

  task automatic flip_case(input int depth, input int inserts, input int mag_range);
    flip_entry_t ref_list[$];
    flip_depth = RetryWidth'(depth);
    flip_clear = 1'b1;
    step();
    flip_clear = 1'b0;
    flip_check(ref_list, depth, -1);
    for (int n = 0; n < inserts; n++) begin
      flip_entry_t e;
      int pos;
      e.index = $urandom_range(NMax - 1);
      e.magnitude = $urandom_range(mag_range);
      flip_insert = 1'b1;
      flip_index = BitIdxWidth'(e.index);
      flip_magnitude = mag_t'(e.magnitude);
      pos = ref_list.size();
      for (int p = 0; p < ref_list.size(); p++) begin
        if (e.magnitude < ref_list[p].magnitude) begin
          pos = p;
          break;
        end
      end
      ref_list.insert(pos, e);
      step();
      flip_insert = 1'b0;
      if ($urandom_range(3) == 0) step();
      flip_check(ref_list, depth, n);
    end
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    crc_start = 1'b0;
    crc_k = '0;
    crc_a = '0;
    crc_ones = '0;
    crc_roles = '0;
    crc_rnti = '0;
    crc_bit_valid = 1'b0;
    crc_bit = 1'b0;
    flip_clear = 1'b0;
    flip_depth = '0;
    flip_insert = 1'b0;
    flip_index = '0;
    flip_magnitude = '0;
    flip_select = '0;
    repeat (3) step();
    rst_n = 1'b1;
    step();

    crc_tests(800);
    $display("crc: %0d passed attempts, %0d failed attempts", passes, fails);
    if (passes < 50 || fails < 50) fail($sformatf("crc verdicts not spread"));

    for (int d = 0; d <= MaxRetries; d++) begin
      flip_case(d, 30, 3);
      flip_case(d, 30, 127);
    end
    for (int n = 0; n < 40; n++) flip_case($urandom_range(MaxRetries), $urandom_range(40), 10);

    step();
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
