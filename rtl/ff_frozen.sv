module ff_frozen
  import ff_pkg::*;
  import ff_tables_pkg::*;
  import ff_frozen_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  ff_prep_req_t                prep_req_i,
    input  logic                        abort_i,
    output ff_setup_wr_t                setup_wr_o,
    output logic                        done_o,
    output logic         [LenWidth-1:0] l_full_o
);

  // the partner frozen set of N = 512 belongs to the other rate-matching case
  localparam int unsigned LogNJoint = 9;
  localparam logic [EWidth-1:0] PuncturedE = EWidth'(4 * CceLlrs);
  localparam logic [EWidth-1:0] RepeatedE = EWidth'(8 * CceLlrs);

  typedef enum logic [2:0] {
    StIdle,
    StRun,
    StMask,
    StLength,
    StFinish
  } state_e;

  state_e state_q, state_d;
  logic accept;
  logic unused_fields;

  assign unused_fields = ^{prep_req_i.bank, prep_req_i.start_cce, prep_req_i.level};

  assign accept = (state_q == StIdle) && prep_req_i.valid;

  // hypothesis fields, then the derived bounds a cycle later
  logic core_q;
  logic set_q;
  logic [LogNWidth-1:0] log_n_q;
  logic [EWidth-1:0] e_q;
  rm_mode_e mode_q;
  logic [KWidth-1:0] k_q;
  logic [AWidth-1:0] a_q;
  mode_e dec_mode_q;
  logic derive_q;
  logic [CrcLen-1:0] crc_ones_q;
  logic joint_q;
  prefreeze_t [ScanSets-1:0] bounds_q;
  logic start_q;

  prefreeze_t [ScanSets-1:0] bounds;
  logic joint;

  always_comb begin
    joint = (log_n_q == LogNWidth'(LogNJoint));
    bounds[0] = prefreeze_bounds(log_n_q, e_q, mode_q);
    bounds[1] = bounds[0];
    if (joint) begin
      bounds[1] = (mode_q == RmRepetition) ?
          prefreeze_bounds(LogNWidth'(LogNJoint), PuncturedE, RmPuncturing) :
          prefreeze_bounds(LogNWidth'(LogNJoint), RepeatedE, RmRepetition);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_q <= 1'b0;
      set_q <= 1'b0;
      log_n_q <= '0;
      e_q <= '0;
      mode_q <= RmRepetition;
      k_q <= '0;
      a_q <= '0;
      dec_mode_q <= ModeFlip;
    end else if (accept) begin
      core_q <= prep_req_i.core;
      set_q <= prep_req_i.set;
      log_n_q <= prep_req_i.log_n;
      e_q <= prep_req_i.e;
      mode_q <= prep_req_i.mode;
      k_q <= prep_req_i.k;
      a_q <= prep_req_i.a;
      dec_mode_q <= prep_req_i.dec_mode;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      derive_q <= 1'b0;
      crc_ones_q <= '0;
      joint_q <= 1'b0;
      bounds_q <= '0;
      start_q <= 1'b0;
    end else begin
      derive_q <= accept;
      start_q  <= derive_q && !abort_i;
      if (derive_q) begin
        crc_ones_q <= (a_q <= AWidth'(AMax)) ? FF_CRC_ONES[a_q] : '0;
        joint_q <= joint;
        bounds_q <= bounds;
      end
    end
  end

  // reliability scan and interleaver filter run side by side
  logic scan_done;
  rank_t [ScanSets-1:0] threshold;
  logic [ScanSets-1:0] found;

  ff_frozen_scan u_scan (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (start_q),
      .abort_i    (abort_i),
      .log_n_i    (log_n_q),
      .k_i        (k_q),
      .bounds_i   (bounds_q),
      .done_o     (scan_done),
      .threshold_o(threshold),
      .found_o    (found)
  );

  logic role_valid;
  logic [SetupIdxWidth-1:0] role_index;
  logic [SetupDataWidth-1:0] role_word;
  logic roles_done;

  ff_frozen_roles u_roles (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start_q),
      .abort_i     (abort_i),
      .k_i         (k_q),
      .word_valid_o(role_valid),
      .word_index_o(role_index),
      .word_o      (role_word),
      .done_o      (roles_done)
  );

  // mask words once both are through
  logic scan_seen_q;
  logic roles_seen_q;
  logic mask_start;
  logic mask_valid;
  setup_field_e mask_field;
  logic [SetupIdxWidth-1:0] mask_index;
  logic [SetupDataWidth-1:0] mask_word;
  logic mask_done;

  assign mask_start = (state_q == StRun) && (scan_seen_q || scan_done) &&
      (roles_seen_q || roles_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_seen_q  <= 1'b0;
      roles_seen_q <= 1'b0;
    end else if (accept || mask_start) begin
      scan_seen_q  <= 1'b0;
      roles_seen_q <= 1'b0;
    end else begin
      scan_seen_q  <= scan_seen_q || scan_done;
      roles_seen_q <= roles_seen_q || roles_done;
    end
  end

  ff_frozen_mask u_mask (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (mask_start),
      .abort_i     (abort_i),
      .log_n_i     (log_n_q),
      .bounds_i    (bounds_q),
      .threshold_i (threshold),
      .joint_i     (joint_q),
      .word_valid_o(mask_valid),
      .word_field_o(mask_field),
      .word_index_o(mask_index),
      .word_o      (mask_word),
      .done_o      (mask_done)
  );

  // full attempt length from the schedule words
  logic sched_valid;
  logic length_valid;
  logic length_seen_q;
  logic [LenWidth-1:0] l_full;

  assign sched_valid = mask_valid && (mask_field == SetupSched);

  ff_frozen_len u_len (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start_q),
      .abort_i     (abort_i),
      .log_n_i     (log_n_q),
      .list_i      (dec_mode_q == ModeList),
      .word_valid_i(sched_valid),
      .word_index_i(mask_index[MaskWordWidth-1:0]),
      .word_i      (mask_word),
      .valid_o     (length_valid),
      .l_full_o    (l_full)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      length_seen_q <= 1'b0;
    end else if (accept) begin
      length_seen_q <= 1'b0;
    end else if (length_valid) begin
      length_seen_q <= 1'b1;
    end
  end

  // setup write port
  ff_setup_wr_t setup_wr_q, setup_wr_d;
  ff_setup_param_t param;
  logic done_q, done_d;

  always_comb begin
    param = '0;
    param.dec_mode = dec_mode_q;
    param.l_full = l_full;
    param.crc_ones = crc_ones_q;
    param.a = a_q;
    param.k = AWidth'(k_q);
    param.log_n = log_n_q;
  end

  always_comb begin
    state_d = state_q;
    done_d = 1'b0;
    setup_wr_d = '0;
    setup_wr_d.core = core_q;
    setup_wr_d.set = set_q;
    unique case (state_q)
      StIdle: begin
        if (prep_req_i.valid) begin
          state_d = StRun;
        end
      end
      StRun: begin
        if (role_valid) begin
          setup_wr_d.valid = 1'b1;
          setup_wr_d.field = SetupRole;
          setup_wr_d.index = role_index;
          setup_wr_d.data  = role_word;
        end
        if (mask_start) begin
          state_d = StMask;
        end
      end
      StMask: begin
        if (mask_valid) begin
          setup_wr_d.valid = 1'b1;
          setup_wr_d.field = mask_field;
          setup_wr_d.index = mask_index;
          setup_wr_d.data  = mask_word;
        end
        if (mask_done) begin
          state_d = StLength;
        end
      end
      StLength: begin
        if (length_seen_q) begin
          setup_wr_d.valid = 1'b1;
          setup_wr_d.field = SetupParam;
          setup_wr_d.index = '0;
          setup_wr_d.data = SetupDataWidth'(param);
          state_d = StFinish;
        end
      end
      StFinish: begin
        done_d  = 1'b1;
        state_d = StIdle;
      end
      default: state_d = StIdle;
    endcase
    if (abort_i) begin
      state_d = StIdle;
      setup_wr_d.valid = 1'b0;
      done_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      setup_wr_q <= '0;
      done_q <= 1'b0;
    end else begin
      state_q <= state_d;
      setup_wr_q <= setup_wr_d;
      done_q <= done_d;
    end
  end

  // the registered outputs of the cycle before an abort are dropped in the abort cycle itself
  always_comb begin
    setup_wr_o = setup_wr_q;
    setup_wr_o.valid = setup_wr_q.valid && !abort_i;
  end

  assign done_o   = done_q && !abort_i;
  assign l_full_o = l_full;

`ifndef SYNTHESIS
  logic [7:0] elapsed_q;
  logic unused_found;

  assign unused_found = ^found;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elapsed_q <= '0;
    end else if (accept) begin
      elapsed_q <= 8'd1;
    end else if (state_q != StIdle) begin
      elapsed_q <= elapsed_q + 1'b1;
    end
  end

  logic [BitIdxWidth:0] info_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_count_q <= '0;
    end else if (accept) begin
      info_count_q <= '0;
    end else if (setup_wr_o.valid && setup_wr_o.field == SetupFrozen) begin
      info_count_q <= info_count_q + (BitIdxWidth + 1)'($countones(~setup_wr_o.data));
    end
  end

  // the list length ends at the last leaf outside the schedule mask, which must be the last
  // information or CRC bit
  function automatic int last_clear(logic [SetupDataWidth-1:0] word);
    for (int j = SetupDataWidth - 1; j >= 0; j--) begin
      if (!word[j]) return j;
    end
    return -1;
  endfunction

  int last_info_q;
  int last_listed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_info_q   <= -1;
      last_listed_q <= -1;
    end else if (accept) begin
      last_info_q   <= -1;
      last_listed_q <= -1;
    end else if (setup_wr_o.valid && last_clear(setup_wr_o.data) >= 0) begin
      if (setup_wr_o.field == SetupFrozen) begin
        last_info_q <= MaskLanes * int'(setup_wr_o.index) + last_clear(setup_wr_o.data);
      end else if (setup_wr_o.field == SetupSched) begin
        last_listed_q <= MaskLanes * int'(setup_wr_o.index) + last_clear(setup_wr_o.data);
      end
    end
  end

  last_info_listed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> last_info_q == last_listed_q);

  prep_only_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prep_req_i.valid |-> state_q == StIdle);

  prep_case_consistent_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prep_req_i.valid |-> prep_req_i.a <= AWidth'(AMax) &&
      KWidth'(prep_req_i.a) + KWidth'(CrcLen) == prep_req_i.k &&
      ((prep_req_i.mode == RmRepetition) == (12'(prep_req_i.e) >= (12'd1 << prep_req_i.log_n))) &&
      (prep_req_i.mode != RmPuncturing || 16 * int'(prep_req_i.k) <= 7 * int'(prep_req_i.e)));

  no_prep_at_abort_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_i |-> !prep_req_i.valid);

  idle_after_abort_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      abort_i |=> state_q == StIdle && !derive_q && !start_q && !setup_wr_q.valid && !done_q &&
      !role_valid && !mask_valid && !length_valid && !scan_done);

  one_scan_done_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scan_done |-> state_q == StRun && !scan_seen_q);

  one_roles_done_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      roles_done |-> state_q == StRun && !roles_seen_q);

  one_length_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      length_valid |-> state_q inside {StMask, StLength} && !length_seen_q);

  no_role_write_outside_run_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) role_valid |-> state_q == StRun);

  no_mask_write_outside_mask_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mask_valid |-> state_q == StMask);

  state_legal_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q inside {StIdle, StRun, StMask, StLength, StFinish});

  done_is_pulse_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |=> !done_o);

  done_in_time_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_o |-> elapsed_q <= 8'(PrepFloorCycles + PrepTailCycles - 1));

  threshold_found_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> &found);

  k_information_bits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_o |-> info_count_q == (BitIdxWidth + 1)'(k_q));
`endif

endmodule
