module ff_tb_axis_source
  import ff_pkg::*;
  import ff_tb_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  ff_stamp_t    stamp_i,
    output ff_axis_req_t req_o,
    input  ff_axis_rsp_t rsp_i
);

  int unsigned stall_percent = 0;
  int unsigned max_gap = 4;
  int unsigned next_number;
  int unsigned accepted_beats;
  int unsigned first_beats;
  ff_stamp_t   last_first_stamp;

  // a test may hold the last beat of an occasion back and release it in a cycle of its choice
  bit          hold_last;
  bit          holding;
  bit          release_last;

  initial begin
    req_o = '0;
    next_number = 0;
    accepted_beats = 0;
    first_beats = 0;
    hold_last = 1'b0;
    holding = 1'b0;
    release_last = 1'b0;
  end

  // intake numbering restarts with the block's reset
  always @(negedge rst_ni) begin
    next_number = 0;
  end

  // the stream is driven at the falling edge from what the tasks below post, so that an idle
  // value and the next beat asked for in one cycle never race
  ff_axis_req_t next_req;
  bit           next_pending;

  initial begin
    next_pending = 1'b0;
    forever begin
      @(negedge clk_i);
      if (next_pending) begin
        req_o = next_req;
        next_pending = 1'b0;
      end
    end
  end

  // hold TVALID until the beat is taken; returns right after the accepting edge
  task automatic send_beat(input logic [TdataWidth-1:0] data, input bit user, input bit last);
    if (stall_percent != 0 && $urandom_range(99) < stall_percent) begin
      idle();
      repeat ($urandom_range(max_gap, 1)) @(posedge clk_i);
    end
    next_req = '{tvalid: 1'b1, tdata: data, tuser: user, tlast: last};
    next_pending = 1'b1;
    forever begin
      @(posedge clk_i);
      if (!next_pending && rsp_i.tready && rst_ni) break;
    end
    accepted_beats++;
    if (user) begin
      first_beats++;
      last_first_stamp = stamp_i;
    end
  endtask

  task automatic idle();
    next_req = '0;
    next_pending = 1'b1;
  endtask

  function automatic logic [TdataWidth-1:0] pack(ref llr_in_t llr[$], input int unsigned first);
    logic [TdataWidth-1:0] data;
    for (int lane = 0; lane < BeatLlrs; lane++) begin
      if (first + lane < llr.size()) data[LlrInWidth*lane+:LlrInWidth] = llr[first+lane];
      else data[LlrInWidth*lane+:LlrInWidth] = LlrInWidth'($urandom);
    end
    return data;
  endfunction

  // sends one occasion and fills in what the intake makes of it
  task automatic send(tb_occasion occ);
    int unsigned beats;
    int unsigned whole;
    int unsigned rest;
    beats = (occ.llr.size() + BeatLlrs - 1) / BeatLlrs;
    for (int unsigned b = 0; b < beats; b++) begin
      if (b == beats - 1 && hold_last) begin
        idle();
        holding = 1'b1;
        while (!release_last) @(posedge clk_i);
        holding = 1'b0;
        release_last = 1'b0;
      end
      send_beat(pack(occ.llr, b * BeatLlrs), (b == 0) && !occ.no_first,
                (b == beats - 1) && !occ.no_last);
      if (b == 0 && !occ.no_first) begin
        occ.number = next_number % 256;
        next_number++;
        occ.stamp = last_first_stamp;
        occ.begun = 1'b1;
      end
    end
    whole = (BeatLlrs * beats) / CceLlrs;
    rest = (BeatLlrs * beats) % CceLlrs;
    occ.beats = beats;
    occ.overflow = whole > NumCce || (whole == NumCce && rest != 0);
    occ.num_cce = whole > NumCce ? NumCce : whole;
    occ.partial = rest >= BeatLlrs && whole < NumCce;
    idle();
    occ.sent = 1'b1;
    if (occ.gap_after != 0) repeat (occ.gap_after) @(posedge clk_i);
  endtask

  task automatic send_stray(input int unsigned beats, input bit last);
    llr_in_t noise[$];
    for (int i = 0; i < int'(beats) * BeatLlrs; i++) noise.push_back(LlrInWidth'($urandom));
    for (int unsigned b = 0; b < beats; b++) begin
      send_beat(pack(noise, b * BeatLlrs), 1'b0, last && b == beats - 1);
    end
    idle();
  endtask

endmodule
