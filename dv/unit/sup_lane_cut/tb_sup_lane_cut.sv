// Supervisor lane testbench, cut walks of long bursts

module tb_sup_lane_cut;

  tb_sup_lane #(
      .CUT_BURST  (1'b1),
      .FRAME_WORDS(12000)
  ) u_tb ();

endmodule
