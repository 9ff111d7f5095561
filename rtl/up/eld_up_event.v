// Payload error events of one port

`include "eld_defs.vh"

module eld_up_event #(
    parameter PORT   = 0,
    parameter LOST_W = 32
) (
    input  wire                     clk,
    input  wire                     rst,
    input  wire                     poisoned_valid,
    input  wire [`ELD_GALLOC_W-1:0] poisoned_alloc,
    input  wire                     overflow_valid,
    input  wire                     dropped_valid,
    input  wire [`ELD_GALLOC_W-1:0] loss_alloc,
    output wire                     ev_valid,
    input  wire                     ev_ready,
    output wire [              3:0] ev_record,
    output wire [              1:0] ev_sev,
    output wire [              7:0] ev_ierr,
    output wire [             63:0] ev_addr,
    output wire                     ev_covered,
    output wire [       LOST_W-1:0] lost_count
);

  localparam ALLOC_W = `ELD_GALLOC_W;
  localparam [3:0] RECORD = PORT;
  localparam [LOST_W-1:0] LOST_MAX = {LOST_W{1'b1}};
  localparam [LOST_W-1:0] LOST_ROOM_TWO = {{(LOST_W - 1) {1'b1}}, 1'b0};

  // One pending slot per kind; a loss event carries covered or not
  reg                poison_pending_reg;
  reg  [ALLOC_W-1:0] poison_alloc_reg;
  reg                loss_pending_reg;
  reg                loss_covered_reg;
  reg  [ALLOC_W-1:0] loss_alloc_reg;
  wire               loss_in;
  wire               take_loss;
  wire               take_poison;
  wire               load;
  wire [        1:0] lost_now;
  reg  [        1:0] lost_waiting_reg;
  wire [        1:0] lost_left;
  wire               take_lost;
  wire [ LOST_W-1:0] lost_step;
  wire [ LOST_W-1:0] lost_count_next;

  reg                ev_valid_reg;
  reg  [        1:0] ev_sev_reg;
  reg  [        7:0] ev_ierr_reg;
  reg  [ALLOC_W-1:0] ev_alloc_reg;
  reg                ev_covered_reg;
  reg  [ LOST_W-1:0] lost_count_reg;

  // Load the output register: losses, then lost events, then poison
  assign load = !ev_valid_reg || ev_ready;
  assign take_loss = load && loss_pending_reg;
  assign take_lost = load && !loss_pending_reg && (lost_waiting_reg != 2'd0);
  assign take_poison = load && !loss_pending_reg && (lost_waiting_reg == 2'd0) && poison_pending_reg;
  assign loss_in = overflow_valid || dropped_valid;

  // Count an event that finds its slot still full
  assign lost_now[0] = loss_in && loss_pending_reg && !take_loss;
  assign lost_now[1] = poisoned_valid && poison_pending_reg && !take_poison;

  always @(posedge clk) begin
    if (rst) begin
      poison_pending_reg <= 1'b0;
      loss_pending_reg   <= 1'b0;
      ev_valid_reg       <= 1'b0;
      lost_count_reg     <= {LOST_W{1'b0}};
    end else begin
      if (poisoned_valid) begin
        poison_pending_reg <= 1'b1;
      end else if (take_poison) begin
        poison_pending_reg <= 1'b0;
      end
      if (loss_in) begin
        loss_pending_reg <= 1'b1;
      end else if (take_loss) begin
        loss_pending_reg <= 1'b0;
      end
      if (take_lost || take_loss || take_poison) begin
        ev_valid_reg <= 1'b1;
      end else if (ev_ready) begin
        ev_valid_reg <= 1'b0;
      end
      lost_count_reg <= lost_count_next;
    end
  end

  // Count both losses of a cycle, saturating
  assign lost_step = {
    {(LOST_W - 2) {1'b0}}, lost_now[0] && lost_now[1], lost_now[0] != lost_now[1]
  };
  assign lost_count_next = (lost_count_reg == LOST_MAX) ? LOST_MAX
      : ((lost_now == 2'b11) && (lost_count_reg == LOST_ROOM_TWO)) ? LOST_MAX
      : lost_count_reg + lost_step;

  // Record each lost event as a UE. Up to two wait, and a loss that finds two
  // waiting merges with them, so the lost counter keeps the exact number.
  assign lost_left = lost_waiting_reg - {1'b0, take_lost};

  always @(posedge clk) begin
    if (rst) begin
      lost_waiting_reg <= 2'd0;
    end else if (lost_now == 2'b11) begin
      lost_waiting_reg <= 2'd2;
    end else if (lost_now != 2'b00) begin
      lost_waiting_reg <= (lost_left == 2'd0) ? 2'd1 : 2'd2;
    end else begin
      lost_waiting_reg <= lost_left;
    end
  end

  // Keep the slot contents unless a new event replaces them
  always @(posedge clk) begin
    if (poisoned_valid && (!poison_pending_reg || take_poison)) begin
      poison_alloc_reg <= poisoned_alloc;
    end
    if (loss_in && (!loss_pending_reg || take_loss)) begin
      loss_alloc_reg   <= loss_alloc;
      loss_covered_reg <= overflow_valid;
    end
  end

  always @(posedge clk) begin
    if (take_loss) begin
      ev_sev_reg     <= `ELD_SEV_UE;
      ev_ierr_reg    <= loss_covered_reg ? `ELD_IERR_BUF_OVERFLOW : `ELD_IERR_ALLOC_DROPPED;
      ev_alloc_reg   <= loss_alloc_reg;
      ev_covered_reg <= loss_covered_reg;
    end else if (take_lost) begin
      ev_sev_reg     <= `ELD_SEV_UE;
      ev_ierr_reg    <= `ELD_IERR_EV_LOST;
      ev_alloc_reg   <= {ALLOC_W{1'b0}};
      ev_covered_reg <= 1'b0;
    end else if (take_poison) begin
      ev_sev_reg     <= `ELD_SEV_DE;
      ev_ierr_reg    <= `ELD_IERR_POISONED;
      ev_alloc_reg   <= poison_alloc_reg;
      ev_covered_reg <= 1'b0;
    end
  end

  assign ev_valid   = ev_valid_reg;
  assign ev_record  = RECORD;
  assign ev_sev     = ev_sev_reg;
  assign ev_ierr    = ev_ierr_reg;
  assign ev_addr    = {{(64 - ALLOC_W) {1'b0}}, ev_alloc_reg};
  assign ev_covered = ev_covered_reg;
  assign lost_count = lost_count_reg;

endmodule
