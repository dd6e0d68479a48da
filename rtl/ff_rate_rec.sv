module ff_rate_rec
  import ff_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  ff_prep_req_t     prep_req_i,
    input  logic             abort_i,
    output ff_bank_rd_req_t  rd_req_o,
    input  ff_bank_rd_data_t rd_data_i,
    output ff_chan_wr_t      chan_wr_o,
    output logic             done_o
);

  localparam int unsigned ReadWidth = $clog2(CcePairs * 16 + 1);
  localparam int unsigned QuadCountWidth = QuadWidth + 1;
  localparam logic [QuadCountWidth-1:0] QuadStep = QuadCountWidth'(WriteQuads);
  localparam int unsigned NumLevels = 1 << LevelWidth;

  typedef enum logic [2:0] {
    StIdle,
    StRead,
    StDrain,
    StFill,
    StFinish
  } state_e;

  typedef logic [QuadCountWidth-1:0] quad_count_t;

  state_e state_q, state_d;

  // hypothesis fields held for the whole prep
  logic core_q;
  logic set_q;
  logic bank_q;
  rm_mode_e mode_q;
  logic [LogNWidth-1:0] log_n_q;
  logic [EWidth-1:0] e_q;
  quad_count_t quad_limit_q;
  logic [QuadWidth-1:0] quad_mask_q;

  // read side
  logic [ReadWidth-1:0] reads_left_q, reads_left_d;
  ff_bank_rd_req_t rd_req_q, rd_req_d;
  logic [BankReadLatency-1:0] in_flight_q;

  // write side
  quad_count_t quad_q, quad_d;
  logic begin_q;
  ff_chan_wr_t chan_wr_q, chan_wr_d;
  logic done_q, done_d;

  // nine reads per CCE, a table over the level to keep the product off the request path
  function automatic logic [NumLevels-1:0][ReadWidth-1:0] read_counts();
    logic [NumLevels-1:0][ReadWidth-1:0] counts;
    for (int unsigned l = 0; l < NumLevels; l++) begin
      counts[l] = (ReadWidth'(l) << 3) + ReadWidth'(l);
    end
    return counts;
  endfunction

  localparam logic [NumLevels-1:0][ReadWidth-1:0] ReadCounts = read_counts();

  // hypothesis decode
  logic unused_fields;
  logic [LogNWidth-1:0] log_n;
  logic [BankAddrWidth-1:0] base_addr;
  logic [ReadWidth-1:0] num_reads;
  logic [EWidth-1:0] code_len;
  quad_count_t quad_limit;
  quad_count_t quad_start;

  assign unused_fields = ^{prep_req_i.k, prep_req_i.a, prep_req_i.dec_mode};
  assign log_n = prep_req_i.log_n;
  assign base_addr = (BankAddrWidth'(prep_req_i.start_cce) << 3) +
      BankAddrWidth'(prep_req_i.start_cce);
  assign num_reads = ReadCounts[prep_req_i.level];
  assign code_len = EWidth'(1) << log_n;
  assign quad_limit = quad_count_t'(code_len >> 2);

  // the first write quad is set in the cycle after the request, from the held fields, to keep
  // the subtraction off the request path; the first data come two cycles later
  assign quad_start = (mode_q == RmPuncturing) ?
      quad_count_t'(((EWidth'(1) << log_n_q) - e_q) >> 2) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_q <= 1'b0;
      set_q <= 1'b0;
      bank_q <= 1'b0;
      mode_q <= RmRepetition;
      log_n_q <= '0;
      e_q <= '0;
      quad_limit_q <= '0;
      quad_mask_q <= '0;
    end else if (state_q == StIdle && prep_req_i.valid) begin
      core_q <= prep_req_i.core;
      set_q <= prep_req_i.set;
      bank_q <= prep_req_i.bank;
      mode_q <= prep_req_i.mode;
      log_n_q <= log_n;
      e_q <= prep_req_i.e;
      quad_limit_q <= quad_limit;
      quad_mask_q <= QuadWidth'(quad_limit - 1'b1);
    end
  end

  // sequencing
  logic data_valid;
  logic fill_last;

  assign data_valid = in_flight_q[BankReadLatency-1];
  assign fill_last  = (quad_q + QuadStep) >= quad_limit_q;

  always_comb begin
    state_d = state_q;
    reads_left_d = reads_left_q;
    rd_req_d = '0;
    rd_req_d.bank = bank_q;
    rd_req_d.addr = rd_req_q.addr;
    done_d = 1'b0;
    unique case (state_q)
      StIdle: begin
        if (prep_req_i.valid) begin
          state_d = StRead;
          reads_left_d = num_reads - 1'b1;
          rd_req_d.valid = 1'b1;
          rd_req_d.bank = prep_req_i.bank;
          rd_req_d.addr = base_addr;
        end
      end
      StRead: begin
        if (reads_left_q != '0) begin
          reads_left_d   = reads_left_q - 1'b1;
          rd_req_d.valid = 1'b1;
          rd_req_d.addr  = rd_req_q.addr + 1'b1;
        end else begin
          state_d = StDrain;
        end
      end
      StDrain: begin
        if (in_flight_q == '0 && !rd_req_q.valid) begin
          if (mode_q == RmShortening) begin
            state_d = StFill;
          end else begin
            state_d = StIdle;
            done_d  = 1'b1;
          end
        end
      end
      StFill: begin
        if (fill_last) begin
          state_d = StFinish;
        end
      end
      StFinish: begin
        state_d = StIdle;
        done_d  = 1'b1;
      end
      default: state_d = StIdle;
    endcase
    if (abort_i) begin
      state_d = StIdle;
      rd_req_d.valid = 1'b0;
      done_d = 1'b0;
    end
  end

  // channel writes
  always_comb begin
    quad_d = quad_q;
    chan_wr_d = '0;
    chan_wr_d.core = core_q;
    chan_wr_d.set = set_q;
    if (begin_q) begin
      quad_d = quad_start;
    end
    if (state_q == StIdle && prep_req_i.valid) begin
      quad_d = '0;
      chan_wr_d.valid = 1'b1;
      chan_wr_d.core = prep_req_i.core;
      chan_wr_d.set = prep_req_i.set;
      chan_wr_d.init = 1'b1;
    end else if (data_valid) begin
      chan_wr_d.valid = 1'b1;
      chan_wr_d.accumulate = (mode_q == RmRepetition);
      chan_wr_d.quad_en = '1;
      for (int q = 0; q < WriteQuads; q++) begin
        chan_wr_d.quad[q] = QuadWidth'(quad_q + quad_count_t'(q)) & quad_mask_q;
      end
      for (int i = 0; i < PairLlrs; i++) begin
        chan_wr_d.llr[i] = llr_t'(rd_data_i[i]);
      end
      quad_d = quad_q + QuadStep;
      if (mode_q == RmRepetition) begin
        quad_d = {1'b0, QuadWidth'(quad_d) & quad_mask_q};
      end
    end else if (state_q == StFill) begin
      // shortened positions are filled after the received ones
      chan_wr_d.valid = 1'b1;
      for (int q = 0; q < WriteQuads; q++) begin
        chan_wr_d.quad_en[q] = (quad_q + quad_count_t'(q)) < quad_limit_q;
        chan_wr_d.quad[q] = QuadWidth'(quad_q + quad_count_t'(q));
      end
      for (int i = 0; i < PairLlrs; i++) begin
        chan_wr_d.llr[i] = llr_t'(LlrMax);
      end
      quad_d = quad_q + QuadStep;
    end
    if (abort_i) begin
      chan_wr_d.valid = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      reads_left_q <= '0;
      rd_req_q <= '0;
      in_flight_q <= '0;
      quad_q <= '0;
      begin_q <= 1'b0;
      chan_wr_q <= '0;
      done_q <= 1'b0;
    end else begin
      state_q <= state_d;
      reads_left_q <= reads_left_d;
      rd_req_q <= rd_req_d;
      in_flight_q <= abort_i ? '0 : {in_flight_q[BankReadLatency-2:0], rd_req_q.valid};
      quad_q <= quad_d;
      begin_q <= state_q == StIdle && prep_req_i.valid;
      chan_wr_q <= chan_wr_d;
      done_q <= done_d;
    end
  end

  // the registered outputs of the cycle before an abort are dropped in the abort cycle itself
  always_comb begin
    rd_req_o = rd_req_q;
    rd_req_o.valid = rd_req_q.valid && !abort_i;
    chan_wr_o = chan_wr_q;
    chan_wr_o.valid = chan_wr_q.valid && !abort_i;
  end

  assign done_o = done_q && !abort_i;

`ifndef SYNTHESIS
  logic [7:0] elapsed_q;
  logic [7:0] budget_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elapsed_q <= '0;
      budget_q  <= '0;
    end else if (state_q == StIdle && prep_req_i.valid) begin
      elapsed_q <= 8'd1;
      budget_q  <= 8'(prep_cycles(prep_req_i.level) - 1);
    end else if (state_q != StIdle) begin
      elapsed_q <= elapsed_q + 1'b1;
    end
  end

  prep_only_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prep_req_i.valid |-> state_q == StIdle);

  prep_fields_legal_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prep_req_i.valid |-> level_ok(
      prep_req_i.level
  ) && prep_req_i.e[1:0] == 2'b00 &&
      prep_req_i.mode inside {RmRepetition, RmPuncturing, RmShortening});

  reads_consecutive_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_req_o.valid && $past(
      rd_req_o.valid
  ) |-> rd_req_o.addr == $past(
      rd_req_o.addr
  ) + 1'b1 && rd_req_o.bank == $past(
      rd_req_o.bank
  ));

  reads_only_while_reading_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_o.valid |-> state_q inside {StRead, StDrain});

  data_only_when_requested_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      data_valid |-> state_q inside {StRead, StDrain});

  init_writes_no_quad_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chan_wr_o.valid && chan_wr_o.init |-> chan_wr_o.quad_en == '0 && !chan_wr_o.accumulate);

  state_legal_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q inside {StIdle, StRead, StDrain, StFill, StFinish});

  done_is_pulse_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |=> !done_o);

  done_after_all_reads_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_o |-> reads_left_q == '0 && in_flight_q == '0 && !chan_wr_o.valid);

  done_within_budget_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q != StIdle |-> elapsed_q < budget_q);

  done_in_time_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> elapsed_q <= budget_q);

  quad_set_before_data_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      begin_q |-> state_q == StRead && !data_valid);

  no_prep_at_abort_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_i |-> !prep_req_i.valid);

  idle_after_abort_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      abort_i |=> state_q == StIdle && in_flight_q == '0 && !rd_req_q.valid && !chan_wr_q.valid &&
      !done_q);

  writes_only_while_busy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chan_wr_o.valid |-> state_q != StIdle);
`endif

endmodule
