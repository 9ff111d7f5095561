// Line capture of one port

`include "eld_defs.vh"

module eld_up_capture (
    input  wire                         line_clk,
    input  wire                         line_rst,
    input  wire                         line_running,
    input  wire                         frame_start,
    input  wire                         boundary,
    input  wire [  `ELD_PHY_DATA_W-1:0] phy_data,
    input  wire                         phy_rate,
    input  wire                         phy_valid,
    input  wire                         phy_burst_start,
    input  wire                         phy_delim_found,
    input  wire                         phy_signal_detect,
    input  wire                         phy_fec_valid,
    input  wire [  `ELD_FEC_CORR_W-1:0] phy_fec_corrected,
    input  wire                         phy_fec_uncorrectable,
    output wire                         entry_valid,
    output wire [`ELD_LINE_ENTRY_W-1:0] entry
);

  reg                          entry_valid_reg;
  reg  [`ELD_LINE_ENTRY_W-1:0] entry_reg;
  wire [`ELD_LINE_ENTRY_W-1:0] entry_next;

  // Pack the sample with its frame flags
  assign entry_next[`ELD_LINE_DATA_LSB+:`ELD_PHY_DATA_W]     = phy_data;
  assign entry_next[`ELD_LINE_VALID]                         = phy_valid;
  assign entry_next[`ELD_LINE_BURST_START]                   = phy_burst_start;
  assign entry_next[`ELD_LINE_DELIM]                         = phy_delim_found;
  assign entry_next[`ELD_LINE_SIGNAL]                        = phy_signal_detect;
  assign entry_next[`ELD_LINE_FEC_VALID]                     = phy_fec_valid;
  assign entry_next[`ELD_LINE_FEC_CORR_LSB+:`ELD_FEC_CORR_W] = phy_fec_corrected;
  assign entry_next[`ELD_LINE_FEC_UNCORR]                    = phy_fec_uncorrectable;
  assign entry_next[`ELD_LINE_BOUNDARY]                      = boundary;
  assign entry_next[`ELD_LINE_FRAME_START]                   = frame_start;
  assign entry_next[`ELD_LINE_RATE]                          = phy_rate;

  // Take a sample on every cycle of a running frame timer
  always @(posedge line_clk) begin
    if (line_rst) begin
      entry_valid_reg <= 1'b0;
    end else begin
      entry_valid_reg <= line_running;
    end
  end

  always @(posedge line_clk) begin
    entry_reg <= entry_next;
  end

  assign entry_valid = entry_valid_reg;
  assign entry       = entry_reg;

endmodule
