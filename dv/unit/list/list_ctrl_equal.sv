module list_ctrl_equal
  import ff_pkg::*;
(
    input logic                              clk_i,
    input logic                              start_i,
    input logic                              set_i,
    input logic [NumSets-1:0][     NMax-1:0] sched_i,
    input logic [NumSets-1:0][LogNWidth-1:0] log_n_i,
    input logic [   NMax-1:0]                frozen_i,
    input logic                              halt_i,
    input logic                              stop_i
);

  localparam int unsigned ChunkWidth = $clog2(NMax / 2 / SlotPe);

  typedef struct packed {
    logic                   set;
    logic                   run;
    logic                   wide;
    logic [LogNMax:0]       stage;
    logic [BitIdxWidth-1:0] pos;
    logic                   g;
    logic                   beta_zero;
    logic                   rate0;
    logic                   split;
    logic [ChunkWidth-1:0]  chunk;
    logic                   issued;
    logic [1:0]             gap;
    logic [LogNMax:1]       below_root;
    logic [LogNMax:1]       root;
  } walk_t;

  logic first_q = 1'b1;
  logic trigger;
  walk_t gold;
  walk_t gate;
  logic [ChunkWidth-1:0] gold_last;
  logic [ChunkWidth-1:0] gate_last;

  // design and mutant, joined by the mutant proof, with every input free after reset
  miter u_miter (
      .in_clk_i           (clk_i),
      .in_rst_ni          (!first_q),
      .in_start_i         (start_i),
      .in_set_i           (set_i),
      .in_sched_i         (sched_i),
      .in_log_n_i         (log_n_i),
      .in_frozen_i        (frozen_i),
      .in_halt_i          (halt_i),
      .in_stop_i          (stop_i),
      .trigger            (trigger),
      .\gold.set_q        (gold.set),
      .\gate.set_q        (gate.set),
      .\gold.run_q        (gold.run),
      .\gate.run_q        (gate.run),
      .\gold.wide_q       (gold.wide),
      .\gate.wide_q       (gate.wide),
      .\gold.stage_q      (gold.stage),
      .\gate.stage_q      (gate.stage),
      .\gold.pos_q        (gold.pos),
      .\gate.pos_q        (gate.pos),
      .\gold.g_q          (gold.g),
      .\gate.g_q          (gate.g),
      .\gold.beta_zero_q  (gold.beta_zero),
      .\gate.beta_zero_q  (gate.beta_zero),
      .\gold.rate0_q      (gold.rate0),
      .\gate.rate0_q      (gate.rate0),
      .\gold.split_q      (gold.split),
      .\gate.split_q      (gate.split),
      .\gold.chunk_q      (gold.chunk),
      .\gate.chunk_q      (gate.chunk),
      .\gold.issued_q     (gold.issued),
      .\gate.issued_q     (gate.issued),
      .\gold.gap_q        (gold.gap),
      .\gate.gap_q        (gate.gap),
      .\gold.below_root_q (gold.below_root),
      .\gate.below_root_q (gate.below_root),
      .\gold.root_q       (gold.root),
      .\gate.root_q       (gate.root),
      .\gold.last_q       (gold_last),
      .\gate.last_q       (gate_last)
  );

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // Both mutants leave every register equal but last_q, which m046 may set wrongly only while
  // issued_q is high and so last_q is not read. The walk holds at most one stage, and stage 0
  // only with issued_q high, which m052 needs. These make the proof inductive.
  always_comb begin
    if (!first_q) begin
      assert (!trigger);
      assert (gate == gold);
      assert (gate_last == gold_last || gold.issued);
      assert ((gold.stage & (gold.stage - 1'b1)) == '0);
      assert (!(gold.run && gold.stage[0]) || gold.issued);
    end
  end

endmodule
