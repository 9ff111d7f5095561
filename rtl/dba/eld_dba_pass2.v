// DBA pass 2: excess grants, state writes and map grants

`include "eld_defs.vh"

module eld_dba_pass2 #(
    parameter ALLOCS_PER_PORT = 1024,
    parameter INDEX_W         = $clog2(ALLOCS_PER_PORT)
) (
    input  wire                         clk,
    input  wire                         rst,
    input  wire                         start,
    input  wire                         withheld,
    input  wire [     `ELD_STAMP_W-1:0] map_stamp,
    input  wire [          INDEX_W-1:0] rotation,
    input  wire [      `ELD_RATE_W-1:0] min_grant,
    input  wire [                  7:0] guard,
    input  wire [       `ELD_POS_W-1:0] budget,
    input  wire [                  9:0] alloc_count,
    input  wire [                  8:0] burst_count,
    input  wire                         na_all,
    input  wire                         be_all,
    input  wire [       `ELD_POS_W-1:0] share_na,
    input  wire [       `ELD_POS_W-1:0] share_be,
    // Scratch read, data one cycle after the request
    output wire                         scratch_re,
    output wire [          INDEX_W-1:0] scratch_addr,
    input  wire                         sc_active,
    input  wire                         sc_state_ue,
    input  wire                         sc_run_start,
    input  wire [          INDEX_W-1:0] sc_run,
    input  wire [      `ELD_RATE_W-1:0] sc_pg,
    input  wire [      `ELD_RATE_W-1:0] sc_na_demand,
    input  wire [      `ELD_RATE_W-1:0] sc_be_demand,
    input  wire [    `ELD_WEIGHT_W-1:0] sc_weight,
    input  wire [       `ELD_ONU_W-1:0] sc_onu,
    input  wire [                  5:0] sc_preamble,
    input  wire [                  1:0] sc_delim,
    input  wire                         sc_rate,
    input  wire [       `ELD_EQD_W-1:0] sc_eqd,
    input  wire [    `ELD_CREDIT_W-1:0] sc_fc,
    input  wire [    `ELD_CREDIT_W-1:0] sc_ac,
    input  wire [       `ELD_OCC_W-1:0] sc_occ,
    input  wire [       `ELD_AGE_W-1:0] sc_age,
    input  wire [       `ELD_OCC_W-1:0] sc_gs,
    input  wire [       `ELD_OCC_W-1:0] sc_hsince,
    input  wire [     `ELD_SINCE_W-1:0] sc_since,
    input  wire [      `ELD_RATE_W-1:0] sc_hw,
    input  wire [      `ELD_RATE_W-1:0] sc_g1,
    input  wire [      `ELD_RATE_W-1:0] sc_h1,
    input  wire [      `ELD_RATE_W-1:0] sc_g2,
    input  wire [      `ELD_RATE_W-1:0] sc_h2,
    input  wire                         sc_gr3,
    // Reserved flag per run, data one cycle after the request
    output wire                         reserved_re,
    output wire [          INDEX_W-1:0] reserved_addr,
    input  wire                         reserved_data,
    // Map grants
    output wire                         grant_valid,
    input  wire                         grant_ready,
    output wire [     `ELD_ALLOC_W-1:0] grant_alloc,
    output wire [       `ELD_ONU_W-1:0] grant_onu,
    output wire [      `ELD_RATE_W-1:0] grant_len,
    output wire [                  5:0] grant_preamble,
    output wire [                  1:0] grant_delim,
    output wire                         grant_rate,
    output wire [       `ELD_EQD_W-1:0] grant_eqd,
    output wire                         grant_last,
    // State table write
    output wire                         state_wr_valid,
    input  wire                         state_wr_ready,
    output wire [     `ELD_ALLOC_W-1:0] state_wr_index,
    output wire [`ELD_STATE_DATA_W-1:0] state_wr_data,
    // Results
    output wire                         done,
    output wire                         refused_found,
    output wire [          INDEX_W-1:0] refused_run_index
);

  localparam RATE_W = `ELD_RATE_W;
  localparam CREDIT_W = `ELD_CREDIT_W;
  localparam OCC_W = `ELD_OCC_W;
  localparam AGE_W = `ELD_AGE_W;
  localparam SINCE_W = `ELD_SINCE_W;
  localparam WEIGHT_W = `ELD_WEIGHT_W;
  localparam POS_W = `ELD_POS_W;
  localparam EQD_W = `ELD_EQD_W;
  localparam STATE_W = `ELD_STATE_DATA_W;
  localparam PRODUCT_W = RATE_W + WEIGHT_W;
  localparam HALF_W = WEIGHT_W / 2;
  localparam DIGIT_W = 2;
  localparam MULTIPLE_W = POS_W + DIGIT_W;
  localparam EXCESS_W = RATE_W + 1;
  localparam COST_W = 10;
  localparam SIZE_W = EXCESS_W + 1;
  localparam COUNT_W = INDEX_W + 1;
  localparam integer ALLOCS_VALUE = ALLOCS_PER_PORT;
  localparam [COUNT_W-1:0] ALLOC_COUNT = ALLOCS_VALUE[COUNT_W-1:0];
  localparam [COUNT_W-1:0] ONE_COUNT = 1;
  localparam [9:0] MAX_ALLOCS = `ELD_MAX_ALLOCS_FRAME;
  localparam [8:0] MAX_BURSTS = `ELD_MAX_BURSTS_FRAME;
  localparam [SINCE_W-1:0] SINCE_MAX = {SINCE_W{1'b1}};
  localparam [OCC_W-1:0] GSINCE_MAX = {OCC_W{1'b1}};
  localparam [RATE_W-1:0] GRANT_UNKNOWN = {RATE_W{1'b1}};
  localparam [COST_W-1:0] REPORT_AND_DELIM_10G = `ELD_REPORT_WORDS + 1;
  localparam [COST_W-1:0] REPORT_AND_DELIM_25G = `ELD_REPORT_WORDS_25G + 1;
  localparam [SIZE_W-1:0] REPORT_SIZE_10G = `ELD_REPORT_WORDS;
  localparam [SIZE_W-1:0] REPORT_SIZE_25G = `ELD_REPORT_WORDS_25G;
  localparam FIFO_DEPTH = 16;
  localparam FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam INFLIGHT_W = 5;
  localparam [INFLIGHT_W:0] FIFO_LIMIT = FIFO_DEPTH;
  localparam GRANT_W = 1 + INDEX_W + `ELD_ONU_W + RATE_W + 6 + 2 + 1 + EQD_W;
  localparam STATE_ENTRY_W = INDEX_W + STATE_W;
  localparam STAMP_W = `ELD_STAMP_W;
  // State fields that pass 2 writes as pass 1 formed them: hsince, the hinted
  // words of the map frame, the moved record entries 1 and 2 and gr3
  localparam CARRY_W = OCC_W + 5 * RATE_W + 1;

  // Issue
  reg  [         COUNT_W-1:0] position_reg;
  reg  [      INFLIGHT_W-1:0] inflight_reg;
  wire                        issue;
  wire                        credit;
  wire [      INFLIGHT_W-1:0] inflight_next;
  wire [    FIFO_COUNT_W-1:0] grant_count;
  wire [    FIFO_COUNT_W-1:0] state_count;
  reg                         r_valid_reg;
  reg  [         INDEX_W-1:0] r_index_reg;

  // Stage S: scratch entry
  reg                         s_valid_reg;
  reg  [         INDEX_W-1:0] s_index_reg;
  reg                         s_active_reg;
  reg                         s_state_ue_reg;
  reg                         s_run_start_reg;
  reg  [         INDEX_W-1:0] s_run_reg;
  reg  [          RATE_W-1:0] s_pg_reg;
  reg  [          RATE_W-1:0] s_na_reg;
  reg  [          RATE_W-1:0] s_be_reg;
  reg  [        WEIGHT_W-1:0] s_weight_na_reg;
  reg  [        WEIGHT_W-1:0] s_weight_be_reg;
  reg  [      `ELD_ONU_W-1:0] s_onu_reg;
  reg  [                 5:0] s_pre_reg;
  reg  [                 1:0] s_delim_reg;
  reg                         s_rate_reg;
  reg  [           EQD_W-1:0] s_eqd_reg;
  reg  [        CREDIT_W-1:0] s_fc_reg;
  reg  [        CREDIT_W-1:0] s_ac_reg;
  reg  [           OCC_W-1:0] s_occ_reg;
  reg  [           AGE_W-1:0] s_age_reg;
  reg  [           OCC_W-1:0] s_gsince_reg;
  reg  [         SINCE_W-1:0] s_since_reg;
  reg  [         CARRY_W-1:0] s_carry_reg;
  wire [          RATE_W-1:0] s_pg_used;
  reg  [           POS_W-1:0] share_na_reg;
  reg  [           POS_W-1:0] share_be_reg;
  reg  [      MULTIPLE_W-1:0] triple_na_reg;
  reg  [      MULTIPLE_W-1:0] triple_be_reg;
  wire [PRODUCT_W-HALF_W-1:0] s_na_low;
  wire [PRODUCT_W-HALF_W-1:0] s_na_high;
  wire [PRODUCT_W-HALF_W-1:0] s_be_low;
  wire [PRODUCT_W-HALF_W-1:0] s_be_high;

  // Stage T: partial products and fixed credit used
  reg                         t_valid_reg;
  reg  [         INDEX_W-1:0] t_index_reg;
  reg                         t_active_reg;
  reg                         t_state_ue_reg;
  reg                         t_run_start_reg;
  reg  [          RATE_W-1:0] t_pg_reg;
  reg  [          RATE_W-1:0] t_na_reg;
  reg  [          RATE_W-1:0] t_be_reg;
  reg  [PRODUCT_W-HALF_W-1:0] t_na_low_reg;
  reg  [PRODUCT_W-HALF_W-1:0] t_na_high_reg;
  reg  [PRODUCT_W-HALF_W-1:0] t_be_low_reg;
  reg  [PRODUCT_W-HALF_W-1:0] t_be_high_reg;
  reg  [      `ELD_ONU_W-1:0] t_onu_reg;
  reg  [                 5:0] t_pre_reg;
  reg  [                 1:0] t_delim_reg;
  reg                         t_rate_reg;
  reg  [           EQD_W-1:0] t_eqd_reg;
  reg  [          COST_W-1:0] t_cost_reg;
  reg  [        CREDIT_W-1:0] t_fc_reg;
  reg  [        CREDIT_W-1:0] t_ac_reg;
  reg  [        CREDIT_W-1:0] t_used_fixed_reg;
  reg  [           OCC_W-1:0] t_occ_reg;
  reg  [           AGE_W-1:0] t_age_reg;
  reg  [           OCC_W-1:0] t_gsince_reg;
  reg  [         SINCE_W-1:0] t_since_reg;
  reg  [         CARRY_W-1:0] t_carry_reg;

  // Stage U: products
  reg                         u_valid_reg;
  reg  [         INDEX_W-1:0] u_index_reg;
  reg                         u_active_reg;
  reg                         u_state_ue_reg;
  reg                         u_run_start_reg;
  reg                         u_reserved_reg;
  reg  [          RATE_W-1:0] u_pg_reg;
  reg  [          RATE_W-1:0] u_na_reg;
  reg  [          RATE_W-1:0] u_be_reg;
  reg  [       PRODUCT_W-1:0] u_na_product_reg;
  reg  [       PRODUCT_W-1:0] u_be_product_reg;
  reg  [      `ELD_ONU_W-1:0] u_onu_reg;
  reg  [                 5:0] u_pre_reg;
  reg  [                 1:0] u_delim_reg;
  reg                         u_rate_reg;
  reg  [           EQD_W-1:0] u_eqd_reg;
  reg  [          COST_W-1:0] u_cost_reg;
  reg  [          COST_W+6:0] u_thr_new_reg;
  reg  [        CREDIT_W-1:0] u_fc_reg;
  reg  [        CREDIT_W-1:0] u_ac_reg;
  reg  [        CREDIT_W-1:0] u_used_fixed_reg;
  reg  [          RATE_W-1:0] u_rest_reg;
  reg  [           OCC_W-1:0] u_occ_reg;
  reg  [           AGE_W-1:0] u_age_reg;
  reg  [           OCC_W-1:0] u_gsince_reg;
  reg  [         SINCE_W-1:0] u_since_reg;
  reg  [         CARRY_W-1:0] u_carry_reg;

  // Stage V: class grants and assured credit used
  reg                         v_valid_reg;
  reg  [         INDEX_W-1:0] v_index_reg;
  reg                         v_active_reg;
  reg                         v_state_ue_reg;
  reg                         v_run_start_reg;
  reg                         v_reserved_reg;
  reg  [          RATE_W-1:0] v_pg_reg;
  reg  [          RATE_W-1:0] v_xna_reg;
  reg  [          RATE_W-1:0] v_xbe_reg;
  reg  [      `ELD_ONU_W-1:0] v_onu_reg;
  reg  [                 5:0] v_pre_reg;
  reg  [                 1:0] v_delim_reg;
  reg                         v_rate_reg;
  reg  [           EQD_W-1:0] v_eqd_reg;
  reg  [          COST_W-1:0] v_cost_reg;
  reg  [          COST_W+6:0] v_thr_new_reg;
  reg  [        CREDIT_W-1:0] v_fc_reg;
  reg  [        CREDIT_W-1:0] v_ac_reg;
  reg  [        CREDIT_W-1:0] v_used_fixed_reg;
  reg  [        CREDIT_W-1:0] v_used_assured_reg;
  reg  [           OCC_W-1:0] v_occ_reg;
  reg  [           AGE_W-1:0] v_age_reg;
  reg  [           OCC_W-1:0] v_gsince_reg;
  reg  [         SINCE_W-1:0] v_since_reg;
  reg  [         CARRY_W-1:0] v_carry_reg;

  // Stage W: excess request and the new state parts
  reg                         w_valid_reg;
  reg  [         INDEX_W-1:0] w_index_reg;
  reg                         w_active_reg;
  reg                         w_state_ue_reg;
  reg                         w_run_start_reg;
  reg                         w_reserved_reg;
  reg  [          RATE_W-1:0] w_pg_reg;
  reg  [        EXCESS_W-1:0] w_excess_reg;
  reg  [      `ELD_ONU_W-1:0] w_onu_reg;
  reg  [                 5:0] w_pre_reg;
  reg  [                 1:0] w_delim_reg;
  reg                         w_rate_reg;
  reg  [           EQD_W-1:0] w_eqd_reg;
  reg  [          COST_W-1:0] w_cost_reg;
  reg  [          COST_W+6:0] w_thr_new_reg;
  reg  [        CREDIT_W-1:0] w_fc_reg;
  reg  [        CREDIT_W-1:0] w_ac_reg;
  reg  [           OCC_W-1:0] w_occ_reg;
  reg  [           AGE_W-1:0] w_age_reg;
  reg  [             OCC_W:0] w_gsince_reg;
  reg  [         SINCE_W-1:0] w_since_reg;
  reg  [         CARRY_W-1:0] w_carry_reg;

  // Stage X: request sizes with and without the run overhead
  wire                        w_new;
  wire                        w_below_min;
  wire [        EXCESS_W-1:0] w_min_grant;
  wire [          SIZE_W-1:0] w_report_size;
  reg                         x_valid_reg;
  reg  [         INDEX_W-1:0] x_index_reg;
  reg                         x_active_reg;
  reg                         x_state_ue_reg;
  reg                         x_run_start_reg;
  reg                         x_reserved_reg;
  reg                         x_new_reg;
  reg                         x_wants_reg;
  reg  [          RATE_W-1:0] x_pg_reg;
  reg  [           POS_W-1:0] x_request_reg;
  reg  [          SIZE_W-1:0] x_size_paid_reg;
  reg  [          SIZE_W-1:0] x_size_open_reg;
  reg  [          SIZE_W-1:0] x_least_paid_reg;
  reg  [          SIZE_W-1:0] x_least_open_reg;
  reg  [          COST_W-1:0] x_extra_paid_reg;
  reg  [          COST_W-1:0] x_extra_open_reg;
  reg  [      `ELD_ONU_W-1:0] x_onu_reg;
  reg  [                 5:0] x_pre_reg;
  reg  [                 1:0] x_delim_reg;
  reg                         x_rate_reg;
  reg  [           EQD_W-1:0] x_eqd_reg;
  reg  [        CREDIT_W-1:0] x_fc_reg;
  reg  [        CREDIT_W-1:0] x_ac_reg;
  reg  [           OCC_W-1:0] x_occ_reg;
  reg  [           AGE_W-1:0] x_age_reg;
  reg  [             OCC_W:0] x_gsince_reg;
  reg  [         SINCE_W-1:0] x_since_reg;
  reg  [         CARRY_W-1:0] x_carry_reg;

  // Stage Y: budget step
  reg  [           POS_W-1:0] budget_reg;
  reg  [                 9:0] alloc_count_reg;
  reg  [                 8:0] burst_count_reg;
  reg                         paid_reg;
  reg  [         INDEX_W-1:0] run_first_reg;
  reg                         refused_found_reg;
  reg  [         INDEX_W-1:0] refused_run_reg;
  wire                        paid_now;
  wire                        charged;
  wire                        slot_limit;
  wire [          SIZE_W-1:0] budget_wide;
  // Unused: the bits of each rest between the budget's width and the borrow
  /* verilator lint_off UNUSEDSIGNAL */
  wire [            SIZE_W:0] rest_paid;
  wire [            SIZE_W:0] rest_open;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                        full_paid;
  wire                        full_open;
  wire                        part_paid;
  wire                        part_open;
  wire [           POS_W-1:0] left_paid;
  wire [           POS_W-1:0] left_open;
  wire [           POS_W-1:0] partial_paid;
  wire [           POS_W-1:0] partial_open;
  wire                        fits_full;
  wire                        fits_part;
  wire                        granted;
  wire [           POS_W-1:0] excess_grant;
  wire [           POS_W-1:0] budget_next;
  wire                        refused;
  wire [         INDEX_W-1:0] run_first_now;
  reg                         y_valid_reg;
  reg  [         INDEX_W-1:0] y_index_reg;
  reg                         y_active_reg;
  reg                         y_state_ue_reg;
  reg  [          RATE_W-1:0] y_pg_reg;
  reg  [           POS_W-1:0] y_excess_grant_reg;
  reg  [      `ELD_ONU_W-1:0] y_onu_reg;
  reg  [                 5:0] y_pre_reg;
  reg  [                 1:0] y_delim_reg;
  reg                         y_rate_reg;
  reg  [           EQD_W-1:0] y_eqd_reg;
  reg  [        CREDIT_W-1:0] y_fc_reg;
  reg  [        CREDIT_W-1:0] y_ac_reg;
  reg  [           OCC_W-1:0] y_occ_reg;
  reg  [           AGE_W-1:0] y_age_reg;
  reg  [             OCC_W:0] y_gsince_reg;
  reg  [         SINCE_W-1:0] y_since_reg;
  reg  [         CARRY_W-1:0] y_carry_reg;

  // Stage Z: final grant and state entry
  reg                         z_valid_reg;
  reg  [         INDEX_W-1:0] z_index_reg;
  reg                         z_active_reg;
  reg                         z_state_ue_reg;
  reg  [          RATE_W-1:0] z_grant_reg;
  reg  [      `ELD_ONU_W-1:0] z_onu_reg;
  reg  [                 5:0] z_pre_reg;
  reg  [                 1:0] z_delim_reg;
  reg                         z_rate_reg;
  reg  [           EQD_W-1:0] z_eqd_reg;
  reg  [        CREDIT_W-1:0] z_fc_reg;
  reg  [        CREDIT_W-1:0] z_ac_reg;
  reg  [           OCC_W-1:0] z_occ_reg;
  reg  [           AGE_W-1:0] z_age_reg;
  reg  [           OCC_W+1:0] z_gsince_reg;
  reg  [         SINCE_W-1:0] z_since_reg;
  reg  [         CARRY_W-1:0] z_carry_reg;
  wire [           OCC_W-1:0] z_gsince_sat;
  wire [         STATE_W-1:0] z_state;
  wire [         STATE_W-1:0] z_entry;
  wire [         STATE_W-1:0] z_unknown;
  wire [           OCC_W-1:0] z_hsince;
  wire [          RATE_W-1:0] z_hw;
  wire [          RATE_W-1:0] z_g1;
  wire [          RATE_W-1:0] z_h1;
  wire [          RATE_W-1:0] z_g2;
  wire [          RATE_W-1:0] z_h2;
  wire                        z_gr3;

  // Outputs
  reg                         last_sent_reg;
  reg                         done_reg;
  wire                        grant_push;
  wire                        state_push;
  wire                        last_push;
  wire                        grant_in_ready;
  wire [         GRANT_W-1:0] grant_in;
  wire [         GRANT_W-1:0] grant_out;
  wire [   STATE_ENTRY_W-1:0] state_in;
  wire [   STATE_ENTRY_W-1:0] state_out;
  wire [         INDEX_W-1:0] grant_out_alloc;
  wire [         INDEX_W-1:0] state_out_index;

  // Ready of the queues is known from the credit
  /* verilator lint_off UNUSEDSIGNAL */
  wire                        state_room;
  /* verilator lint_on UNUSEDSIGNAL */

  // Issue scratch reads while both output queues have room for every entry
  // in flight
  assign credit = (({1'b0, inflight_reg} + {{(INFLIGHT_W + 1 - FIFO_COUNT_W) {1'b0}}, grant_count}) < FIFO_LIMIT)
      && (({1'b0, inflight_reg} + {{(INFLIGHT_W + 1 - FIFO_COUNT_W) {1'b0}}, state_count}) < FIFO_LIMIT);
  assign issue = (position_reg != ALLOC_COUNT) && credit;
  assign scratch_re = issue;
  assign scratch_addr = rotation + position_reg[INDEX_W-1:0];
  assign inflight_next = inflight_reg + {{(INFLIGHT_W - 1) {1'b0}}, issue} - {{(INFLIGHT_W - 1) {1'b0}}, z_valid_reg};

  always @(posedge clk) begin
    if (rst) begin
      position_reg <= ALLOC_COUNT;
      inflight_reg <= {INFLIGHT_W{1'b0}};
      r_valid_reg  <= 1'b0;
    end else begin
      if (start) begin
        position_reg <= {COUNT_W{1'b0}};
      end else if (issue) begin
        position_reg <= position_reg + ONE_COUNT;
      end
      inflight_reg <= inflight_next;
      r_valid_reg  <= issue;
    end
  end

  always @(posedge clk) begin
    r_index_reg <= scratch_addr;
  end

  // Capture the scratch entry
  always @(posedge clk) begin
    if (rst) begin
      s_valid_reg <= 1'b0;
    end else begin
      s_valid_reg <= r_valid_reg;
    end
  end

  always @(posedge clk) begin
    s_index_reg <= r_index_reg;
    s_active_reg <= sc_active;
    s_state_ue_reg <= sc_state_ue;
    s_run_start_reg <= sc_run_start;
    s_run_reg <= sc_run;
    s_pg_reg <= sc_pg;
    s_na_reg <= sc_na_demand;
    s_be_reg <= sc_be_demand;
    s_weight_na_reg <= sc_weight;
    s_weight_be_reg <= sc_weight;
    s_onu_reg <= sc_onu;
    s_pre_reg <= sc_preamble;
    s_delim_reg <= sc_delim;
    s_rate_reg <= sc_rate;
    s_eqd_reg <= sc_eqd;
    s_fc_reg <= sc_fc;
    s_ac_reg <= sc_ac;
    s_occ_reg <= sc_occ;
    s_age_reg <= sc_age;
    s_gsince_reg <= sc_gs;
    s_since_reg <= sc_since;
    s_carry_reg <= {sc_hsince, sc_hw, sc_g1, sc_h1, sc_g2, sc_h2, sc_gr3};
  end

  // Look up the run's reserved flag
  assign reserved_re   = s_valid_reg;
  assign reserved_addr = s_run_reg;

  // Take the shares and their triples at the start of the pass
  always @(posedge clk) begin
    if (start) begin
      share_na_reg  <= share_na;
      share_be_reg  <= share_be;
      triple_na_reg <= {1'b0, share_na, 1'b0} + {2'b00, share_na};
      triple_be_reg <= {1'b0, share_be, 1'b0} + {2'b00, share_be};
    end
  end

  // Multiply a share by two radix-4 digits of a weight half
  function [PRODUCT_W-HALF_W-1:0] digit_product;
    input [POS_W-1:0] share;
    input [MULTIPLE_W-1:0] triple;
    input [HALF_W-1:0] digits;
    reg [MULTIPLE_W-1:0] low;
    reg [MULTIPLE_W-1:0] high;
    begin
      case (digits[DIGIT_W-1:0])
        2'd0: low = {MULTIPLE_W{1'b0}};
        2'd1: low = {2'b00, share};
        2'd2: low = {1'b0, share, 1'b0};
        default: low = triple;
      endcase
      case (digits[HALF_W-1:DIGIT_W])
        2'd0: high = {MULTIPLE_W{1'b0}};
        2'd1: high = {2'b00, share};
        2'd2: high = {1'b0, share, 1'b0};
        default: high = triple;
      endcase
      digit_product = {{DIGIT_W{1'b0}}, low} + {high, {DIGIT_W{1'b0}}};
    end
  endfunction

  assign s_na_low = digit_product(share_na_reg, triple_na_reg, s_weight_na_reg[HALF_W-1:0]);
  assign s_na_high = digit_product(share_na_reg, triple_na_reg, s_weight_na_reg[WEIGHT_W-1:HALF_W]);
  assign s_be_low = digit_product(share_be_reg, triple_be_reg, s_weight_be_reg[HALF_W-1:0]);
  assign s_be_high = digit_product(share_be_reg, triple_be_reg, s_weight_be_reg[WEIGHT_W-1:HALF_W]);

  // Take the fixed credit used
  assign s_pg_used = withheld ? {RATE_W{1'b0}} : s_pg_reg;

  always @(posedge clk) begin
    if (rst) begin
      t_valid_reg <= 1'b0;
    end else begin
      t_valid_reg <= s_valid_reg;
    end
  end

  always @(posedge clk) begin
    t_index_reg <= s_index_reg;
    t_active_reg <= s_active_reg;
    t_state_ue_reg <= s_state_ue_reg;
    t_run_start_reg <= s_run_start_reg;
    t_pg_reg <= s_pg_used;
    t_na_reg <= s_na_reg;
    t_be_reg <= s_be_reg;
    t_na_low_reg <= s_na_low;
    t_na_high_reg <= s_na_high;
    t_be_low_reg <= s_be_low;
    t_be_high_reg <= s_be_high;
    t_onu_reg <= s_onu_reg;
    t_pre_reg <= s_pre_reg;
    t_delim_reg <= s_delim_reg;
    t_rate_reg <= s_rate_reg;
    t_eqd_reg <= s_eqd_reg;
    t_cost_reg <= {2'b00, guard} + {4'b0000, s_pre_reg} + {8'b0, s_delim_reg} + (s_rate_reg ? REPORT_AND_DELIM_25G : REPORT_AND_DELIM_10G);
    t_fc_reg <= s_fc_reg;
    t_ac_reg <= s_ac_reg;
    t_used_fixed_reg <= (s_fc_reg < {{(CREDIT_W - RATE_W) {1'b0}}, s_pg_used}) ? s_fc_reg : {{(CREDIT_W - RATE_W) {1'b0}}, s_pg_used};
    t_occ_reg <= s_occ_reg;
    t_age_reg <= s_age_reg;
    t_gsince_reg <= s_gsince_reg;
    t_since_reg <= s_since_reg;
    t_carry_reg <= s_carry_reg;
  end

  // Add the partial products
  always @(posedge clk) begin
    if (rst) begin
      u_valid_reg <= 1'b0;
    end else begin
      u_valid_reg <= t_valid_reg;
    end
  end

  always @(posedge clk) begin
    u_index_reg <= t_index_reg;
    u_active_reg <= t_active_reg;
    u_state_ue_reg <= t_state_ue_reg;
    u_run_start_reg <= t_run_start_reg;
    u_reserved_reg <= reserved_data;
    u_pg_reg <= t_pg_reg;
    u_na_reg <= t_na_reg;
    u_be_reg <= t_be_reg;
    u_na_product_reg <= {{HALF_W{1'b0}}, t_na_low_reg} + {t_na_high_reg, {HALF_W{1'b0}}};
    u_be_product_reg <= {{HALF_W{1'b0}}, t_be_low_reg} + {t_be_high_reg, {HALF_W{1'b0}}};
    u_onu_reg <= t_onu_reg;
    u_pre_reg <= t_pre_reg;
    u_delim_reg <= t_delim_reg;
    u_rate_reg <= t_rate_reg;
    u_eqd_reg <= t_eqd_reg;
    u_cost_reg <= t_cost_reg;
    u_thr_new_reg <= {7'b0, t_cost_reg} + {1'b0, min_grant};
    u_fc_reg <= t_fc_reg;
    u_ac_reg <= t_ac_reg;
    u_used_fixed_reg <= t_used_fixed_reg;
    u_rest_reg <= t_pg_reg - t_used_fixed_reg[RATE_W-1:0];
    u_occ_reg <= t_occ_reg;
    u_age_reg <= t_age_reg;
    u_gsince_reg <= t_gsince_reg;
    u_since_reg <= t_since_reg;
    u_carry_reg <= t_carry_reg;
  end

  // Grant each class its share, capped at its demand
  always @(posedge clk) begin
    if (rst) begin
      v_valid_reg <= 1'b0;
    end else begin
      v_valid_reg <= u_valid_reg;
    end
  end

  always @(posedge clk) begin
    v_index_reg <= u_index_reg;
    v_active_reg <= u_active_reg;
    v_state_ue_reg <= u_state_ue_reg;
    v_run_start_reg <= u_run_start_reg;
    v_reserved_reg <= u_reserved_reg;
    v_pg_reg <= u_pg_reg;
    if (na_all || (u_na_product_reg >= {{WEIGHT_W{1'b0}}, u_na_reg})) begin
      v_xna_reg <= u_na_reg;
    end else begin
      v_xna_reg <= u_na_product_reg[RATE_W-1:0];
    end
    if (be_all || (u_be_product_reg >= {{WEIGHT_W{1'b0}}, u_be_reg})) begin
      v_xbe_reg <= u_be_reg;
    end else begin
      v_xbe_reg <= u_be_product_reg[RATE_W-1:0];
    end
    v_onu_reg <= u_onu_reg;
    v_pre_reg <= u_pre_reg;
    v_delim_reg <= u_delim_reg;
    v_rate_reg <= u_rate_reg;
    v_eqd_reg <= u_eqd_reg;
    v_cost_reg <= u_cost_reg;
    v_thr_new_reg <= u_thr_new_reg;
    v_fc_reg <= u_fc_reg;
    v_ac_reg <= u_ac_reg;
    v_used_fixed_reg <= u_used_fixed_reg;
    v_used_assured_reg <= (u_ac_reg < {{(CREDIT_W - RATE_W) {1'b0}}, u_rest_reg}) ? u_ac_reg : {{(CREDIT_W - RATE_W) {1'b0}}, u_rest_reg};
    v_occ_reg <= u_occ_reg;
    v_age_reg <= u_age_reg;
    v_gsince_reg <= u_gsince_reg;
    v_since_reg <= u_since_reg;
    v_carry_reg <= u_carry_reg;
  end

  // Total excess request and credits left
  always @(posedge clk) begin
    if (rst) begin
      w_valid_reg <= 1'b0;
    end else begin
      w_valid_reg <= v_valid_reg;
    end
  end

  always @(posedge clk) begin
    w_index_reg <= v_index_reg;
    w_active_reg <= v_active_reg;
    w_state_ue_reg <= v_state_ue_reg;
    w_run_start_reg <= v_run_start_reg;
    w_reserved_reg <= v_reserved_reg;
    w_pg_reg <= v_pg_reg;
    w_excess_reg <= {1'b0, v_xna_reg} + {1'b0, v_xbe_reg};
    w_onu_reg <= v_onu_reg;
    w_pre_reg <= v_pre_reg;
    w_delim_reg <= v_delim_reg;
    w_rate_reg <= v_rate_reg;
    w_eqd_reg <= v_eqd_reg;
    w_cost_reg <= v_cost_reg;
    w_thr_new_reg <= v_thr_new_reg;
    w_fc_reg <= v_fc_reg - v_used_fixed_reg;
    w_ac_reg <= v_ac_reg - v_used_assured_reg;
    w_occ_reg <= v_occ_reg;
    w_age_reg <= v_age_reg;
    w_gsince_reg <= {1'b0, v_gsince_reg} + {{(OCC_W - RATE_W + 1) {1'b0}}, v_pg_reg};
    w_since_reg <= (!v_active_reg || (v_since_reg == SINCE_MAX)) ? v_since_reg : v_since_reg + 1'b1;
    w_carry_reg <= v_carry_reg;
  end

  // Size the request with the minimum grant for a new allocation, with and
  // without the run overhead
  assign w_new = (w_pg_reg == {RATE_W{1'b0}});
  assign w_min_grant = {1'b0, min_grant};
  assign w_below_min = (w_excess_reg < w_min_grant);
  assign w_report_size = w_rate_reg ? REPORT_SIZE_25G : REPORT_SIZE_10G;

  always @(posedge clk) begin
    if (rst) begin
      x_valid_reg <= 1'b0;
    end else begin
      x_valid_reg <= w_valid_reg;
    end
  end

  always @(posedge clk) begin
    x_index_reg <= w_index_reg;
    x_active_reg <= w_active_reg;
    x_state_ue_reg <= w_state_ue_reg;
    x_run_start_reg <= w_run_start_reg;
    x_reserved_reg <= w_reserved_reg;
    x_new_reg <= w_new;
    x_wants_reg <= w_active_reg && !withheld && (w_excess_reg != {EXCESS_W{1'b0}});
    x_pg_reg <= w_pg_reg;
    if (!w_new) begin
      x_request_reg <= w_excess_reg[POS_W-1:0];
      x_size_paid_reg <= {1'b0, w_excess_reg};
      x_size_open_reg <= {1'b0, w_excess_reg};
      x_least_paid_reg <= {{(SIZE_W - 1) {1'b0}}, 1'b1};
      x_least_open_reg <= {{(SIZE_W - 1) {1'b0}}, 1'b1};
      x_extra_paid_reg <= {COST_W{1'b0}};
      x_extra_open_reg <= {COST_W{1'b0}};
    end else begin
      x_request_reg <= w_below_min ? min_grant : w_excess_reg[POS_W-1:0];
      x_size_paid_reg <= (w_below_min ? {1'b0, w_min_grant} : {1'b0, w_excess_reg}) + w_report_size;
      x_size_open_reg <= w_below_min ? {1'b0, w_thr_new_reg} : {1'b0, w_excess_reg} + {{(SIZE_W - COST_W) {1'b0}}, w_cost_reg};
      x_least_paid_reg <= {1'b0, w_min_grant} + w_report_size;
      x_least_open_reg <= {1'b0, w_thr_new_reg};
      x_extra_paid_reg <= w_report_size[COST_W-1:0];
      x_extra_open_reg <= w_cost_reg;
    end
    x_onu_reg <= w_onu_reg;
    x_pre_reg <= w_pre_reg;
    x_delim_reg <= w_delim_reg;
    x_rate_reg <= w_rate_reg;
    x_eqd_reg <= w_eqd_reg;
    x_fc_reg <= w_fc_reg;
    x_ac_reg <= w_ac_reg;
    x_occ_reg <= w_occ_reg;
    x_age_reg <= w_age_reg;
    x_gsince_reg <= w_gsince_reg;
    x_since_reg <= w_since_reg;
    x_carry_reg <= w_carry_reg;
  end

  // Take the excess grant from the budget. As in pass 1, the candidates for
  // a paid and an unpaid run are formed in parallel and selected.
  assign paid_now = x_run_start_reg ? 1'b0 : paid_reg;
  assign charged = x_reserved_reg || paid_now;
  assign slot_limit = x_new_reg && ((alloc_count_reg == MAX_ALLOCS) || (!charged && (burst_count_reg == MAX_BURSTS)));
  assign budget_wide = {{(SIZE_W - POS_W) {1'b0}}, budget_reg};

  // Take the fit of a full request from the borrow of the subtract that
  // leaves the rest. Synthesis then cannot share one subtract behind the
  // select of the fit, which doubles the loop's depth.
  assign rest_paid = {1'b0, budget_wide} - {1'b0, x_size_paid_reg};
  assign rest_open = {1'b0, budget_wide} - {1'b0, x_size_open_reg};
  assign full_paid = !rest_paid[SIZE_W];
  assign full_open = !rest_open[SIZE_W];
  assign part_paid = (budget_wide >= x_least_paid_reg);
  assign part_open = (budget_wide >= x_least_open_reg);
  assign left_paid = rest_paid[POS_W-1:0];
  assign left_open = rest_open[POS_W-1:0];
  assign partial_paid = budget_reg - {{(POS_W - COST_W) {1'b0}}, x_extra_paid_reg};
  assign partial_open = budget_reg - {{(POS_W - COST_W) {1'b0}}, x_extra_open_reg};
  assign fits_full = charged ? full_paid : full_open;
  assign fits_part = charged ? part_paid : part_open;
  assign granted = x_valid_reg && x_wants_reg && !slot_limit && (fits_full || fits_part);
  assign excess_grant = !granted ? {POS_W{1'b0}} : fits_full ? x_request_reg : charged ? partial_paid : partial_open;
  assign budget_next = !granted ? budget_reg : !fits_full ? {POS_W{1'b0}} : charged ? left_paid : left_open;
  assign refused = x_valid_reg && x_wants_reg && (slot_limit || !fits_full);
  assign run_first_now = x_run_start_reg ? x_index_reg : run_first_reg;

  always @(posedge clk) begin
    if (rst) begin
      budget_reg <= {POS_W{1'b0}};
      alloc_count_reg <= 10'd0;
      burst_count_reg <= 9'd0;
      paid_reg <= 1'b0;
      run_first_reg <= {INDEX_W{1'b0}};
      refused_found_reg <= 1'b0;
      refused_run_reg <= {INDEX_W{1'b0}};
    end else if (start) begin
      budget_reg <= budget;
      alloc_count_reg <= alloc_count;
      burst_count_reg <= burst_count;
      paid_reg <= 1'b0;
      run_first_reg <= {INDEX_W{1'b0}};
      refused_found_reg <= 1'b0;
      refused_run_reg <= {INDEX_W{1'b0}};
    end else if (x_valid_reg) begin
      budget_reg <= budget_next;
      if (granted && x_new_reg) begin
        alloc_count_reg <= alloc_count_reg + 1'b1;
      end
      if (granted && x_new_reg && !charged) begin
        burst_count_reg <= burst_count_reg + 1'b1;
      end
      paid_reg <= paid_now || (granted && x_new_reg && !charged);
      if (x_run_start_reg) begin
        run_first_reg <= x_index_reg;
      end
      if (refused && !refused_found_reg) begin
        refused_found_reg <= 1'b1;
        refused_run_reg   <= run_first_now;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      y_valid_reg <= 1'b0;
    end else begin
      y_valid_reg <= x_valid_reg;
    end
  end

  always @(posedge clk) begin
    y_index_reg <= x_index_reg;
    y_active_reg <= x_active_reg;
    y_state_ue_reg <= x_state_ue_reg;
    y_pg_reg <= x_pg_reg;
    y_excess_grant_reg <= excess_grant;
    y_onu_reg <= x_onu_reg;
    y_pre_reg <= x_pre_reg;
    y_delim_reg <= x_delim_reg;
    y_rate_reg <= x_rate_reg;
    y_eqd_reg <= x_eqd_reg;
    y_fc_reg <= x_fc_reg;
    y_ac_reg <= x_ac_reg;
    y_occ_reg <= x_occ_reg;
    y_age_reg <= x_age_reg;
    y_gsince_reg <= x_gsince_reg;
    y_since_reg <= x_since_reg;
    y_carry_reg <= x_carry_reg;
  end

  // Add the guaranteed and excess parts
  always @(posedge clk) begin
    if (rst) begin
      z_valid_reg <= 1'b0;
    end else begin
      z_valid_reg <= y_valid_reg;
    end
  end

  always @(posedge clk) begin
    z_index_reg <= y_index_reg;
    z_active_reg <= y_active_reg;
    z_state_ue_reg <= y_state_ue_reg;
    z_grant_reg <= y_pg_reg + y_excess_grant_reg;
    z_onu_reg <= y_onu_reg;
    z_pre_reg <= y_pre_reg;
    z_delim_reg <= y_delim_reg;
    z_rate_reg <= y_rate_reg;
    z_eqd_reg <= y_eqd_reg;
    z_fc_reg <= y_fc_reg;
    z_ac_reg <= y_ac_reg;
    z_occ_reg <= y_occ_reg;
    z_age_reg <= y_age_reg;
    z_gsince_reg <= {1'b0, y_gsince_reg} + {{(OCC_W - POS_W + 2) {1'b0}}, y_excess_grant_reg};
    z_since_reg <= y_since_reg;
    z_carry_reg <= y_carry_reg;
  end

  // Assemble the state entry. An allocation that is not active has no grant
  // and no hinted words, and pass 1 gave it every other field as read.
  assign z_gsince_sat = (z_gsince_reg > {2'b00, GSINCE_MAX}) ? GSINCE_MAX : z_gsince_reg[OCC_W-1:0];
  assign {z_hsince, z_hw, z_g1, z_h1, z_g2, z_h2, z_gr3} = z_carry_reg;
  assign z_entry[`ELD_ST_FIXED_LSB+:CREDIT_W] = z_fc_reg;
  assign z_entry[`ELD_ST_ASSURED_LSB+:CREDIT_W] = z_ac_reg;
  assign z_entry[`ELD_ST_OCC_LSB+:OCC_W] = z_occ_reg;
  assign z_entry[`ELD_ST_AGE_LSB+:AGE_W] = z_age_reg;
  assign z_entry[`ELD_ST_GSINCE_LSB+:OCC_W] = z_gsince_sat;
  assign z_entry[`ELD_ST_GRANT0_LSB+:RATE_W] = z_grant_reg;
  assign z_entry[`ELD_ST_SINCE_LSB+:SINCE_W] = (z_grant_reg != {RATE_W{1'b0}}) ? {SINCE_W{1'b0}} : z_since_reg;
  assign z_entry[`ELD_ST_HSINCE_LSB+:OCC_W] = z_hsince;
  assign z_entry[`ELD_ST_STAMP_LSB+:STAMP_W] = map_stamp;
  assign z_entry[`ELD_ST_HINT0_LSB+:RATE_W] = z_hw;
  assign z_entry[`ELD_ST_GRANT1_LSB+:RATE_W] = z_g1;
  assign z_entry[`ELD_ST_HINT1_LSB+:RATE_W] = z_h1;
  assign z_entry[`ELD_ST_GRANT2_LSB+:RATE_W] = z_g2;
  assign z_entry[`ELD_ST_HINT2_LSB+:RATE_W] = z_h2;
  assign z_entry[`ELD_ST_GR3] = z_gr3;

  // Write an uncorrectable entry as zero but for the stamp and a record of
  // full grants. The fresh reports of the next LEAD + 1 passes then subtract
  // every grant that the lost record may have held, so no word is granted
  // twice.
  assign z_unknown[`ELD_ST_FIXED_LSB+:CREDIT_W] = {CREDIT_W{1'b0}};
  assign z_unknown[`ELD_ST_ASSURED_LSB+:CREDIT_W] = {CREDIT_W{1'b0}};
  assign z_unknown[`ELD_ST_OCC_LSB+:OCC_W] = {OCC_W{1'b0}};
  assign z_unknown[`ELD_ST_AGE_LSB+:AGE_W] = {AGE_W{1'b0}};
  assign z_unknown[`ELD_ST_GSINCE_LSB+:OCC_W] = {OCC_W{1'b0}};
  assign z_unknown[`ELD_ST_GRANT0_LSB+:RATE_W] = GRANT_UNKNOWN;
  assign z_unknown[`ELD_ST_SINCE_LSB+:SINCE_W] = {SINCE_W{1'b0}};
  assign z_unknown[`ELD_ST_HSINCE_LSB+:OCC_W] = {OCC_W{1'b0}};
  assign z_unknown[`ELD_ST_STAMP_LSB+:STAMP_W] = map_stamp;
  assign z_unknown[`ELD_ST_HINT0_LSB+:RATE_W] = {RATE_W{1'b0}};
  assign z_unknown[`ELD_ST_GRANT1_LSB+:RATE_W] = GRANT_UNKNOWN;
  assign z_unknown[`ELD_ST_HINT1_LSB+:RATE_W] = {RATE_W{1'b0}};
  assign z_unknown[`ELD_ST_GRANT2_LSB+:RATE_W] = GRANT_UNKNOWN;
  assign z_unknown[`ELD_ST_HINT2_LSB+:RATE_W] = {RATE_W{1'b0}};
  assign z_unknown[`ELD_ST_GR3] = 1'b0;
  assign z_state = z_state_ue_reg ? z_unknown : z_entry;

  // Queue the outputs. Every visited allocation writes its state entry.
  assign grant_push = z_valid_reg && z_active_reg && (z_grant_reg != {RATE_W{1'b0}});
  assign state_push = z_valid_reg;
  assign last_push = !last_sent_reg && (position_reg == ALLOC_COUNT) && (inflight_reg == {INFLIGHT_W{1'b0}})
      && grant_in_ready;
  assign grant_in = last_push ? {1'b1, {(GRANT_W - 1) {1'b0}}} : {
    1'b0,
    z_index_reg,
    z_onu_reg,
    z_grant_reg,
    z_pre_reg,
    z_delim_reg,
    z_rate_reg,
    z_eqd_reg
  };
  assign state_in = {z_index_reg, z_state};

  eld_fifo #(
      .WIDTH(GRANT_W),
      .DEPTH(FIFO_DEPTH)
  ) u_grant_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(grant_push || last_push),
      .s_ready(grant_in_ready),
      .s_data (grant_in),
      .m_valid(grant_valid),
      .m_ready(grant_ready),
      .m_data (grant_out),
      .count  (grant_count)
  );

  eld_fifo #(
      .WIDTH(STATE_ENTRY_W),
      .DEPTH(FIFO_DEPTH)
  ) u_state_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(state_push),
      .s_ready(state_room),
      .s_data (state_in),
      .m_valid(state_wr_valid),
      .m_ready(state_wr_ready),
      .m_data (state_out),
      .count  (state_count)
  );

  assign {grant_last, grant_out_alloc, grant_onu, grant_len, grant_preamble, grant_delim, grant_rate, grant_eqd} = grant_out;
  assign grant_alloc = {{(`ELD_ALLOC_W - INDEX_W) {1'b0}}, grant_out_alloc};
  assign {state_out_index, state_wr_data} = state_out;
  assign state_wr_index = {{(`ELD_ALLOC_W - INDEX_W) {1'b0}}, state_out_index};

  // Finish when the end marker is sent and every write is taken
  always @(posedge clk) begin
    if (rst) begin
      last_sent_reg <= 1'b1;
      done_reg <= 1'b0;
    end else if (start) begin
      last_sent_reg <= 1'b0;
      done_reg <= 1'b0;
    end else begin
      if (last_push) begin
        last_sent_reg <= 1'b1;
      end
      done_reg <= last_sent_reg && !grant_valid && !state_wr_valid;
    end
  end

  assign done = done_reg;
  assign refused_found = refused_found_reg;
  assign refused_run_index = refused_run_reg;

endmodule
