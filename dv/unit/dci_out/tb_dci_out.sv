module tb_dci_out #(
    parameter bit Ring = 1'b0
);
  import ff_pkg::*;

  localparam ff_cfg_t Cfg = Ring ? CfgUe2 : CfgUe;
  localparam int unsigned WatchdogCycles = 200000;

  `include "ff_unit_tb.svh"

ff_rec_t rec;
  logic rec_valid;
  logic rec_ready;
  ff_win_req_t win_req;
  ff_win_rsp_t win_rsp;
  logic [5:0] level;
  ff_ring_cfg_t ring_cfg;
  ff_ring_status_t ring_status;
  ff_axi_req_t axi_req;
  ff_axi_rsp_t axi_rsp;
  logic record_event;
  logic occ_done_event;
  logic busy;

  ff_dci_out #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .rec_i           (rec),
      .rec_valid_i     (rec_valid),
      .rec_ready_o     (rec_ready),
      .win_req_i       (win_req),
      .win_rsp_o       (win_rsp),
      .level_o         (level),
      .ring_cfg_i      (ring_cfg),
      .ring_status_o   (ring_status),
      .axi_req_o       (axi_req),
      .axi_rsp_i       (axi_rsp),
      .record_event_o  (record_event),
      .occ_done_event_o(occ_done_event),
      .busy_o          (busy)
  );

  // records in flight, oldest first
  ff_rec_t sent_q[$];
  int taken = 0;
  int last_taken = 0;
  int done_seen = 0;

  // duplicate check: takes a record when empty and offers it from the second cycle after
  bit checking = 1'b0;
  int check_take_cycle = 0;

  // record source
  int send_gap_max = 3;
  int records_to_send = 0;

  task automatic offer();
    ff_rec_t r;
    r = random_record();
    // found records may be changed by the duplicate check, which has its own test
    if (r.record.status == StatusFound) r.record.status = StatusFailed;
    rec = r;
    rec_valid = 1'b1;
    sent_q.push_back(r);
    records_to_send--;
  endtask

  initial begin
    rec = '0;
    rec_valid = 1'b0;
    @(posedge rst_n);
    forever begin
      @(posedge clk);
      if (rec_valid && rec_ready && rst_n) rec_valid <= 1'b0;
      #1;
      if (!rst_n) rec_valid = 1'b0;
      else if (!rec_valid && records_to_send > 0 && $urandom_range(send_gap_max) == 0) offer();
    end
  end

  if (!Ring) begin : g_fifo
    localparam int unsigned FifoRecords = Cfg.fifo_records;

    int entered = 0;
    int popped = 0;

    // writer timing by the word-cycle rule
    bit holding = 1'b0;
    int word_cycles = 0;
    int expect_event = 0;

    // window read expectations
    bit rsp_due = 1'b0;
    bit rsp_empty_exp;
    logic [31:0] rsp_data_exp;

    assign ring_cfg = '0;
    assign axi_rsp  = '0;

    always @(posedge clk) begin
      bit offered;
      bit writer_free;
      count_cycle();
      if (rst_n) begin
        // response of the previous cycle's request
        if (win_rsp.valid != rsp_due) fail("window response not exactly one cycle after request");
        if (rsp_due && win_rsp.valid) begin
          if (win_rsp.empty != rsp_empty_exp) fail($sformatf("empty %0b", win_rsp.empty));
          if (!rsp_empty_exp && win_rsp.data !== rsp_data_exp) begin
            fail($sformatf("window data %h, expected %h", win_rsp.data, rsp_data_exp));
          end
          if (rsp_empty_exp && win_rsp.data != '0) fail("empty read returned data");
        end

        // events
        if (record_event != (expect_event == cycle)) begin
          fail($sformatf(
               "record event %0b at cycle %0d, expected at %0d", record_event, cycle, expect_event
               ));
        end
        if (record_event) entered++;
        if (occ_done_event) done_seen++;
        if (level != 6'(entered - popped)) begin
          fail($sformatf("level %0d, expected %0d", level, entered - popped));
        end

        // the ring side stays quiet in this build
        if (ring_status != '0 || axi_req != '0) fail("ring outputs not zero in the fifo build");

        // busy and ready by the duplicate check and writer rules
        if (busy != (checking || holding)) fail("busy differs from the holding rules");
        if (rec_ready == checking) fail("ready differs from the duplicate check rule");
        offered = checking && cycle >= check_take_cycle + 2;
        writer_free = !holding;

        // writer rule: eight word cycles with room and no window read
        if (holding) begin
          if (level < FifoRecords && !win_req.valid) word_cycles++;
          if (word_cycles == RecordWords) begin
            holding = 1'b0;
            expect_event = cycle + 1;
          end
        end
        if (offered && writer_free) begin
          holding = 1'b1;
          word_cycles = 0;
          checking = 1'b0;
        end
        if (rec_valid && rec_ready) begin
          checking = 1'b1;
          check_take_cycle = cycle;
          taken++;
          if (rec.last) last_taken++;
        end

        // this cycle's request
        rsp_due = win_req.valid;
        if (win_req.valid) begin
          rsp_empty_exp = level == 0;
          if (level != 0) begin
            rsp_data_exp = sent_q[0].record[32*win_req.word+:32];
            if (win_req.word == 3'd7) begin
              void'(sent_q.pop_front());
              popped++;
            end
          end
        end
      end
    end

    // reset empties the sink and drops the record on offer
    always @(negedge rst_n) begin
      sent_q.delete();
      entered = 0;
      popped = 0;
      taken = 0;
      last_taken = 0;
      done_seen = 0;
      checking = 1'b0;
      holding = 1'b0;
      word_cycles = 0;
      expect_event = 0;
      rsp_due = 1'b0;
    end

    task automatic check_counts();
      if (entered != taken) fail($sformatf("%0d records taken, %0d entered", taken, entered));
      if (done_seen != last_taken) fail("occasion-done events differ from last records");
      if (sent_q.size() != 0) fail("records left over");
    endtask

    // read until the source is done and the fifo is empty
    task automatic drain();
      while (records_to_send > 0 || busy || rec_valid || level != 0) begin
        if (level != 0) read_records(1);
        else step();
      end
      repeat (20) step();
      check_counts();
    endtask

    // reader, word by word or whole records
    task automatic read_word(input int word);
      win_req = '{valid: 1'b1, word: 3'(word)};
      step();
      win_req.valid = 1'b0;
      step();
      repeat ($urandom_range(2)) step();
    endtask

    task automatic read_records(input int count);
      for (int n = 0; n < count; n++) begin
        if ($urandom_range(3) == 0) read_word($urandom_range(6));
        for (int w = 0; w < RecordWords; w++) read_word(w);
      end
    endtask

    initial begin
      win_req = '0;
      start_test();

      // empty reads
      read_word(0);
      read_word(7);

      // fill past full, then drain while the writer waits
      records_to_send = FifoRecords + 3;
      send_gap_max = 0;
      while (records_to_send > 0 || busy || rec_valid) begin
        step();
        if (level == FifoRecords && busy && !rec_ready) break;
      end
      repeat (50) step();
      if (level != FifoRecords) fail("fifo did not fill");
      read_records(FifoRecords + 3);
      repeat (40) step();
      if (level != 0) fail("fifo did not drain");

      // concurrent traffic
      records_to_send = 120;
      send_gap_max = 12;
      for (int n = 0; n < 40; n++) begin
        repeat ($urandom_range(30)) step();
        if (level != 0) read_records(1);
        else read_word($urandom_range(7));
      end
      drain();

      // reset with records in the fifo, the writer and the duplicate check
      records_to_send = 40;
      send_gap_max = 0;
      while (level < 4 || !rec_valid || rec_ready) step();
      rst_n = 1'b0;
      records_to_send = 0;
      repeat (2) step();

      // a record and a window read in the first cycle after reset
      rst_n = 1'b1;
      records_to_send = 1;
      offer();
      read_word(7);
      if (level != 0) fail("fifo not empty after reset");
      records_to_send = 30;
      send_gap_max = 4;
      drain();

      $display("records %0d", entered);
      finish_test();
    end

  end else begin : g_ring
    localparam int unsigned RingLogSize = 3;
    localparam int unsigned RingRecords = 2 ** RingLogSize;
    localparam int unsigned BeatBytes = AxiDataWidth / 8;
    localparam logic [AxiAddrWidth-1:RecordBytesLog] RingBase = 27'h012_3450;

    int recorded = 0;
    int staged = 0;
    bit window_due = 1'b0;

    // memory with ready channels and a short response delay
    logic [63:0] memory[logic [AxiAddrWidth-1:0]];
    logic [AxiAddrWidth-1:0] bursts[$];
    int beat = 0;
    int response_due[$];

    always @(posedge clk) begin
      count_cycle();
      if (rst_n) begin
        // no record window in this build
        if (win_rsp.valid != window_due) fail("window response not one cycle after request");
        if (win_rsp.valid && (!win_rsp.empty || win_rsp.data != '0)) fail("window answered data");
        window_due = win_req.valid;
        if (level != '0) fail("level not zero");

        // duplicate check ahead of two staging entries, freed by the responses
        if (rec_ready == checking) fail("ready differs from the duplicate check rule");
        if (busy != (checking || staged != 0)) fail("busy differs from the holding rules");
        if (staged == 0 && !ring_status.empty) fail("ring not empty");
        if (checking && cycle >= check_take_cycle + 2 && staged < 2) begin
          checking = 1'b0;
          staged++;
        end
        if (axi_rsp.b_valid && axi_req.b_ready) staged--;
        if (rec_valid && rec_ready) begin
          check_take_cycle = cycle;
          checking = 1'b1;
          taken++;
          if (rec.last) last_taken++;
        end

        if (record_event) recorded++;
        if (occ_done_event) done_seen++;

        if (axi_req.w_valid && axi_rsp.w_ready) begin
          memory[bursts[0]+BeatBytes*beat] = axi_req.w_data;
          beat++;
          if (beat == RecordBeats) begin
            beat = 0;
            void'(bursts.pop_front());
            response_due.push_back(cycle + $urandom_range(6, 1));
          end
        end
        if (axi_req.aw_valid && axi_rsp.aw_ready) bursts.push_back(axi_req.aw_addr);
        if (axi_rsp.b_valid && axi_req.b_ready) void'(response_due.pop_front());
        axi_rsp.aw_ready <= $urandom_range(1);
        axi_rsp.w_ready <= $urandom_range(3) != 0;
        axi_rsp.b_valid <= response_due.size() != 0 && response_due[0] <= cycle + 1;
        axi_rsp.b_resp <= 2'b00;
        axi_rsp.b_id <= '0;
      end
    end

    // software reads the ring and checks every record in order
    task automatic read_ring();
      while (ring_status.wr_ptr != ring_cfg.rd_ptr) begin
        logic [AxiAddrWidth-1:0] address;
        ff_rec_t expected;
        address = {RingBase, RecordBytesLog'(0)} +
            AxiAddrWidth'(32 * (ring_cfg.rd_ptr % RingRecords));
        expected = sent_q.pop_front();
        for (int b = 0; b < RecordBeats; b++) begin
          if (memory[address+BeatBytes*b] !== expected.record[AxiDataWidth*b+:AxiDataWidth]) begin
            fail($sformatf("record %0d beat %0d differs", ring_cfg.rd_ptr, b));
          end
        end
        ring_cfg.rd_ptr++;
      end
    endtask

    initial begin
      win_req = '0;
      axi_rsp = '0;
      ring_cfg = '{
          base: RingBase,
          log_size: RingLogSizeWidth'(RingLogSize),
          rd_ptr: '0,
          halt: 1'b0
      };
      start_test();

      records_to_send = 60;
      send_gap_max = 2;
      while (records_to_send > 0 || rec_valid || busy || ring_status.wr_ptr != ring_cfg.rd_ptr) begin
        if ($urandom_range(4) == 0) begin
          win_req = '{valid: 1'b1, word: 3'($urandom_range(7))};
          step();
          win_req.valid = 1'b0;
        end
        if ($urandom_range(20) == 0) read_ring();
        step();
      end
      repeat (20) step();

      if (recorded != taken) fail($sformatf("%0d records taken, %0d recorded", taken, recorded));
      if (done_seen != last_taken) fail("occasion-done events differ from last records");
      if (sent_q.size() != 0) fail("records left over");
      if (ring_status.error || !ring_status.empty) fail("ring status at the end");
      $display("records %0d", recorded);
      finish_test();
    end
  end

endmodule
