// Round-robin merge of the port buffers

`include "eld_defs.vh"

module eld_up_merge #(
    parameter NUM_PORTS = 8
) (
    input  wire                               clk,
    input  wire                               rst,
    input  wire [              NUM_PORTS-1:0] s_beat_valid,
    output wire [              NUM_PORTS-1:0] s_beat_ready,
    input  wire [  `ELD_BEAT_W*NUM_PORTS-1:0] s_beat_data,
    input  wire [            5*NUM_PORTS-1:0] s_beat_halves,
    input  wire [            8*NUM_PORTS-1:0] s_beat_user,
    input  wire [              NUM_PORTS-1:0] s_beat_last,
    input  wire [              NUM_PORTS-1:0] s_beat_close,
    input  wire [`ELD_GALLOC_W*NUM_PORTS-1:0] s_beat_alloc,
    output wire                               m_axis_up_tvalid,
    input  wire                               m_axis_up_tready,
    output wire [                      255:0] m_axis_up_tdata,
    output wire [                       31:0] m_axis_up_tkeep,
    output wire                               m_axis_up_tlast,
    output wire [                        2:0] m_axis_up_tdest,
    output wire [          `ELD_GALLOC_W-1:0] m_axis_up_tid,
    output wire [                        7:0] m_axis_up_tuser,
    output wire                               m_close
);

  localparam DATA_W = `ELD_BEAT_W;
  localparam ALLOC_W = `ELD_GALLOC_W;
  localparam DEST_W = 3;
  localparam KEEP_W = 32;
  localparam OUT_W = DATA_W + KEEP_W + 1 + DEST_W + ALLOC_W + 8 + 1;
  localparam OUT_DEPTH = 2;
  localparam OUT_COUNT_W = 2;

  // Output entry fields, data at the bottom
  localparam KEEP_LSB = DATA_W;
  localparam LAST_BIT = KEEP_LSB + KEEP_W;
  localparam DEST_LSB = LAST_BIT + 1;
  localparam ALLOC_LSB = DEST_LSB + DEST_W;
  localparam USER_LSB = ALLOC_LSB + ALLOC_W;
  localparam CLOSE_BIT = USER_LSB + 8;

  reg  [  NUM_PORTS-1:0] last_grant_reg;
  wire [  NUM_PORTS-1:0] grant;
  wire                   out_ready;
  wire                   push;
  reg  [     DATA_W-1:0] pick_data;
  reg  [            4:0] pick_halves;
  reg  [            7:0] pick_user;
  reg                    pick_last;
  reg                    pick_close;
  reg  [    ALLOC_W-1:0] pick_alloc;
  reg  [     DEST_W-1:0] pick_dest;
  reg  [     KEEP_W-1:0] pick_keep;
  wire [      OUT_W-1:0] push_entry;
  wire [      OUT_W-1:0] out_entry;
  wire [OUT_COUNT_W-1:0] out_count;

  function [NUM_PORTS-1:0] round_robin;
    input [NUM_PORTS-1:0] request;
    input [NUM_PORTS-1:0] last;
    reg [NUM_PORTS-1:0] above;
    reg [NUM_PORTS-1:0] masked;
    integer i;
    begin
      above = {NUM_PORTS{1'b0}};
      for (i = 1; i < NUM_PORTS; i = i + 1) begin
        above[i] = above[i-1] | last[i-1];
      end
      masked = request & above;
      if (masked != {NUM_PORTS{1'b0}}) begin
        round_robin = masked & (~masked + {{(NUM_PORTS - 1) {1'b0}}, 1'b1});
      end else begin
        round_robin = request & (~request + {{(NUM_PORTS - 1) {1'b0}}, 1'b1});
      end
    end
  endfunction

  // Grant the next port with a beat after the last one served
  assign grant        = round_robin(s_beat_valid, last_grant_reg);
  assign push         = (s_beat_valid != {NUM_PORTS{1'b0}}) && out_ready;
  assign s_beat_ready = out_ready ? grant : {NUM_PORTS{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      last_grant_reg <= {NUM_PORTS{1'b0}};
    end else if (push) begin
      last_grant_reg <= grant;
    end
  end

  // Select the granted beat with an and-or tree
  integer port;
  always @(*) begin
    pick_data   = {DATA_W{1'b0}};
    pick_halves = 5'd0;
    pick_user   = 8'd0;
    pick_last   = 1'b0;
    pick_close  = 1'b0;
    pick_alloc  = {ALLOC_W{1'b0}};
    pick_dest   = {DEST_W{1'b0}};
    for (port = 0; port < NUM_PORTS; port = port + 1) begin
      pick_data   = pick_data | ({DATA_W{grant[port]}} & s_beat_data[DATA_W*port+:DATA_W]);
      pick_halves = pick_halves | ({5{grant[port]}} & s_beat_halves[5*port+:5]);
      pick_user   = pick_user | ({8{grant[port]}} & s_beat_user[8*port+:8]);
      pick_last   = pick_last | (grant[port] & s_beat_last[port]);
      pick_close  = pick_close | (grant[port] & s_beat_close[port]);
      pick_alloc  = pick_alloc | ({ALLOC_W{grant[port]}} & s_beat_alloc[ALLOC_W*port+:ALLOC_W]);
      pick_dest   = pick_dest | ({DEST_W{grant[port]}} & port[DEST_W-1:0]);
    end
  end

  // Expand the halfword count to byte enables
  integer half;
  always @(*) begin
    for (half = 0; half < KEEP_W / 2; half = half + 1) begin
      pick_keep[2*half+:2] = {2{half < pick_halves}};
    end
  end

  assign push_entry[0+:DATA_W]          = pick_data;
  assign push_entry[KEEP_LSB+:KEEP_W]   = pick_keep;
  assign push_entry[LAST_BIT]           = pick_last;
  assign push_entry[DEST_LSB+:DEST_W]   = pick_dest;
  assign push_entry[ALLOC_LSB+:ALLOC_W] = pick_alloc;
  assign push_entry[USER_LSB+:8]        = pick_user;
  assign push_entry[CLOSE_BIT]          = pick_close;

  // Two output slots keep tready off the arbitration path
  /* verilator lint_off UNUSEDSIGNAL */
  wire [OUT_COUNT_W-1:0] unused_out_count = out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  eld_fifo_flops #(
      .WIDTH  (OUT_W),
      .DEPTH  (OUT_DEPTH),
      .COUNT_W(OUT_COUNT_W)
  ) u_output (
      .clk    (clk),
      .rst    (rst),
      .s_valid(push),
      .s_ready(out_ready),
      .s_data (push_entry),
      .m_valid(m_axis_up_tvalid),
      .m_ready(m_axis_up_tready),
      .m_data (out_entry),
      .count  (out_count)
  );

  assign m_axis_up_tdata = out_entry[0+:DATA_W];
  assign m_axis_up_tkeep = out_entry[KEEP_LSB+:KEEP_W];
  assign m_axis_up_tlast = out_entry[LAST_BIT];
  assign m_axis_up_tdest = out_entry[DEST_LSB+:DEST_W];
  assign m_axis_up_tid   = out_entry[ALLOC_LSB+:ALLOC_W];
  assign m_axis_up_tuser = out_entry[USER_LSB+:8];
  assign m_close         = out_entry[CLOSE_BIT];

endmodule
