module crc_equal
  import ff_pkg::*;
(
    input logic                                          clk_i,
    input logic                                          start_i,
    input logic                                          list_i,
    input logic                                          halt_i,
    input logic     [      KWidth-1:0]                   k_i,
    input logic     [      AWidth-1:0]                   a_i,
    input logic     [      CrcLen-1:0]                   crc_ones_i,
    input logic     [        KMax-1:0][   RoleWidth-1:0] roles_i,
    input ff_rnti_t [     NumRnti-1:0]                   rnti_i,
    input logic                                          bit_valid_i,
    input logic                                          bit_i,
    input logic                                          split_i,
    input logic                                          select_i,
    input logic     [    NumSlots-1:0][SlotIdxWidth-1:0] slot_parent_i,
    input logic     [    NumSlots-1:0]                   slot_bit_i,
    input logic     [SlotIdxWidth-1:0]                   winner_i
);

  logic reset_q = 1'b1;
  logic trigger;

  // design and mutant, joined by the mutant proof, with every input free after reset
  miter u_miter (
      .in_clk_i        (clk_i),
      .in_rst_ni       (!reset_q),
      .in_start_i      (start_i),
      .in_list_i       (list_i),
      .in_halt_i       (halt_i),
      .in_k_i          (k_i),
      .in_a_i          (a_i),
      .in_crc_ones_i   (crc_ones_i),
      .in_roles_i      (roles_i),
      .in_rnti_i       (rnti_i),
      .in_bit_valid_i  (bit_valid_i),
      .in_bit_i        (bit_i),
      .in_split_i      (split_i),
      .in_select_i     (select_i),
      .in_slot_parent_i(slot_parent_i),
      .in_slot_bit_i   (slot_bit_i),
      .in_winner_i     (winner_i),
      .trigger         (trigger)
  );

  always_ff @(posedge clk_i) begin
    reset_q <= 1'b0;
  end

  always_comb begin
    if (!reset_q) assert (!trigger);
  end

endmodule
