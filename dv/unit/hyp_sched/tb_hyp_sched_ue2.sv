`timescale 1ns / 1ps

module tb_hyp_sched_ue2;

  tb_hyp_sched #(.Cores(2)) tb ();

endmodule
