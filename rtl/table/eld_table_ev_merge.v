// Error event merge

module eld_table_ev_merge (
    input wire clk,
    input wire rst,

    // Channel 0
    input  wire        s0_valid,
    output wire        s0_ready,
    input  wire [ 1:0] s0_sev,
    input  wire [ 7:0] s0_ierr,
    input  wire [63:0] s0_addr,
    input  wire        s0_covered,

    // Channel 1
    input  wire        s1_valid,
    output wire        s1_ready,
    input  wire [ 1:0] s1_sev,
    input  wire [ 7:0] s1_ierr,
    input  wire [63:0] s1_addr,
    input  wire        s1_covered,

    // Merged channel
    output wire        m_valid,
    input  wire        m_ready,
    output wire [ 1:0] m_sev,
    output wire [ 7:0] m_ierr,
    output wire [63:0] m_addr,
    output wire        m_covered
);

  reg  last_reg;
  reg  stalled_reg;
  reg  stalled_pick_reg;
  wire pick;

  // Alternate when both channels wait, and keep the choice while stalled
  assign pick = stalled_reg ? stalled_pick_reg : s1_valid && (!s0_valid || !last_reg);

  assign m_valid = s0_valid || s1_valid;
  assign m_sev = pick ? s1_sev : s0_sev;
  assign m_ierr = pick ? s1_ierr : s0_ierr;
  assign m_addr = pick ? s1_addr : s0_addr;
  assign m_covered = pick ? s1_covered : s0_covered;
  assign s0_ready = m_ready && !pick;
  assign s1_ready = m_ready && pick;

  always @(posedge clk) begin
    if (rst) begin
      last_reg <= 1'b0;
      stalled_reg <= 1'b0;
      stalled_pick_reg <= 1'b0;
    end else begin
      stalled_reg <= m_valid && !m_ready;
      stalled_pick_reg <= pick;
      if (m_valid && m_ready) begin
        last_reg <= pick;
      end
    end
  end

endmodule
