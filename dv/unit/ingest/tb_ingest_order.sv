// Round-robin grant model for report ingest

module tb_ingest_order #(
    parameter int NUM_PORTS = 8
) (
    input  logic                 clk,
    input  logic                 rst,
    input  logic [NUM_PORTS-1:0] request,
    input  logic [NUM_PORTS-1:0] grant,
    output int                   errors,
    output int                   grants,
    output int                   full_grants,
    output int                   wraps
);

  int last;
  int waited[NUM_PORTS];

  initial begin
    errors = 0;
    grants = 0;
    full_grants = 0;
    wraps = 0;
    last = -1;
  end

  // Follow every grant from the first one after reset
  always @(posedge clk) begin
    if (rst) begin
      last = -1;
      foreach (waited[q]) waited[q] = 0;
    end else if (grant != '0) begin
      int port;
      int expected;
      port = -1;
      for (int q = 0; q < NUM_PORTS; q++) if (grant[q]) port = q;
      if (!$onehot(grant) || !request[port]) begin
        $error("%m: grant %b with requests %b", grant, request);
        errors++;
      end

      // Expect the first requesting port after the last one served
      if (last >= 0) begin
        expected = -1;
        for (int k = 1; k <= NUM_PORTS; k++) begin
          if (expected < 0 && request[(last+k)%NUM_PORTS]) expected = (last + k) % NUM_PORTS;
        end
        if (port != expected) begin
          $error("%m: granted port %0d after port %0d with requests %b, expected port %0d", port,
                 last, request, expected);
          errors++;
        end
        if (port <= last) wraps++;
      end

      // Count the grants each waiting port has let pass
      for (int q = 0; q < NUM_PORTS; q++) begin
        if (q == port || !request[q]) begin
          waited[q] = 0;
        end else begin
          waited[q]++;
          if (waited[q] == NUM_PORTS) begin
            $error("%m: port %0d still waiting after %0d grants", q, NUM_PORTS);
            errors++;
          end
        end
      end
      if (request == '1) full_grants++;
      grants++;
      last = port;
    end
  end

endmodule
