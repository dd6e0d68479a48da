// ring reader of ff_scf_ue2, included inside ff_scf_ue_tb

localparam logic [11:0] RegRingBase = 12'h030;
localparam logic [11:0] RegRingSize = 12'h034;
localparam logic [11:0] RegRingRd = 12'h038;
localparam logic [11:0] RegRingWr = 12'h03C;
localparam logic [7:0] RingPoison = 8'hA7;

logic        [31:0] ring_base;
int unsigned        ring_log_size;
logic        [15:0] ring_rd;
logic        [15:0] ring_wr_seen;
bit                 ring_service_errors;
int unsigned        ring_errors_seen;
int unsigned        ring_full_seen;
int unsigned        ring_wraps;

initial begin
  if (!$value$plusargs("RING_BASE=%h", ring_base)) ring_base = 32'h8000_4000;
  if (!$value$plusargs("RING_SIZE=%d", ring_log_size)) ring_log_size = 6;
  ring_base[RecordBytesLog-1:0] = '0;
  ring_rd = '0;
  ring_wr_seen = '0;
  ring_service_errors = $test$plusargs("AXI_ERRORS");
  ring_errors_seen = 0;
  ring_full_seen = 0;
  ring_wraps = 0;
end

// the responder knows the manager's reset and sees the ring registers as software writes them
always @(rst_n) mem.block_rst_n = rst_n;

always @(posedge clk) begin
  if (rst_n && apb_req.psel && apb_req.penable && apb_rsp.pready && apb_req.pwrite &&
      !apb_rsp.pslverr) begin
    case (apb_req.paddr)
      RegRingBase: mem.ring_set_base(apb_req.pwdata);
      RegRingSize: mem.ring_set_size(apb_req.pwdata[3:0]);
      RegRingRd: mem.ring_read_to(apb_req.pwdata[15:0]);
      RegErr: if (apb_req.pwdata[ErrRing]) mem.ring_error_clear();
      default: ;
    endcase
  end
end

function automatic int unsigned ring_records();
  return 1 << ring_log_size;
endfunction

function automatic logic [31:0] ring_slot(logic [15:0] pointer);
  return ring_base + 32'(RecordBits / 8) * 32'(pointer % ring_records());
endfunction

