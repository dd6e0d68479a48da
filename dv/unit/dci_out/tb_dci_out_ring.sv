module tb_dci_out_ring;

  tb_dci_out #(.Ring(1'b1)) tb ();

endmodule
