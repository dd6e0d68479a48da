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
`endif
