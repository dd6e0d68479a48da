module ff_tb_axi_mem
  import ff_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  ff_axi_req_t axi_req_i,
    output ff_axi_rsp_t axi_rsp_o
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespExOkay = 2'b01;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheNormal = 4'b0010;
  localparam int unsigned RecordBytes = RecordBits / 8;
  localparam int unsigned BeatBytes = AxiDataWidth / 8;
  localparam int unsigned PtrMod = 1 << RingPtrWidth;

  // bytes never written, and bytes of a burst that was answered with an error
  localparam logic [7:0] FillByte = 8'hCD;
  localparam logic [7:0] PoisonByte = 8'hE5;

  typedef logic [RingPtrWidth-1:0] ptr_t;

  typedef struct {
    longint unsigned         number;
    logic [AxiAddrWidth-1:0] addr;
    ptr_t                    pointer;
    logic [1:0]              resp;
    int unsigned             beats;
    longint unsigned         due;
    logic [RecordBits-1:0]   data;
  } burst_t;

  typedef struct {
    longint unsigned cycle;
    ptr_t            value;
  } stamped_t;

  // settings of the test
  int unsigned                        aw_ready_percent;
  int unsigned                        w_ready_percent;
  int unsigned                        b_latency_min;
  int unsigned                        b_latency_max;
  int unsigned                        error_percent;
  bit                                 b_hold;
  longint unsigned                    hold_number;
  longint unsigned                    hold_until;
  logic            [             1:0] planned_resp       [longint unsigned];

  // cycle and address of every burst at its issue, and cycle of every response
  longint unsigned                    issue_cycle        [    $];
  logic            [AxiAddrWidth-1:0] issue_addr         [    $];
  longint unsigned                    response_cycle     [    $];

  // every burst into this address range is answered with failing_resp
  logic            [AxiAddrWidth-1:0] failing_base;
  logic            [AxiAddrWidth-1:0] failing_end;
  logic            [             1:0] failing_resp;

  // the manager's reset, which differs from rst_ni when the responder stays live through it
  logic                               block_rst_n;

  longint unsigned                    cycle;
  int unsigned                        errors;
  longint unsigned                    aw_accepted;
  longint unsigned                    issued;
  longint unsigned                    responded;
  int unsigned                        resp_count         [    4];
  int unsigned                        stale_responses;
  int unsigned                        max_outstanding;
  int unsigned                        coincident_clears;
  int unsigned                        rewrites_checked;
  int unsigned                        issues_at_response;
  int unsigned                        issues_at_error;

  logic            [             7:0] memory             [logic              [AxiAddrWidth-1:0]];

  // channel state
  logic                               aw_ready;
  logic                               w_ready;
  logic                               b_valid;
  logic            [             1:0] b_resp;
  burst_t                             w_wait             [    $];
  burst_t                             b_wait             [    $];
  bit                                 aw_pending;
  bit                                 w_pending;
  ff_axi_req_t                        held;
  bit                                 block_rst_q;

  // the ring as software sees it, rebuilt from the bursts and the register writes
  logic            [AxiAddrWidth-1:0] ring_base;
  int unsigned                        ring_log_size;
  ptr_t                               ring_issue;
  ptr_t                               issue_pointer;
  ptr_t                               ring_wr;
  ptr_t                               ring_rd;
  bit                                 ring_error;
  longint unsigned                    last_error_cycle;
  longint unsigned                    stale_left;
  stamped_t                           rd_writes          [    $];
  longint unsigned                    error_clears       [    $];
  stamped_t                           wr_history         [    $];
  logic            [  RecordBits-1:0] rewrite_data       [ptr_t];

  assign axi_rsp_o = '{
          aw_ready: aw_ready,
          w_ready: w_ready,
          b_valid: b_valid,
          b_id: '0,
          b_resp: b_resp
      };

  initial begin
    if (!$value$plusargs("AW_READY=%d", aw_ready_percent)) aw_ready_percent = 70;
    if (!$value$plusargs("W_READY=%d", w_ready_percent)) w_ready_percent = 70;
    if (!$value$plusargs("B_MIN=%d", b_latency_min)) b_latency_min = 0;
    if (!$value$plusargs("B_MAX=%d", b_latency_max)) b_latency_max = 12;
    if (!$value$plusargs("AXI_ERRORS=%d", error_percent)) error_percent = 0;
    block_rst_n = 1'b0;
    block_rst_q = 1'b0;
    b_hold = 1'b0;
    hold_number = '1;
    hold_until = 0;
    failing_base = '0;
    failing_end = '0;
    failing_resp = RespDecErr;
    cycle = 0;
    errors = 0;
    aw_accepted = 0;
    resp_count = '{default: 0};
    stale_responses = 0;
    max_outstanding = 0;
    coincident_clears = 0;
    rewrites_checked = 0;
    issues_at_response = 0;
    issues_at_error = 0;
    ring_restart();
  end

  function automatic void fail(string message);
    errors++;
    $error("%0t: axi memory: %s", $time, message);
  endfunction

  // memory access for the testbench
  function automatic logic [7:0] read_byte(logic [AxiAddrWidth-1:0] addr);
    return memory.exists(addr) ? memory[addr] : FillByte;
  endfunction

  function automatic logic [RecordBits-1:0] read_record(logic [AxiAddrWidth-1:0] addr);
    logic [RecordBits-1:0] bits;
    for (int i = 0; i < RecordBytes; i++) bits[8*i+:8] = read_byte(addr + AxiAddrWidth'(i));
    return bits;
  endfunction

  function automatic void fill(logic [AxiAddrWidth-1:0] addr, int unsigned count,
                               logic [7:0] value);
    for (int unsigned i = 0; i < count; i++) memory[addr+AxiAddrWidth'(i)] = value;
  endfunction

  // error response for the burst accepted `after` bursts from now
  function automatic void inject_error(int unsigned after, logic [1:0] resp);
    planned_resp[aw_accepted+after] = resp;
  endfunction

  // an address range that fails every burst, as an unmapped or faulty target would
  function automatic void fail_range(logic [AxiAddrWidth-1:0] base, int unsigned bytes,
                                     logic [1:0] resp);
    failing_base = base;
    failing_end  = base + AxiAddrWidth'(bytes);
    failing_resp = resp;
  endfunction

  // the response to burst `number` is presented from cycle `release_cycle` on, and not before
  function automatic void hold_response(longint unsigned number, longint unsigned release_cycle);
    hold_number = number;
    hold_until  = release_cycle;
  endfunction

  function automatic int unsigned outstanding();
    return int'(issued - responded);
  endfunction

  function automatic int unsigned ring_records();
    return 1 << ring_log_size;
  endfunction

  // register writes seen on APB in the cycle that ends at this edge
  function automatic void ring_set_base(logic [AxiAddrWidth-1:0] base);
    ring_base = {base[AxiAddrWidth-1:RecordBytesLog], RecordBytesLog'(0)};
  endfunction

  function automatic void ring_set_size(int unsigned log_size);
    ring_log_size = log_size;
  endfunction

  function automatic void ring_read_to(ptr_t value);
    rd_writes.push_back('{cycle: cycle, value: value});
  endfunction

  function automatic void ring_error_clear();
    error_clears.push_back(cycle);
  endfunction

  // RING_WR as OKAY responses before cycle `at` leave it
  function automatic ptr_t ring_wr_before(longint unsigned at);
    ptr_t value;
    value = '0;
    foreach (wr_history[i]) if (wr_history[i].cycle < at) value = wr_history[i].value;
    return value;
  endfunction

  function automatic void ring_restart();
    ring_base = '0;
    ring_log_size = RingLogSizeMin;
    ring_issue = '0;
    ring_wr = '0;
    ring_rd = '0;
    ring_error = 1'b0;
    last_error_cycle = 0;
    stale_left = 0;
    issued = 0;
    responded = 0;
    rd_writes.delete();
    error_clears.delete();
    wr_history.delete();
    rewrite_data.delete();
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_ready <= 1'b0;
      w_ready  <= 1'b0;
      b_valid  <= 1'b0;
      b_resp   <= RespOkay;
      w_wait.delete();
      b_wait.delete();
      aw_pending = 1'b0;
      w_pending  = 1'b0;
    end else begin
      step();
    end
  end

  // The manager forgets its ring with its reset. The first edge is not checked, because the
  // testbench's first reset falls at that edge and the manager's flops start from any state.
  always @(posedge clk_i) begin
    if (cycle != 0) check_reset(axi_req_i);
    if (!block_rst_n) begin
      if (block_rst_q && rst_ni && outstanding() != 0) begin
        fail($sformatf(
             "block reset with %0d bursts outstanding and the responder live", outstanding()));
      end
      ring_restart();
    end
    block_rst_q <= block_rst_n;
    cycle <= cycle + 1;
  end

  // one cycle of the channels, with every input as it was in the cycle ending here
  function automatic void step();
    ff_axi_req_t req;
    bit aw_fire;
    bit w_fire;
    bit b_fire;
    req = axi_req_i;
    aw_fire = req.aw_valid && aw_ready;
    w_fire = req.w_valid && w_ready;
    b_fire = b_valid && req.b_ready;

    apply_stamped();

    // W before AW, since a beat may not belong to the burst accepted in the same cycle
    if (req.w_valid && w_wait.size() == 0 && block_rst_n) begin
      fail("WVALID with no burst whose AW handshake is done");
    end
    check_stable(req);
    if (req.aw_valid && !aw_pending && block_rst_n) issue(req, b_fire);
    if (w_fire && w_wait.size() != 0) beat(req);
    if (aw_fire) accept(req);
    if (b_fire) respond();

    aw_pending = req.aw_valid && !aw_fire && block_rst_n;
    w_pending = req.w_valid && !w_fire && block_rst_n;
    held = req;

    aw_ready <= $urandom_range(99) < aw_ready_percent;
    w_ready  <= $urandom_range(99) < w_ready_percent;
    present(b_fire);
  endfunction

  function automatic void check_reset(ff_axi_req_t req);
    if (!block_rst_n && (req.aw_valid || req.w_valid)) begin
      fail("AWVALID or WVALID while the block is in reset");
    end
    if (block_rst_n && !block_rst_q && (req.aw_valid || req.w_valid)) begin
      fail("AWVALID or WVALID in the first cycle after reset");
    end
    if (req.b_ready != (block_rst_n && block_rst_q)) fail("BREADY differs from its reset rule");
  endfunction

  // RING_RD writes and RING_ERROR clears take effect in the cycle after their access cycle
  function automatic void apply_stamped();
    while (rd_writes.size() != 0 && rd_writes[0].cycle < cycle) begin
      ring_rd = rd_writes[0].value;
      void'(rd_writes.pop_front());
    end
    while (error_clears.size() != 0 && error_clears[0] < cycle) begin
      if (ring_error && last_error_cycle < error_clears[0]) ring_error = 1'b0;
      if (ring_error && last_error_cycle == error_clears[0]) coincident_clears++;
      void'(error_clears.pop_front());
    end
  endfunction

  function automatic void check_stable(ff_axi_req_t req);
    if (!block_rst_n) return;
    if (aw_pending) begin
      if (!req.aw_valid) fail("AWVALID dropped before AWREADY");
      else if (req.aw_id != held.aw_id || req.aw_addr != held.aw_addr ||
               req.aw_len != held.aw_len || req.aw_size != held.aw_size ||
               req.aw_burst != held.aw_burst || req.aw_cache != held.aw_cache ||
               req.aw_prot != held.aw_prot) begin
        fail("AW payload changed while waiting for AWREADY");
      end
    end
    if (w_pending) begin
      if (!req.w_valid) fail("WVALID dropped before WREADY");
      else if (req.w_data != held.w_data || req.w_strb != held.w_strb ||
               req.w_last != held.w_last) begin
        fail("W payload changed while waiting for WREADY");
      end
    end
  endfunction

  // first cycle of AWVALID: the burst is issued and must follow the ring writer's rules
  // a burst counts as outstanding up to and including the cycle of its write response, so a
  // response in the issue cycle does not make room
  function automatic void issue(ff_axi_req_t req, bit b_fire);
    logic [AxiAddrWidth-1:0] expected;
    ptr_t held_records;
    expected = ring_base + AxiAddrWidth'(RecordBytes * (ring_issue % ring_records()));
    held_records = ring_issue - ring_rd;
    if (req.aw_id != '0) fail($sformatf("AWID %0d", req.aw_id));
    if (req.aw_len != 8'(RecordBeats - 1)) fail($sformatf("AWLEN %0d", req.aw_len));
    if (req.aw_size != 3'($clog2(BeatBytes))) fail($sformatf("AWSIZE %0d", req.aw_size));
    if (req.aw_burst != BurstIncr) fail($sformatf("AWBURST %0d", req.aw_burst));
    if (req.aw_cache != CacheNormal) fail($sformatf("AWCACHE %04b", req.aw_cache));
    if (req.aw_prot != '0) fail($sformatf("AWPROT %0d", req.aw_prot));
    if (req.aw_addr[RecordBytesLog-1:0] != '0) begin
      fail($sformatf("AWADDR %08h not aligned to a record", req.aw_addr));
    end
    if (req.aw_addr < ring_base ||
        req.aw_addr >= ring_base + AxiAddrWidth'(RecordBytes * ring_records())) begin
      fail($sformatf(
           "AWADDR %08h outside the ring at %08h of %0d records",
           req.aw_addr,
           ring_base,
           ring_records()
           ));
    end
    if (req.aw_addr != expected) begin
      fail($sformatf(
           "AWADDR %08h, expected %08h for record pointer %0d", req.aw_addr, expected, ring_issue));
    end
    if (int'(held_records) >= ring_records()) begin
      fail($sformatf(
           "burst for pointer %0d with RING_RD at %0d overwrites a record not yet read",
           ring_issue,
           ring_rd
           ));
    end
    if (outstanding() >= CfgUe2.ring_outstanding) begin
      fail($sformatf("burst issued with %0d outstanding", outstanding()));
    end
    if (w_wait.size() != 0) fail("burst issued before the W beats of the one before");
    if (ring_error) fail("burst issued while RING_ERROR is set");
    if (stale_left != 0) fail("burst issued while responses after an error are awaited");
    if (b_fire) issues_at_response++;
    if (b_fire && b_wait[0].resp[1] && stale_left == 0) issues_at_error++;
    issue_cycle.push_back(cycle);
    issue_addr.push_back(req.aw_addr);
    issued++;
    issue_pointer = ring_issue;
    ring_issue++;
    if (outstanding() > max_outstanding) max_outstanding = outstanding();
  endfunction

  function automatic void accept(ff_axi_req_t req);
    burst_t b;
    b.number = aw_accepted;
    b.addr = req.aw_addr;
    b.pointer = issue_pointer;
    b.beats = 0;
    b.due = 0;
    b.data = '0;
    if (planned_resp.exists(aw_accepted)) begin
      b.resp = planned_resp[aw_accepted];
      planned_resp.delete(aw_accepted);
    end else if (error_percent != 0 && $urandom_range(99) < error_percent) begin
      b.resp = $urandom_range(1) ? RespSlvErr : RespDecErr;
    end else begin
      b.resp = $urandom_range(7) == 0 ? RespExOkay : RespOkay;
    end
    if (req.aw_addr >= failing_base && req.aw_addr < failing_end) b.resp = failing_resp;
    aw_accepted++;
    w_wait.push_back(b);
  endfunction

  function automatic void beat(ff_axi_req_t req);
    logic [AxiAddrWidth-1:0] addr;
    int unsigned index;
    index = w_wait[0].beats;
    if (req.w_last != (index == RecordBeats - 1)) begin
      fail($sformatf("WLAST %0d on beat %0d of a burst", req.w_last, index));
    end
    if (req.w_strb != '1) fail($sformatf("WSTRB %02h", req.w_strb));
    addr = w_wait[0].addr + AxiAddrWidth'(BeatBytes * index);
    for (int i = 0; i < BeatBytes; i++) begin
      memory[addr+AxiAddrWidth'(i)] = w_wait[0].resp[1] ? PoisonByte : req.w_data[8*i+:8];
    end
    w_wait[0].data[AxiDataWidth*index+:AxiDataWidth] = req.w_data;
    w_wait[0].beats++;
    if (w_wait[0].beats == RecordBeats) begin
      burst_t b;
      int unsigned latency;
      b = w_wait.pop_front();
      latency = $urandom_range(b_latency_max, b_latency_min);
      b.due = cycle + 1 + latency;
      if (rewrite_data.exists(b.pointer)) begin
        if (b.data != rewrite_data[b.pointer]) begin
          fail($sformatf("record %0d written again with other data", b.pointer));
        end
        rewrite_data.delete(b.pointer);
        rewrites_checked++;
      end
      b_wait.push_back(b);
    end
  endfunction

  // responses after an error for bursts already outstanding are taken and change nothing
  function automatic void respond();
    burst_t b;
    b = b_wait.pop_front();
    response_cycle.push_back(cycle);
    responded++;
    resp_count[b.resp]++;
    if (stale_left != 0) begin
      stale_left--;
      stale_responses++;
      rewrite_data[b.pointer] = b.data;
    end else if (!b.resp[1]) begin
      ring_wr++;
      wr_history.push_back('{cycle: cycle, value: ring_wr});
      if (wr_history.size() > 16) void'(wr_history.pop_front());
    end else begin
      ring_error = 1'b1;
      last_error_cycle = cycle;
      ring_issue = ring_wr;
      stale_left = issued - responded;
      rewrite_data[b.pointer] = b.data;
    end
  endfunction

  // BVALID for the oldest complete burst once its latency is over, held until BREADY
  function automatic void present(bit b_fire);
    bit showing;
    showing = b_valid && !b_fire;
    if (showing) return;
    if (b_wait.size() != 0 && b_wait[0].due <= cycle + 1 && !b_hold &&
        (b_wait[0].number != hold_number || cycle + 1 >= hold_until))
    begin
      b_valid <= 1'b1;
      b_resp  <= b_wait[0].resp;
    end else begin
      b_valid <= 1'b0;
    end
  endfunction

endmodule
