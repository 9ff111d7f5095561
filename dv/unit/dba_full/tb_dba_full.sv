// DBA engine testbench at full size

module tb_dba_full;

  tb_dba #(
      .NUM_PORTS      (8),
      .ONUS_PER_PORT  (256),
      .ALLOCS_PER_PORT(1024),
      .FULL_SIZE      (1'b1)
  ) u_bench ();

endmodule
