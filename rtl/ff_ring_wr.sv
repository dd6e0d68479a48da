module ff_ring_wr
  import ff_pkg::*;
#(
    parameter ff_cfg_t Cfg = CfgUe2,
    parameter type axi_req_t = ff_axi_req_t,
    parameter type axi_rsp_t = ff_axi_rsp_t
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  ff_rec_t         rec_i,
    input  logic            rec_valid_i,
    output logic            rec_ready_o,
    input  ff_ring_cfg_t    ring_cfg_i,
    output ff_ring_status_t ring_status_o,
    output axi_req_t        axi_req_o,
    input  axi_rsp_t        axi_rsp_i,
    output logic            record_event_o,
    output logic            occ_done_event_o,
    output logic            busy_o
);

  localparam int unsigned StageEntries = 2;
  localparam int unsigned MaxOutstanding = Cfg.ring_outstanding;
  localparam int unsigned EntryWidth = $clog2(StageEntries);
  localparam int unsigned CountWidth = $clog2(StageEntries + 1);
  localparam int unsigned BeatWidth = $clog2(RecordBeats);
  localparam int unsigned SlotAddrWidth = AxiAddrWidth - RecordBytesLog;

  localparam logic [7:0] BurstLen = 8'(RecordBeats - 1);
  localparam logic [2:0] BeatSize = 3'($clog2(AxiDataWidth / 8));
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheNormal = 4'b0010;

  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [RingPtrWidth-1:0] ptr_t;
  typedef logic [RecordBeats-1:0][AxiDataWidth-1:0] record_beats_t;

  // staging entries, oldest at the head
  record_beats_t [StageEntries-1:0] stage_data_q;
  logic [StageEntries-1:0] stage_last_q;
  entry_t head_q;
  count_t staged_q;

  // issued_q counts the staged entries from the head whose bursts will be answered
  count_t issued_q;
  count_t outstanding_q;
  count_t stale_q;
  ptr_t wr_ptr_q;
  ptr_t issue_ptr_q;

  // address and data channels
  logic aw_hold_q;
  logic [AxiAddrWidth-1:0] aw_addr_q;
  entry_t aw_entry_q;
  logic w_active_q;
  logic [BeatWidth-1:0] w_beat_q;
  entry_t w_entry_q;
  logic b_ready_q;

  logic take;
  logic issue;
  logic ring_room;
  logic aw_valid;
  logic aw_done;
  logic w_done;
  logic w_final;
  logic b_done;
  logic b_okay;
  logic b_error;
  logic b_stale;
  entry_t tail;
  entry_t issue_entry;
  entry_t aw_entry;
  ptr_t unread;
  ptr_t size_mask;
  logic [SlotAddrWidth-1:0] issue_slot;
  logic [AxiAddrWidth-1:0] issue_addr;
  logic [AxiAddrWidth-1:0] aw_addr;

  // record intake
  assign rec_ready_o = staged_q < count_t'(StageEntries);
  assign take = rec_valid_i && rec_ready_o;
  assign tail = head_q + entry_t'(staged_q);

  // issue test, ring space counted from the issue pointer
  assign size_mask = ~({RingPtrWidth{1'b1}} << ring_cfg_i.log_size);
  assign unread = issue_ptr_q - ring_cfg_i.rd_ptr;
  assign ring_room = (unread & ~size_mask) == '0;
  assign issue_entry = head_q + entry_t'(issued_q);

  assign issue = issued_q < staged_q &&
                 !ring_cfg_i.halt &&
                 stale_q == '0 &&
                 outstanding_q < count_t'(MaxOutstanding) &&
                 ring_room &&
                 !aw_hold_q &&
                 !w_active_q;

  assign issue_slot = ring_cfg_i.base + SlotAddrWidth'(issue_ptr_q & size_mask);
  assign issue_addr = {issue_slot, RecordBytesLog'(0)};

  // the address is held from the issue cycle, because an error response may move the issue
  // pointer while AWVALID waits for AWREADY
  assign aw_valid = issue || aw_hold_q;
  assign aw_addr = aw_hold_q ? aw_addr_q : issue_addr;
  assign aw_entry = aw_hold_q ? aw_entry_q : issue_entry;
  assign aw_done = aw_valid && axi_rsp_i.aw_ready;

  assign w_done = w_active_q && axi_rsp_i.w_ready;
  assign w_final = w_done && (w_beat_q == BeatWidth'(RecordBeats - 1));

  // responses arrive in order, and stale ones belong to bursts issued before an error
  assign b_done = axi_rsp_i.b_valid && axi_req_o.b_ready;
  assign b_stale = stale_q != '0;
  assign b_okay = b_done && !b_stale && !axi_rsp_i.b_resp[1];
  assign b_error = b_done && !b_stale && axi_rsp_i.b_resp[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      staged_q <= '0;
      issued_q <= '0;
      outstanding_q <= '0;
      stale_q <= '0;
      wr_ptr_q <= '0;
      issue_ptr_q <= '0;
    end else begin
      head_q <= head_q + entry_t'(b_okay);
      staged_q <= staged_q + count_t'(take) - count_t'(b_okay);
      outstanding_q <= outstanding_q + count_t'(issue) - count_t'(b_done);
      wr_ptr_q <= wr_ptr_q + ptr_t'(b_okay);

      if (b_error) begin
        issued_q <= '0;
        stale_q <= outstanding_q + count_t'(issue) - 1'b1;
        issue_ptr_q <= wr_ptr_q;
      end else begin
        issued_q <= issued_q + count_t'(issue) - count_t'(b_okay);
        if (b_done && b_stale) stale_q <= stale_q - 1'b1;
        if (issue) issue_ptr_q <= issue_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      stage_data_q[tail] <= record_beats_t'(rec_i.record);
      stage_last_q[tail] <= rec_i.last;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_hold_q  <= 1'b0;
      aw_addr_q  <= '0;
      aw_entry_q <= '0;
      w_active_q <= 1'b0;
      w_beat_q   <= '0;
      w_entry_q  <= '0;
    end else begin
      aw_hold_q <= aw_valid && !axi_rsp_i.aw_ready;
      if (issue) begin
        aw_addr_q  <= issue_addr;
        aw_entry_q <= issue_entry;
      end

      if (aw_done) begin
        w_active_q <= 1'b1;
        w_beat_q   <= '0;
        w_entry_q  <= aw_entry;
      end else if (w_done) begin
        w_beat_q <= w_beat_q + 1'b1;
        if (w_final) w_active_q <= 1'b0;
      end
    end
  end

  // bready low in reset, high from the first edge after it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) b_ready_q <= 1'b0;
    else b_ready_q <= 1'b1;
  end

  // manager channels
  always_comb begin
    axi_req_o = '0;
    axi_req_o.aw_valid = aw_valid;
    axi_req_o.aw_id = '0;
    axi_req_o.aw_addr = aw_addr;
    axi_req_o.aw_len = BurstLen;
    axi_req_o.aw_size = BeatSize;
    axi_req_o.aw_burst = BurstIncr;
    axi_req_o.aw_cache = CacheNormal;
    axi_req_o.aw_prot = '0;
    axi_req_o.w_valid = w_active_q;
    axi_req_o.w_data = stage_data_q[w_entry_q][w_beat_q];
    axi_req_o.w_strb = '1;
    axi_req_o.w_last = w_beat_q == BeatWidth'(RecordBeats - 1);
    axi_req_o.b_ready = b_ready_q;
  end

  // status and events
  assign ring_status_o.wr_ptr = wr_ptr_q;
  assign ring_status_o.error = b_error;
  assign ring_status_o.empty = staged_q == '0 && outstanding_q == '0;
  assign ring_status_o.bursts_idle = outstanding_q == '0;
  assign record_event_o = b_okay;
  assign occ_done_event_o = b_okay && stage_last_q[head_q];
  assign busy_o = !ring_status_o.empty;

  logic unused_b_id;
  assign unused_b_id = ^axi_rsp_i.b_id;

`ifndef SYNTHESIS
  if (StageEntries != 2 ** EntryWidth) begin : g_entries
    $error("staging entries must be a power of two");
  end
  if (MaxOutstanding < 1 || MaxOutstanding > StageEntries) begin : g_outstanding
    $error("outstanding bursts %0d out of range", MaxOutstanding);
  end
  if (RecordBits != RecordBeats * AxiDataWidth) begin : g_beats
    $error("record is not a whole number of beats");
  end

  logic out_of_reset_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) out_of_reset_q <= 1'b0;
    else out_of_reset_q <= 1'b1;
  end

  a_quiet_after_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !out_of_reset_q |-> !axi_req_o.aw_valid && !axi_req_o.w_valid);
  a_aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.aw_valid && !axi_rsp_i.aw_ready |=> axi_req_o.aw_valid && $stable(
      axi_req_o.aw_addr
  ));
  a_w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.w_valid && !axi_rsp_i.w_ready |=>
      axi_req_o.w_valid && $stable(
      axi_req_o.w_data
  ) && $stable(
      axi_req_o.w_last
  ));
  a_w_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(axi_req_o.aw_valid && axi_req_o.w_valid));
  a_w_last_on_final_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.w_valid |-> axi_req_o.w_last == (w_beat_q == BeatWidth'(RecordBeats - 1)));
  a_four_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_done |=> w_beat_q == '0 && w_active_q);
  a_outstanding_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      outstanding_q <= count_t'(MaxOutstanding));
  a_response_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_rsp_i.b_valid |-> outstanding_q != '0);
  a_bready :
  assert property (@(posedge clk_i) axi_req_o.b_ready == out_of_reset_q);
  a_staged_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) staged_q <= count_t'(StageEntries));
  a_issued_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issued_q <= staged_q && stale_q <= outstanding_q && issued_q == outstanding_q - stale_q);
  a_issue_pointer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_ptr_q - wr_ptr_q == ptr_t'(issued_q));
  a_write_behind_read_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      unread <= (ptr_t'(1) << ring_cfg_i.log_size) &&
      wr_ptr_q - ring_cfg_i.rd_ptr <= unread);
  a_no_issue_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_cfg_i.halt |-> !issue);
  a_rec_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_valid_i && !rec_ready_o |=> rec_valid_i && $stable(
      rec_i
  ));
  a_empty_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ring_status_o.empty |-> !aw_hold_q && !w_active_q && issued_q == '0);
`endif

endmodule
