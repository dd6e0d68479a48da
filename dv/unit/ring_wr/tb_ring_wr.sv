module tb_ring_wr;
  import ff_pkg::*;

  localparam int unsigned WatchdogCycles = 3_000_000;
  localparam int unsigned StageEntries = 2;
  localparam int unsigned MaxOutstanding = CfgUe2.ring_outstanding;
  localparam int unsigned BeatBytes = AxiDataWidth / 8;
  localparam int unsigned RecordBytes = RecordBits / 8;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespExOkay = 2'b01;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  typedef logic [RingPtrWidth-1:0] ptr_t;
  typedef logic [AxiAddrWidth-1:0] addr_t;

  `include "ff_unit_tb.svh"

  string test_name = "random";

  ff_rec_t rec;
  logic rec_valid;
  logic rec_ready;
  ff_ring_cfg_t ring_cfg;
  ff_ring_status_t ring_status;
  ff_axi_req_t axi_req;
  ff_axi_rsp_t axi_rsp;
  logic record_event;
  logic occ_done_event;
  logic busy;

  ff_ring_wr #(
      .Cfg(CfgUe2)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .rec_i           (rec),
      .rec_valid_i     (rec_valid),
      .rec_ready_o     (rec_ready),
      .ring_cfg_i      (ring_cfg),
      .ring_status_o   (ring_status),
      .axi_req_o       (axi_req),
      .axi_rsp_i       (axi_rsp),
      .record_event_o  (record_event),
      .occ_done_event_o(occ_done_event),
      .busy_o          (busy)
  );

  function automatic ptr_t ring_mask(input logic [RingLogSizeWidth-1:0] log_size);
    return ptr_t'((32'd1 << log_size) - 1);
  endfunction

  function automatic addr_t slot_addr(input ff_ring_cfg_t cfg, input ptr_t ptr);
    return {cfg.base, RecordBytesLog'(0)} +
        addr_t'(RecordBytes) * addr_t'(ptr & ring_mask(cfg.log_size));
  endfunction

  // knobs
  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  int b_latency_min = 1;
  int b_latency_max = 3;
  int error_pct = 0;
  addr_t failing_base = '0;
  int failing_bytes = 0;
  int send_gap_max = 0;
  int records_to_send = 0;

  // every record taken by the writer, in order; pointer p after a reset is record first_id + p
  ff_rec_t sent[$];
  int first_id = 0;

  // writer model
  int staged[$];
  int issued = 0;
  ptr_t model_issue_ptr = '0;
  ptr_t model_wr_ptr = '0;
  int wr_count = 0;
  bit outstanding_stale[$];
  int stale = 0;
  bit aw_busy = 1'b0;
  addr_t aw_addr_exp;
  int aw_record;
  bit w_active = 1'b0;
  int w_beat = 0;
  int w_record;

  // statistics
  int bursts = 0;
  int okays = 0;
  int error_responses = 0;
  int stale_responses = 0;
  int issue_with_error = 0;
  int full_stalls = 0;
  int both_outstanding = 0;
  int resets_with_outstanding = 0;
  int aw_waits = 0;
  int okays_after_clear = 0;

  // software view of RING_RD and ERR.RING_ERROR
  int rd_count = 0;
  logic halt_q = 1'b0;
  bit clear_error = 1'b0;

  // memory responder
  typedef struct {
    int due;
    logic [1:0] resp;
  } response_t;

  logic [63:0] memory[addr_t];
  addr_t write_bursts[$];
  int write_beat = 0;
  response_t responses[$];
  int last_due = 0;

  function automatic void model_reset();
    first_id = sent.size();
    staged.delete();
    issued = 0;
    model_issue_ptr = '0;
    model_wr_ptr = '0;
    wr_count = 0;
    if (outstanding_stale.size() != 0) resets_with_outstanding++;
    outstanding_stale.delete();
    stale = 0;
    aw_busy = 1'b0;
    w_active = 1'b0;
    w_beat = 0;
    rd_count = 0;
    write_bursts.delete();
    write_beat = 0;
    responses.delete();
  endfunction

  // the register file and the subordinate are reset with the block
  always @(negedge rst_n) begin
    ring_cfg = '{base: '0, log_size: RingLogSizeWidth'(RingLogSizeMin), rd_ptr: '0, halt: 1'b0};
  end

  always @(posedge clk) begin
    count_cycle();
    if (!rst_n && (axi_req.aw_valid || axi_req.w_valid || axi_req.b_ready)) begin
      fail("AXI active in reset");
    end
  end

  // low in reset and in the first cycle after it
  bit settled = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
      axi_rsp <= '0;
      settled = 1'b0;
    end else begin
      check_cycle();
      respond();
      settled = 1'b1;
    end
  end

  // ERR.RING_ERROR: set by the event, cleared by a write of one, and the event wins
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) halt_q <= 1'b0;
    else halt_q <= (halt_q && !clear_error) || ring_status.error;
  end
  always @(halt_q) ring_cfg.halt = halt_q;

  task automatic check_cycle();
    logic [RingPtrWidth-1:0] unread;
    bit room;
    bit issue;
    bit b_done;
    bit b_okay;
    bit b_error;
    bit w_done;
    bit empty;
    addr_t issue_addr;

    // issue rule of the ring writer
    unread = model_issue_ptr - ring_cfg.rd_ptr;
    room = 32'(unread) < (32'd1 << ring_cfg.log_size);
    issue = issued < staged.size() && !ring_cfg.halt && stale == 0 &&
        outstanding_stale.size() < MaxOutstanding && room && !aw_busy && !w_active;
    if (issued < staged.size() && !ring_cfg.halt && stale == 0 &&
        outstanding_stale.size() < MaxOutstanding && !room && !aw_busy && !w_active) begin
      full_stalls++;
    end
    issue_addr = slot_addr(ring_cfg, model_issue_ptr);

    if (rec_ready != (staged.size() < StageEntries)) fail("record ready differs from staging");
    if (axi_req.aw_valid != (issue || aw_busy)) begin
      fail($sformatf("AWVALID %0b, expected %0b", axi_req.aw_valid, issue || aw_busy));
    end
    if (axi_req.aw_valid) begin
      if (axi_req.aw_addr != (aw_busy ? aw_addr_exp : issue_addr)) begin
        fail($sformatf("AWADDR %h, expected %h", axi_req.aw_addr, aw_busy ? aw_addr_exp : issue_addr
             ));
      end
      if (axi_req.aw_id != '0 || axi_req.aw_len != 8'd3 || axi_req.aw_size != 3'd3 ||
          axi_req.aw_burst != 2'b01 || axi_req.aw_cache != 4'b0010 || axi_req.aw_prot != '0) begin
        fail("AW attributes");
      end
    end
    if (axi_req.w_valid != w_active)
      fail($sformatf("WVALID %0b, expected %0b", axi_req.w_valid, w_active));
    if (axi_req.w_valid && w_active) begin
      if (axi_req.w_data != sent[w_record].record[AxiDataWidth*w_beat+:AxiDataWidth]) begin
        fail($sformatf("beat %0d of record %0d: %h", w_beat, w_record, axi_req.w_data));
      end
      if (axi_req.w_last != (w_beat == RecordBeats - 1)) fail("WLAST");
      if (axi_req.w_strb != '1) fail("WSTRB");
    end
    if (axi_req.b_ready != settled) begin
      fail(settled ? "BREADY low out of reset" : "BREADY high in the first cycle after reset");
    end

    // responses in order, stale ones change nothing
    b_done  = axi_rsp.b_valid && axi_req.b_ready;
    b_okay  = 1'b0;
    b_error = 1'b0;
    if (b_done) begin
      if (outstanding_stale.size() == 0) begin
        fail("response without an outstanding burst");
      end else if (!outstanding_stale[0]) begin
        b_okay  = !axi_rsp.b_resp[1];
        b_error = axi_rsp.b_resp[1];
      end
    end
    if (record_event != b_okay)
      fail($sformatf("record event %0b, expected %0b", record_event, b_okay));
    if (occ_done_event != (b_okay && sent[staged[0]].last)) fail("occasion-done event");
    if (ring_status.error != b_error)
      fail($sformatf("error event %0b, expected %0b", ring_status.error, b_error));
    if (ring_status.wr_ptr != model_wr_ptr) begin
      fail($sformatf("RING_WR %0d, expected %0d", ring_status.wr_ptr, model_wr_ptr));
    end
    empty = staged.size() == 0 && outstanding_stale.size() == 0;
    if (ring_status.empty != empty)
      fail($sformatf("empty %0b, expected %0b", ring_status.empty, empty));
    if (busy != !empty) fail("busy differs from empty");
    if (ring_status.bursts_idle != (outstanding_stale.size() == 0)) begin
      fail($sformatf(
           "bursts idle %0b with %0d outstanding", ring_status.bursts_idle, outstanding_stale.size()
           ));
    end

    // model update: issue, then response, then channel progress, then intake
    w_done = axi_req.w_valid && axi_rsp.w_ready && w_active;
    if (issue) begin
      outstanding_stale.push_back(1'b0);
      aw_busy = 1'b1;
      aw_addr_exp = issue_addr;
      aw_record = staged[issued];
      issued++;
      model_issue_ptr++;
      bursts++;
      if (b_error) issue_with_error++;
    end
    if (outstanding_stale.size() == MaxOutstanding) both_outstanding++;
    if (b_done && outstanding_stale.size() != 0) begin
      if (outstanding_stale.pop_front()) begin
        stale--;
        stale_responses++;
        if (!ring_cfg.halt && !axi_rsp.b_resp[1]) okays_after_clear++;
      end else if (b_okay) begin
        model_wr_ptr++;
        wr_count++;
        void'(staged.pop_front());
        issued--;
        okays++;
      end else begin
        foreach (outstanding_stale[i]) outstanding_stale[i] = 1'b1;
        stale = outstanding_stale.size();
        issued = 0;
        model_issue_ptr = model_wr_ptr;
        error_responses++;
      end
    end
    if (axi_req.aw_valid && axi_rsp.aw_ready) begin
      aw_busy  = 1'b0;
      w_active = 1'b1;
      w_beat   = 0;
      w_record = aw_record;
    end else if (axi_req.aw_valid) begin
      aw_waits++;
    end
    if (w_done) begin
      w_beat++;
      if (w_beat == RecordBeats) w_active = 1'b0;
    end
    if (rec_valid && rec_ready) begin
      sent.push_back(rec);
      staged.push_back(sent.size() - 1);
    end
  endtask

  // subordinate: random ready, in-order responses after a random latency
  task automatic respond();
    if (axi_req.w_valid && axi_rsp.w_ready) begin
      if (write_bursts.size() == 0) begin
        fail("W beat without an accepted AW");
      end else begin
        addr_t address;
        ptr_t  slot;
        address = write_bursts[0] + addr_t'(BeatBytes * write_beat);
        // an unread record must never be written over
        slot = ptr_t'((write_bursts[0] - {ring_cfg.base, RecordBytesLog'(0)}) / RecordBytes);
        if (((slot - ring_cfg.rd_ptr) & ring_mask(
                ring_cfg.log_size
            )) < ptr_t'(model_wr_ptr - ring_cfg.rd_ptr)) begin
          fail($sformatf("write to slot %0d, which holds an unread record", slot));
        end
        memory[address] = axi_req.w_data;
        write_beat++;
        if (write_beat == RecordBeats) begin
          response_t response;
          response.due = cycle + $urandom_range(b_latency_max, b_latency_min);
          if (response.due <= last_due) response.due = last_due + 1;
          last_due = response.due;
          if ($urandom_range(
                  99
              ) < error_pct || write_bursts[0] - failing_base < addr_t'(failing_bytes)) begin
            response.resp = $urandom_range(1) ? RespSlvErr : RespDecErr;
          end else begin
            response.resp = $urandom_range(3) == 0 ? RespExOkay : RespOkay;
          end
          responses.push_back(response);
          void'(write_bursts.pop_front());
          write_beat = 0;
        end
      end
    end
    if (axi_req.aw_valid && axi_rsp.aw_ready) write_bursts.push_back(axi_req.aw_addr);
    if (axi_rsp.b_valid && axi_req.b_ready) void'(responses.pop_front());

    axi_rsp.aw_ready <= $urandom_range(99) < aw_ready_pct;
    axi_rsp.w_ready <= $urandom_range(99) < w_ready_pct;
    axi_rsp.b_id <= '0;
    if (responses.size() != 0 && responses[0].due <= cycle + 1) begin
      axi_rsp.b_valid <= 1'b1;
      axi_rsp.b_resp  <= responses[0].resp;
    end else begin
      axi_rsp.b_valid <= 1'b0;
      axi_rsp.b_resp  <= RespOkay;
    end
  endtask

  // record source
  initial begin
    rec = '0;
    rec_valid = 1'b0;
    forever begin
      @(posedge clk);
      if (rec_valid && rec_ready && rst_n) rec_valid <= 1'b0;
      #1;
      if (!rst_n) begin
        rec_valid = 1'b0;
      end else if (!rec_valid && records_to_send > 0 && $urandom_range(send_gap_max) == 0) begin
        offer();
      end
    end
  end

  task automatic offer();
    rec = random_record();
    rec_valid = 1'b1;
    records_to_send--;
  endtask

  // software: read from RING_RD up to RING_WR, check each record, then write RING_RD
  task automatic read_ring(input int max_records);
    int available;
    int count;
    available = int'(ptr_t'(ring_status.wr_ptr - ring_cfg.rd_ptr));
    if (available > 2 ** ring_cfg.log_size) fail("more records than the ring holds");
    count = available < max_records ? available : max_records;
    for (int n = 0; n < count; n++) begin
      ptr_t ptr;
      addr_t address;
      int id;
      ptr = ring_cfg.rd_ptr + ptr_t'(n);
      address = slot_addr(ring_cfg, ptr);
      id = first_id + rd_count + n;
      if (id >= sent.size()) begin
        fail($sformatf("pointer %0d has no record", ptr));
        continue;
      end
      for (int b = 0; b < RecordBeats; b++) begin
        addr_t beat_address;
        beat_address = address + addr_t'(BeatBytes * b);
        if (!memory.exists(beat_address)) begin
          fail($sformatf("record %0d beat %0d never written", id, b));
        end else if (memory[beat_address] != sent[id].record[AxiDataWidth*b+:AxiDataWidth]) begin
          fail($sformatf(
               "record %0d beat %0d: %h, expected %h",
               id,
               b,
               memory[beat_address],
               sent[id].record[AxiDataWidth*b+:AxiDataWidth]
               ));
        end
      end
    end
    ring_cfg.rd_ptr = ring_cfg.rd_ptr + ptr_t'(count);
    rd_count += count;
  endtask

  task automatic program_ring(input logic [AxiAddrWidth-1:RecordBytesLog] base, input int log_size);
    if (!ring_status.empty || ring_status.wr_ptr != ring_cfg.rd_ptr) fail("ring not idle");
    ring_cfg.base = base;
    ring_cfg.log_size = RingLogSizeWidth'(log_size);
  endtask

  task automatic clear_error_bit();
    clear_error = 1'b1;
    step();
    clear_error = 1'b0;
  endtask

  // reader and error handler until the source is done and the ring is drained
  int read_gap_max = 4;
  int read_max = 64;
  bit slow_reader = 1'b0;
  int clear_delay_max = 20;
  int spurious_clear_pct = 0;

  task automatic serve(input int cycles_limit);
    int start;
    start = cycle;
    while (records_to_send > 0 || rec_valid || busy ||
           ring_status.wr_ptr != ring_cfg.rd_ptr || halt_q) begin
      if (cycle - start > cycles_limit) begin
        fail("ring did not drain");
        break;
      end
      if (halt_q) begin
        repeat ($urandom_range(clear_delay_max)) step();
        clear_error_bit();
      end else if (spurious_clear_pct != 0 && $urandom_range(99) < spurious_clear_pct) begin
        clear_error_bit();
      end
      if (slow_reader) begin
        // wait for a full ring and keep it full for a while
        if (ptr_t'(ring_status.wr_ptr - ring_cfg.rd_ptr) == ptr_t'(2 ** ring_cfg.log_size) ||
            (records_to_send == 0 && !rec_valid && !busy)) begin
          repeat ($urandom_range(200)) step();
          read_ring($urandom_range(2 ** ring_cfg.log_size, 1));
        end
      end else if ($urandom_range(read_gap_max) == 0) begin
        read_ring($urandom_range(read_max, 1));
      end
      step();
    end
  endtask

  task automatic finish_checks();
    int taken;
    taken = sent.size() - first_id;
    if (wr_count != taken)
      fail($sformatf("%0d records taken, RING_WR passed %0d", taken, wr_count));
    if (rd_count != taken) fail($sformatf("%0d records taken, %0d read", taken, rd_count));
    if (responses.size() != 0 || write_bursts.size() != 0) fail("subordinate not idle");
  endtask

  // two records, the first fails, and RING_ERROR is cleared while the second is still outstanding,
  // so the second's OKAY arrives with the error clear and must not move RING_WR
  task automatic clear_before_okay();
    int okays_before;
    int waited;
    okays_before = okays_after_clear;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    b_latency_min = 30;
    b_latency_max = 30;
    error_pct = 0;
    spurious_clear_pct = 0;
    send_gap_max = 0;
    failing_base = slot_addr(ring_cfg, model_issue_ptr);
    failing_bytes = RecordBytes;
    records_to_send = 2;

    waited = 0;
    while (responses.size() == 0 && waited < 1000) begin
      step();
      waited++;
    end
    failing_bytes = 0;
    b_latency_min = 100;
    b_latency_max = 100;

    waited = 0;
    while (!halt_q && waited < 1000) begin
      step();
      waited++;
    end
    if (!halt_q) fail("no error from the failing slot");
    if (stale == 0) fail("no burst outstanding behind the error");
    clear_error_bit();
    if (stale == 0) fail("the burst behind the error was answered before the clear");

    serve(100000);
    finish_checks();
    if (okays_after_clear == okays_before)
      fail("the OKAY behind the error came while the error was set");
  endtask

  task automatic reset_pulse();
    rst_n = 1'b0;
    repeat ($urandom_range(3, 1)) step();
    rst_n = 1'b1;
  endtask

  task automatic random_knobs();
    aw_ready_pct = $urandom_range(100, 20);
    w_ready_pct = $urandom_range(100, 20);
    b_latency_min = $urandom_range(5, 1);
    b_latency_max = b_latency_min + $urandom_range(60);
    send_gap_max = $urandom_range(8);
    read_gap_max = $urandom_range(40);
    read_max = $urandom_range(16, 1);
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    start_test();

    case (test_name)
      "basic": begin
        program_ring(27'h080_0000, 4);
        records_to_send = 100;
        serve(100000);
        finish_checks();
      end

      "random": begin
        program_ring(27'($urandom), $urandom_range(6, RingLogSizeMin));
        for (int n = 0; n < 4; n++) begin
          random_knobs();
          records_to_send = 150;
          serve(400000);
          finish_checks();
          program_ring(27'($urandom), $urandom_range(6, RingLogSizeMin));
        end
      end

      // a ring of four kept full while responses take long
      "full": begin
        program_ring(27'h000_0400, RingLogSizeMin);
        aw_ready_pct = 70;
        w_ready_pct = 70;
        b_latency_min = 20;
        b_latency_max = 300;
        slow_reader = 1'b1;
        records_to_send = 200;
        serve(600000);
        finish_checks();
        if (full_stalls == 0) fail("the ring never ran full");
        if (both_outstanding == 0) fail("never two bursts outstanding");
      end

      "wrap": begin
        static int sizes[$] = '{2, 3, 5, 12, 7, 2};
        foreach (sizes[i]) begin
          random_knobs();
          send_gap_max = 0;
          read_gap_max = 8;
          read_max = 2 ** sizes[i];
          // one ring ends at the top of the address space
          program_ring(i == 3 ? 27'h7FF_F000 : 27'($urandom), sizes[i]);
          records_to_send = 3 * 2 ** sizes[i] + 5;
          serve(2000000);
          finish_checks();
        end
      end

      "error": begin
        program_ring(27'h100_0000, 3);
        error_pct = 20;
        spurious_clear_pct = 5;
        for (int n = 0; n < 3; n++) begin
          random_knobs();
          records_to_send = 150;
          serve(600000);
          finish_checks();
        end
        if (error_responses == 0 || stale_responses == 0) fail("no error with a burst behind it");

        // the error is cleared before the OKAY of the burst behind the failed one
        clear_before_okay();
        if (okays_after_clear == 0) fail("no OKAY discarded after the error was cleared");
      end

      // a range that fails every burst: once the error is set and every burst answered, the
      // ring moves with records staged, and they go to the new range after the error is cleared
      "error_move": begin
        program_ring(27'h300_0000, 3);
        failing_base = 32'h6000_0000;
        failing_bytes = 8 * RecordBytes;
        records_to_send = 40;
        for (int n = 0; n < 2; n++) begin
          int waited;
          waited = 0;
          while (!(halt_q && outstanding_stale.size() == 0) && waited < 10000) begin
            step();
            waited++;
          end
          if (!halt_q) fail("no error from the failing range");
          if (staged.size() == 0 || ring_status.wr_ptr != ring_cfg.rd_ptr) begin
            fail("no record held back by the error");
          end
          if (n == 0) clear_error_bit();
        end
        if (error_responses < 2) fail("the failed record was not issued again");
        // access cycle of the RING_BASE write, which takes effect in the next one
        step();
        ring_cfg.base = 27'h300_0400;
        clear_error_bit();
        serve(100000);
        finish_checks();
        if (wr_count != 40) fail($sformatf("%0d records reached the moved ring", wr_count));
      end

      // resets with bursts outstanding, each followed by a record in the first cycle
      "reset": begin
        int run_cycles;
        for (int n = 0; n < 8; n++) begin
          program_ring(27'($urandom), $urandom_range(4, RingLogSizeMin));
          random_knobs();
          error_pct = n % 2 == 0 ? 0 : 10;
          records_to_send = 1000;
          run_cycles = $urandom_range(400, 30);
          repeat (run_cycles) begin
            if (halt_q && $urandom_range(3) == 0) clear_error_bit();
            if ($urandom_range(read_gap_max) == 0) read_ring($urandom_range(read_max, 1));
            step();
          end
          rst_n = 1'b0;
          #1;
          if (axi_req.aw_valid || axi_req.w_valid || axi_req.b_ready) fail("AXI active in reset");
          records_to_send = 0;
          repeat ($urandom_range(3, 1)) step();
          rst_n = 1'b1;
          records_to_send = 1;
          offer();
          #1;
          if (axi_req.aw_valid || axi_req.w_valid)
            fail("AXI active in the first cycle after reset");
          step();
          error_pct = 0;
          serve(100000);
          finish_checks();
        end
        error_pct = 0;
        records_to_send = 50;
        serve(400000);
        finish_checks();
        if (resets_with_outstanding == 0) fail("no reset with a burst outstanding");
      end

      // pointers count through 65,536
      "pointer_wrap": begin
        program_ring(27'h020_0000, 5);
        b_latency_max = 2;
        read_gap_max = 0;
        read_max = 32;
        records_to_send = 66000;
        serve(1000000);
        finish_checks();
        if (wr_count < 65536) fail("pointers did not wrap");
      end

      default: fail({"unknown test ", test_name});
    endcase

    repeat (20) step();
    $display("bursts %0d, okay %0d, errors %0d, stale %0d, issue at error %0d, full stalls %0d",
             bursts, okays, error_responses, stale_responses, issue_with_error, full_stalls);
    $display("two outstanding %0d, resets with outstanding %0d, AW waits %0d", both_outstanding,
             resets_with_outstanding, aw_waits);
    $display("OKAY discarded after the error was cleared %0d", okays_after_clear);
    finish_test();
  end

endmodule
