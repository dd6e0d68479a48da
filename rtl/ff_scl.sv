module ff_scl
  import ff_pkg::*;
#(
    localparam int unsigned ChunkWidth   = $clog2(NMax / 2 / SlotPe),
    localparam int unsigned PenaltyWidth = 10
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                                                 start_i,
    input  logic                                                 start_set_i,
    input  logic                                                 abort_i,
    input  logic            [     NumSets-1:0][        NMax-1:0] frozen_i,
    input  logic            [     NumSets-1:0][        NMax-1:0] sched_i,
    input  ff_setup_param_t [     NumSets-1:0]                   param_i,
    input  pm_t                                                  list_stop_i,
    output logic                                                 split_o,
    input  logic            [    NumSlots-1:0][             1:0] child_fail_i,
    input  logic                                                 leaf_check_i,
    input  logic                                                 leaf_last_i,
    output logic                                                 crc_select_o,
    output logic            [SlotIdxWidth-1:0]                   winner_o,
    output logic                                                 stop_o,
    output logic                                                 pass_o,
    output logic            [ BitIdxWidth-1:0]                   stop_bit_o,
    output logic                                                 select_o,
    output logic            [ BitIdxWidth-1:0]                   select_bit_o,
    output logic            [    NumSlots-1:0]                   slot_live_o,
    output logic            [    NumSlots-1:0][SlotIdxWidth-1:0] slot_parent_o,
    output logic            [    NumSlots-1:0]                   slot_bit_o,
    output logic            [    NumSlots-1:0]                   slot_flag_o,
    output pm_t             [    NumSlots-1:0]                   slot_pm_o,
    output logic                                                 next_valid_o,
    output logic                                                 next_wide_o,
    output logic                                                 next_root_o,
    output logic            [       LogNMax:1]                   next_src_o,
    output logic            [       LogNMax:1]                   next_read_src_o,
    output logic            [  ChunkWidth-1:0]                   next_chunk_o,
    output logic                                                 next_g_o,
    output logic                                                 next_beta_zero_o,
    output logic                                                 next_rate0_o,
    output logic                                                 next_leaf_o,
    output logic            [ BitIdxWidth-1:0]                   next_leaf_index_o,
    output logic                                                 busy_o,
    input  logic                                                 leaf_valid_i,
    input  logic            [ BitIdxWidth-1:0]                   leaf_index_i,
    input  llr_t            [    NumSlots-1:0]                   leaf_llr_i,
    input  logic                                                 penalty_valid_i,
    input  logic            [    NumSlots-1:0][PenaltyWidth-1:0] penalty_i,
    output logic                                                 leaf_select_o
);

  // running set
  logic set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_q <= 1'b0;
    end else if (start_i) begin
      set_q <= start_set_i;
    end
  end

  logic [NumSets-1:0][LogNWidth-1:0] set_log_n;

  always_comb begin
    for (int unsigned k = 0; k < NumSets; k++) begin
      set_log_n[k] = param_i[k].log_n;
    end
  end

  // walk
  logic list_done;
  logic next_valid;
  logic next_wide;
  logic next_root;
  logic [LogNMax:1] next_src;
  logic [LogNMax:1] next_read_src;
  logic [ChunkWidth-1:0] next_chunk;
  logic next_g;
  logic next_beta_zero;
  logic next_rate0;
  logic next_leaf;
  logic next_split;
  logic [BitIdxWidth-1:0] next_leaf_index;
  logic walk_busy;

  ff_list_ctrl u_ctrl (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (start_i),
      .set_i            (start_set_i),
      .sched_i          (sched_i),
      .log_n_i          (set_log_n),
      .frozen_i         (frozen_i[set_q]),
      .halt_i           (abort_i),
      .stop_i           (list_done),
      .next_valid_o     (next_valid),
      .next_wide_o      (next_wide),
      .next_root_o      (next_root),
      .next_src_o       (next_src),
      .next_read_src_o  (next_read_src),
      .next_chunk_o     (next_chunk),
      .next_g_o         (next_g),
      .next_beta_zero_o (next_beta_zero),
      .next_rate0_o     (next_rate0),
      .next_leaf_o      (next_leaf),
      .next_split_o     (next_split),
      .next_leaf_index_o(next_leaf_index),
      .busy_o           (walk_busy)
  );

  // the leaf's role travels beside the datapath's step register
  logic leaf_split_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leaf_split_q <= 1'b0;
    end else begin
      leaf_split_q <= next_valid && next_leaf && next_split;
    end
  end

  // datapath, shared with SC-flip in the core
  logic list_select;
  logic leaf_select;
  logic [NumSlots-1:0][SlotIdxWidth-1:0] list_parent;
  logic leaf_valid;
  logic [BitIdxWidth-1:0] leaf_index;
  llr_t [NumSlots-1:0] leaf_llr;
  logic penalty_valid;
  logic [NumSlots-1:0][PenaltyWidth-1:0] penalty;

  assign next_valid_o = next_valid;
  assign next_wide_o = next_wide;
  assign next_root_o = next_root;
  assign next_src_o = next_src;
  assign next_read_src_o = next_read_src;
  assign next_chunk_o = next_chunk;
  assign next_g_o = next_g;
  assign next_beta_zero_o = next_beta_zero;
  assign next_rate0_o = next_rate0;
  assign next_leaf_o = next_leaf;
  assign next_leaf_index_o = next_leaf_index;
  assign busy_o = walk_busy;

  assign leaf_valid = leaf_valid_i;
  assign leaf_index = leaf_index_i;
  assign leaf_llr = leaf_llr_i;
  assign penalty_valid = penalty_valid_i;
  assign penalty = penalty_i;
  assign leaf_select_o = leaf_select;

  // path metrics and selection
  logic [NumSlots-1:0] list_live;
  logic [NumSlots-1:0] list_bit;
  logic [NumSlots-1:0] list_flag;
  pm_t [NumSlots-1:0] list_pm;
  logic list_pass;
  logic split_valid;

  assign split_valid = leaf_valid && leaf_split_q;

  // the crc role runs ahead of frozen leaves, so it counts at splits only
  logic leaf_check;

  assign leaf_check = leaf_split_q && leaf_check_i;

  ff_list u_list (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .halt_i         (abort_i),
      .penalty_valid_i(penalty_valid),
      .penalty_i      (penalty),
      .leaf_valid_i   (leaf_valid),
      .leaf_split_i   (leaf_split_q),
      .leaf_check_i   (leaf_check),
      .leaf_last_i    (leaf_last_i),
      .leaf_index_i   (leaf_index),
      .leaf_llr_i     (leaf_llr),
      .child_fail_i   (child_fail_i),
      .list_stop_i    (list_stop_i),
      .select_o       (list_select),
      .slot_live_o    (list_live),
      .slot_parent_o  (list_parent),
      .slot_bit_o     (list_bit),
      .slot_flag_o    (list_flag),
      .slot_pm_o      (list_pm),
      .stop_o         (list_done),
      .pass_o         (list_pass),
      .winner_o       (winner_o)
  );

  // leaf, split flag and index of c, held for c + 2
  // row copies follow these registers to keep the abort input off them; a copy in the cycle of an
  // abort is discarded with the attempt
  logic [1:0] leaf_pipe_q;
  logic [1:0] split_pipe_q;
  logic [1:0][BitIdxWidth-1:0] index_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leaf_pipe_q  <= '0;
      split_pipe_q <= '0;
      index_pipe_q <= '0;
    end else begin
      leaf_pipe_q  <= {leaf_pipe_q[0] && !abort_i, leaf_valid && !abort_i};
      split_pipe_q <= {split_pipe_q[0] && !abort_i, split_valid && !abort_i};
      index_pipe_q <= {index_pipe_q[0], leaf_index};
    end
  end

  assign leaf_select = leaf_pipe_q[1];

  // a split and its selection, for the per-slot crc state in the core
  assign split_o = split_valid;
  assign crc_select_o = split_pipe_q[1];

  // verdict at the end of the second selection cycle, shown in the attempt's last cycle
  logic stop_q;
  logic pass_q;
  logic [BitIdxWidth-1:0] stop_bit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_q <= 1'b0;
      pass_q <= 1'b0;
      stop_bit_q <= '0;
    end else begin
      stop_q <= list_done && !start_i;
      if (list_done) begin
        pass_q <= list_pass;
        stop_bit_q <= index_pipe_q[1];
      end
    end
  end

  assign stop_o = stop_q;
  assign pass_o = pass_q;
  assign stop_bit_o = stop_bit_q;

  // observation of each selection
  assign select_o = list_select;
  assign select_bit_o = index_pipe_q[1];
  assign slot_live_o = list_live;
  assign slot_parent_o = list_parent;
  assign slot_bit_o = list_bit;
  assign slot_flag_o = list_flag;
  assign slot_pm_o = list_pm;

`ifndef SYNTHESIS
  a_select_after_leaf :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      leaf_valid && !abort_i |=> !leaf_valid ##1 !leaf_valid && (list_select || abort_i || $past(
      abort_i
  )));
  a_select_follows_leaf :
  assert property (@(posedge clk_i) disable iff (!rst_ni) list_select == (leaf_select && !abort_i));
  a_stop_at_split :
  assert property (@(posedge clk_i) disable iff (!rst_ni) list_done |-> split_pipe_q[1]);
  a_no_step_at_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) list_done |-> !next_valid);
  a_walk_runs_to_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) list_done |-> walk_busy);
  a_start_pipe_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> leaf_pipe_q == '0);
  a_rate0_not_leaf :
  assert property (@(posedge clk_i) disable iff (!rst_ni) penalty_valid |-> !leaf_valid);
`endif

endmodule
