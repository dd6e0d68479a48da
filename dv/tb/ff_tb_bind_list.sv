// kept apart from the scheduler binds, whose proof reads them without the list unit
`ifndef FF_TB_GATE
bind ff_list ff_list_props #(
    .MetricWidth (MetricWidth),
    .LeafLlrWidth(LeafLlrWidth),
    .IndexWidth  (IndexWidth),
    .PenaltyWidth(PenaltyWidth)
) u_list_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .start_i        (start_i),
    .halt_i         (halt_i),
    .penalty_valid_i(penalty_valid_i),
    .penalty_i      (penalty_i),
    .leaf_valid_i   (leaf_valid_i),
    .leaf_split_i   (leaf_split_i),
    .leaf_check_i   (leaf_check_i),
    .leaf_last_i    (leaf_last_i),
    .leaf_index_i   (leaf_index_i),
    .leaf_llr_i     (leaf_llr_i),
    .child_fail_i   (child_fail_i),
    .list_stop_i    (list_stop_i),
    .select_o       (select_o),
    .slot_live_o    (slot_live_o),
    .slot_parent_o  (slot_parent_o),
    .slot_bit_o     (slot_bit_o),
    .slot_flag_o    (slot_flag_o),
    .slot_pm_o      (slot_pm_o),
    .stop_o         (stop_o),
    .pass_o         (pass_o),
    .winner_o       (winner_o),
    .pm_i           (pm_q),
    .pm_charged_i   (pm_charged),
    .leaf_i         (leaf_q),
    .child_pm_i     (child_pm),
    .leaf_penalty_i (penalty)
);
`endif
