module ff_rec_fifo
  import ff_pkg::*;
#(
    parameter ff_cfg_t Cfg = CfgUe
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  ff_rec_t           rec_i,
    input  logic              rec_valid_i,
    output logic              rec_ready_o,
    input  ff_win_req_t       win_req_i,
    output ff_win_rsp_t       win_rsp_o,
    output logic        [5:0] level_o,
    output logic              record_event_o,
    output logic              occ_done_event_o,
    output logic              busy_o
);

  localparam int unsigned FifoRecords = Cfg.fifo_records;
  localparam int unsigned PtrWidth = $clog2(FifoRecords);
  localparam int unsigned WordIdxWidth = $clog2(RecordWords);
  localparam int unsigned RamAddrWidth = 8;
  localparam int unsigned WordWidth = 32;
  localparam int unsigned LevelOutWidth = 6;

  typedef logic [RecordWords-1:0][WordWidth-1:0] record_words_t;

  // held record
  logic hold_q;
  logic hold_last_q;
  record_words_t hold_words_q;
  logic [WordIdxWidth-1:0] write_word_q;

  // fifo pointers and level
  logic [PtrWidth-1:0] write_ptr_q;
  logic [PtrWidth-1:0] read_ptr_q;
  logic [PtrWidth:0] level_q;

  logic take;
  logic window_read;
  logic pop;
  logic write_word;
  logic complete;
  logic has_room;

  assign rec_ready_o = !hold_q;
  assign take = rec_valid_i && rec_ready_o;
  assign has_room = level_q < (PtrWidth + 1)'(FifoRecords);

  // window read wins the port
  assign window_read = win_req_i.valid && (level_q != '0);
  assign pop = window_read && (win_req_i.word == WordIdxWidth'(RecordWords - 1));
  assign write_word = hold_q && has_room && !win_req_i.valid;
  assign complete = write_word && (write_word_q == WordIdxWidth'(RecordWords - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
      hold_last_q <= 1'b0;
      write_word_q <= '0;
    end else begin
      if (take) begin
        hold_q <= 1'b1;
        hold_last_q <= rec_i.last;
      end else if (complete) begin
        hold_q <= 1'b0;
      end
      if (write_word) write_word_q <= write_word_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) hold_words_q <= record_words_t'(rec_i.record);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      level_q <= '0;
      record_event_o <= 1'b0;
      occ_done_event_o <= 1'b0;
    end else begin
      if (complete) write_ptr_q <= write_ptr_q + 1'b1;
      if (pop) read_ptr_q <= read_ptr_q + 1'b1;
      if (complete && !pop) level_q <= level_q + 1'b1;
      else if (pop && !complete) level_q <= level_q - 1'b1;
      record_event_o   <= complete;
      occ_done_event_o <= complete && hold_last_q;
    end
  end

  // record memory
  logic ram_req;
  logic [RamAddrWidth-1:0] ram_addr;
  logic [WordWidth-1:0] ram_rdata;

  assign ram_req = window_read || write_word;
  assign ram_addr = window_read ? RamAddrWidth'({read_ptr_q, win_req_i.word}) :
                                  RamAddrWidth'({write_ptr_q, write_word_q});

  ff_ram_256x32 u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (!window_read),
      .addr_i (ram_addr),
      .wdata_i(hold_words_q[write_word_q]),
      .rdata_o(ram_rdata)
  );

  // window response one cycle after the request
  logic rsp_valid_q;
  logic rsp_empty_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_empty_q <= 1'b0;
    end else begin
      rsp_valid_q <= win_req_i.valid;
      rsp_empty_q <= win_req_i.valid && (level_q == '0);
    end
  end

  always_comb begin
    win_rsp_o = '0;
    win_rsp_o.valid = rsp_valid_q;
    win_rsp_o.empty = rsp_empty_q;
    if (rsp_valid_q && !rsp_empty_q) win_rsp_o.data = ram_rdata;
  end

  assign level_o = LevelOutWidth'(level_q);
  assign busy_o  = hold_q;

`ifndef SYNTHESIS
  if ($bits(ff_record_t) != RecordBits) begin : g_record_size
    $error("record is %0d bits", $bits(ff_record_t));
  end
  if (FifoRecords * RecordWords > 2 ** RamAddrWidth) begin : g_fifo_size
    $error("fifo does not fit the memory");
  end

  a_level_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) level_q <= (PtrWidth + 1)'(FifoRecords));
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_word |-> has_room);
  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> level_q != '0);
  a_pointers_match_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (level_q == '0 || level_q == (PtrWidth + 1)'(FifoRecords)) |-> write_ptr_q == read_ptr_q);
  a_word_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !hold_q |-> write_word_q == '0);
  a_rec_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_valid_i && !rec_ready_o |=> rec_valid_i && $stable(
      rec_i
  ));
  a_rsp_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) win_req_i.valid |=> win_rsp_o.valid);
  a_event_with_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) occ_done_event_o |-> record_event_o);
`endif

endmodule
