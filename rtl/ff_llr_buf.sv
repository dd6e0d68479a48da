module ff_llr_buf
  import ff_pkg::*;
#(
    parameter type axis_req_t = ff_axis_req_t,
    parameter type axis_rsp_t = ff_axis_rsp_t
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  axis_req_t                            llr_req_i,
    output axis_rsp_t                            llr_rsp_o,
    input  ff_stamp_t                            stamp_i,
    output ff_bank_info_t                        full_o,
    input  logic                                 take_i,
    input  ff_bank_release_t                     release_i,
    input  ff_bank_rd_req_t                      rd_req_i,
    output ff_bank_rd_data_t                     rd_data_o,
    output logic             [NumBanks-1:0][1:0] bank_state_o,
    output logic             [OccWidth-1:0]      next_occasion_o,
    output logic             [         3:0]      err_o
);

  localparam int unsigned RamAddrWidth = 11;
  localparam int unsigned RamDataWidth = 39;
  localparam int unsigned WordBits = WordLlrs * LlrInWidth;
  localparam int unsigned ResidueLlrs = BeatLlrs;
  localparam int unsigned PosWidth = $clog2(CceLlrs);

  typedef enum logic [1:0] {
    BankFree    = 2'd0,
    BankFilling = 2'd1,
    BankFull    = 2'd2,
    BankOwned   = 2'd3
  } bank_state_e;

  typedef enum logic [1:0] {
    IntakeOutside,
    IntakeFilling,
    IntakeHolding
  } intake_state_e;

  typedef enum logic [1:0] {
    PhaseEmpty,
    PhaseEight,
    PhaseFour
  } gear_phase_e;

  typedef enum int unsigned {
    ErrPartial  = 0,
    ErrOverflow = 1,
    ErrMarker   = 2,
    ErrStray    = 3
  } stream_err_e;

  typedef struct packed {
    bank_state_e         state;
    logic [OccWidth-1:0] occasion;
    logic [CceWidth-1:0] num_cce;
    ff_stamp_t           stamp;
  } bank_t;

  typedef llr_in_t [BeatLlrs-1:0] beat_t;

  // intake and bank state
  intake_state_e intake_q, intake_d;
  bank_t [NumBanks-1:0] bank_q, bank_d;
  logic [OccWidth-1:0] next_occ_q, next_occ_d;
  logic take_bank_q;
  logic tready_q, tready_d;

  // occasion fill counters
  logic fill_bank_q, fill_bank_d;
  logic [CceWidth-1:0] cce_q, cce_d;
  logic [PosWidth-1:0] pos_q, pos_d;
  logic overflow_seen_q, overflow_seen_d;

  // held first beat
  beat_t hold_data_q;
  logic hold_last_q;
  logic [OccWidth-1:0] hold_occ_q;
  ff_stamp_t hold_stamp_q;
  logic hold_load;

  // gearbox
  gear_phase_e phase_q, phase_d;
  llr_in_t [ResidueLlrs-1:0] residue_q, residue_d;
  logic [BankAddrWidth-1:0] pair_addr_q, pair_addr_d;
  logic pair_write;
  ff_bank_rd_data_t pair_data;

  logic [3:0] err_d;

  // beat source and its role this cycle
  logic accept;
  logic open_beat;
  logic fill_beat;
  beat_t beat_data;
  logic beat_last;
  logic beat_store;

  assign accept = llr_req_i.tvalid && tready_q;

  always_comb begin
    beat_data = llr_req_i.tdata;
    beat_last = llr_req_i.tlast;
    open_beat = 1'b0;
    fill_beat = 1'b0;
    hold_load = 1'b0;
    unique case (intake_q)
      IntakeOutside: open_beat = accept && llr_req_i.tuser;
      IntakeFilling: begin
        fill_beat = accept && !llr_req_i.tuser;
        hold_load = accept && llr_req_i.tuser;
      end
      IntakeHolding: begin
        beat_data = hold_data_q;
        beat_last = hold_last_q;
        open_beat = bank_q[hold_occ_q[0]].state == BankFree;
      end
      default: ;
    endcase
  end

  // counters after this beat
  logic [CceWidth-1:0] cce_base;
  logic [PosWidth-1:0] pos_base;
  logic [PosWidth:0] pos_sum;
  logic [CceWidth-1:0] cce_after;
  logic [PosWidth-1:0] pos_after;
  logic room;

  assign cce_base = open_beat ? '0 : cce_q;
  assign pos_base = open_beat ? '0 : pos_q;
  assign room = cce_base < CceWidth'(NumCce);
  assign beat_store = (open_beat || fill_beat) && room;
  assign pos_sum = {1'b0, pos_base} + (PosWidth + 1)'(BeatLlrs);

  always_comb begin
    cce_after = cce_base;
    pos_after = pos_base;
    if (beat_store) begin
      if (pos_sum >= (PosWidth + 1)'(CceLlrs)) begin
        cce_after = cce_base + 1'b1;
        pos_after = PosWidth'(pos_sum - (PosWidth + 1)'(CceLlrs));
      end else begin
        pos_after = PosWidth'(pos_sum);
      end
    end
  end

  // intake control
  logic close_now;
  logic close_partial;
  logic [CceWidth-1:0] close_cce;
  logic close_bank;
  logic open_bank;
  logic [OccWidth-1:0] open_occ;
  ff_stamp_t open_stamp;

  always_comb begin
    intake_d = intake_q;
    next_occ_d = next_occ_q;
    fill_bank_d = fill_bank_q;
    cce_d = cce_q;
    pos_d = pos_q;
    overflow_seen_d = overflow_seen_q;
    close_now = 1'b0;
    close_partial = 1'b0;
    close_cce = cce_q;
    close_bank = fill_bank_q;
    err_d = '0;

    open_bank = next_occ_q[0];
    open_occ = next_occ_q;
    open_stamp = stamp_i;
    if (intake_q == IntakeHolding) begin
      open_bank  = hold_occ_q[0];
      open_occ   = hold_occ_q;
      open_stamp = hold_stamp_q;
    end

    if (intake_q == IntakeOutside && accept && !llr_req_i.tuser) begin
      err_d[ErrStray] = 1'b1;
    end

    if (open_beat) begin
      fill_bank_d = open_bank;
      overflow_seen_d = 1'b0;
      intake_d = IntakeFilling;
      if (intake_q == IntakeOutside) next_occ_d = next_occ_q + 1'b1;
    end

    if (open_beat || fill_beat) begin
      cce_d = cce_after;
      pos_d = pos_after;
      if (!room && !overflow_seen_q) begin
        err_d[ErrOverflow] = 1'b1;
        overflow_seen_d = 1'b1;
      end
      if (beat_last) begin
        close_now = 1'b1;
        close_cce = cce_after;
        close_bank = open_beat ? open_bank : fill_bank_q;
        close_partial = (pos_after >= PosWidth'(BeatLlrs)) && (cce_after < CceWidth'(NumCce));
        intake_d = IntakeOutside;
      end
    end

    if (hold_load) begin
      close_now = 1'b1;
      close_partial = (pos_q >= PosWidth'(BeatLlrs)) && (cce_q < CceWidth'(NumCce));
      err_d[ErrMarker] = 1'b1;
      next_occ_d = next_occ_q + 1'b1;
      intake_d = IntakeHolding;
    end

    if (close_partial) err_d[ErrPartial] = 1'b1;
  end

  // bank states
  always_comb begin
    bank_d = bank_q;
    for (int b = 0; b < NumBanks; b++) begin
      if (open_beat && open_bank == 1'(b)) begin
        bank_d[b].state = BankFilling;
        bank_d[b].occasion = open_occ;
        bank_d[b].stamp = open_stamp;
        bank_d[b].num_cce = '0;
      end
      if (close_now && close_bank == 1'(b)) begin
        bank_d[b].state   = BankFull;
        bank_d[b].num_cce = close_cce;
      end
      if (take_i && take_bank_q == 1'(b) && bank_q[b].state == BankFull) begin
        bank_d[b].state = BankOwned;
      end
      if (release_i.valid && release_i.bank == 1'(b) && bank_q[b].state == BankOwned &&
          bank_q[b].occasion == release_i.occasion) begin
        bank_d[b].state = BankFree;
      end
    end
  end

  // registered ready
  always_comb begin
    unique case (intake_d)
      IntakeFilling: tready_d = 1'b1;
      IntakeHolding: tready_d = 1'b0;
      default:       tready_d = bank_d[next_occ_d[0]].state == BankFree;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      intake_q <= IntakeOutside;
      next_occ_q <= '0;
      take_bank_q <= 1'b0;
      tready_q <= 1'b0;
      fill_bank_q <= 1'b0;
      cce_q <= '0;
      pos_q <= '0;
      overflow_seen_q <= 1'b0;
      err_o <= '0;
      for (int b = 0; b < NumBanks; b++) begin
        bank_q[b] <= '{state: BankFree, default: '0};
      end
    end else begin
      intake_q <= intake_d;
      next_occ_q <= next_occ_d;
      tready_q <= tready_d;
      fill_bank_q <= fill_bank_d;
      cce_q <= cce_d;
      pos_q <= pos_d;
      overflow_seen_q <= overflow_seen_d;
      err_o <= err_d;
      bank_q <= bank_d;
      if (take_i && full_o.valid) take_bank_q <= ~take_bank_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_data_q  <= '0;
      hold_last_q  <= 1'b0;
      hold_occ_q   <= '0;
      hold_stamp_q <= '0;
    end else if (hold_load) begin
      hold_data_q  <= llr_req_i.tdata;
      hold_last_q  <= llr_req_i.tlast;
      hold_occ_q   <= next_occ_q;
      hold_stamp_q <= stamp_i;
    end
  end

  // gearbox, eight lanes in, twelve out
  always_comb begin
    phase_d = phase_q;
    residue_d = residue_q;
    pair_addr_d = pair_addr_q;
    pair_write = 1'b0;
    pair_data = '0;
    if (beat_store) begin
      unique case (open_beat ? PhaseEmpty : phase_q)
        PhaseEight: begin
          for (int i = 0; i < BeatLlrs; i++) pair_data[i] = residue_q[i];
          for (int i = 0; i < PairLlrs - BeatLlrs; i++) pair_data[BeatLlrs+i] = beat_data[i];
          for (int i = 0; i < PairLlrs - BeatLlrs; i++) begin
            residue_d[i] = beat_data[PairLlrs-BeatLlrs+i];
          end
          pair_write = 1'b1;
          phase_d = PhaseFour;
        end
        PhaseFour: begin
          for (int i = 0; i < PairLlrs - BeatLlrs; i++) pair_data[i] = residue_q[i];
          for (int i = 0; i < BeatLlrs; i++) pair_data[PairLlrs-BeatLlrs+i] = beat_data[i];
          pair_write = 1'b1;
          phase_d = PhaseEmpty;
        end
        default: begin
          residue_d = beat_data;
          phase_d   = PhaseEight;
        end
      endcase
      if (open_beat) pair_addr_d = '0;
      if (pair_write) pair_addr_d = pair_addr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PhaseEmpty;
      residue_q <= '0;
      pair_addr_q <= '0;
    end else begin
      phase_q <= phase_d;
      residue_q <= residue_d;
      pair_addr_q <= pair_addr_d;
    end
  end

  // write stage
  logic wr_valid_q;
  logic wr_bank_q;
  logic [BankAddrWidth-1:0] wr_addr_q;
  ff_bank_rd_data_t wr_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
      wr_bank_q  <= 1'b0;
      wr_addr_q  <= '0;
      wr_data_q  <= '0;
    end else begin
      wr_valid_q <= pair_write;
      if (pair_write) begin
        wr_bank_q <= open_beat ? open_bank : fill_bank_q;
        wr_addr_q <= pair_addr_q;
        wr_data_q <= pair_data;
      end
    end
  end

  // bank macros, even word in ram 0 and odd word in ram 1
  logic [NumBanks-1:0][1:0] ram_req;
  logic [NumBanks-1:0] ram_we;
  logic [NumBanks-1:0][RamAddrWidth-1:0] ram_addr;
  logic [1:0][RamDataWidth-1:0] ram_wdata;
  logic [NumBanks-1:0][1:0][RamDataWidth-1:0] ram_rdata;

  for (genvar w = 0; w < 2; w++) begin : g_wdata
    assign ram_wdata[w] = RamDataWidth'(wr_data_q[WordLlrs*w+:WordLlrs]);
  end

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      ram_we[b]   = wr_valid_q && (wr_bank_q == 1'(b));
      ram_req[b]  = {2{ram_we[b] || (rd_req_i.valid && rd_req_i.bank == 1'(b))}};
      ram_addr[b] = RamAddrWidth'(ram_we[b] ? wr_addr_q : rd_req_i.addr);
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    for (genvar w = 0; w < 2; w++) begin : g_word
      ff_ram_2048x39 u_ram (
          .clk_i  (clk_i),
          .req_i  (ram_req[b][w]),
          .we_i   (ram_we[b]),
          .addr_i (ram_addr[b]),
          .wdata_i(ram_wdata[w]),
          .rdata_o(ram_rdata[b][w])
      );
    end
  end

  // read port, macro output registered once
  logic rd_valid_q;
  logic rd_bank_q;
  ff_bank_rd_data_t rd_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_bank_q  <= 1'b0;
    end else begin
      rd_valid_q <= rd_req_i.valid;
      if (rd_req_i.valid) rd_bank_q <= rd_req_i.bank;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_q) begin
      for (int w = 0; w < 2; w++) begin
        rd_data_q[WordLlrs*w+:WordLlrs] <= ram_rdata[rd_bank_q][w][WordBits-1:0];
      end
    end
  end

  assign rd_data_o = rd_data_q;

  // outputs
  always_comb begin
    full_o = '0;
    full_o.valid = bank_q[take_bank_q].state == BankFull;
    full_o.bank = take_bank_q;
    full_o.occasion = bank_q[take_bank_q].occasion;
    full_o.num_cce = bank_q[take_bank_q].num_cce;
    full_o.stamp = bank_q[take_bank_q].stamp;
  end

  always_comb begin
    llr_rsp_o = '0;
    llr_rsp_o.tready = tready_q;
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_state
    assign bank_state_o[b] = bank_q[b].state;
  end

  assign next_occasion_o = next_occ_q;

`ifndef SYNTHESIS
  a_intake_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      intake_q inside {IntakeOutside, IntakeFilling, IntakeHolding});
  a_phase_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      phase_q inside {PhaseEmpty, PhaseEight, PhaseFour});
  a_no_ready_while_holding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) intake_q == IntakeHolding |-> !tready_q);
  a_ready_while_filling :
  assert property (@(posedge clk_i) disable iff (!rst_ni) intake_q == IntakeFilling |-> tready_q);
  a_filling_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      intake_q == IntakeFilling |-> bank_q[fill_bank_q].state == BankFilling);
  a_open_on_free_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      open_beat |-> bank_q[open_bank].state == BankFree);
  a_one_filling :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(bank_q[0].state == BankFilling && bank_q[1].state == BankFilling));
  a_take_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> full_o.valid);
  a_read_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_i.valid |-> bank_q[rd_req_i.bank].state == BankOwned);
  for (genvar b = 0; b < NumBanks; b++) begin : g_release_check
    a_no_read_at_release :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        bank_q[b].state == BankOwned && bank_d[b].state == BankFree
        |-> !(rd_req_i.valid && rd_req_i.bank == 1'(b)));
  end
  a_read_addr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_i.valid |-> rd_req_i.addr < BankAddrWidth'(BankPairs));
  a_write_addr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_q |-> wr_addr_q < BankAddrWidth'(BankPairs));
  a_write_target :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_q |-> bank_q[wr_bank_q].state inside {BankFilling, BankFull});
  a_no_port_clash :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_q && rd_req_i.valid |-> wr_bank_q != rd_req_i.bank);
  a_cce_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cce_q <= CceWidth'(NumCce));
  a_stray_only_outside :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      err_d[ErrStray] |-> intake_q == IntakeOutside);
`endif

endmodule
