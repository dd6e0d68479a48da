module ff_chan_set
  import ff_pkg::*;
#(
    parameter int unsigned SetId = 0
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  ff_chan_wr_t                                     chan_wr_i,
    input  logic            [WriteQuads-1:0][ NumQuads-1:0] quad_hit_i,
    input  ff_setup_wr_t                                    setup_wr_i,
    output llr_t            [      NMax-1:0]                llr_o,
    output logic            [      NMax-1:0]                frozen_o,
    output logic            [      NMax-1:0]                sched_o,
    output logic            [      KMax-1:0][RoleWidth-1:0] roles_o,
    output ff_setup_param_t                                 param_o
);

  localparam int unsigned SumWidth = LlrWidth + 1;
  localparam int unsigned RoleSlots = RoleWords * RolesPerWord;

  typedef logic signed [SumWidth-1:0] sum_t;
  typedef llr_t [QuadLlrs-1:0] quad_t;

  function automatic llr_t saturate(input sum_t value);
    if (value > sum_t'(LlrMax)) begin
      return llr_t'(LlrMax);
    end
    if (value < -sum_t'(LlrMax)) begin
      return -llr_t'(LlrMax);
    end
    return llr_t'(value);
  endfunction

  quad_t [NumQuads-1:0] llr_q;
  logic [MaskWords-1:0][SetupDataWidth-1:0] frozen_q;
  logic [MaskWords-1:0][SetupDataWidth-1:0] sched_q;
  logic [RoleWords-1:0][SetupDataWidth-1:0] roles_q;
  ff_setup_param_t param_q;

  // channel writes: read, add and write back the three quads of a write; the quad selects come
  // decoded from the cycle before, which keeps the decode out of this long path
  logic chan_hit;
  quad_t [WriteQuads-1:0] quad_old;
  quad_t [WriteQuads-1:0] quad_new;

  assign chan_hit = chan_wr_i.valid && (chan_wr_i.set == 1'(SetId));

  always_comb begin
    for (int unsigned w = 0; w < WriteQuads; w++) begin
      quad_old[w] = '0;
      for (int unsigned q = 0; q < NumQuads; q++) begin
        quad_old[w] |= {($bits(quad_t)) {quad_hit_i[w][q]}} & llr_q[q];
      end
    end
  end

  always_comb begin
    for (int unsigned w = 0; w < WriteQuads; w++) begin
      for (int unsigned l = 0; l < QuadLlrs; l++) begin
        llr_t old_value;
        llr_t in_value;
        old_value = chan_wr_i.init ? '0 : quad_old[w][l];
        in_value = chan_wr_i.llr[w*QuadLlrs+l];
        quad_new[w][l] = chan_wr_i.accumulate ? saturate(sum_t'(old_value) + sum_t'(in_value)) :
            in_value;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (chan_hit) begin
      for (int unsigned q = 0; q < NumQuads; q++) begin
        logic written;
        written = 1'b0;
        for (int unsigned w = 0; w < WriteQuads; w++) begin
          if (!written && quad_hit_i[w][q]) begin
            llr_q[q] <= quad_new[w];
            written = 1'b1;
          end
        end
        if (!written && chan_wr_i.init) begin
          llr_q[q] <= '0;
        end
      end
    end
  end

  // setup words
  logic setup_hit;

  assign setup_hit = setup_wr_i.valid && (setup_wr_i.set == 1'(SetId));

  always_ff @(posedge clk_i) begin
    if (setup_hit) begin
      unique case (setup_wr_i.field)
        SetupFrozen: frozen_q[setup_wr_i.index[$clog2(MaskWords)-1:0]] <= setup_wr_i.data;
        SetupSched:  sched_q[setup_wr_i.index[$clog2(MaskWords)-1:0]] <= setup_wr_i.data;
        SetupRole:   roles_q[setup_wr_i.index] <= setup_wr_i.data;
        default:     param_q <= ff_setup_param_t'(setup_wr_i.data);
      endcase
    end
  end

  logic [RoleSlots-1:0][RoleWidth-1:0] role_slots;

  assign role_slots = roles_q;

  // the core field was matched upstream, and role slots past KMax stay unused
  logic unused_bits;

  assign unused_bits = ^{chan_wr_i.core, setup_wr_i.core, role_slots[RoleSlots-1:KMax]};

  assign llr_o = llr_q;
  assign frozen_o = frozen_q;
  assign sched_o = sched_q;
  assign roles_o = role_slots[KMax-1:0];
  assign param_o = param_q;

`ifndef SYNTHESIS
  for (genvar w = 0; w < WriteQuads; w++) begin : g_check
    for (genvar v = w + 1; v < WriteQuads; v++) begin : g_pair
      a_distinct_quads :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          chan_hit && chan_wr_i.quad_en[w] && chan_wr_i.quad_en[v]
          |-> chan_wr_i.quad[w] != chan_wr_i.quad[v]);
    end
  end

  for (genvar w = 0; w < WriteQuads; w++) begin : g_hit
    a_quad_hit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        chan_hit |-> quad_hit_i[w] == (chan_wr_i.quad_en[w] ? (NumQuads'(1) << chan_wr_i.quad[w]) : '0));
  end

  a_mask_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      setup_hit && setup_wr_i.field inside {SetupFrozen, SetupSched}
      |-> setup_wr_i.index < SetupIdxWidth'(MaskWords));
  a_role_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      setup_hit && setup_wr_i.field == SetupRole |-> setup_wr_i.index < SetupIdxWidth'(RoleWords));
  a_param_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      setup_hit && setup_wr_i.field == SetupParam |-> setup_wr_i.index == '0);
`endif

endmodule
