// DBA excess shares between the passes

`include "eld_defs.vh"

module eld_dba_share #(
    parameter WEIGHT_SUM_W = 19,
    parameter DEMAND_SUM_W = 27
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    start,
    input  wire [  `ELD_POS_W-1:0] budget_left,
    input  wire [WEIGHT_SUM_W-1:0] weight_na,
    input  wire [WEIGHT_SUM_W-1:0] weight_be,
    input  wire [DEMAND_SUM_W-1:0] demand_na,
    input  wire [DEMAND_SUM_W-1:0] demand_be,
    output wire                    done,
    output wire                    na_all,
    output wire                    be_all,
    output wire [  `ELD_POS_W-1:0] share_na,
    output wire [  `ELD_POS_W-1:0] share_be
);

  localparam POS_W = `ELD_POS_W;
  localparam STATE_IDLE = 2'd0;
  localparam STATE_NA = 2'd1;
  localparam STATE_BE = 2'd2;
  localparam STATE_DIVIDE = 2'd3;

  reg  [             1:0] state_reg;
  reg                     done_reg;
  reg                     na_all_reg;
  reg                     be_all_reg;
  reg                     na_divide_reg;
  reg                     be_divide_reg;
  reg  [       POS_W-1:0] excess_reg;
  reg  [       POS_W-1:0] excess_be_reg;
  wire                    na_none;
  wire                    na_fits;
  wire                    be_none;
  wire                    be_fits;
  wire [DEMAND_SUM_W-1:0] excess_wide;
  wire [DEMAND_SUM_W-1:0] excess_be_wide;
  wire [       POS_W-1:0] na_rest;
  wire                    na_start;
  wire                    be_start;
  wire                    na_done;
  wire                    be_done;
  wire [       POS_W-1:0] na_quotient;
  wire [       POS_W-1:0] be_quotient;

  assign excess_wide = {{(DEMAND_SUM_W - POS_W) {1'b0}}, excess_reg};
  assign excess_be_wide = {{(DEMAND_SUM_W - POS_W) {1'b0}}, excess_be_reg};
  assign na_none = (weight_na == {WEIGHT_SUM_W{1'b0}});
  assign na_fits = (demand_na <= excess_wide);
  assign na_rest = excess_reg - demand_na[POS_W-1:0];
  assign be_none = (weight_be == {WEIGHT_SUM_W{1'b0}});
  assign be_fits = (demand_be <= excess_be_wide);
  assign na_start = (state_reg == STATE_NA) && !na_none && !na_fits;
  assign be_start = (state_reg == STATE_BE) && !be_none && !be_fits;

  // Decide each class, then divide where the demand does not fit
  always @(posedge clk) begin
    if (rst) begin
      state_reg <= STATE_IDLE;
      done_reg <= 1'b0;
      na_all_reg <= 1'b0;
      be_all_reg <= 1'b0;
      na_divide_reg <= 1'b0;
      be_divide_reg <= 1'b0;
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (start) begin
            state_reg <= STATE_NA;
            done_reg  <= 1'b0;
          end
        end
        STATE_NA: begin
          na_all_reg <= !na_none && na_fits;
          na_divide_reg <= na_start;
          state_reg <= STATE_BE;
        end
        STATE_BE: begin
          be_all_reg <= !be_none && be_fits;
          be_divide_reg <= be_start;
          state_reg <= STATE_DIVIDE;
        end
        default: begin
          if ((!na_divide_reg || na_done) && (!be_divide_reg || be_done)) begin
            done_reg  <= 1'b1;
            state_reg <= STATE_IDLE;
          end
        end
      endcase
    end
  end

  // Excess left for best effort
  always @(posedge clk) begin
    if (start) begin
      excess_reg <= budget_left;
    end
    if (state_reg == STATE_NA) begin
      if (na_none) begin
        excess_be_reg <= excess_reg;
      end else if (na_fits) begin
        excess_be_reg <= na_rest;
      end else begin
        excess_be_reg <= {POS_W{1'b0}};
      end
    end
  end

  eld_dba_divider #(
      .DIVIDEND_W(POS_W),
      .DIVISOR_W (WEIGHT_SUM_W)
  ) u_na_divider (
      .clk     (clk),
      .rst     (rst),
      .start   (na_start),
      .dividend(excess_reg),
      .divisor (weight_na),
      .done    (na_done),
      .quotient(na_quotient)
  );

  eld_dba_divider #(
      .DIVIDEND_W(POS_W),
      .DIVISOR_W (WEIGHT_SUM_W)
  ) u_be_divider (
      .clk     (clk),
      .rst     (rst),
      .start   (be_start),
      .dividend(excess_be_reg),
      .divisor (weight_be),
      .done    (be_done),
      .quotient(be_quotient)
  );

  assign done = done_reg;
  assign na_all = na_all_reg;
  assign be_all = be_all_reg;
  assign share_na = na_divide_reg ? na_quotient : {POS_W{1'b0}};
  assign share_be = be_divide_reg ? be_quotient : {POS_W{1'b0}};

endmodule
