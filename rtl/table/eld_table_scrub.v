// Scrubber pacing

module eld_table_scrub #(
    parameter NUM_RAMS = 1
) (
    input  wire                clk,
    input  wire                rst,
    input  wire                scrub_enable,
    input  wire [        15:0] scrub_interval,
    output wire [NUM_RAMS-1:0] scrub_tick
);

  localparam [15:0] COUNT_ONE = 16'd1;

  reg  [15:0] count_reg;
  reg  [15:0] count_next;
  reg         select_reg;
  wire        tick;
  wire [15:0] reload;

  // Count one interval per table read; the register block never gives less than 5
  assign reload = scrub_interval - COUNT_ONE;
  assign tick   = scrub_enable && (count_reg == 16'd0);

  always @(*) begin
    count_next = count_reg;
    if (!scrub_enable) begin
      count_next = reload;
    end else if (tick) begin
      count_next = reload;
    end else begin
      count_next = count_reg - COUNT_ONE;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      count_reg  <= 16'd0;
      select_reg <= 1'b0;
    end else begin
      count_reg <= count_next;
      if (tick) begin
        select_reg <= !select_reg;
      end
    end
  end

  // Alternate the ticks between the table's RAMs
  generate
    if (NUM_RAMS == 1) begin : g_one
      assign scrub_tick = tick;
      // Unused with one RAM
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_select = select_reg;
      /* verilator lint_on UNUSEDSIGNAL */
    end else begin : g_two
      assign scrub_tick = {tick && select_reg, tick && !select_reg};
    end
  endgenerate

endmodule
