module tb_dci_out_ring;
  import ff_pkg::*;

  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned RingLogSize = 3;
  localparam int unsigned RingRecords = 2 ** RingLogSize;
  localparam int unsigned BeatBytes = AxiDataWidth / 8;
  localparam logic [AxiAddrWidth-1:RecordBytesLog] RingBase = 27'h012_3450;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int   errors = 0;
  int   seed = 1;
  int   cycle = 0;

  always #5 clk = ~clk;
  initial #1 rst_n = 1'b0;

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
      .Cfg(CfgUe2)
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

  task automatic fail(input string msg);
    errors++;
    $error("%s", msg);
  endtask

  task automatic step();
    @(posedge clk);
    #1;
  endtask

  ff_rec_t sent_q[$];
  int taken = 0;
  int last_taken = 0;
  int recorded = 0;
  int done_seen = 0;
  bit checking = 1'b0;
  int check_take_cycle = 0;
  int staged = 0;
  bit window_due = 1'b0;

  // memory with ready channels and a short response delay
  logic [63:0] memory[logic [AxiAddrWidth-1:0]];
  logic [AxiAddrWidth-1:0] bursts[$];
  int beat = 0;
  int response_due[$];

  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      fail("watchdog expired");
      $finish;
    end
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

  // record source
  int records_to_send = 0;
  initial begin
    rec = '0;
    rec_valid = 1'b0;
    @(posedge rst_n);
    forever begin
      @(posedge clk);
      if (rec_valid && rec_ready) rec_valid <= 1'b0;
      #1;
      if (!rec_valid && records_to_send > 0 && $urandom_range(2) == 0) begin
        ff_rec_t r;
        for (int w = 0; w < RecordWords; w++) r.record[32*w+:32] = $urandom;
        // found records may be changed by the duplicate check, which has its own test
        if (r.record.status == StatusFound) r.record.status = StatusFailed;
        r.last = $urandom_range(3) == 0;
        rec = r;
        rec_valid = 1'b1;
        sent_q.push_back(r);
        records_to_send--;
      end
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
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    win_req  = '0;
    axi_rsp  = '0;
    ring_cfg = '{base: RingBase, log_size: RingLogSizeWidth'(RingLogSize), rd_ptr: '0, halt: 1'b0};
    repeat (3) step();
    rst_n = 1'b1;

    records_to_send = 60;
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
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
