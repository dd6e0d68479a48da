// the netlist keeps no scheduler, so the gate-level lists leave these checks out
`ifndef FF_TB_GATE
bind ff_hyp_sched ff_deadline_props #(
    .NumCores(NumCores)
) u_deadline_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .occ_start_o  (occ_start_o),
    .running_o    (running_o),
    .deadline     (shadow_i.deadline),
    .prep_req_o   (prep_req_o),
    .prep_end     (prep_last_cycle),
    .frozen_done_i(frozen_done_i),
    .l_full_i     (l_full_i),
    .abort_o      (abort_o),
    .attempt_req_o(attempt_req_o),
    .result       (result),
    .result_done  (result_done),
    .result_seq   (result_seq),
    .result_record(result_record),
    .set_free     (set_free),
    .set_seq      (set_seq),
    .cycle_q      (cycle_q),
    .remaining_q  (remaining_q),
    .stage_prep   (stage_q == StagePrep),
    .stage_core   (prep_core_q),
    .stage_set    (prep_set_q)
);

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
