module ff_llr_buf_props
  import ff_pkg::*;
(
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 tvalid,
    input logic                                 tuser,
    input logic                                 tlast,
    input logic                                 tready,
    input ff_bank_info_t                        full_o,
    input logic                                 take_i,
    input ff_bank_release_t                     release_i,
    input logic             [NumBanks-1:0][1:0] bank_state_o,
    input logic             [OccWidth-1:0]      next_occasion_o,

    // intake state, bank occasions and macro write enables
    input logic [         1:0]               intake_state,
    input logic                              intake_fill_bank,
    input logic [OccWidth-1:0]               intake_hold_occ,
    input logic                              intake_hold_last,
    input logic [NumBanks-1:0][OccWidth-1:0] bank_occasion,
    input logic                              take_bank,
    input logic [NumBanks-1:0]               bank_write
);

  // bank state codes of the specification
  localparam logic [1:0] BankFree = 2'd0;
  localparam logic [1:0] BankFilling = 2'd1;
  localparam logic [1:0] BankFull = 2'd2;
  localparam logic [1:0] BankOwned = 2'd3;

  // intake state codes of the design
  localparam logic [1:0] IntakeOutside = 2'd0;
  localparam logic [1:0] IntakeFilling = 2'd1;
  localparam logic [1:0] IntakeHolding = 2'd2;

  typedef logic [OccWidth-1:0] occ_t;

  // banks and intake by the rules of the specification
  logic [1:0] intake_q, intake_d;
  logic [NumBanks-1:0][1:0] state_q, state_d;
  occ_t [NumBanks-1:0] occ_q, occ_d;
  occ_t next_q, next_d;
  logic fill_bank_q, fill_bank_d;
  occ_t hold_occ_q, hold_occ_d;
  logic hold_last_q, hold_last_d;
  logic take_bank_q;
  logic awake_q;

  logic accept;
  logic opening;
  occ_t open_occ;
  logic open_last;
  logic [NumBanks-1:0] release_hit;
  logic taking;

  assign accept = tvalid && tready;
  assign taking = take_i && state_q[take_bank_q] == BankFull;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      release_hit[b] = release_i.valid && release_i.bank == 1'(b) &&
          state_q[b] == BankOwned && occ_q[b] == release_i.occasion;
    end
  end

  always_comb begin
    intake_d = intake_q;
    state_d = state_q;
    occ_d = occ_q;
    next_d = next_q;
    fill_bank_d = fill_bank_q;
    hold_occ_d = hold_occ_q;
    hold_last_d = hold_last_q;
    opening = 1'b0;
    open_occ = next_q;
    open_last = tlast;

    unique case (intake_q)
      IntakeOutside: begin
        if (accept && tuser) begin
          opening = 1'b1;
          next_d  = next_q + 1'b1;
        end
      end
      IntakeFilling: begin
        if (accept && tuser) begin
          state_d[fill_bank_q] = BankFull;
          hold_occ_d = next_q;
          hold_last_d = tlast;
          next_d = next_q + 1'b1;
          intake_d = IntakeHolding;
        end else if (accept && tlast) begin
          state_d[fill_bank_q] = BankFull;
          intake_d = IntakeOutside;
        end
      end
      default: begin
        if (state_q[hold_occ_q[0]] == BankFree) begin
          opening   = 1'b1;
          open_occ  = hold_occ_q;
          open_last = hold_last_q;
        end
      end
    endcase

    // occasion k goes to bank k mod 2
    if (opening) begin
      state_d[open_occ[0]] = open_last ? BankFull : BankFilling;
      occ_d[open_occ[0]] = open_occ;
      fill_bank_d = open_occ[0];
      intake_d = open_last ? IntakeOutside : IntakeFilling;
    end

    if (taking) state_d[take_bank_q] = BankOwned;
    for (int b = 0; b < NumBanks; b++) begin
      if (release_hit[b]) state_d[b] = BankFree;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      intake_q <= IntakeOutside;
      state_q <= '{default: BankFree};
      occ_q <= '0;
      next_q <= '0;
      fill_bank_q <= 1'b0;
      hold_occ_q <= '0;
      hold_last_q <= 1'b0;
      take_bank_q <= 1'b0;
      awake_q <= 1'b0;
    end else begin
      intake_q <= intake_d;
      state_q <= state_d;
      occ_q <= occ_d;
      next_q <= next_d;
      fill_bank_q <= fill_bank_d;
      hold_occ_q <= hold_occ_d;
      hold_last_q <= hold_last_d;
      awake_q <= 1'b1;
      if (taking) take_bank_q <= ~take_bank_q;
    end
  end

  // ownership history of every bank
  logic [NumBanks-1:0] owned_q;
  logic [NumBanks-1:0] released_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
      released_q <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        owned_q[b] <= state_q[b] == BankOwned;
        released_q[b] <= release_hit[b];
      end
    end
  end

  // scheduler side: a take needs the next bank full and the last occasion's bank released, at
  // the latest in the same cycle
  logic owner_left;

  always_comb begin
    owner_left = 1'b1;
    for (int b = 0; b < NumBanks; b++) begin
      if (state_q[b] == BankOwned && !release_hit[b]) owner_left = 1'b0;
    end
  end

  m_take_full :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !take_i || state_q[take_bank_q] == BankFull);
  m_take_after_release :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !take_i || owner_left);

  // bank states and the next full bank
  logic banks_match;

  always_comb begin
    banks_match = 1'b1;
    for (int b = 0; b < NumBanks; b++) begin
      if (bank_state_o[b] != state_q[b]) banks_match = 1'b0;
      if (state_q[b] != BankFree && bank_occasion[b] != occ_q[b]) banks_match = 1'b0;
    end
  end

  a_bank_states :
  assert property (@(posedge clk_i) disable iff (!rst_ni) banks_match);
  a_full_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      full_o.valid == (state_q[take_bank_q] == BankFull) && full_o.bank == take_bank_q &&
      (!full_o.valid || full_o.occasion == occ_q[take_bank_q]));

  // one owner, kept until its one release
  a_one_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(bank_state_o[0] == BankOwned && bank_state_o[1] == BankOwned));
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    a_owned_until_release :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !owned_q[b] || released_q[b] || bank_state_o[b] == BankOwned);
    a_release_frees :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !released_q[b] || bank_state_o[b] == BankFree);
    a_no_write_owned :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !bank_write[b] || bank_state_o[b] inside {BankFilling, BankFull});
  end

  // TREADY by the intake rules
  logic ready_allowed;

  assign ready_allowed = intake_q == IntakeFilling ||
      (intake_q == IntakeOutside && state_q[next_q[0]] == BankFree);

  a_ready_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !tready || ready_allowed);
  a_ready_rises :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !awake_q || !ready_allowed || tready);
  a_hold_blocks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) intake_q != IntakeHolding || !tready);
  a_first_cycle_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni) awake_q || !tready);

  // intake state against the rules, which makes the proof inductive
  a_intake_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      intake_state == intake_q && next_occasion_o == next_q && take_bank == take_bank_q &&
      (intake_q != IntakeFilling || intake_fill_bank == fill_bank_q) &&
      (intake_q != IntakeHolding || (intake_hold_occ == hold_occ_q &&
      intake_hold_last == hold_last_q)));

  // consistency of the rules' own state
  logic model_sound;

  always_comb begin
    model_sound = intake_q != 2'd3;
    for (int b = 0; b < NumBanks; b++) begin
      if (state_q[b] != BankFree && occ_q[b][0] != 1'(b)) model_sound = 1'b0;
      if ((state_q[b] == BankFilling) != (intake_q == IntakeFilling && fill_bank_q == 1'(b))) begin
        model_sound = 1'b0;
      end
    end
    if (intake_q == IntakeFilling && occ_q[fill_bank_q] != next_q - 1'b1) model_sound = 1'b0;
    if (intake_q == IntakeHolding && hold_occ_q != next_q - 1'b1) model_sound = 1'b0;
  end

  a_model_sound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) model_sound);

  logic both_taken;

  assign both_taken = state_q[0] inside {BankFull, BankOwned} &&
      state_q[1] inside {BankFull, BankOwned};

  c_hold_both_taken :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      intake_q == IntakeHolding && both_taken && tvalid);
  c_hold_opens :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      intake_q == IntakeHolding && opening && next_q != '0 && occ_q[!hold_occ_q[0]] != '0);
  c_foreign_release :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      release_i.valid && state_q[release_i.bank] == BankOwned && !(|release_hit));
  c_take_and_release :
  cover property (@(posedge clk_i) disable iff (!rst_ni) taking && |release_hit);
  c_write_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |(bank_write & {
      state_q[1] == BankFull, state_q[0] == BankFull
  }));

endmodule

bind ff_llr_buf ff_llr_buf_props u_llr_buf_props (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .tvalid          (llr_req_i.tvalid),
    .tuser           (llr_req_i.tuser),
    .tlast           (llr_req_i.tlast),
    .tready          (llr_rsp_o.tready),
    .full_o          (full_o),
    .take_i          (take_i),
    .release_i       (release_i),
    .bank_state_o    (bank_state_o),
    .next_occasion_o (next_occasion_o),
    .intake_state    (intake_q),
    .intake_fill_bank(fill_bank_q),
    .intake_hold_occ (hold_occ_q),
    .intake_hold_last(hold_last_q),
    .bank_occasion   ({bank_q[1].occasion, bank_q[0].occasion}),
    .take_bank       (take_bank_q),
    .bank_write      (ram_we)
);