// reset values, then the ring of the test; stale records in memory are poisoned so that a record
// the block never wrote cannot pass
task automatic ring_setup();
  int unsigned epoch;
  epoch = reset_epoch;
  ring_rd = '0;
  ring_wr_seen = '0;
  reg_check(RegRingBase, 32'hFFFF_FFFF, 32'h0, "RING_BASE after reset");
  reg_check(RegRingSize, 32'hFFFF_FFFF, 32'(RingLogSizeMin), "RING_SIZE after reset");
  reg_check(RegRingRd, 32'hFFFF_FFFF, 32'h0, "RING_RD after reset");
  reg_check(RegRingWr, 32'hFFFF_FFFF, 32'h0, "RING_WR after reset");
  if (epoch != reset_epoch) return;
  mem.fill(ring_base, ring_records() * RecordBits / 8, RingPoison);
  reg_write(RegRingBase, ring_base);
  reg_write(RegRingSize, 32'(ring_log_size));
  if (epoch != reset_epoch) return;
  reg_check(RegRingBase, 32'hFFFF_FFFF, ring_base, "RING_BASE");
  reg_check(RegRingSize, 32'hFFFF_FFFF, 32'(ring_log_size), "RING_SIZE");
endtask

// software's handling of RING_ERROR: read ERR and clear the flag when it is set
task automatic ring_service();
  logic [31:0] err;
  reg_read(RegErr, err);
  if (apb.aborted || !err[ErrRing]) return;
  ring_errors_seen++;
  reg_write(RegErr, 32'(1) << ErrRing);
endtask

// records between RING_RD and RING_WR; RING_WR is read only once those already seen are read
task automatic ring_pending(output int unsigned count);
  logic            [31:0] data;
  logic            [15:0] low;
  logic            [15:0] high;
  int unsigned            epoch;
  longint unsigned        at;
  count = 32'(16'(ring_wr_seen - ring_rd));
  if (count != 0) return;
  epoch = reset_epoch;
  if (ring_service_errors) ring_service();
  reg_read(RegRingWr, data);
  at = cycle;
  if (apb.aborted || epoch != reset_epoch || !rst_n) return;

  // an OKAY response in cycle c shows in RING_WR from cycle c + 1, or from c + 2 where the read
  // data is taken in the setup cycle
  low  = mem.ring_wr_before(at - 1);
  high = mem.ring_wr_before(at);
  if (data[31:16] != 0 || 16'(data[15:0] - low) > 16'(high - low)) begin
    fail($sformatf(
         "RING_WR reads %0d in cycle %0d, OKAY responses give %0d to %0d", data, at, low, high));
  end
  if (16'(data[15:0] - ring_rd) > ring_records()) begin
    fail($sformatf("RING_WR %0d is more than a ring ahead of RING_RD %0d", data[15:0], ring_rd));
  end
  ring_wr_seen = data[15:0];
  count = 32'(16'(ring_wr_seen - ring_rd));
  if (count == ring_records()) ring_full_seen++;
endtask

// the record at RING_RD, handed over only if no reset cut the RING_RD write off
task automatic ring_read_record(output record_bits_t bits, output bit done);
  int unsigned epoch;
  epoch = reset_epoch;
  done  = 1'b0;
  bits  = mem.read_record(ring_slot(ring_rd));
  if (ring_wr_seen == ring_rd) begin
    fail("ring read with no record pending");
    return;
  end
  if (read_mode == ReadRandom && $urandom_range(3) == 0) begin
    repeat ($urandom_range(max_read_gap)) @(posedge clk);
  end
  reg_write(RegRingRd, 32'(16'(ring_rd + 1)));
  if (apb.aborted || epoch != reset_epoch || !rst_n) return;
  ring_rd++;
  if (ring_rd % ring_records() == 0) ring_wraps++;
  done = 1'b1;
endtask

// nothing left in the ring or on the bus, and the scenario's own expectations
task automatic ring_finish();
  int unsigned polls;
  polls = 0;
  while (mem.outstanding() != 0 && polls < 100_000) begin
    @(posedge clk);
    polls++;
  end
  if (mem.outstanding() != 0)
    fail($sformatf("%0d bursts outstanding at the end", mem.outstanding()));
  reg_check(RegRingWr, 32'hFFFF_FFFF, 32'(ring_rd), "RING_WR at the end");
  reg_check(RegRingRd, 32'hFFFF_FFFF, 32'(ring_rd), "RING_RD at the end");
  if (mem.ring_wr != ring_rd) begin
    fail($sformatf("%0d records answered OKAY, %0d read", mem.ring_wr, ring_rd));
  end
  $display(
      "ring: %0d bursts, OKAY %0d, EXOKAY %0d, SLVERR %0d, DECERR %0d, %0d after an error, %0d written again",
      mem.aw_accepted, mem.resp_count[0], mem.resp_count[1], mem.resp_count[2], mem.resp_count[3],
      mem.stale_responses, mem.rewrites_checked);
  $display("ring: %0d records, full %0d times, %0d wraps, at most %0d outstanding", ring_records(),
           ring_full_seen, ring_wraps, mem.max_outstanding);
  $display("ring: %0d bursts issued in the cycle of a response, %0d of an error response",
           mem.issues_at_response, mem.issues_at_error);
  if (mem.errors != 0) fail($sformatf("%0d AXI4 protocol errors", mem.errors));

  if ($test$plusargs("EXPECT_RING_FULL") && ring_full_seen == 0) fail("the ring was never full");
  if ($test$plusargs("EXPECT_RING_WRAP") && ring_wraps < 2)
    fail("the ring wrapped fewer than twice");
  if ($test$plusargs(
          "EXPECT_RING_ERROR"
      ) && (ring_errors_seen == 0 || mem.resp_count[2] + mem.resp_count[3] == 0)) begin
    fail("no error response was seen by software");
  end
  if ($test$plusargs("EXPECT_BOTH_CORES")) ring_expect_cores(0);
  if ($test$plusargs("EXPECT_RETRY_BOTH_CORES")) ring_expect_cores(1);
  if ($test$plusargs("EXPECT_OUT_OF_ORDER")) ring_expect_out_of_order();
endtask

// both cores ran an attempt, or a retry
function automatic void ring_expect_cores(int unsigned min_retry);
  bit used[MaxCores];
  used = '{default: 1'b0};
  foreach (monitor.attempts[i]) begin
    if (monitor.attempts[i].retry >= min_retry) used[monitor.attempts[i].core] = 1'b1;
  end
  foreach (used[c]) begin
    if (!used[c]) fail($sformatf("core %0d ran no %s", c, min_retry ? "retry" : "attempt"));
  end
endfunction

// some record was written into the reorder buffer before that of an earlier hypothesis
function automatic void ring_expect_out_of_order();
  int unsigned count;
  count = 0;
  foreach (monitor.writes[i]) begin
    for (int j = 0; j < i; j++) begin
      if (monitor.writes[j].occ_index == monitor.writes[i].occ_index &&
          monitor.writes[j].hyp > monitor.writes[i].hyp) begin
        count++;
        break;
      end
    end
  end
  $display("ring: %0d records written ahead of an earlier hypothesis", count);
  if (count == 0) fail("every verdict came in hypothesis order");
endfunction
