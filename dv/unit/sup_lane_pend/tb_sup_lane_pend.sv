// Supervisor lane testbench, walks waiting behind a drain

module tb_sup_lane_pend;

  tb_sup_lane #(.PEND_PROBE(1'b1)) u_tb ();

endmodule
