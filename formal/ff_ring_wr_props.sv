module ff_ring_wr_props
  import ff_pkg::*;
#(
    parameter type axi_req_t = ff_axi_req_t,
    parameter type axi_rsp_t = ff_axi_rsp_t
) (
    input logic            clk_i,
    input logic            rst_ni,
    input ff_rec_t         rec_i,
    input logic            rec_valid_i,
    input logic            rec_ready_o,
    input ff_ring_cfg_t    ring_cfg_i,
    input ff_ring_status_t ring_status_o,
    input axi_req_t        axi_req_o,
    input axi_rsp_t        axi_rsp_i,
    input logic            record_event_o,
    input logic            busy_o,

    // writer state, for the inductive proof
    input logic                                                              writer_head,
    input logic [                    1:0]                                    writer_staged,
    input logic [                    1:0]                                    writer_issued,
    input logic [                    1:0]                                    writer_outstanding,
    input logic [                    1:0]                                    writer_stale,
    input logic [       RingPtrWidth-1:0]                                    writer_wr_ptr,
    input logic [       RingPtrWidth-1:0]                                    writer_issue_ptr,
    input logic                                                              writer_aw_hold,
    input logic [       AxiAddrWidth-1:0]                                    writer_aw_addr,
    input logic                                                              writer_aw_entry,
    input logic                                                              writer_w_active,
    input logic [$clog2(RecordBeats)-1:0]                                    writer_w_beat,
    input logic                                                              writer_w_entry,
    input logic [                    1:0][RecordBeats-1:0][AxiDataWidth-1:0] writer_stage_data
);

  localparam int unsigned StageEntries = 2;
  localparam int unsigned MaxOutstanding = 2;
  localparam int unsigned BeatWidth = $clog2(RecordBeats);
  localparam int unsigned CountWidth = 3;
  localparam int unsigned WaitWidth = 4;
  localparam logic [2:0] BeatSize = 3'($clog2(AxiDataWidth / 8));

  // a staged record waits with room, no error and a ready subordinate for at most the held AW
  // handshake, the four beats of the previous burst and no more
  localparam int unsigned IssueBound = RecordBeats + 2;

  typedef logic [RingPtrWidth-1:0] ptr_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [RecordBeats-1:0][AxiDataWidth-1:0] record_beats_t;

  logic issue;
  logic take;
  logic aw_done;
  logic w_done;
  logic w_final;
  logic b_done;
  logic b_okay;
  logic b_error;
  logic room;
  logic pending;
  logic waiting;
  ptr_t size_mask;
  ptr_t aw_ptr;
  ptr_t take_ptr;
  logic [AxiAddrWidth-1:0] issue_addr;

  // history of the ports, kept to the rules of the ring writer
  logic settled_q;
  logic aw_wait_q;
  ptr_t issue_ptr_q;
  ptr_t wr_ptr_q;
  ptr_t aw_ptr_q;
  ptr_t w_ptr_q;
  count_t outstanding_q;
  count_t stale_q;
  count_t staged_q;
  count_t aw_open_q;
  count_t w_closed_q;
  logic [BeatWidth-1:0] beat_q;
  logic [WaitWidth-1:0] wait_q;
  record_beats_t [StageEntries-1:0] data_q;

  // history of the register file
  ptr_t rd_q;
  logic [RingLogSizeWidth-1:0] log_size_q;
  logic [AxiAddrWidth-1:RecordBytesLog] base_q;
  logic movable_q;
  logic error_q;
  logic halt_q;
  logic errored_q;

  assign issue = axi_req_o.aw_valid && !aw_wait_q;
  assign take = rec_valid_i && rec_ready_o;
  assign aw_done = axi_req_o.aw_valid && axi_rsp_i.aw_ready;
  assign w_done = axi_req_o.w_valid && axi_rsp_i.w_ready;
  assign w_final = w_done && beat_q == BeatWidth'(RecordBeats - 1);
  assign b_done = axi_rsp_i.b_valid && axi_req_o.b_ready;
  assign b_okay = b_done && stale_q == '0 && !axi_rsp_i.b_resp[1];
  assign b_error = b_done && stale_q == '0 && axi_rsp_i.b_resp[1];

  assign size_mask = ~({RingPtrWidth{1'b1}} << ring_cfg_i.log_size);
  assign room = (issue_ptr_q - ring_cfg_i.rd_ptr) < (ptr_t'(1) << ring_cfg_i.log_size);
  assign pending = ptr_t'(staged_q) > issue_ptr_q - wr_ptr_q;
  assign aw_ptr = aw_wait_q ? aw_ptr_q : issue_ptr_q;
  assign take_ptr = wr_ptr_q + ptr_t'(staged_q);
  assign issue_addr = {ring_cfg_i.base, RecordBytesLog'(0)} +
      (AxiAddrWidth'(issue_ptr_q & size_mask) << RecordBytesLog);

  assign waiting = pending && !ring_cfg_i.halt && stale_q == '0 &&
      outstanding_q < count_t'(MaxOutstanding) && room && axi_rsp_i.aw_ready && axi_rsp_i.w_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= 1'b0;
      aw_wait_q <= 1'b0;
      issue_ptr_q <= '0;
      wr_ptr_q <= '0;
      aw_ptr_q <= '0;
      w_ptr_q <= '0;
      outstanding_q <= '0;
      stale_q <= '0;
      staged_q <= '0;
      aw_open_q <= '0;
      w_closed_q <= '0;
      beat_q <= '0;
      wait_q <= '0;
    end else begin
      settled_q <= 1'b1;
      aw_wait_q <= axi_req_o.aw_valid && !axi_rsp_i.aw_ready;
      if (issue) aw_ptr_q <= issue_ptr_q;
      if (aw_done) w_ptr_q <= aw_ptr;
      if (w_done) beat_q <= beat_q + 1'b1;

      aw_open_q <= aw_open_q + count_t'(aw_done) - count_t'(w_final);
      w_closed_q <= w_closed_q + count_t'(w_final) - count_t'(b_done);
      outstanding_q <= outstanding_q + count_t'(issue) - count_t'(b_done);
      staged_q <= staged_q + count_t'(take) - count_t'(b_okay);
      wr_ptr_q <= wr_ptr_q + ptr_t'(b_okay);

      // a burst issued in the cycle of an error is answered but discarded too
      if (b_error) begin
        stale_q <= outstanding_q + count_t'(issue) - 1'b1;
        issue_ptr_q <= wr_ptr_q;
      end else begin
        if (b_done && stale_q != '0) stale_q <= stale_q - 1'b1;
        if (issue) issue_ptr_q <= issue_ptr_q + 1'b1;
      end

      wait_q <= (waiting && !issue) ? wait_q + 1'b1 : '0;
    end
  end

  // staged records by pointer, two entries apart
  always_ff @(posedge clk_i) begin
    if (take) data_q[take_ptr[0]] <= record_beats_t'(rec_i.record);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_q <= '0;
      log_size_q <= RingLogSizeWidth'(RingLogSizeMin);
      base_q <= '0;
      movable_q <= 1'b1;
      error_q <= 1'b0;
      halt_q <= 1'b0;
      errored_q <= 1'b0;
    end else begin
      rd_q <= ring_cfg_i.rd_ptr;
      log_size_q <= ring_cfg_i.log_size;
      base_q <= ring_cfg_i.base;
      movable_q <= (staged_q == '0 || ring_cfg_i.halt) && outstanding_q == '0 &&
          ring_status_o.wr_ptr == ring_cfg_i.rd_ptr;
      error_q <= ring_status_o.error;
      halt_q <= ring_cfg_i.halt;
      if (b_error) errored_q <= 1'b1;
    end
  end

  // register file: RING_RD moves forward up to RING_WR, the ring is placed only while idle or
  // halted with every burst answered
  m_rd_forward :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      ring_cfg_i.rd_ptr - rd_q <= ring_status_o.wr_ptr - rd_q);
  m_size_range :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      ring_cfg_i.log_size >= RingLogSizeWidth'(RingLogSizeMin) &&
      ring_cfg_i.log_size <= RingLogSizeWidth'(RingLogSizeMax));
  m_place_movable :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      movable_q || (ring_cfg_i.log_size == log_size_q && ring_cfg_i.base == base_q));

  // ERR.RING_ERROR: set in the cycle after an error event, and rises at no other time
  m_halt_set :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !error_q || ring_cfg_i.halt);
  m_halt_clear :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !ring_cfg_i.halt || error_q || halt_q);

  // subordinate: a response only for a burst whose last beat it took
  m_response_after_data :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !axi_rsp_i.b_valid || w_closed_q != '0);

  // ring space and issue rule
  a_issue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !issue || room);
  a_issue_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !issue || (pending && !ring_cfg_i.halt && stale_q == '0 &&
      outstanding_q < count_t'(MaxOutstanding) && aw_open_q == '0));
  a_issue_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !issue || axi_req_o.aw_addr == issue_addr);
  a_aw_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !axi_req_o.aw_valid || (axi_req_o.aw_id == '0 && axi_req_o.aw_len == 8'(RecordBeats - 1) &&
      axi_req_o.aw_size == BeatSize && axi_req_o.aw_burst == 2'b01 &&
      axi_req_o.aw_cache == 4'b0010 && axi_req_o.aw_prot == '0));
  a_aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !aw_wait_q || (axi_req_o.aw_valid && axi_req_o.aw_addr[RecordBytesLog-1:0] == '0));

  // outstanding bursts
  a_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      outstanding_q + count_t'(issue) <= count_t'(MaxOutstanding));
  a_b_ready :
  assert property (@(posedge clk_i) axi_req_o.b_ready == settled_q);

  // write pointer
  a_wr_okay_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_status_o.wr_ptr == wr_ptr_q);
  a_wr_behind_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_ptr_q - ring_status_o.wr_ptr <= ptr_t'(MaxOutstanding));
  a_wr_unread :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ring_status_o.wr_ptr - ring_cfg_i.rd_ptr <= issue_ptr_q - ring_cfg_i.rd_ptr &&
      issue_ptr_q - ring_cfg_i.rd_ptr <= (ptr_t'(1) << ring_cfg_i.log_size));
  a_events :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_event_o == b_okay && ring_status_o.error == b_error);
  a_staged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      staged_q <= count_t'(StageEntries) && rec_ready_o == (staged_q < count_t'(StageEntries)) &&
      busy_o == (staged_q != '0 || outstanding_q != '0));

  // data channel
  a_w_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_open_q <= count_t'(1) && (!axi_req_o.w_valid || aw_open_q != '0));
  a_w_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !axi_req_o.w_valid || axi_req_o.w_last == (beat_q == BeatWidth'(RecordBeats - 1)));
  a_w_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !axi_req_o.w_valid || (axi_req_o.w_data == data_q[w_ptr_q[0]][beat_q] &&
      axi_req_o.w_strb == '1));

  // progress
  a_issue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q < WaitWidth'(IssueBound));

  // writer state against the history, which makes the proof inductive
  logic [StageEntries-1:0] entry_staged;
  ptr_t live;

  assign live = issue_ptr_q - wr_ptr_q;
  for (genvar e = 0; e < StageEntries; e++) begin : g_entry
    assign entry_staged[e] = staged_q == count_t'(StageEntries) ||
        (staged_q == count_t'(1) && writer_head == 1'(e));
  end

  a_counts_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_t'(writer_staged) == staged_q && count_t'(writer_outstanding) == outstanding_q &&
      count_t'(writer_stale) == stale_q && ptr_t'(writer_issued) == live);
  a_pointers_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      writer_wr_ptr == wr_ptr_q && writer_issue_ptr == issue_ptr_q && writer_head == wr_ptr_q[0]);
  a_channels_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      writer_aw_hold == aw_wait_q && writer_w_active == (aw_open_q != '0) &&
      writer_w_beat == beat_q && (aw_open_q == '0 || writer_w_entry == w_ptr_q[0]) &&
      (!aw_wait_q || (writer_aw_entry == aw_ptr_q[0] && writer_aw_addr == {ring_cfg_i.base,
      RecordBytesLog'(0)} + (AxiAddrWidth'(aw_ptr_q & size_mask) << RecordBytesLog))));
  a_bursts_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      outstanding_q == count_t'(aw_wait_q) + aw_open_q + w_closed_q &&
      w_closed_q <= count_t'(MaxOutstanding) && (!aw_wait_q || aw_open_q == '0) &&
      (stale_q == '0 || stale_q == outstanding_q) && live <= ptr_t'(staged_q) &&
      live == ptr_t'(outstanding_q - stale_q) && (aw_open_q != '0 || beat_q == '0));
  a_bursts_staged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!aw_wait_q || aw_ptr_q - wr_ptr_q < ptr_t'(staged_q)) &&
      (aw_open_q == '0 || w_ptr_q - wr_ptr_q < ptr_t'(staged_q)) &&
      (stale_q != '0 || !aw_wait_q || aw_ptr_q == issue_ptr_q - 1'b1) &&
      (stale_q != '0 || aw_open_q == '0 || w_ptr_q == issue_ptr_q - 1'b1 - ptr_t'(aw_wait_q)));
  a_data_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!entry_staged[0] || writer_stage_data[0] == data_q[0]) &&
      (!entry_staged[1] || writer_stage_data[1] == data_q[1]));

  c_ring_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      pending && !room && !ring_cfg_i.halt && stale_q == '0);
  c_error_behind_burst :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      b_error && outstanding_q == count_t'(MaxOutstanding));
  c_recovered :
  cover property (@(posedge clk_i) disable iff (!rst_ni) errored_q && b_okay);

endmodule

bind ff_ring_wr ff_ring_wr_props u_ring_wr_props (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .rec_i             (rec_i),
    .rec_valid_i       (rec_valid_i),
    .rec_ready_o       (rec_ready_o),
    .ring_cfg_i        (ring_cfg_i),
    .ring_status_o     (ring_status_o),
    .axi_req_o         (axi_req_o),
    .axi_rsp_i         (axi_rsp_i),
    .record_event_o    (record_event_o),
    .busy_o            (busy_o),
    .writer_head       (head_q),
    .writer_staged     (staged_q),
    .writer_issued     (issued_q),
    .writer_outstanding(outstanding_q),
    .writer_stale      (stale_q),
    .writer_wr_ptr     (wr_ptr_q),
    .writer_issue_ptr  (issue_ptr_q),
    .writer_aw_hold    (aw_hold_q),
    .writer_aw_addr    (aw_addr_q),
    .writer_aw_entry   (aw_entry_q),
    .writer_w_active   (w_active_q),
    .writer_w_beat     (w_beat_q),
    .writer_w_entry    (w_entry_q),
    .writer_stage_data (stage_data_q)
);
