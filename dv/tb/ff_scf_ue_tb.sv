module ff_scf_ue_tb;

  import ff_pkg::*;
  import ff_tb_pkg::*;
  import ff_model_pkg::*;

  localparam int unsigned StatusPollGap = 4;
  localparam logic [11:0] RegMode = 12'h02C;

  logic         clk;
  logic         rst_n;
  ff_axis_req_t axis_req;
  ff_axis_rsp_t axis_rsp;
  ff_apb_req_t  apb_req;
  ff_apb_rsp_t  apb_rsp;
  ff_stamp_t    stamp;
  logic         irq;

`ifdef FF_TB_UE2
  localparam ff_cfg_t TbCfg = CfgUe2;

  // the responder follows the block's reset unless a test keeps it live or resets it alone
  ff_axi_req_t axi_req;
  ff_axi_rsp_t axi_rsp;
  logic        mem_rst_n;
  bit          mem_live;
  bit          mem_reset;

  assign mem_rst_n = (rst_n || mem_live) && !mem_reset;

  ff_scf_ue2 dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .llr_req_i(axis_req),
      .llr_rsp_o(axis_rsp),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .stamp_i  (stamp),
      .irq_o    (irq),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp)
  );

  ff_tb_axi_mem mem (
      .clk_i    (clk),
      .rst_ni   (mem_rst_n),
      .axi_req_i(axi_req),
      .axi_rsp_o(axi_rsp)
  );
`else
  localparam ff_cfg_t TbCfg = CfgUe;

  ff_axi_req_t axi_req;
  ff_axi_rsp_t axi_rsp;

  assign axi_req = '0;
  assign axi_rsp = '0;

  ff_scf_ue dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .llr_req_i(axis_req),
      .llr_rsp_o(axis_rsp),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .stamp_i  (stamp),
      .irq_o    (irq)
  );
`endif

`ifdef FF_TB_GATE
  // a netlist keeps no observation points, so the scoreboard works from the ports and records
  localparam bit Observed = 1'b0;
  ff_mon_t observed;
  assign observed = '0;
