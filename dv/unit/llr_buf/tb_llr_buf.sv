module tb_llr_buf;

  import ff_pkg::*;

  localparam int unsigned WatchdogCycles = 2000000;
  localparam int unsigned OverflowBeats = NumCce * CceLlrs / BeatLlrs;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  initial #1 rst_n = 1'b0;
  int errors = 0;
  int seed = 1;
  int cycle = 0;

  always #5 clk = ~clk;

  ff_axis_req_t llr_req;
  ff_axis_rsp_t llr_rsp;
  ff_stamp_t stamp;
  ff_bank_info_t full;
  logic take;
  ff_bank_release_t release_req;
  ff_bank_rd_req_t rd_req;
  ff_bank_rd_data_t rd_data;
  logic [NumBanks-1:0][1:0] bank_state;
  logic [OccWidth-1:0] next_occasion;
  logic [3:0] err;

  ff_llr_buf u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .llr_req_i      (llr_req),
      .llr_rsp_o      (llr_rsp),
      .stamp_i        (stamp),
      .full_o         (full),
      .take_i         (take),
      .release_i      (release_req),
      .rd_req_i       (rd_req),
      .rd_data_o      (rd_data),
      .bank_state_o   (bank_state),
      .next_occasion_o(next_occasion),
      .err_o          (err)
  );

  task automatic fail(input string msg);
    errors++;
    $error("%s", msg);
  endtask

  task automatic step();
    @(posedge clk);
    #1;
  endtask

  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      fail("watchdog expired");
      $finish;
    end
  end

  // frame timer moves every cycle so that the latch cycle is visible
  always @(posedge clk) stamp <= #1 ff_stamp_t'(cycle);

  // beats of the stream
  typedef struct packed {
    logic                  user;
    logic                  last;
    logic [TdataWidth-1:0] data;
  } beat_t;

  class occ_c;
    int number;
    int num_cce;
    ff_stamp_t stamp;
    llr_in_t llr[$];
  endclass

  beat_t source_q[$];
  int source_gap_max = 2;

  // occasion model from the accepted beats
  bit model_inside = 1'b0;
  int model_next = 0;
  int model_beats = 0;
  occ_c model_cur;
  occ_c expect_q[$];
  int exp_err[4];
  int seen_err[4];

  function automatic void model_close();
    int whole = (model_beats * BeatLlrs) / CceLlrs;
    int rest = model_beats * BeatLlrs - whole * CceLlrs;
    if (rest >= BeatLlrs && whole < NumCce) exp_err[0]++;
    if (model_beats > OverflowBeats) exp_err[1]++;
    model_cur.num_cce = whole < NumCce ? whole : NumCce;
    while (model_cur.llr.size() > model_cur.num_cce * CceLlrs) void'(model_cur.llr.pop_back());
    expect_q.push_back(model_cur);
    model_inside = 1'b0;
  endfunction

  function automatic void model_open(input ff_stamp_t beat_stamp);
    model_cur = new();
    model_cur.number = model_next;
    model_cur.stamp = beat_stamp;
    model_next = (model_next + 1) % 256;
    model_beats = 0;
    model_inside = 1'b1;
  endfunction

  function automatic void model_beat(input beat_t b, input ff_stamp_t beat_stamp);
    if (!model_inside) begin
      if (!b.user) begin
        exp_err[3]++;
        return;
      end
      model_open(beat_stamp);
    end else if (b.user) begin
      exp_err[2]++;
      model_close();
      model_open(beat_stamp);
    end
    model_beats++;
    for (int i = 0; i < BeatLlrs; i++)
    model_cur.llr.push_back(llr_in_t'(b.data[LlrInWidth*i+:LlrInWidth]));
    if (b.last) model_close();
  endfunction

  function automatic void model_reset();
    model_inside = 1'b0;
    model_next   = 0;
    expect_q.delete();
  endfunction

  // acceptance monitor
  int accepted = 0;
  always @(posedge clk) begin
    if (rst_n && llr_req.tvalid && llr_rsp.tready) begin
      model_beat('{user: llr_req.tuser, last: llr_req.tlast, data: llr_req.tdata}, stamp);
      accepted++;
    end
    if (rst_n) begin
      for (int e = 0; e < 4; e++) if (err[e]) seen_err[e]++;
    end
  end

  // source driver with random stalls
  bit source_run = 1'b1;
  initial begin
    bit taken_beat;
    llr_req = '0;
    forever begin
      @(posedge clk);
      taken_beat = rst_n && llr_req.tvalid && llr_rsp.tready;
      #1;
      if (!rst_n) begin
        llr_req.tvalid = 1'b0;
      end else if (taken_beat) begin
        void'(source_q.pop_front());
        llr_req.tvalid = 1'b0;
      end
      if (!llr_req.tvalid && source_run && source_q.size() > 0 && $urandom_range(
              source_gap_max
          ) == 0) begin
        llr_req.tvalid = 1'b1;
        llr_req.tuser  = source_q[0].user;
        llr_req.tlast  = source_q[0].last;
        llr_req.tdata  = source_q[0].data;
      end
    end
  end

  function automatic void send_occasion(input int num_llrs, input bit with_last);
    int beats = (num_llrs + BeatLlrs - 1) / BeatLlrs;
    for (int b = 0; b < beats; b++) begin
      beat_t x;
      x.user = b == 0;
      x.last = with_last && (b == beats - 1);
      for (int i = 0; i < BeatLlrs; i++) x.data[LlrInWidth*i+:LlrInWidth] = LlrInWidth'($urandom);
      source_q.push_back(x);
    end
  endfunction

  function automatic void send_stray(input int count);
    for (int b = 0; b < count; b++) begin
      beat_t x;
      x.user = 1'b0;
      x.last = $urandom_range(1);
      x.data = TdataWidth'({$urandom, $urandom});
      source_q.push_back(x);
    end
  endfunction

  // read checker, data two cycles after the request
  typedef struct {
    int age;
    ff_bank_rd_data_t data;
  } read_t;
  read_t reads_q[$];
  ff_bank_rd_data_t rd_expect;
  int reads_checked = 0;

  always @(posedge clk) begin
    foreach (reads_q[n]) reads_q[n].age++;
    if (reads_q.size() > 0 && reads_q[0].age == BankReadLatency) begin
      if (rd_data !== reads_q[0].data) begin
        fail($sformatf("read data %h, expected %h", rd_data, reads_q[0].data));
      end
      reads_checked++;
      void'(reads_q.pop_front());
    end
    if (rst_n && rd_req.valid) reads_q.push_back('{age: 0, data: rd_expect});
  end

  // consumer: take, read every pair, release
  int taken = 0;
  bit consumer_run = 1'b1;
  bit consumer_waiting = 1'b0;
  int hold_owner = -1;
  int release_delay_max = 40;
  int take_delay_max = 3;

  task automatic consume_one();
    occ_c exp_occ;
    int bank;
    int pairs;
    int order[$];
    consumer_waiting = 1'b1;
    while (!full.valid) step();
    consumer_waiting = 1'b0;
    repeat ($urandom_range(take_delay_max)) step();
    if (!full.valid) fail("full dropped without take");
    if (expect_q.size() == 0) begin
      fail("bank full with no occasion expected");
      return;
    end
    exp_occ = expect_q.pop_front();
    if (full.occasion != OccWidth'(exp_occ.number) || full.num_cce != CceWidth'(exp_occ.num_cce) ||
        full.stamp != exp_occ.stamp || full.bank != 1'(exp_occ.number)) begin
      fail($sformatf(
           "full occ %0d bank %0d cce %0d stamp %h, expected occ %0d cce %0d stamp %h",
           full.occasion,
           full.bank,
           full.num_cce,
           full.stamp,
           exp_occ.number,
           exp_occ.num_cce,
           exp_occ.stamp
           ));
    end
    bank = full.bank;
    take = 1'b1;
    step();
    take = 1'b0;
    taken++;
    if (bank_state[bank] != 2'd3) fail("bank not owned after take");

    pairs = exp_occ.num_cce * CcePairs;
    for (int p = 0; p < pairs; p++) order.push_back(p);
    if ($urandom_range(1)) order.shuffle();
    foreach (order[n]) begin
      int p = order[n];
      for (int i = 0; i < PairLlrs; i++) rd_expect[i] = exp_occ.llr[p*PairLlrs+i];
      rd_req = '{valid: 1'b1, bank: 1'(bank), addr: BankAddrWidth'(p)};
      step();
      rd_req.valid = 1'b0;
      if ($urandom_range(7) == 0) step();
    end
    repeat (3) step();

    while (hold_owner == exp_occ.number) step();
    repeat ($urandom_range(release_delay_max)) step();

    // a release by another occasion is ignored
    release_req = '{valid: 1'b1, bank: 1'(bank), occasion: OccWidth'(exp_occ.number + 2)};
    step();
    release_req.valid = 1'b0;
    step();
    if (bank_state[bank] != 2'd3) fail("bank released by a foreign occasion");
    release_req = '{valid: 1'b1, bank: 1'(bank), occasion: OccWidth'(exp_occ.number)};
    step();
    release_req.valid = 1'b0;
    if (bank_state[bank] != 2'd0) fail("bank not free after release");
  endtask

  initial begin
    take = 1'b0;
    release_req = '0;
    rd_req = '0;
    @(posedge rst_n);
    forever begin
      if (consumer_run) consume_one();
      else step();
    end
  end

  task automatic drain(input int expected_occasions);
    int start = taken;
    int guard = 0;
    while (taken - start < expected_occasions || source_q.size() > 0) begin
      step();
      guard++;
      if (guard > 400000) begin
        fail("drain timed out");
        return;
      end
    end
    repeat (60) step();
  endtask

  task automatic check_errors(input string name);
    for (int e = 0; e < 4; e++) begin
      if (seen_err[e] != exp_err[e]) begin
        fail($sformatf(
             "%s: error %0d pulsed %0d times, expected %0d", name, e, seen_err[e], exp_err[e]));
      end
    end
  endtask

  // bank 0 owned, bank 1 filling, a first beat arrives
  task automatic hold_case();
    int occ_a;
    int accepted_before;
    int owner;
    source_gap_max = 0;
    owner = model_next;
    hold_owner = owner;
    send_occasion(CceLlrs * 2, 1'b1);
    while (!(taken > 0 && expect_q.size() == 0 && bank_state[owner%2] == 2'd3)) step();
    // the next occasion fills the other bank, then a marker arrives mid-way
    occ_a = model_next;
    send_occasion(CceLlrs * 3, 1'b0);
    send_occasion(CceLlrs * 2, 1'b1);
    while (source_q.size() > (CceLlrs * 2) / BeatLlrs) step();
    step();
    step();
    accepted_before = accepted;
    if (bank_state[owner%2] != 2'd3) fail("owner bank not owned");
    if (bank_state[occ_a%2] != 2'd2) fail("marker did not close the filling occasion");
    repeat (100) begin
      if (llr_rsp.tready) fail("tready high while the held beat waits");
      step();
    end
    if (accepted != accepted_before) fail("beats accepted while holding");
    if (next_occasion != OccWidth'(owner + 3)) fail("next occasion not counted at the hold");
    hold_owner = -1;
    while (bank_state[owner%2] != 2'd0) step();
    if (llr_rsp.tready) fail("tready high in the release cycle");
    step();
    if (bank_state[owner%2] != 2'd1) fail("held beat not written the cycle after release");
  endtask

  task automatic reset_case();
    // reset in mid-stream while the source goes on
    source_gap_max = 1;
    send_occasion(CceLlrs * 40, 1'b1);
    send_occasion(CceLlrs * 5, 1'b1);
    while (source_q.size() > 400) step();
    if (!consumer_waiting) fail("consumer busy at reset");
    consumer_run = 1'b0;
    rst_n = 1'b0;
    step();
    model_reset();
    reads_q.delete();
    take = 1'b0;
    release_req = '0;
    rd_req = '0;
    step();
    rst_n = 1'b1;
    if (llr_rsp.tready) fail("tready high in reset");
    consumer_run = 1'b1;
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    repeat (3) step();
    rst_n = 1'b1;

    // ordinary occasions with stalls
    for (int n = 0; n < 6; n++) send_occasion(CceLlrs * $urandom_range(1, NumCce), 1'b1);
    drain(6);
    check_errors("ordinary");

    // full size, then overflow, partial, stray, empty and single-beat occasions
    send_occasion(CceLlrs * NumCce, 1'b1);
    send_occasion(CceLlrs * NumCce + 8 * $urandom_range(1, 40), 1'b1);
    send_occasion(CceLlrs * 3 + 8 * $urandom_range(1, 12), 1'b1);
    send_stray($urandom_range(1, 4));
    send_occasion(8, 1'b1);
    send_occasion(CceLlrs * 2, 1'b0);
    send_occasion(CceLlrs * 5 + 52, 1'b1);
    send_occasion(CceLlrs * 1, 1'b1);
    drain(7);
    check_errors("errors");

    // held first beat
    hold_case();
    drain(2);
    check_errors("hold");

    // reset under traffic
    reset_case();
    send_occasion(CceLlrs * 4, 1'b1);
    drain(2);
    if (model_next == 0) fail("no occasion after reset");

    // random mix
    source_gap_max = 3;
    release_delay_max = 400;
    take_delay_max = 600;
    for (int n = 0; n < 16; n++) begin
      unique case ($urandom_range(
          5
      ))
        0: send_stray(1);
        1: send_occasion(CceLlrs * $urandom_range(0, 10) + 4 * $urandom_range(0, 26), 1'b1);
        2: send_occasion(CceLlrs * $urandom_range(1, 10), 1'b0);
        default: send_occasion(CceLlrs * $urandom_range(1, 20), 1'b1);
      endcase
    end
    send_occasion(CceLlrs, 1'b1);
    while (source_q.size() > 0) step();
    repeat (2000) step();
    if (expect_q.size() != 0) fail($sformatf("%0d occasions not seen", expect_q.size()));
    check_errors("final");
    if (reads_checked < 1000) fail("too few reads checked");
    $display("occasions taken %0d, reads checked %0d, errors %0d %0d %0d %0d", taken,
             reads_checked, exp_err[0], exp_err[1], exp_err[2], exp_err[3]);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
