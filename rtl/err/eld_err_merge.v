// Error event merge for one record

`include "eld_defs.vh"

module eld_err_merge #(
    parameter RECORD   = 0,
    parameter CHANNELS = 4,
    parameter COUNT_W  = $clog2(CHANNELS + 2),
    parameter CLASSES  = 6
) (
    input  wire                       clk,
    input  wire                       rst,
    // Registered events of every channel
    input  wire [       CHANNELS-1:0] ev_valid,
    input  wire [     4*CHANNELS-1:0] ev_record,
    input  wire [     2*CHANNELS-1:0] ev_sev,
    input  wire [     8*CHANNELS-1:0] ev_ierr,
    input  wire [    64*CHANNELS-1:0] ev_addr,
    input  wire [       CHANNELS-1:0] ev_covered,
    // Injected event of this record
    input  wire                       inject_valid,
    input  wire [                1:0] inject_sev,
    // Merged events of one cycle
    output reg                        merged_any,
    output reg                        merged_multiple,
    output reg  [                3:0] merged_sev_set,
    output reg  [                1:0] merged_best_sev,
    output reg  [                7:0] merged_best_ierr,
    output reg  [               63:0] merged_best_addr,
    output reg  [                7:0] merged_first_ierr,
    output reg  [               63:0] merged_first_addr,
    output reg                        merged_uncovered_ue,
    output reg  [        COUNT_W-1:0] merged_ce_count,
    output reg  [CLASSES*COUNT_W-1:0] merged_class_count
);

  localparam LANES = CHANNELS + 1;
  localparam [3:0] RECORD_INDEX = RECORD;

  // Channels plus the injected event as the last lane
  wire    [          LANES-1:0] lane_hit;
  wire    [        2*LANES-1:0] lane_sev;
  wire    [        8*LANES-1:0] lane_ierr;
  wire    [       64*LANES-1:0] lane_addr;
  wire    [          LANES-1:0] lane_covered;

  reg                           any_next;
  reg                           multiple_next;
  reg     [                3:0] sev_set_next;
  reg     [                1:0] best_sev_next;
  reg     [                7:0] best_ierr_next;
  reg     [               63:0] best_addr_next;
  reg     [                7:0] first_ierr_next;
  reg     [               63:0] first_addr_next;
  reg                           uncovered_ue_next;
  reg     [        COUNT_W-1:0] ce_count_next;
  reg     [        COUNT_W-1:0] hit_count;
  reg     [CLASSES*COUNT_W-1:0] class_count_next;
  integer                       class_index;
  integer                       c;
  integer                       k;

  genvar g;
  generate
    for (g = 0; g < CHANNELS; g = g + 1) begin : g_lane
      assign lane_hit[g] = ev_valid[g] && (ev_record[4*g+:4] == RECORD_INDEX);
    end
  endgenerate

  assign lane_hit[CHANNELS] = inject_valid;
  assign lane_sev = {inject_sev, ev_sev};
  assign lane_ierr = {`ELD_IERR_INJECTED, ev_ierr};
  assign lane_addr = {64'd0, ev_addr};
  assign lane_covered = {1'b0, ev_covered};

  always @* begin
    any_next          = 1'b0;
    sev_set_next      = 4'd0;
    best_sev_next     = `ELD_SEV_CE;
    best_ierr_next    = 8'd0;
    best_addr_next    = 64'd0;
    first_ierr_next   = 8'd0;
    first_addr_next   = 64'd0;
    uncovered_ue_next = 1'b0;
    ce_count_next     = {COUNT_W{1'b0}};
    hit_count         = {COUNT_W{1'b0}};
    class_count_next  = {(CLASSES * COUNT_W) {1'b0}};
    class_index       = CLASSES;

    // Keep the most severe event, the lowest lane on a tie, and the first event
    for (c = LANES - 1; c >= 0; c = c - 1) begin
      if (lane_hit[c] && (!any_next || (lane_sev[2*c+:2] >= best_sev_next))) begin
        best_sev_next  = lane_sev[2*c+:2];
        best_ierr_next = lane_ierr[8*c+:8];
        best_addr_next = lane_addr[64*c+:64];
      end
      if (lane_hit[c]) begin
        any_next        = 1'b1;
        first_ierr_next = lane_ierr[8*c+:8];
        first_addr_next = lane_addr[64*c+:64];
      end
    end

    // Count events, severities and burst classes
    for (c = 0; c < LANES; c = c + 1) begin
      if (lane_hit[c]) begin
        hit_count = hit_count + 1'b1;
        sev_set_next[lane_sev[2*c+:2]] = 1'b1;
        if (lane_sev[2*c+:2] == `ELD_SEV_UE && !lane_covered[c]) begin
          uncovered_ue_next = 1'b1;
        end
        if (lane_sev[2*c+:2] == `ELD_SEV_CE) begin
          ce_count_next = ce_count_next + 1'b1;
          case (lane_ierr[8*c+:8])
            `ELD_IERR_MISSING: class_index = 0;
            `ELD_IERR_OVERLAP: class_index = 1;
            `ELD_IERR_TRUNCATED: class_index = 2;
            `ELD_IERR_EARLY: class_index = 3;
            `ELD_IERR_LATE: class_index = 4;
            `ELD_IERR_RATE_MISMATCH: class_index = 5;
            default: class_index = CLASSES;
          endcase
          for (k = 0; k < CLASSES; k = k + 1) begin
            if (class_index == k) begin
              class_count_next[COUNT_W*k+:COUNT_W] = class_count_next[COUNT_W*k+:COUNT_W] + 1'b1;
            end
          end
        end
      end
    end
    multiple_next = (hit_count > 1);
  end

  always @(posedge clk) begin
    if (rst) begin
      merged_any          <= 1'b0;
      merged_multiple     <= 1'b0;
      merged_sev_set      <= 4'd0;
      merged_uncovered_ue <= 1'b0;
      merged_ce_count     <= {COUNT_W{1'b0}};
      merged_class_count  <= {(CLASSES * COUNT_W) {1'b0}};
    end else begin
      merged_any          <= any_next;
      merged_multiple     <= multiple_next;
      merged_sev_set      <= sev_set_next;
      merged_uncovered_ue <= uncovered_ue_next;
      merged_ce_count     <= ce_count_next;
      merged_class_count  <= class_count_next;
    end
  end

  // Syndrome fields are qualified by merged_any
  always @(posedge clk) begin
    merged_best_sev   <= best_sev_next;
    merged_best_ierr  <= best_ierr_next;
    merged_best_addr  <= best_addr_next;
    merged_first_ierr <= first_ierr_next;
    merged_first_addr <= first_addr_next;
  end

endmodule
