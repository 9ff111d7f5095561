// Toggle pulse synchronizer

module eld_sync_pulse #(
    parameter STAGES = 2
) (
    input  wire src_clk,
    input  wire src_rst,
    input  wire src_pulse,
    input  wire dst_clk,
    input  wire dst_rst,
    output wire dst_pulse
);

  reg  src_toggle_reg;
  wire src_toggle_next;
  wire dst_toggle;
  reg  dst_toggle_reg;

  // Toggle once per source pulse
  assign src_toggle_next = src_toggle_reg ^ src_pulse;

  always @(posedge src_clk) begin
    if (src_rst) begin
      src_toggle_reg <= 1'b0;
    end else begin
      src_toggle_reg <= src_toggle_next;
    end
  end

  // Leave the chain out of reset and let dst_toggle_reg follow it during
  // reset, so a reset of the destination alone gives no false pulse. A
  // reset of the source alone while its toggle is high gives one.
  eld_sync_bit #(
      .STAGES     (STAGES),
      .RESET_VALUE(1'b0)
  ) u_sync (
      .clk(dst_clk),
      .rst(1'b0),
      .d  (src_toggle_reg),
      .q  (dst_toggle)
  );

  // Pulse on every change of the synchronized toggle
  always @(posedge dst_clk) begin
    dst_toggle_reg <= dst_toggle;
  end

  assign dst_pulse = !dst_rst && (dst_toggle ^ dst_toggle_reg);

endmodule