`else
  localparam bit Observed = 1'b1;
  ff_mon_t observed;
  assign observed = dut.mon;
`endif

  ff_tb_axis_source source (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .stamp_i(stamp),
      .req_o  (axis_req),
      .rsp_i  (axis_rsp)
  );

  ff_tb_apb_master apb (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_o (apb_req),
      .rsp_i (apb_rsp)
  );

  ff_tb_frame_timer timer (
      .clk_i  (clk),
      .stamp_o(stamp)
  );

  ff_tb_monitor #(
      .NumCores(TbCfg.num_cores)
  ) monitor (
      .clk_i (clk),
      .rst_ni(rst_n),
      .mon_i (observed)
  );

  ff_tb_scoreboard #(
      .NumCores(TbCfg.num_cores),
      .Ring    (TbCfg.sink == SinkRing),
      .Observed(Observed)
  ) scoreboard (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .mon_i     (observed),
      .axis_req_i(axis_req),
      .axis_rsp_i(axis_rsp),
      .apb_req_i (apb_req),
      .apb_rsp_i (apb_rsp),
      .axi_req_i (axi_req),
      .axi_rsp_i (axi_rsp),
      .stamp_i   (stamp)
  );

  ff_tb_cover #(
      .NumCores(TbCfg.num_cores)
  ) plan_cover (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .apb_req_i(apb_req),
      .apb_rsp_i(apb_rsp)
  );

  // clock and cycle count, the clock starting after the reset has fallen so that a design started
  // from a random state sees the edge of its asynchronous reset before any clock edge
  longint unsigned cycle;
  initial begin
    clk = 1'b0;
    #2;
    forever #1 clk = ~clk;
  end
  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // errors of the test itself; the scoreboard counts its own
  int unsigned       errors;
  logic        [7:0] err_caused;
  ff_set_t           working;

  function automatic void fail(string message);
    errors++;
    $error("%0t: %s", $time, message);
    if (errors > 50) $fatal(1, "testbench: too many errors");
  endfunction

  // watchdog on progress and on total time
  longint unsigned max_cycles;
  longint unsigned stall_cycles;
  longint unsigned progress_cycle;
  int unsigned     progress_mark;
  initial begin
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 3_000_000;
    if (!$value$plusargs("STALL_CYCLES=%d", stall_cycles)) stall_cycles = 200_000;
    progress_cycle = 0;
    progress_mark  = 0;
  end
  always @(posedge clk) begin
    int unsigned mark;
    mark = scoreboard.records_read + source.accepted_beats + int'(scoreboard.attempt_stops);
    if (mark != progress_mark) begin
      progress_mark  = mark;
      progress_cycle = cycle;
    end
    if (cycle - progress_cycle > stall_cycles) begin
      $fatal(1, "watchdog: no progress for %0d cycles at cycle %0d", stall_cycles, cycle);
    end
    if (cycle > max_cycles) $fatal(1, "watchdog: test ran past %0d cycles", max_cycles);
  end

  // register transfers run in one process, so that the many call sites stay small
  bit          reg_busy;
  bit          reg_write_cmd;
  logic [11:0] reg_addr;
  logic [31:0] reg_data;
  bit          reg_expect;
  event        reg_start;
  event        reg_done;

  // the record window takes one wait state, and is unmapped in the ring build
  function automatic bit in_window(logic [11:0] addr);
    return TbCfg.sink == SinkFifo && addr >= RegRecord && addr < RegRecord + 12'(4 * RecordWords);
  endfunction

  initial begin
    reg_busy = 1'b0;
    forever begin
      logic               error;
      logic        [31:0] rdata;
      int unsigned        waits;
      @(reg_start);
      apb.access(reg_write_cmd, reg_addr, reg_data, 4'hF, rdata, error, waits);
      if (!apb.aborted) begin
        if (error !== reg_expect) begin
          fail($sformatf(
               "%s 0x%03h: PSLVERR %0d, expected %0d",
               reg_write_cmd ? "write" : "read",
               reg_addr,
               error,
               reg_expect
               ));
        end
        if (!reg_write_cmd && error && rdata !== 32'h0) begin
          fail($sformatf("read 0x%03h with PSLVERR returned %08h", reg_addr, rdata));
        end
        if (waits != ((!reg_write_cmd && in_window(reg_addr)) || apb.last_setup_in_reset)) begin
          fail($sformatf("access to 0x%03h took %0d wait states", reg_addr, waits));
        end
      end
      reg_data = rdata;
      ->reg_done;
    end
  end

  task automatic reg_access(input bit write, input logic [11:0] addr, inout logic [31:0] data,
                            input bit expect_error);
    while (reg_busy) @(posedge clk);
    reg_busy = 1'b1;
    reg_write_cmd = write;
    reg_addr = addr;
    reg_data = data;
    reg_expect = expect_error;
    ->reg_start;
    @(reg_done);
    data = reg_data;
    reg_busy = 1'b0;
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data,
                           input bit expect_error = 1'b0);
    reg_access(1'b1, addr, data, expect_error);
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data,
                          input bit expect_error = 1'b0);
    data = '0;
    reg_access(1'b0, addr, data, expect_error);
  endtask

  task automatic reg_check(input logic [11:0] addr, input logic [31:0] mask,
                           input logic [31:0] want, input string what);
    logic [31:0] data;
    reg_read(addr, data);
    if ((data & mask) !== (want & mask)) begin
      fail($sformatf(
           "%s: 0x%03h reads %08h, expected %08h under mask %08h", what, addr, data, want, mask));
    end
  endtask

  // working set
  function automatic logic [31:0] cand_word(ff_cand_t c);
    return {12'h0, c.size_mask, 1'b0, c.start_cce, 3'b0, c.level};
  endfunction

  int unsigned reset_epoch;
  bit          quiesce_on;

  // a reset in the middle abandons the programming, since the working set is gone
  task automatic program_set(input ff_set_t set, input bit force_all = 1'b0);
    int unsigned epoch;
    epoch = reset_epoch;
    if (force_all || set.retries != working.retries) begin
      reg_write(RegRetries, 32'(set.retries));
    end
    if (force_all || set.deadline != working.deadline) begin
      reg_write(RegDeadline, 32'(set.deadline));
    end
    // an SC-flip occasion leaves LIST_STOP as it is
    if (set.mode != ModeList) set.list_stop = working.list_stop;
    if (force_all || set.mode != working.mode || set.list_stop != working.list_stop) begin
      reg_write(RegMode, {set.list_stop, 15'h0, set.mode});
    end
    for (int i = 0; i < NumSizes; i++) begin
      if (epoch != reset_epoch) return;
      if (force_all || set.size[i] != working.size[i]) begin
        reg_write(RegSize + 12'(4 * i), {set.size[i].valid, 23'h0, set.size[i].a});
      end
    end
    for (int i = 0; i < NumRnti; i++) begin
      if (epoch != reset_epoch) return;
      if (force_all || set.rnti[i] != working.rnti[i]) begin
        reg_write(RegRnti + 12'(4 * i), {set.rnti[i].enable, 15'h0, set.rnti[i].rnti});
      end
    end
    for (int i = 0; i < NumCand; i++) begin
      if (epoch != reset_epoch) return;
      if (force_all || set.cand[i] != working.cand[i]) begin
        reg_write(RegCand + 12'(4 * i), cand_word(set.cand[i]));
      end
    end
    if (epoch == reset_epoch) working = set;
  endtask

  task automatic wait_disarmed();
    logic [31:0] status;
    forever begin
      reg_read(RegStatus, status);
      if (!status[0] && !apb.aborted) break;
      repeat (StatusPollGap) @(posedge clk);
    end
  endtask

  task automatic arm(tb_occasion occ, output bit done);
    int unsigned epoch;
    done  = 1'b0;
    epoch = reset_epoch;
    wait_disarmed();
    if (epoch != reset_epoch) return;
    if (occ.set.mode != ModeList) occ.set.list_stop = working.list_stop;
    program_set(occ.set);
    if (epoch != reset_epoch) return;
    reg_check(RegHypCount, 32'h1FF, 32'(occ.hyps()), "HYP_COUNT");
    if (epoch != reset_epoch) return;
    reg_write(RegCtrl, {30'h0, quiesce_on, 1'b1});
    if (epoch != reset_epoch || apb.aborted) return;
    scoreboard.arm(occ);
    done = 1'b1;
  endtask

  task automatic arm_all(input tb_occasion plan[$], input int unsigned first);
    int unsigned epoch;
    bit done;
    epoch = reset_epoch;
    for (int i = int'(first); i < plan.size(); i++) begin
      if (epoch != reset_epoch) return;
      if (!plan[i].no_first) arm(plan[i], done);
    end
  endtask

  // write with its access phase in cycle at, after taking the bus from the reader
  task automatic write_at(input logic [11:0] addr, input logic [31:0] data,
                          input longint unsigned at, output logic error);
    logic [31:0] rdata;
    int unsigned waits;
    while (reg_busy) @(posedge clk);
    reg_busy = 1'b1;
    while (apb.busy) @(posedge clk);
    @(negedge clk);
    if (cycle + 1 > at) begin
      fail($sformatf("write of 0x%03h asked for cycle %0d in cycle %0d", addr, at, cycle));
    end
    while (cycle + 2 < at) @(negedge clk);
    @(posedge clk);
    apb.access(1'b1, addr, data, 4'hF, rdata, error, waits);
    reg_busy = 1'b0;
  endtask

  task automatic abort_at(input int unsigned occasion, input longint unsigned at);
    logic error;
    write_at(RegAbort, 32'(occasion), at, error);
    @(negedge clk);
    if (error) fail($sformatf("ABORT of occasion %0d answered PSLVERR", occasion));
    if (scoreboard.abort_writes.size() == 0 || scoreboard.abort_writes[$].cycle != at) begin
      fail($sformatf(
           "ABORT of occasion %0d not seen in cycle %0d (last seen in cycle %0d)",
           occasion,
           at,
           scoreboard.abort_writes.size() ? scoreboard.abort_writes[$].cycle : 0
           ));
    end
  endtask

  // start cycle of the n-th occasion since the test began, once it has started
  task automatic wait_start(input int unsigned index, output longint unsigned start);
    while (monitor.starts.size() <= index) @(posedge clk);
    start = monitor.starts[index].cycle;
  endtask

  // returns at the falling edge in cycle at - lead
  localparam int unsigned HoldLead = 8;

  task automatic wait_lead(input longint unsigned at, input int unsigned lead);
    @(negedge clk);
    if (cycle + lead > at) begin
      fail($sformatf("reset asked for cycle %0d, %0d cycles ahead, in cycle %0d", at, lead, cycle));
    end
    while (cycle + lead < at) @(negedge clk);
  endtask

  // the block's reset, aligned to the clock, and low from cycle at when it is given; unless asked
  // otherwise no APB transfer starts from the cycle before it, so none is in its access phase when
  // it ends
  task automatic reset_block(input int unsigned cycles = 5, input bit in_flight = 1'b0,
                             input longint unsigned at = 0);
    if (at != 0) wait_lead(at, in_flight ? 1 : HoldLead);
    if (!in_flight) begin
      apb.hold = 1'b1;
      if (at != 0) wait_lead(at, 1);
      if (cycles < 2) cycles = 2;
    end
    if (at != 0 || !in_flight) @(posedge clk);
    reset_epoch++;
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    apb.hold = 1'b0;
    quiesce_on = 1'b0;
    working = '0;
    working.deadline = 20'hFFFFF;
    working.list_stop = ListStopReset;
    err_caused = '0;
    scoreboard.err_expected = '0;
`ifdef FF_TB_UE2
    ring_setup();
`endif
  endtask

  // a reset of three cycles, low from cycle at when it is given, with one transfer whose setup
  // phase is either the last cycle of the reset or the first cycle after it; PREADY is high in the
  // second cycle after reset in both
  task automatic reset_access(input bit setup_in_reset, input bit write, input logic [11:0] addr,
                              input logic [31:0] wdata, output logic [31:0] rdata,
                              output logic error, input longint unsigned at = 0);
    int unsigned waits;
    longint unsigned rise;
    if (at != 0) wait_lead(at, HoldLead);
    while (reg_busy) @(posedge clk);
    reg_busy = 1'b1;
    apb.hold = 1'b1;
    if (at != 0) wait_lead(at, 1);
    @(posedge clk);
    reset_epoch++;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    if (!setup_in_reset) rst_n <= 1'b1;
    rise = cycle + longint'(setup_in_reset);
    fork
      begin
        if (setup_in_reset) begin
          @(posedge clk);
          rst_n <= 1'b1;
        end
      end
      begin
        // the master may start while the release is still pending in this time step
        apb.hold = 1'b0;
        apb.setup_in_reset = 1'b1;
        apb.access(write, addr, wdata, 4'hF, rdata, error, waits);
        apb.setup_in_reset = 1'b0;
      end
    join
    reg_busy = 1'b0;
    quiesce_on = 1'b0;
    working = '0;
    working.deadline = 20'hFFFFF;
    working.list_stop = ListStopReset;
    err_caused = '0;
    scoreboard.err_expected = '0;
    if (apb.aborted || apb.last_setup_in_reset != setup_in_reset) begin
      fail($sformatf("testbench: transfer at 0x%03h not placed against the reset", addr));
    end
    if (waits != int'(setup_in_reset) || cycle - rise != 2) begin
      fail($sformatf(
           "transfer at 0x%03h with its setup %s: %0d wait states, done %0d cycles after reset",
           addr,
           setup_in_reset ? "in reset" : "in the first cycle after reset",
           waits,
           cycle - rise
           ));
    end
  endtask

  // record reader on the window
  typedef enum int {
    ReadFast,
    ReadRandom,
    ReadStop
  } read_mode_e;

  read_mode_e      read_mode;
  bit              reader_on;
  longint unsigned stop_at;
  longint unsigned stop_cycles;
  int unsigned     max_read_gap;
  bit              stopped;

  // every record read, for the scenario checks at the end, and the reset epoch it was read in,
  // since occasion numbers start again from zero after a reset
  ff_record_t      records_seen [$];
  int unsigned     records_epoch[$];

  // one record from the sink in the build's own way, checked in read order
  task automatic read_record(output bit done);
    record_bits_t bits;
`ifdef FF_TB_UE2
    ring_read_record(bits, done);
`else
    read_window(bits, done);
`endif
    if (!done) return;
    scoreboard.check_record(bits);
    records_seen.push_back(ff_record_t'(bits));
    records_epoch.push_back(reset_epoch);
  endtask

  function automatic int unsigned count_status(status_e status);
    int unsigned count;
    count = 0;
    foreach (records_seen[i]) count += records_seen[i].status == status;
    return count;
  endfunction

  // pairs of FOUND records of one occasion with the same size index and payload
  function automatic int unsigned count_same_payload();
    int unsigned count;
    count = 0;
    foreach (records_seen[i]) begin
      if (records_seen[i].status != StatusFound) continue;
      for (int j = i - 1; j >= 0 && records_seen[j].occasion == records_seen[i].occasion; j--) begin
        if (records_seen[j].status == StatusFound && records_seen[j].size_idx == records_seen[i].size_idx &&
            records_seen[j].payload == records_seen[i].payload)
          count++;
      end
    end
    return count;
  endfunction

  // what the scenario asked to see in the records
  function automatic void check_expected_records();
    int unsigned want;
    int unsigned unchecked;
    unchecked = 0;
    foreach (records_seen[i])
    unchecked += records_seen[i].status == StatusFound && records_seen[i].unchecked;
    if ($value$plusargs("EXPECT_DUPLICATE=%d", want) && count_status(StatusDuplicate) != want) begin
      fail($sformatf("%0d DUPLICATE records, expected %0d", count_status(StatusDuplicate), want));
    end
    if ($test$plusargs("EXPECT_SAME_PAYLOAD") && count_same_payload() == 0) begin
      fail("no two FOUND records of one occasion carry the same payload");
    end
    if ($test$plusargs("EXPECT_UNCHECKED") && unchecked == 0) fail("no unchecked FOUND record");
  endfunction

  // list attempts of every core, filled by the list observer below
  typedef struct {
    int unsigned       occ_index;
    int unsigned       core;
    int unsigned       hyp;
    int unsigned       epoch;
    longint unsigned   start;
    longint unsigned   stop;
    bit                closed;
    bit                aborted;
    bit                pass;
    int unsigned       stop_bit;
    int unsigned       selects;
    int                last_index;
    bit [NumSlots-1:0] live;
    bit [NumSlots-1:0] flag;
    pm_t               pm[NumSlots];
    bit [NMax-1:0]     path[NumSlots];
    int unsigned       ties;
    bit                final_tie;
    bit                two_rnti;
    int                final_rnti[NumSlots];
    int                winner;
    logic [AMax-1:0]   payload;
    int                rnti_idx;
    pm_t               list_stop;
    bit                past_reset;
    bit                in_bound;
    bit                must_stop;
    int                open_pm;
  } tb_list_attempt_t;

  tb_list_attempt_t list_attempts[$];

  // list scenarios seen in the design
  int unsigned list_stop_parity;
  int unsigned list_flagged_last;
  int unsigned list_rule_later;
  int unsigned list_stop_mask;
  int unsigned list_fail_last;
  int unsigned list_tie_selects;
  int unsigned list_tie_end;
  int unsigned list_two_rnti;
  int unsigned list_selects;
  int unsigned list_rule_stops;
  int unsigned list_rule_first;
  int unsigned list_rule_last;
  int unsigned list_rule_check;
  int unsigned list_winner_late;
  int unsigned list_edge_pass;
  int unsigned list_edge_fail;
  int unsigned list_past_reset;

  // what a list scenario asked to see in the design's attempts
  function automatic void check_expected_list();
    int unsigned attempts;
    attempts = 0;
    foreach (list_attempts[i]) attempts += list_attempts[i].closed && !list_attempts[i].aborted;
    if (attempts != 0 || list_selects != 0) begin
      $display(
          "list attempts %0d, selections %0d: stopped with every path flagged by parity %0d, by empty masks %0d, failed at the last bit %0d (every path flagged %0d); selections with equal PMs %0d, ends with equal PMs %0d, ends with two RNTIs %0d",
          attempts, list_selects, list_stop_parity, list_stop_mask, list_fail_last,
          list_flagged_last, list_tie_selects, list_tie_end, list_two_rnti);
      $display(
          "early stops %0d (at the first split %0d, at a later split %0d, at the last split %0d, at a check before the last %0d, one over the bound %0d), passes on the bound %0d, attempts past the reset bound %0d, winners above the lowest unflagged slot %0d",
          list_rule_stops, list_rule_first, list_rule_later, list_rule_last, list_rule_check,
          list_edge_fail, list_edge_pass, list_past_reset, list_winner_late);
    end
    if ($test$plusargs("EXPECT_LIST") && attempts == 0) fail("no list attempt ended");
    if ($test$plusargs("EXPECT_LIST_PARITY") && list_stop_parity == 0) begin
      fail("no list attempt stopped with every path flagged by parity");
    end
    if ($test$plusargs("EXPECT_LIST_MASK") && list_stop_mask == 0) begin
      fail("no list attempt stopped with every path flagged by an empty RNTI mask");
    end
    if ($test$plusargs("EXPECT_LIST_TIE") && list_tie_selects == 0) begin
      fail("no selection kept two paths of equal PM");
    end
    if ($test$plusargs("EXPECT_LIST_TIE_END") && list_tie_end == 0) begin
      fail("no list attempt ended with two unflagged paths of equal PM");
    end
    if ($test$plusargs("EXPECT_LIST_TWO_RNTI") && list_two_rnti == 0) begin
      fail("no list attempt ended with unflagged paths under two RNTI entries");
    end
    if ($test$plusargs("EXPECT_LIST_STOP_FIRST") && list_rule_first == 0) begin
      fail("no list attempt stopped by the early stop at the first split of its code");
    end
    if ($test$plusargs("EXPECT_LIST_STOP_LATER") && list_rule_later == 0) begin
      fail("no list attempt stopped by the early stop between its first and last splits");
    end
    if ($test$plusargs("EXPECT_LIST_STOP_LAST") && list_rule_last == 0) begin
      fail("no list attempt stopped by the early stop at its last split with an unflagged path");
    end
    if ($test$plusargs("EXPECT_LIST_STOP_CHECK") && list_rule_check == 0) begin
      fail("no list attempt stopped by the early stop at a check before the last with an unflagged path");
    end
    if ($test$plusargs("EXPECT_LIST_WINNER_LATE") && list_winner_late == 0) begin
      fail("no list attempt passed with a winner other than its lowest unflagged slot");
    end
    if ($test$plusargs("EXPECT_LIST_FLAGGED_LAST") && list_flagged_last == 0) begin
      fail("no list attempt failed at its last split with every path flagged");
    end
    if ($test$plusargs("EXPECT_LIST_EDGE") && (list_edge_pass == 0 || list_edge_fail == 0)) begin
      fail($sformatf(
           "%0d passes with the winner's PM on the bound and %0d early stops one over it, expected both",
           list_edge_pass,
           list_edge_fail
           ));
    end
    if ($test$plusargs("EXPECT_LIST_PAST_RESET") && list_past_reset == 0) begin
      fail("no list attempt went on past a split where LIST_STOP at its reset value stops it");
    end
  endfunction

  task automatic records_waiting(output int unsigned count);
`ifdef FF_TB_UE2
    ring_pending(count);
`else
    logic [31:0] status;
    reg_read(RegStatus, status);
    count = apb.aborted ? 0 : status[21:16];
`endif
  endtask

  task automatic read_window(output record_bits_t bits, output bit done);
    logic [31:0] word;
    int unsigned epoch;
    done  = 1'b0;
    epoch = reset_epoch;
    for (int w = 0; w < RecordWords; w++) begin
      if (epoch != reset_epoch) return;
      if (read_mode == ReadRandom && $urandom_range(3) == 0) begin
        repeat ($urandom_range(max_read_gap)) @(posedge clk);
      end
      while (apb.hold) @(posedge clk);
      if (epoch != reset_epoch) return;
      reg_read(RegRecord + 12'(4 * w), word);
      if (apb.aborted || !rst_n || epoch != reset_epoch) return;
      bits[32*w+:32] = word;

      // a word read again before the pop reads the same
      if (read_mode == ReadRandom && w < RecordWords - 1 && $urandom_range(7) == 0) begin
        int unsigned again;
        again = $urandom_range(w);
        reg_read(RegRecord + 12'(4 * again), word);
        if (apb.aborted || !rst_n || epoch != reset_epoch) return;
        if (word !== bits[32*again+:32]) begin
          fail($sformatf(
               "record word %0d read again as %08h, first %08h", again, word, bits[32*again+:32]));
        end
      end
    end
    done = 1'b1;
  endtask

  task automatic reader();
    int unsigned count;
    bit done;
    forever begin
      @(posedge clk);
      if (!reader_on || !rst_n) continue;
      if (read_mode == ReadStop && !stopped && cycle >= stop_at) begin
        stopped = 1'b1;
        repeat (stop_cycles) @(posedge clk);
        continue;
      end
      records_waiting(count);
      if (count == 0) begin
        if (read_mode == ReadRandom) repeat ($urandom_range(max_read_gap)) @(posedge clk);
        continue;
      end
      read_record(done);
      if (read_mode == ReadRandom) repeat ($urandom_range(max_read_gap)) @(posedge clk);
    end
  endtask

  // vector files of the occasion generator
  string vector_dir;

  function automatic bit load_vector(int index, tb_occasion occ);
    string path;
    string key;
    int fd;
    int count;
    int v[8];
    logic [AMax-1:0] payload;
    logic [TdataWidth-1:0] tdata;

    path = $sformatf("%s/occ_%04d.txt", vector_dir, index);
    fd   = $fopen(path, "r");
    if (fd == 0) return 1'b0;
    occ.label = path;
    occ.has_peer = 1'b1;
    occ.set.list_stop = ListStopReset;
    forever begin
      count = $fscanf(fd, "%s", key);
      if (count != 1 || key == "end") break;
      case (key)
        "occasion": count = $fscanf(fd, "%d %d %d %d %d %d", v[0], v[1], v[2], v[3], v[4], v[5]);
        "retries": begin
          count = $fscanf(fd, "%d", v[0]);
          occ.set.retries = RetryWidth'(v[0]);
        end
        "deadline": begin
          count = $fscanf(fd, "%d", v[0]);
          occ.set.deadline = cycle_t'(v[0]);
        end
        "mode": begin
          count = $fscanf(fd, "%d", v[0]);
          occ.set.mode = mode_e'(v[0][0]);
        end
        "list_stop": begin
          count = $fscanf(fd, "%d", v[0]);
          occ.set.list_stop = pm_t'(v[0]);
        end
        "rnti": begin
          count = $fscanf(fd, "%d %d %h", v[0], v[1], v[2]);
          occ.set.rnti[v[0]].enable = v[1][0];
          occ.set.rnti[v[0]].rnti = 16'(v[2]);
        end
        "size": begin
          count = $fscanf(fd, "%d %d %d", v[0], v[1], v[2]);
          occ.set.size[v[0]].valid = v[1][0];
          occ.set.size[v[0]].a = AWidth'(v[2]);
        end
        "cand": begin
          count = $fscanf(fd, "%d %d %d %d", v[0], v[1], v[2], v[3]);
          occ.set.cand[v[0]].level = LevelWidth'(v[1]);
          occ.set.cand[v[0]].start_cce = CceWidth'(v[2]);
          occ.set.cand[v[0]].size_mask = NumSizes'(v[3]);
        end
        "dci": begin
          count = $fscanf(fd, "%d %d %d %d %h", v[0], v[1], v[2], v[3], payload);
          for (int c = 0; c < NumCand; c++) begin
            if (occ.set.cand[c].level == v[0] && occ.set.cand[c].start_cce == v[1] &&
                occ.set.cand[c].size_mask[v[2]]) begin
              occ.word[c][v[2]].valid = 1'b1;
              occ.word[c][v[2]].rnti_idx = v[3];
              occ.word[c][v[2]].payload = payload;
            end
          end
        end
        "model": begin
          count = $fscanf(
              fd,
              "%d %d %d %d %d %d %d %d %h",
              v[0],
              v[1],
              v[2],
              v[3],
              v[4],
              v[5],
              v[6],
              v[7],
              payload
          );
          occ.peer_status[v[0]] = v[1];
          occ.peer_attempts[v[0]] = v[2];
          occ.peer_flip[v[0]] = v[5];
          occ.peer_rnti[v[0]] = v[3];
          occ.peer_stop[v[0]] = v[4];
          occ.peer_full[v[0]] = v[6];
          occ.peer_length[v[0]] = v[7];
          occ.peer_payload[v[0]] = payload;
        end
        "beat": begin
          count = $fscanf(fd, "%d %d %h", v[0], v[1], tdata);
          for (int lane = 0; lane < BeatLlrs; lane++) begin
            occ.llr.push_back(tdata[LlrInWidth*lane+:LlrInWidth]);
          end
        end
        default: begin
          $fatal(1, "vector file %s: unknown line %s", path, key);
        end
      endcase
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  tb_occasion vectors[$];

  // every occasion file of the folder, read once before the test
  task automatic load_vectors();
    int index;
    index = 0;
    if (!$value$plusargs("VECTORS=%s", vector_dir)) vector_dir = ".";
    forever begin
      tb_occasion occ;
      occ = new();
      if (!load_vector(index, occ)) break;
      vectors.push_back(occ);
      index++;
    end
    if (index != 0) $display("loaded %0d occasions from %s", index, vector_dir);
  endtask

  function automatic void need_vectors();
    if (vectors.size() == 0) $fatal(1, "no occasion files in %s", vector_dir);
  endfunction

  // plan runner: arms and stream in parallel, then waits for every record
  task automatic run_plan(input tb_occasion plan[$], input int unsigned records);
    fork
      arm_all(plan, 0);
      begin
        foreach (plan[i]) source.send(plan[i]);
      end
    join
    wait_records(records);
  endtask

  task automatic wait_records(input int unsigned records);
    while (scoreboard.records_read < records) @(posedge clk);
  endtask

  function automatic int unsigned plan_records(input tb_occasion plan[$]);
    int unsigned total;
    total = 0;
    foreach (plan[i]) if (!plan[i].no_first) total += plan[i].hyps();
    return total;
  endfunction

  // end of test: nothing left over, error flags as caused
  task automatic finish_test();
    logic [31:0] status;
    repeat (200) @(posedge clk);
    reader_on = 1'b0;
    repeat (40) @(posedge clk);
    reg_read(RegStatus, status);
    if (status[21:16] != 0) fail($sformatf("FIFO holds %0d records at the end", status[21:16]));
`ifdef FF_TB_UE2
    ring_finish();
`endif
    if (status[1]) fail("an occasion still runs at the end");
    if (status[0]) fail("still armed at the end");
    reg_check(RegErr, 32'hFF, 32'(scoreboard.err_expected | err_caused), "ERR");
    scoreboard.check_drained();
    $display("records %0d (found %0d), attempts %0d, occasions %0d, cycles %0d",
             scoreboard.records_read, scoreboard.records_found, scoreboard.attempt_stops,
             scoreboard.started.size(), cycle);
    $display(
        "attempts passed %0d, stopped by parity %0d (at the first CRC bit %0d), by an empty RNTI mask %0d",
        scoreboard.stop_pass, scoreboard.stop_parity, scoreboard.stop_first_crc,
        scoreboard.stop_mask);
    $display("first beats held while filling: %0d", scoreboard.holds);
    $display("retires %0d, cycles with the reorder buffer full %0d", scoreboard.retires,
             scoreboard.rob_full_cycles);
    begin
      int unsigned accepted;
      accepted = 0;
      foreach (scoreboard.abort_writes[i]) accepted += scoreboard.abort_writes[i].accepted;
      $display(
          "ABORT writes %0d, accepted %0d, taken effect %0d, attempts ended by an abort %0d, records ABORTED %0d, RETRIES_CUT %0d",
          scoreboard.abort_writes.size(), accepted, monitor.aborts.size(),
          scoreboard.attempt_aborts, scoreboard.status_count[StatusAborted],
          scoreboard.status_count[StatusRetriesCut]);
    end
    if ($test$plusargs("EXPECT_HOLD") && scoreboard.holds == 0) fail("no first beat was held");
    if ($test$plusargs("EXPECT_ROB_FULL") && scoreboard.rob_full_cycles == 0) begin
      fail("the reorder buffer never filled");
    end
    if ($test$plusargs("EXPECT_MASK_EMPTY") && scoreboard.stop_mask == 0) begin
      fail("no attempt stopped on an empty RNTI mask");
    end
    if ($test$plusargs("EXPECT_FIRST_PARITY") && scoreboard.stop_first_crc == 0) begin
      fail("no attempt stopped on the parity of the first CRC bit");
    end
    check_expected_records();
    check_list_records();
    check_expected_list();
    if (errors == 0 && scoreboard.errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors + scoreboard.errors);
    $finish;
  endtask

`ifdef FF_TB_UE2
  `include "ff_tb_ring.svh"
  `include "ff_scf_ue2_tb_tests.svh"
`endif
  `include "ff_scf_ue_tb_tests.svh"

  string test;

  initial begin
    int unsigned seed;
    if (!$value$plusargs("TEST=%s", test)) test = "smoke";
    if ($value$plusargs("SEED=%d", seed)) process::self().srandom(seed);
    if (!$value$plusargs("STALL=%d", source.stall_percent)) source.stall_percent = 0;
    read_mode = ReadFast;
    reader_on = 1'b1;
    stopped = 1'b0;
    max_read_gap = 40;
    errors = 0;
    reset_epoch = 0;
    err_caused = '0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    working = '0;
    working.deadline = 20'hFFFFF;
    working.list_stop = ListStopReset;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
`ifdef FF_TB_UE2
    ring_setup();
`endif
    fork
      reader();
    join_none
    $display("test %s", test);
    load_vectors();
    run_test(test);
    finish_test();
  end

  // list attempts of every core, with each slot's path rebuilt from the selections; these processes
  // come after every other one, and the variables they share are declared above without
  // initializers, so the random seeds of the processes above stay as they were
  int list_open[MaxCores];

  initial begin
    list_open = '{default: -1};
    list_stop_parity = 0;
    list_stop_mask = 0;
    list_fail_last = 0;
    list_flagged_last = 0;
    list_tie_selects = 0;
    list_tie_end = 0;
    list_two_rnti = 0;
    list_selects = 0;
    list_rule_stops = 0;
    list_rule_first = 0;
    list_rule_later = 0;
    list_rule_last = 0;
    list_rule_check = 0;
    list_winner_late = 0;
    list_edge_pass = 0;
    list_edge_fail = 0;
    list_past_reset = 0;
  end

  function automatic void list_fail(string message);
    fail($sformatf("list observer: %s", message));
  endfunction

  function automatic bit running_list();
    if (scoreboard.started.size() == 0) return 1'b0;
    return scoreboard.started[$].model.set.mode == ModeList;
  endfunction

  always @(negedge rst_n) begin
    foreach (list_open[c]) begin
      if (list_open[c] >= 0) list_attempts[list_open[c]].closed = 1'b1;
      list_open[c] = -1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < int'(TbCfg.num_cores); c++) watch_list(c, observed.core[c]);
    end
  end

  function automatic void watch_list(int c, ff_core_mon_t core);
    ff_core_mon_t list_fields;
    list_fields = '0;
    list_fields.list_select = core.list_select;
    list_fields.slot_live = core.slot_live;
    list_fields.slot_parent = core.slot_parent;
    list_fields.slot_bit = core.slot_bit;
    list_fields.slot_flag = core.slot_flag;
    list_fields.slot_pm = core.slot_pm;

    // the list fields read zero in SC-flip mode, and a list attempt shows no decision
    if (list_open[c] < 0 && !running_list() && list_fields !== '0) begin
      list_fail($sformatf("core %0d shows list fields in SC-flip mode", c));
    end
    if ((list_open[c] >= 0 || core.attempt_start && running_list()) && core.decision) begin
      list_fail($sformatf("core %0d shows a decision in a list attempt", c));
    end

    if (core.attempt_start && running_list()) begin
      tb_list_attempt_t a;
      a.occ_index = scoreboard.started.size() - 1;
      a.core = c;
      a.hyp = core.hyp;
      a.epoch = reset_epoch;
      a.start = monitor.occ_cycle();
      a.closed = 1'b0;
      a.aborted = 1'b0;
      a.pass = 1'b0;
      a.selects = 0;
      a.last_index = -1;
      a.live = NumSlots'(1);
      a.flag = '0;
      foreach (a.pm[r]) a.pm[r] = '0;
      foreach (a.path[r]) a.path[r] = '0;
      a.ties = 0;
      a.final_tie = 1'b0;
      a.two_rnti = 1'b0;
      a.final_rnti = '{default: -1};
      a.winner = -1;
      a.payload = '0;
      a.rnti_idx = -1;
      a.list_stop = scoreboard.started[$].model.set.list_stop;
      a.past_reset = 1'b0;
      a.in_bound = 1'b1;
      a.must_stop = 1'b0;
      a.open_pm = -1;
      if (core.retry != 0) list_fail($sformatf("core %0d starts list retry %0d", c, core.retry));
      list_attempts.push_back(a);
      list_open[c] = list_attempts.size() - 1;
    end
    if (list_open[c] < 0) return;

    if (core.list_select && !core.attempt_abort) list_select(list_open[c], core);
    if (core.attempt_abort) begin
      list_attempts[list_open[c]].aborted = 1'b1;
      list_attempts[list_open[c]].closed = 1'b1;
      list_attempts[list_open[c]].stop = monitor.occ_cycle();
      list_open[c] = -1;
    end else if (core.attempt_stop) begin
      list_stop(list_open[c], core);
      list_open[c] = -1;
    end
  endfunction

  // the slots after one selection, checked against the rules that hold whatever the channel
  function automatic void list_select(int i, ff_core_mon_t core);
    tb_list_attempt_t            a;
    ff_model_hyp                 h;
    bit                          split;
    bit                          check;
    int unsigned                 live_before;
    int unsigned                 live_after;
    bit               [NMax-1:0] path        [NumSlots];
    a = list_attempts[i];
    h = scoreboard.model_hyp(a.occ_index, a.hyp);
    list_selects++;
    if (h == null) begin
      list_fail($sformatf("selection of hyp %0d, which the model does not know", a.hyp));
      return;
    end
    if (int'(core.bit_index) <= a.last_index) begin
      list_fail($sformatf(
                "hyp %0d selects bit %0d after bit %0d", a.hyp, core.bit_index, a.last_index));
    end
    if (a.must_stop) begin
      list_fail($sformatf(
                "hyp %0d selects bit %0d after bit %0d, where it had to stop",
                a.hyp,
                core.bit_index,
                a.last_index
                ));
    end
    split = h.code.role[core.bit_index] >= 0;
    check = h.code.role[core.bit_index] >= h.a + int'(CrcPlainBits);
    live_before = $countones(a.live);
    live_after = $countones(core.slot_live);
    if (core.slot_live != NumSlots'((1 << live_after) - 1) ||
        live_after != (split && !check ? (2 * live_before > NumSlots ? NumSlots : 2 * live_before) : live_before)) begin
      list_fail($sformatf(
                "hyp %0d bit %0d: live slots %b after %0d live, split %0d",
                a.hyp,
                core.bit_index,
                core.slot_live,
                live_before,
                split
                ));
    end

    for (int r = 0; r < NumSlots; r++) begin
      int unsigned p;
      p = core.slot_parent[r];
      if (!core.slot_live[r]) begin
        if (core.slot_parent[r] != 0 || core.slot_bit[r] || core.slot_flag[r] || core.slot_pm[r] != 0)
          list_fail($sformatf("hyp %0d bit %0d: dead slot %0d not zero", a.hyp, core.bit_index, r));
        path[r] = '0;
        continue;
      end
      if (!a.live[p]) begin
        list_fail($sformatf(
                  "hyp %0d bit %0d: slot %0d from dead slot %0d", a.hyp, core.bit_index, r, p));
      end
      if (check && p != r) begin
        list_fail($sformatf("hyp %0d check bit %0d: slot %0d from slot %0d", a.hyp, core.bit_index, r, p));
      end
      if (!split && (p != r || core.slot_bit[r])) begin
        list_fail($sformatf(
                  "hyp %0d frozen bit %0d: slot %0d from slot %0d with bit %0d",
                  a.hyp,
                  core.bit_index,
                  r,
                  p,
                  core.slot_bit[r]
                  ));
      end
      if (a.flag[p] && !core.slot_flag[r]) begin
        list_fail($sformatf(
                  "hyp %0d bit %0d: slot %0d lost the flag of slot %0d", a.hyp, core.bit_index, r, p
                  ));
      end
      if (core.slot_pm[r] < a.pm[p]) begin
        list_fail($sformatf(
                  "hyp %0d bit %0d: slot %0d PM %0d below its parent's %0d",
                  a.hyp,
                  core.bit_index,
                  r,
                  core.slot_pm[r],
                  a.pm[p]
                  ));
      end
      path[r] = a.path[p];
      path[r][core.bit_index] = core.slot_bit[r];

      // rank order: PM, then candidate 2p + d
      if (r > 0 && core.slot_live[r]) begin
        int unsigned previous;
        int unsigned current;
        previous = 2 * core.slot_parent[r-1] + core.slot_bit[r-1];
        current  = 2 * p + core.slot_bit[r];
        if (split && !check && (core.slot_pm[r] < core.slot_pm[r-1] ||
                      core.slot_pm[r] == core.slot_pm[r-1] && current <= previous)) begin
          list_fail($sformatf(
                    "hyp %0d bit %0d: slot %0d (PM %0d, candidate %0d) after slot %0d (PM %0d, candidate %0d)",
                    a.hyp,
                    core.bit_index,
                    r,
                    core.slot_pm[r],
                    current,
                    r - 1,
                    core.slot_pm[r-1],
                    previous
                    ));
        end
        if (split && !check && core.slot_pm[r] == core.slot_pm[r-1]) a.ties++;
      end
    end
    if (split && a.ties != list_attempts[i].ties) list_tie_selects++;

    // early stop: some unflagged slot within the bound, else the attempt stops at this split
    if (split) begin
      bit in_reset_bound;
      a.in_bound = 1'b0;
      a.open_pm = -1;
      in_reset_bound = 1'b0;
      for (int r = 0; r < NumSlots; r++) begin
        if (!core.slot_live[r] || core.slot_flag[r]) continue;
        if (a.open_pm < 0 || int'(core.slot_pm[r]) < a.open_pm) a.open_pm = int'(core.slot_pm[r]);
      end
      if (a.open_pm >= 0) begin
        a.in_bound = a.open_pm <= int'(core.bit_index) + int'(a.list_stop);
        in_reset_bound = a.open_pm <= int'(core.bit_index) + int'(ListStopReset);
      end
      a.must_stop = !a.in_bound || int'(core.bit_index) == h.code.info_bits[h.code.info_bits.size()-1];
      if (a.in_bound && !in_reset_bound && !a.must_stop) a.past_reset = 1'b1;
    end

    a.selects++;
    a.last_index = core.bit_index;
    a.live = core.slot_live;
    a.flag = core.slot_flag;
    foreach (a.pm[r]) a.pm[r] = core.slot_pm[r];
    a.path = path;
    list_attempts[i] = a;
  endfunction

  // CRC bits and payload of one path, and the lowest enabled RNTI entry it passes under, else -1
  function automatic int path_rnti(ff_model_hyp h, bit [NMax-1:0] path, ff_set_t set,
                                   output logic [AMax-1:0] payload);
    logic [23:0] crc;
    payload = '0;
    crc = '0;
    foreach (h.code.info_bits[k]) begin
      int role;
      role = h.code.role[h.code.info_bits[k]];
      if (role < h.a) payload[role] = path[h.code.info_bits[k]];
      else crc[role-h.a] = path[h.code.info_bits[k]];
    end
    for (int j = 0; j < NumRnti; j++) begin
      if (set.rnti[j].enable && crc_field(payload, h.a, set.rnti[j].rnti) == crc) return j;
    end
    return -1;
  endfunction

  // the stop against the last selection: a failed stop with every live slot flagged, or the last
  // information or CRC bit, whose unflagged slot with the smallest PM wins, ties to the lowest
  function automatic void list_stop(int i, ff_core_mon_t core);
    tb_list_attempt_t a;
    ff_model_hyp      h;
    ff_set_t          set;
    int               last_bit;
    int               role;
    bit               all_flagged;
    int               lowest;
    a = list_attempts[i];
    a.closed = 1'b1;
    a.stop = monitor.occ_cycle();
    a.pass = core.pass;
    a.stop_bit = core.stop_bit;
    h = scoreboard.model_hyp(a.occ_index, a.hyp);
    if (h == null) begin
      list_attempts[i] = a;
      return;
    end
    set = scoreboard.started[a.occ_index].model.set;
    last_bit = h.code.info_bits[h.code.info_bits.size()-1];
    role = h.code.role[core.stop_bit];
    all_flagged = (a.live & ~a.flag) == '0;
    if (int'(core.stop_bit) != a.last_index || role < 0) begin
      list_fail(
          $sformatf(
          "hyp %0d stops at bit %0d, last selection at bit %0d", a.hyp, core.stop_bit, a.last_index
          ));
    end
    // before the last bit only a failed stop with no unflagged slot within the bound, and at the
    // last bit a pass exactly when one is
    if (core.pass == !a.in_bound || (int'(core.stop_bit) != last_bit && a.in_bound)) begin
      list_fail($sformatf(
                "hyp %0d stops at bit %0d (last %0d) with pass %0d, flags %b of %b, smallest unflagged PM %0d, LIST_STOP %0d",
                a.hyp,
                core.stop_bit,
                last_bit,
                core.pass,
                a.flag,
                a.live,
                a.open_pm,
                a.list_stop
                ));
    end

    if (!core.pass && int'(core.stop_bit) != last_bit && all_flagged) begin
      if (role >= h.a + int'(CrcPlainBits)) list_stop_mask++;
      else if (role >= h.a) list_stop_parity++;
    end
    if (!core.pass && int'(core.stop_bit) == last_bit) list_fail_last++;
    if (!core.pass && int'(core.stop_bit) == last_bit && all_flagged) list_flagged_last++;
    if (!core.pass && !all_flagged) begin
      list_rule_stops++;
      if (int'(core.stop_bit) == h.code.info_bits[0]) list_rule_first++;
      else if (int'(core.stop_bit) != last_bit) list_rule_later++;
      if (int'(core.stop_bit) == last_bit) list_rule_last++;
      else if (role >= h.a + int'(CrcPlainBits)) list_rule_check++;
      if (a.open_pm == int'(core.stop_bit) + int'(a.list_stop) + 1) list_edge_fail++;
    end
    if (core.pass && a.open_pm == int'(core.stop_bit) + int'(a.list_stop)) list_edge_pass++;
    if (a.past_reset) list_past_reset++;

    // every unflagged path passes the full CRC under some enabled entry
    lowest = -1;
    for (int r = 0; r < NumSlots; r++) begin
      logic [AMax-1:0] payload;
      if (!a.live[r] || a.flag[r] || int'(core.stop_bit) != last_bit) continue;
      if (lowest < 0) lowest = r;
      a.final_rnti[r] = path_rnti(h, a.path[r], set, payload);
      if (a.final_rnti[r] < 0) begin
        list_fail($sformatf("hyp %0d: unflagged slot %0d at the end fails the CRC", a.hyp, r));
      end
      if (a.winner < 0 || a.pm[r] < a.pm[a.winner]) begin
        a.winner   = r;
        a.payload  = payload;
        a.rnti_idx = a.final_rnti[r];
      end
    end
    if (a.winner >= 0 && core.pass && int'(a.pm[a.winner]) > int'(core.stop_bit) + int'(a.list_stop)) begin
      list_fail($sformatf(
                "hyp %0d: winner slot %0d has PM %0d over the bound %0d",
                a.hyp,
                a.winner,
                a.pm[a.winner],
                int'(core.stop_bit) + int'(a.list_stop)
                ));
    end
    for (int r = 0; r < NumSlots; r++) begin
      if (a.winner < 0 || r == a.winner || a.final_rnti[r] < 0) continue;
      if (a.pm[r] == a.pm[a.winner]) a.final_tie = 1'b1;
      if (a.final_rnti[r] != a.rnti_idx) a.two_rnti = 1'b1;
    end
    if (a.final_tie) list_tie_end++;
    if (core.pass && a.winner >= 0 && a.winner != lowest) list_winner_late++;
    if (a.two_rnti) list_two_rnti++;
    list_attempts[i] = a;
  endfunction

  // FOUND and DUPLICATE records of list occasions carry the winner's payload and RNTI entry
  function automatic void check_list_records();
    foreach (list_attempts[i]) begin
      tb_list_attempt_t a;
      int number;
      bit seen;
      a = list_attempts[i];
      if (!a.closed || a.aborted || !a.pass) continue;
      number = scoreboard.started[a.occ_index].model.number;
      seen   = 1'b0;
      foreach (records_seen[k]) begin
        ff_record_t r;
        r = records_seen[k];
        if (records_epoch[k] != a.epoch || r.occasion != 8'(number) || r.hyp != HypWidth'(a.hyp) ||
            !(r.status inside {StatusFound, StatusDuplicate}))
          continue;
        seen = 1'b1;
        if (r.payload != a.payload || int'(r.rnti_idx) != a.rnti_idx || r.attempts != 1 ||
            r.flip_bit != 0 || r.stop_bit != a.stop_bit) begin
          list_fail($sformatf(
                    "record differs from slot %0d's path (RNTI %0d): %s",
                    a.winner,
                    a.rnti_idx,
                    record_text(
                        r
                    )
                    ));
        end
      end
      if (!seen) begin
        list_fail($sformatf("occasion %0d hyp %0d passed with no FOUND record", number, a.hyp));
      end
    end
  endfunction

`ifdef FF_TB_GATE
  // a netlist starts from unknown values, and its reset falls before the first clock edge
  a_control_known :
  assert property (@(posedge clk) !$isunknown(
      {axis_rsp.tready, apb_rsp.pready, apb_rsp.pslverr, irq}
  ));
  a_read_data_known :
  assert property (@(posedge clk) apb_req.psel && apb_req.penable && apb_rsp.pready &&
                   !apb_req.pwrite |-> !$isunknown(
      apb_rsp.prdata
  ));
`ifdef FF_TB_UE2
  a_manager_known :
  assert property (@(posedge clk) !$isunknown(
      {axi_req.aw_valid, axi_req.w_valid, axi_req.b_ready}
  ));
  a_aw_known :
  assert property (@(posedge clk) axi_req.aw_valid |-> !$isunknown(
      {
        axi_req.aw_id,
        axi_req.aw_addr,
        axi_req.aw_len,
        axi_req.aw_size,
        axi_req.aw_burst,
        axi_req.aw_cache,
        axi_req.aw_prot
      }
  ));
  a_w_known :
  assert property (@(posedge clk) axi_req.w_valid |-> !$isunknown(
      {axi_req.w_data, axi_req.w_strb, axi_req.w_last}
  ));
`endif
`endif

endmodule
