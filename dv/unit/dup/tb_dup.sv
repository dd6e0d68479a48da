`timescale 1ns / 1ps

module tb_dup;

  import ff_pkg::*;

  localparam int unsigned WatchdogCycles = 200_000;
  localparam int unsigned Entries = CfgUe.dup_entries;

  logic clk;
  logic rst_n;
  ff_rec_t rec_in;
  logic rec_in_valid;
  logic rec_in_ready;
  ff_rec_t rec_out;
  logic rec_out_valid;
  logic rec_out_ready;
  logic busy;

  ff_dup #(
      .Cfg(CfgUe)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .rec_i      (rec_in),
      .rec_valid_i(rec_in_valid),
      .rec_ready_o(rec_in_ready),
      .rec_o      (rec_out),
      .rec_valid_o(rec_out_valid),
      .rec_ready_i(rec_out_ready),
      .busy_o     (busy)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int errors = 0;
  int cycle = 0;
  int seed;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  // reference: the duplicate check as the interface specification states it
  ff_record_t table_entries[$];

  function automatic bit overlaps(ff_record_t x, ff_record_t y);
    return int'(x.start_cce) < int'(y.start_cce) + int'(y.level) &&
        int'(y.start_cce) < int'(x.start_cce) + int'(x.level);
  endfunction

  function automatic ff_rec_t model_check(ff_rec_t r);
    ff_rec_t out;
    out = r;
    if (r.record.hyp == '0) table_entries.delete();
    if (r.record.status != StatusFound) return out;
    foreach (table_entries[e]) begin
      ff_record_t k;
      k = table_entries[e];
      if (k.size_idx == r.record.size_idx && k.rnti_idx == r.record.rnti_idx &&
          k.payload == r.record.payload && k.level != r.record.level && overlaps(
              k, r.record
          )) begin
        out.record.status   = StatusDuplicate;
        out.record.kept_hyp = k.hyp;
        return out;
      end
    end
    if (table_entries.size() == Entries) begin
      out.record.unchecked = 1'b1;
      return out;
    end
    table_entries.push_back(r.record);
    return out;
  endfunction

  function automatic void model_reset();
    table_entries.delete();
  endfunction

  // scoreboard and timing: a record is offered from the second cycle after it was taken, and the
  // next one is taken from the cycle after the sink accepted it
  ff_rec_t expected[$];
  bit holding;
  int take_cycle;
  int passed_records;
  int duplicates;
  int unchecked;
  int found;
  ff_record_t leaving[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (rec_in_ready !== !holding || busy !== holding) begin
        $error("cycle %0d: ready %0d busy %0d while %sholding", cycle, rec_in_ready, busy,
               holding ? "" : "not ");
        errors++;
      end
      if (rec_out_valid !== (holding && cycle >= take_cycle + 2)) begin
        $error("cycle %0d: offer %0d, record taken in cycle %0d", cycle, rec_out_valid, take_cycle);
        errors++;
      end
      if (rec_out_valid && rec_out_ready) begin
        ff_rec_t want;
        want = expected.pop_front();
        if (rec_out !== want) begin
          $error(
              "cycle %0d: hyp %0d of occasion %0d leaves with status %0d unchecked %0d kept %0d, expected %0d %0d %0d",
              cycle, rec_out.record.hyp, rec_out.record.occasion, rec_out.record.status,
              rec_out.record.unchecked, rec_out.record.kept_hyp, want.record.status,
              want.record.unchecked, want.record.kept_hyp);
          errors++;
        end
        if (want.record.status == StatusDuplicate) duplicates++;
        if (want.record.unchecked) unchecked++;
        if (want.record.status == StatusFound) found++;
        leaving.push_back(rec_out.record);
        passed_records++;
        holding = 1'b0;
      end
      if (rec_in_valid && rec_in_ready) begin
        expected.push_back(model_check(rec_in));
        holding = 1'b1;
        take_cycle = cycle;
      end
    end
  end

  // sink backpressure: 0 always ready, else the percentage of stalled cycles
  int stall_percent;

  always @(posedge clk) begin
    rec_out_ready <= ($urandom_range(99) >= stall_percent);
  end

  // source, one record at a time with random gaps
  int gap_limit;

  // inputs change at the falling edge only, where ready holds the value of the whole cycle
  task automatic send(ff_record_t r, bit last = 1'b0);
    bit taken;
    rec_in_valid = 1'b0;
    @(negedge clk);
    repeat ($urandom_range(gap_limit)) @(negedge clk);
    rec_in = '{last: last, record: r};
    rec_in_valid = 1'b1;
    do begin
      taken = rec_in_ready;
      @(negedge clk);
    end while (!taken);
    rec_in_valid = 1'b0;
    rec_in = '0;
  endtask

  function automatic ff_record_t make(int occasion, int hyp, status_e status, int level, int start,
                                      int size_idx, int rnti_idx, logic [AMax-1:0] payload);
    ff_record_t r;
    r = '0;
    r.status = status;
    r.occasion = OccWidth'(occasion);
    r.hyp = HypWidth'(hyp);
    r.level = LevelWidth'(level);
    r.start_cce = CceWidth'(start);
    r.size_idx = SizeIdxWidth'(size_idx);
    r.a = AWidth'(40);
    r.attempts = 4'(status inside {StatusFound, StatusFailed} ? 1 : 0);
    r.slot = 8'(occasion * 3);
    r.symbol = 4'(occasion);
    r.cycle = CycleWidth'($urandom);
    if (status == StatusFound) begin
      r.rnti_idx = RntiIdxWidth'(rnti_idx);
      r.payload  = payload;
      r.stop_bit = BitIdxWidth'(511);
    end
    return r;
  endfunction

  task automatic drain();
    while (holding || rec_in_valid) @(posedge clk);
    @(posedge clk);
  endtask

  // the cases of the specification, one occasion each
  task automatic directed();
    logic [AMax-1:0] p;
    logic [AMax-1:0] q;
    int occ;
    p   = {$urandom, $urandom, $urandom, $urandom, $urandom};
    q   = p ^ (AMax'(1) << $urandom_range(AMax - 2, 1));
    occ = 10;

    // overlap at another L, same L, no overlap, other RNTI, other size, payload one bit apart,
    // several matches where the first in table order is kept
    send(make(occ, 0, StatusFound, 2, 4, 0, 1, p));  // entered, CCEs 4-5
    send(make(occ, 1, StatusFound, 4, 4, 0, 1, p));  // duplicate of 0
    send(make(occ, 2, StatusFound, 2, 6, 0, 1, p));  // same L as 0, entered, CCEs 6-7
    send(make(occ, 3, StatusFailed, 8, 0, 0, 0, '0));  // passes
    send(make(occ, 4, StatusFound, 8, 16, 0, 1, p));  // no overlap, entered, CCEs 16-23
    send(make(occ, 5, StatusFound, 1, 5, 0, 2, p));  // other RNTI, entered
    send(make(occ, 6, StatusFound, 1, 5, 1, 1, p));  // other size, entered
    send(make(occ, 7, StatusFound, 1, 5, 0, 1, q));  // payload differs in one bit, entered
    send(make(occ, 8, StatusFound, 1, 7, 0, 1, p));  // overlaps 2 only, duplicate of 2
    send(make(occ, 9, StatusFound, 16, 0, 0, 1, p));  // overlaps 0 and 2, duplicate of 0
    send(make(occ, 10, StatusFound, 4, 8, 0, 1, p));  // touches 2 (ends at 7), no overlap
    send(make(occ, 11, StatusInvalid, 3, 90, 0, 0, '0));
    send(make(occ, 12, StatusFound, 2, 22, 0, 1, p));  // overlaps 4, duplicate of 4
    send(make(occ, 13, StatusAborted, 4, 0, 0, 0, '0));
    send(make(occ, 14, StatusFound, 8, 8, 0, 1, p));  // overlaps 10 only, duplicate of 10
    send(make(occ, 15, StatusFound, 4, 4, 0, 1, p ^ AMax'(1)));  // first bit differs, entered
    send(make(occ, 16, StatusFound, 1, 4, 0, 1, p ^ (AMax'(1) << (AMax - 1))), 1'b1);  // last bit

    // a full table still finds a duplicate, and passes an unmatched FOUND record unchecked
    occ = 11;
    for (int h = 0; h < Entries; h++) begin
      send(make(occ, h, StatusFound, 1, h, 0, 0, p ^ AMax'(h)));
    end
    send(make(occ, Entries, StatusFound, 2, 0, 0, 0, p));  // duplicate of entry 0
    send(make(occ, Entries + 1, StatusFailed, 2, 2, 0, 0, '0));
    send(make(occ, Entries + 2, StatusFound, 4, 40, 1, 3, q), 1'b1);

    // the next occasion starts with an empty table
    occ = 12;
    send(make(occ, 0, StatusFound, 4, 0, 0, 0, p));  // entered, not a duplicate of occasion 11
    send(make(occ, 1, StatusFound, 2, 2, 0, 0, p), 1'b1);  // duplicate of 0
    drain();
  endtask

  // an occasion number seen again after 256 occasions without records: hypothesis 0 empties the
  // table, so the same DCI at another level is found again
  task automatic occasion_wrap();
    logic [AMax-1:0] p;
    int first;
    p = {$urandom, $urandom, $urandom, $urandom, $urandom};
    first = leaving.size();
    send(make(7, 0, StatusFound, 4, 0, 0, 0, p), 1'b1);
    send(make(7, 0, StatusFound, 8, 0, 0, 0, p));
    send(make(7, 1, StatusFound, 4, 0, 0, 0, p), 1'b1);
    drain();
    if (leaving.size() != first + 3 || leaving[first+1].status != StatusFound ||
        leaving[first+2].status != StatusDuplicate || leaving[first+2].kept_hyp != '0) begin
      $error("occasion number reused: table not emptied by hypothesis 0");
      errors++;
    end
  endtask

  // a full table: the last entry's DCI at another level is DUPLICATE, an unmatched record unchecked
  task automatic full_table_match();
    logic [AMax-1:0] p;
    int first;
    p = {$urandom, $urandom, $urandom, $urandom, $urandom};
    first = leaving.size();
    for (int h = 0; h < Entries; h++) send(make(13, h, StatusFound, 1, h, 0, 0, p ^ AMax'(h)));
    send(make(13, Entries, StatusFound, 2, Entries - 2, 0, 0, p ^ AMax'(Entries - 1)));
    send(make(13, Entries + 1, StatusFound, 2, 0, 0, 0, ~p), 1'b1);
    drain();
    if (leaving.size() != first + Entries + 2 || leaving[first+Entries].status != StatusDuplicate ||
        int'(leaving[first+Entries].kept_hyp) != Entries - 1 || leaving[first+Entries].unchecked ||
        leaving[first+Entries+1].status != StatusFound || !leaving[first+Entries+1].unchecked) begin
      $error("full table: match not taken, or unmatched record not marked unchecked");
      errors++;
    end
  endtask

  // random records over small value ranges, so that matches are frequent
  task automatic random_records(int count);
    int occ;
    int hyp;
    logic [AMax-1:0] pool[3];
    int levels[5] = '{1, 2, 4, 8, 16};
    foreach (pool[i]) pool[i] = {$urandom, $urandom, $urandom, $urandom, $urandom};
    occ = $urandom_range(255);
    hyp = 0;
    for (int i = 0; i < count; i++) begin
      status_e status;
      if (hyp == MaxHyp || $urandom_range(29) == 0) begin
        occ = (occ + 1) % 256;
        hyp = 0;
      end
      status = ($urandom_range(9) < 7) ? StatusFound :
          status_e'($urandom_range(int'(StatusInvalid), int'(StatusFailed)));
      send(make(
           occ,
           hyp,
           status,
           levels[$urandom_range(
               4
           )],
           $urandom_range(
               24
           ),
           $urandom_range(
               1
           ),
           $urandom_range(
               1
           ),
           pool[$urandom_range(
               2)]
           ));
      hyp++;
    end
    drain();
  endtask

  // reset while a record is held: the record is lost and the table empty afterwards
  task automatic reset_held();
    logic [AMax-1:0] p;
    p = {$urandom, $urandom, $urandom, $urandom, $urandom};
    send(make(30, 0, StatusFound, 2, 0, 0, 0, p));
    send(make(30, 1, StatusFound, 4, 0, 0, 0, p));
    @(posedge clk);
    #0.5 rst_n = 1'b0;
    #1 begin
      if (rec_out_valid !== 1'b0 || busy !== 1'b0) begin
        $error("outputs active in reset");
        errors++;
      end
    end
    expected.delete();
    holding = 1'b0;
    model_reset();
    @(posedge clk);
    #0.5 rst_n = 1'b1;
    send(make(30, 2, StatusFound, 8, 0, 0, 0, p), 1'b1);  // entered, table emptied by reset
    drain();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rec_in = '0;
    rec_in_valid = 1'b0;
    holding = 1'b0;
    take_cycle = 0;
    passed_records = 0;
    duplicates = 0;
    unchecked = 0;
    found = 0;
    model_reset();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // back to back with a ready sink, then with gaps and backpressure
    gap_limit = 0;
    stall_percent = 0;
    directed();
    occasion_wrap();
    full_table_match();
    gap_limit = 3;
    stall_percent = 60;
    directed();
    stall_percent = 90;
    random_records(200);
    gap_limit = 0;
    stall_percent = 30;
    random_records(1000);
    reset_held();

    if (duplicates < 10 || unchecked < 3 || found < 100) begin
      $error("too few duplicates (%0d), unchecked records (%0d) or found records (%0d)",
             duplicates, unchecked, found);
      errors++;
    end
    $display("dup: %0d records, %0d found, %0d duplicates, %0d unchecked, %0d errors",
             passed_records, found, duplicates, unchecked, errors);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
