// Supervisor rogue energy monitor

`include "eld_defs.vh"

module eld_sup_rogue (
    input  wire                  clk,
    input  wire                  rst,
    input  wire [          11:0] sup_filter,
    input  wire [           1:0] sup_rogue_count,
    input  wire                  line_fall,
    input  wire                  ent_live,
    input  wire                  ent_boundary,
    input  wire [`ELD_POS_W-1:0] ent_pos,
    input  wire                  ent_signal,
    input  wire                  monitor_active,
    input  wire                  monitored,
    input  wire                  mark_hold,
    input  wire [          15:0] frame,
    output wire                  rogue_valid,
    output wire [          63:0] rogue_addr
);

  localparam COUNT_W = 13;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};
  localparam [COUNT_W-1:0] ONE_COUNT = 1;

  reg  [COUNT_W-1:0] count_reg;
  reg  [COUNT_W-1:0] count_next;
  reg                marked_reg;
  reg                previous_reg;
  wire [COUNT_W-1:0] count_base;
  wire               marked_now;
  wire               previous_now;
  wire               boundary;
  wire               mark;
  wire               single;
  wire               over_filter;

  assign boundary   = ent_live && ent_boundary;

  // Count consecutive monitored samples with energy
  assign count_base = boundary ? {COUNT_W{1'b0}} : count_reg;

  always @(*) begin
    count_next = count_reg;
    if (line_fall) begin
      count_next = {COUNT_W{1'b0}};
    end else if (ent_live) begin
      if (monitor_active && monitored && ent_signal) begin
        count_next = (count_base == COUNT_MAX) ? COUNT_MAX : count_base + ONE_COUNT;
      end else begin
        count_next = {COUNT_W{1'b0}};
      end
    end
  end

  // Mark the frame and declare on the programmed run of marked frames
  assign marked_now = boundary ? 1'b0 : marked_reg;
  assign previous_now = boundary ? marked_reg : previous_reg;
  // Compare the count before its increment, so the position class arrives last.
  // A counted sample takes the count past the filter exactly when the base count
  // has reached it, and every other sample leaves the count at zero.
  assign over_filter = ({1'b0, sup_filter} <= count_base);
  assign mark = ent_live && !line_fall && monitor_active && monitored && ent_signal && !marked_now && over_filter
      && !mark_hold;
  assign single = (sup_rogue_count == 2'd1);

  assign rogue_valid = mark && (single || previous_now);
  assign rogue_addr = {frame, ent_pos, 32'd0};

  always @(posedge clk) begin
    if (rst) begin
      count_reg <= {COUNT_W{1'b0}};
      marked_reg <= 1'b0;
      previous_reg <= 1'b0;
    end else begin
      count_reg <= count_next;
      marked_reg <= marked_now || mark;
      previous_reg <= previous_now;
    end
  end

endmodule
