// Drift tracking

`include "eld_defs.vh"

module eld_rng_drift #(
    parameter NUM_PORTS     = 8,
    parameter ONUS_PER_PORT = 256
) (
    input wire clk,
    input wire rst,

    // Drift samples from the supervisor lanes
    input  wire [            NUM_PORTS-1:0] s_drift_valid,
    output wire [            NUM_PORTS-1:0] s_drift_ready,
    input  wire [`ELD_GONU_W*NUM_PORTS-1:0] s_drift_onu,
    input  wire [          9*NUM_PORTS-1:0] s_drift_offset,
    input  wire [ `ELD_EQD_W*NUM_PORTS-1:0] s_drift_eqd,

    // Equalization-delay writes to the ONU table
    output wire                   m_rmw_valid,
    input  wire                   m_rmw_ready,
    output wire [`ELD_PORT_W-1:0] m_rmw_port,
    output wire [ `ELD_ONU_W-1:0] m_rmw_onu,
    output wire [ `ELD_EQD_W-1:0] m_rmw_eqd,

    // Samples taken per port
    output wire [32*NUM_PORTS-1:0] drift_written
);

  localparam LOCAL_W = $clog2(ONUS_PER_PORT);
  localparam NAME_W = `ELD_PORT_W + LOCAL_W;
  localparam SLOTS = NUM_PORTS * ONUS_PER_PORT;
  localparam SLOT_W = $clog2(SLOTS);
  localparam OUTPUT_DEPTH = 2;
  localparam OUTPUT_COUNT_W = 2;
  localparam [`ELD_EQD_W:0] EQD_MAX = {1'b0, {`ELD_EQD_W{1'b1}}};

  reg  [     NUM_PORTS-1:0] turn_reg;
  wire [     NUM_PORTS-1:0] grant;
  reg                       pick_valid;
  reg  [        NAME_W-1:0] pick_name;
  reg  [    `ELD_EQD_W-1:0] pick_eqd;
  reg  [               8:0] pick_offset;
  reg  [     NUM_PORTS-1:0] taken_reg;
  reg  [              31:0] written_reg       [0:NUM_PORTS-1];

  // Sample register
  reg                       sample_valid_reg;
  reg  [        NAME_W-1:0] sample_name_reg;
  reg  [    `ELD_EQD_W-1:0] sample_eqd_reg;
  reg  [               8:0] sample_offset_reg;
  wire [    `ELD_EQD_W+1:0] corrected;
  wire [    `ELD_EQD_W-1:0] sample_value;
  wire [        SLOT_W-1:0] sample_slot;
  wire                      sample_pending;

  // Pending ONUs and their queue
  reg  [         SLOTS-1:0] pending_reg;
  reg                       push_valid_reg;
  reg  [        NAME_W-1:0] push_name_reg;
  wire                      queue_valid;
  wire [        NAME_W-1:0] queue_name;
  wire [        SLOT_W-1:0] queue_slot;

  // Drain
  wire                      issue;
  wire                      issue_blocked;
  reg                       yield_reg;
  reg                       inflight_reg;
  reg  [        NAME_W-1:0] inflight_name_reg;
  wire [    `ELD_EQD_W-1:0] value_rdata;
  wire [OUTPUT_COUNT_W-1:0] output_count;
  wire                      output_room;
  wire [        NAME_W-1:0] head_name;
  wire [       LOCAL_W-1:0] head_local;

  // Grant one lane a cycle, starting after the last one served
  function [NUM_PORTS-1:0] round_robin;
    input [NUM_PORTS-1:0] request;
    input [NUM_PORTS-1:0] turn;
    reg [2*NUM_PORTS-1:0] doubled;
    reg [2*NUM_PORTS-1:0] masked;
    reg [NUM_PORTS-1:0] first;
    integer i;
    begin
      doubled = {request, request} & ~({turn, turn} - 1'b1);
      masked  = doubled & ~(doubled - 1'b1);
      for (i = 0; i < NUM_PORTS; i = i + 1) begin
        first[i] = masked[i] | masked[i+NUM_PORTS];
      end
      round_robin = first;
    end
  endfunction

  assign grant = (rst || yield_reg) ? {NUM_PORTS{1'b0}} : round_robin(s_drift_valid, turn_reg);
  assign s_drift_ready = grant;

  // Select the granted sample, the grant being one-hot
  integer lane;
  always @* begin
    pick_valid  = |grant;
    pick_name   = {NAME_W{1'b0}};
    pick_eqd    = {`ELD_EQD_W{1'b0}};
    pick_offset = 9'd0;
    for (lane = 0; lane < NUM_PORTS; lane = lane + 1) begin
      pick_name = pick_name | ({NAME_W{grant[lane]}} &
          {lane[`ELD_PORT_W-1:0], s_drift_onu[lane*`ELD_GONU_W+:LOCAL_W]});
      pick_eqd = pick_eqd | ({`ELD_EQD_W{grant[lane]}} & s_drift_eqd[lane*`ELD_EQD_W+:`ELD_EQD_W]);
      pick_offset = pick_offset | ({9{grant[lane]}} & s_drift_offset[lane*9+:9]);
    end
  end

  // Move the turn past the lane served
  wire [NUM_PORTS-1:0] turn_next;
  generate
    if (NUM_PORTS > 1) begin : g_rotate
      assign turn_next = {grant[NUM_PORTS-2:0], grant[NUM_PORTS-1]};
    end else begin : g_single
      assign turn_next = grant;
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      turn_reg <= {{(NUM_PORTS - 1) {1'b0}}, 1'b1};
    end else if (|grant) begin
      turn_reg <= turn_next;
    end
  end

  // Register the picked sample
  always @(posedge clk) begin
    if (rst) begin
      sample_valid_reg <= 1'b0;
    end else begin
      sample_valid_reg <= pick_valid;
    end
  end

  always @(posedge clk) begin
    if (pick_valid) begin
      sample_name_reg   <= pick_name;
      sample_eqd_reg    <= pick_eqd;
      sample_offset_reg <= pick_offset;
    end
  end

  // Turn the sample into an absolute delay
  assign corrected = {2'b00, sample_eqd_reg} -
      {{(`ELD_EQD_W - 7) {sample_offset_reg[8]}}, sample_offset_reg};
  assign sample_value = corrected[`ELD_EQD_W+1] ? {`ELD_EQD_W{1'b0}} :
      corrected[`ELD_EQD_W] ? EQD_MAX[`ELD_EQD_W-1:0] : corrected[`ELD_EQD_W-1:0];

  // A port's ONUs fill a power-of-two block, so the name is the slot
  assign sample_slot = sample_name_reg[SLOT_W-1:0];
  assign sample_pending = pending_reg[sample_slot];

  // Queue an ONU only when it is not already waiting. A newer sample for a
  // waiting ONU replaces its value in place, which is safe because the write
  // is absolute, and it keeps every ONU in the queue at most once.
  always @(posedge clk) begin
    if (rst) begin
      push_valid_reg <= 1'b0;
    end else begin
      push_valid_reg <= sample_valid_reg && !sample_pending;
    end
  end

  always @(posedge clk) begin
    if (sample_valid_reg) begin
      push_name_reg <= sample_name_reg;
    end
  end

  // Mark an ONU waiting from its sample until its value is read
  always @(posedge clk) begin
    if (rst) begin
      pending_reg <= {SLOTS{1'b0}};
    end else begin
      if (issue) begin
        pending_reg[queue_slot] <= 1'b0;
      end
      if (sample_valid_reg) begin
        pending_reg[sample_slot] <= 1'b1;
      end
    end
  end

  // The queue holds each ONU at most once, so it never fills
  /* verilator lint_off PINCONNECTEMPTY */
  eld_fifo #(
      .WIDTH(NAME_W),
      .DEPTH(SLOTS)
  ) u_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(push_valid_reg),
      .s_ready(),
      .s_data (push_name_reg),
      .m_valid(queue_valid),
      .m_ready(issue),
      .m_data (queue_name),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign queue_slot = queue_name[SLOT_W-1:0];

  // Read the value of the queue head when the output has room and the sample
  // register leaves the RAM free
  assign output_room = (output_count == {OUTPUT_COUNT_W{1'b0}}) ||
      ((output_count == {{(OUTPUT_COUNT_W - 1) {1'b0}}, 1'b1}) && !inflight_reg);
  assign issue = queue_valid && output_room && !sample_valid_reg;
  assign issue_blocked = queue_valid && output_room && sample_valid_reg;

  // Hold the lanes off for one cycle when a sample write took the RAM from a
  // waiting read, so that the queue drains even while samples come every cycle
  always @(posedge clk) begin
    if (rst) begin
      yield_reg <= 1'b0;
    end else begin
      yield_reg <= issue_blocked && !yield_reg;
    end
  end

  // Latest absolute delay per ONU
  eld_ram_1rw #(
      .DEPTH(SLOTS),
      .WIDTH(`ELD_EQD_W)
  ) u_values (
      .clk  (clk),
      .en   (sample_valid_reg || issue),
      .we   (sample_valid_reg),
      .addr (sample_valid_reg ? sample_slot : queue_slot),
      .wdata(sample_value),
      .rdata(value_rdata)
  );

  always @(posedge clk) begin
    if (rst) begin
      inflight_reg <= 1'b0;
    end else begin
      inflight_reg <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      inflight_name_reg <= queue_name;
    end
  end

  // Hold the writes for the ONU table
  /* verilator lint_off PINCONNECTEMPTY */
  eld_fifo #(
      .WIDTH(NAME_W + `ELD_EQD_W),
      .DEPTH(OUTPUT_DEPTH)
  ) u_output (
      .clk    (clk),
      .rst    (rst),
      .s_valid(inflight_reg),
      .s_ready(),
      .s_data ({inflight_name_reg, value_rdata}),
      .m_valid(m_rmw_valid),
      .m_ready(m_rmw_ready),
      .m_data ({head_name, m_rmw_eqd}),
      .count  (output_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign head_local = head_name[LOCAL_W-1:0];
  assign m_rmw_port = head_name[NAME_W-1:LOCAL_W];
  generate
    if (LOCAL_W < `ELD_ONU_W) begin : g_onu_pad
      assign m_rmw_onu = {{(`ELD_ONU_W - LOCAL_W) {1'b0}}, head_local};
    end else begin : g_onu_full
      assign m_rmw_onu = head_local;
    end
  endgenerate

  // Count samples taken per port, a cycle after the grant
  always @(posedge clk) begin
    if (rst) begin
      taken_reg <= {NUM_PORTS{1'b0}};
    end else begin
      taken_reg <= grant;
    end
  end

  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_count
      always @(posedge clk) begin
        if (rst) begin
          written_reg[port] <= 32'd0;
        end else if (taken_reg[port]) begin
          written_reg[port] <= written_reg[port] + 32'd1;
        end
      end
      assign drift_written[port*32+:32] = written_reg[port];
    end
  endgenerate

endmodule
