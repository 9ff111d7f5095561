// Map invariant checker

`include "eld_defs.vh"

module eld_map_checker (
    input logic        clk,
    input logic        rst,
    input logic        desc_valid,
    input logic [63:0] desc_data,
    input logic [15:0] usable_end_reg,
    input logic [15:0] quiet_start_reg,
    input logic [7:0]  guard_reg,
    input logic        map_grant_valid,
    input logic        map_grant_ready,
    input logic        map_frame_valid,
    input logic        map_frame_ready
);

  logic [3:0]  desc_type;
  logic [31:0] last_end;
  logic [31:0] burst_data_start;
  logic        in_burst;
  logic        burst_rate;
  int unsigned alloc_count;
  int unsigned burst_count;

  assign desc_type = desc_data[63:60];

  wire [31:0] burst_start = {16'd0, desc_data[`ELD_BST_START_MSB:`ELD_BST_START_LSB]};
  wire [31:0] burst_body = burst_start + desc_data[`ELD_BST_PRE_MSB:`ELD_BST_PRE_LSB] +
                           desc_data[`ELD_BST_DELIM_MSB:`ELD_BST_DELIM_LSB] + 32'd1;
  wire [31:0] alloc_start = {16'd0, desc_data[`ELD_ALC_START_MSB:`ELD_ALC_START_LSB]};
  wire [31:0] alloc_report = burst_rate ? `ELD_REPORT_WORDS_25G : `ELD_REPORT_WORDS;
  wire [31:0] alloc_end = alloc_start + alloc_report + desc_data[`ELD_ALC_LEN_MSB:`ELD_ALC_LEN_LSB];

  // Track the layout of the frame being written
  always_ff @(posedge clk) begin
    if (rst) begin
      last_end <= 0;
      in_burst <= 1'b0;
      burst_rate <= 1'b0;
      alloc_count <= 0;
      burst_count <= 0;
      burst_data_start <= 0;
    end else if (desc_valid) begin
      case (desc_type)
        `ELD_DESC_HEADER: begin
          last_end <= 0;
          in_burst <= 1'b0;
          alloc_count <= 0;
          burst_count <= 0;
        end
        `ELD_DESC_WINDOW: begin
          if (desc_data[`ELD_WIN_KIND_MSB:`ELD_WIN_KIND_LSB] != `ELD_WIN_QUIET) begin
            last_end <= desc_data[`ELD_WIN_LEN_MSB:`ELD_WIN_LEN_LSB];
          end
        end
        `ELD_DESC_BURST: begin
          in_burst <= 1'b1;
          burst_rate <= desc_data[`ELD_BST_RATE];
          burst_count <= burst_count + 1;
          burst_data_start <= burst_body;
          last_end <= burst_body;
        end
        `ELD_DESC_ALLOC: begin
          alloc_count <= alloc_count + 1;
          last_end <= alloc_end;
        end
        default: ;
      endcase
    end
  end

  // Bursts keep their guard after everything before them
  a_burst_guard: assert property (@(posedge clk) disable iff (rst)
      desc_valid && (desc_type == `ELD_DESC_BURST) |-> burst_start >= last_end + guard_reg);

  // Allocations lie inside a burst, in order, before the usable end
  a_alloc_in_burst: assert property (@(posedge clk) disable iff (rst)
      desc_valid && (desc_type == `ELD_DESC_ALLOC) |-> in_burst && alloc_start >= last_end);

  a_alloc_capacity: assert property (@(posedge clk) disable iff (rst)
      desc_valid && (desc_type == `ELD_DESC_ALLOC) |-> alloc_end <= usable_end_reg);

  a_quiet_clear: assert property (@(posedge clk) disable iff (rst)
      desc_valid && (desc_type == `ELD_DESC_ALLOC) |-> alloc_end <= quiet_start_reg);

  // The quiet window always carries rate 0
  a_quiet_rate: assert property (@(posedge clk) disable iff (rst)
      desc_valid && (desc_type == `ELD_DESC_WINDOW) &&
      (desc_data[`ELD_WIN_KIND_MSB:`ELD_WIN_KIND_LSB] == `ELD_WIN_QUIET) |-> !desc_data[`ELD_WIN_RATE]);

  // Slot limits per port frame
  a_alloc_limit: assert property (@(posedge clk) disable iff (rst)
      desc_valid && (desc_type == `ELD_DESC_ALLOC) |-> alloc_count < `ELD_MAX_ALLOCS_FRAME);

  a_burst_limit: assert property (@(posedge clk) disable iff (rst)
      desc_valid && (desc_type == `ELD_DESC_BURST) |-> burst_count < `ELD_MAX_BURSTS_FRAME);

  // Trailer counts agree with the frame
  a_trailer_counts: assert property (@(posedge clk) disable iff (rst)
      desc_valid && (desc_type == `ELD_DESC_TRAILER) |->
      (desc_data[`ELD_TRL_NALLOC_MSB:`ELD_TRL_NALLOC_LSB] == alloc_count) &&
      (desc_data[`ELD_TRL_NBURST_MSB:`ELD_TRL_NBURST_LSB] == burst_count));

  // Inputs hold while waiting
  a_grant_hold: assert property (@(posedge clk) disable iff (rst)
      map_grant_valid && !map_grant_ready |=> map_grant_valid);

  a_frame_hold: assert property (@(posedge clk) disable iff (rst)
      map_frame_valid && !map_frame_ready |=> map_frame_valid);

endmodule

bind eld_map_builder eld_map_checker u_map_checker (
    .clk            (clk),
    .rst            (rst),
    .desc_valid     (desc_valid),
    .desc_data      (desc_data),
    .usable_end_reg (usable_end_reg),
    .quiet_start_reg(quiet_start_reg),
    .guard_reg      (guard_reg),
    .map_grant_valid(map_grant_valid),
    .map_grant_ready(map_grant_ready),
    .map_frame_valid(map_frame_valid),
    .map_frame_ready(map_frame_ready)
);

module eld_map_fifo_checker #(
    parameter NUM_PORTS = 8
) (
    input logic                 clk,
    input logic                 rst,
    input logic [NUM_PORTS-1:0] map_write,
    input logic [NUM_PORTS-1:0] map_in_ready,
    input logic [NUM_PORTS-1:0] tl_write,
    input logic [NUM_PORTS-1:0] tl_in_ready
);

  // Room is checked before the frame, so no write meets a full FIFO
  a_map_room: assert property (@(posedge clk) disable iff (rst) (map_write & ~map_in_ready) == '0);
  a_timeline_room: assert property (@(posedge clk) disable iff (rst) (tl_write & ~tl_in_ready) == '0);

endmodule

bind eld_map eld_map_fifo_checker #(
    .NUM_PORTS(NUM_PORTS)
) u_map_fifo_checker (
    .clk         (clk),
    .rst         (rst),
    .map_write   (map_write),
    .map_in_ready(map_in_ready),
    .tl_write    (tl_write),
    .tl_in_ready (tl_in_ready)
);
