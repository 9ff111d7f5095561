// DBA pass 1: guaranteed grants and excess demands

`include "eld_defs.vh"

module eld_dba_pass1 #(
    parameter ONUS_PER_PORT   = 256,
    parameter ALLOCS_PER_PORT = 1024,
    parameter INDEX_W         = $clog2(ALLOCS_PER_PORT),
    parameter WEIGHT_SUM_W    = `ELD_WEIGHT_W + INDEX_W + 1,
    parameter DEMAND_SUM_W    = `ELD_RATE_W + INDEX_W + 1
) (
    input  wire                         clk,
    input  wire                         rst,
    input  wire                         start,
    input  wire [     `ELD_STAMP_W-1:0] prev_stamp,
    input  wire                         gap,
    input  wire                         stale,
    input  wire [     `ELD_STAMP_W-1:0] map_stamp,
    input  wire [                  1:0] lead,
    input  wire                         hgap,
    input  wire [       `ELD_AGE_W-1:0] age_limit,
    input  wire [      `ELD_RATE_W-1:0] min_grant,
    input  wire [                  7:0] guard,
    input  wire [       `ELD_POS_W-1:0] budget,
    // Allocation records
    input  wire                         rec_valid,
    input  wire [          INDEX_W-1:0] rec_index,
    input  wire [      `ELD_SLA_COOP:0] rec_sla,
    input  wire                         rec_sla_ue,
    input  wire [ `ELD_SLOT_DATA_W-1:0] rec_slot,
    input  wire                         rec_slot_ue,
    input  wire [`ELD_STATE_DATA_W-1:0] rec_state,
    input  wire                         rec_state_ue,
    input  wire [   `ELD_HSLOT_VALID:0] rec_hint,
    input  wire                         rec_hint_ue,
    input  wire [  `ELD_ONU_DATA_W-1:0] rec_onu,
    input  wire                         rec_onu_ue,
    input  wire                         rec_run_start,
    input  wire                         rec_in_run,
    // Scratch entry
    output wire                         scratch_we,
    output wire [          INDEX_W-1:0] scratch_addr,
    output wire                         sc_active,
    output wire                         sc_state_ue,
    output wire                         sc_run_start,
    output wire [          INDEX_W-1:0] sc_run,
    output wire [      `ELD_RATE_W-1:0] sc_pg,
    output wire [      `ELD_RATE_W-1:0] sc_na_demand,
    output wire [      `ELD_RATE_W-1:0] sc_be_demand,
    output wire [    `ELD_WEIGHT_W-1:0] sc_weight,
    output wire [       `ELD_ONU_W-1:0] sc_onu,
    output wire [                  5:0] sc_preamble,
    output wire [                  1:0] sc_delim,
    output wire                         sc_rate,
    output wire [       `ELD_EQD_W-1:0] sc_eqd,
    output wire [    `ELD_CREDIT_W-1:0] sc_fc,
    output wire [    `ELD_CREDIT_W-1:0] sc_ac,
    output wire [       `ELD_OCC_W-1:0] sc_occ,
    output wire [       `ELD_AGE_W-1:0] sc_age,
    output wire [       `ELD_OCC_W-1:0] sc_gs,
    output wire [       `ELD_OCC_W-1:0] sc_hsince,
    output wire [     `ELD_SINCE_W-1:0] sc_since,
    output wire [      `ELD_RATE_W-1:0] sc_hw,
    output wire [      `ELD_RATE_W-1:0] sc_g1,
    output wire [      `ELD_RATE_W-1:0] sc_h1,
    output wire [      `ELD_RATE_W-1:0] sc_g2,
    output wire [      `ELD_RATE_W-1:0] sc_h2,
    output wire                         sc_gr3,
    // Reserved flag per run
    output wire                         reserved_we,
    output wire [          INDEX_W-1:0] reserved_addr,
    output wire                         reserved_data,
    // Hints as read
    output wire                         hint_used,
    output wire                         hint_ignored,
    // Results
    output wire                         done,
    output wire [       `ELD_POS_W-1:0] budget_left,
    output wire [                  9:0] alloc_count,
    output wire [                  8:0] burst_count,
    output wire [     WEIGHT_SUM_W-1:0] weight_na,
    output wire [     WEIGHT_SUM_W-1:0] weight_be,
    output wire [     DEMAND_SUM_W-1:0] demand_na,
    output wire [     DEMAND_SUM_W-1:0] demand_be,
    output wire                         short_found,
    output wire [          INDEX_W-1:0] short_run_index
);

  localparam ONU_INDEX_W = $clog2(ONUS_PER_PORT);
  localparam RATE_W = `ELD_RATE_W;
  localparam CREDIT_W = `ELD_CREDIT_W;
  localparam OCC_W = `ELD_OCC_W;
  localparam AGE_W = `ELD_AGE_W;
  localparam SINCE_W = `ELD_SINCE_W;
  localparam WEIGHT_W = `ELD_WEIGHT_W;
  localparam POS_W = `ELD_POS_W;
  localparam WANT_W = CREDIT_W + 1;
  localparam COST_W = 10;
  localparam COUNT_W = INDEX_W + 1;
  localparam integer LAST_VALUE = ALLOCS_PER_PORT - 1;
  localparam [COUNT_W-1:0] LAST_COUNT = LAST_VALUE[COUNT_W-1:0];
  localparam [WANT_W:0] REPORT_WANT_10G = `ELD_REPORT_WORDS;
  localparam [WANT_W:0] REPORT_WANT_25G = `ELD_REPORT_WORDS_25G;
  localparam [POS_W-1:0] REPORT_POS_10G = `ELD_REPORT_WORDS;
  localparam [POS_W-1:0] REPORT_POS_25G = `ELD_REPORT_WORDS_25G;
  localparam [COUNT_W-1:0] ONE_COUNT = 1;
  localparam [9:0] MAX_ALLOCS = `ELD_MAX_ALLOCS_FRAME;
  localparam [8:0] MAX_BURSTS = `ELD_MAX_BURSTS_FRAME;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};
  localparam [COST_W-1:0] REPORT_AND_DELIM_10G = `ELD_REPORT_WORDS + 1;
  localparam [COST_W-1:0] REPORT_AND_DELIM_25G = `ELD_REPORT_WORDS_25G + 1;
  localparam HINT_SPARE_LSB = `ELD_HSLOT_STAMP_LSB + `ELD_STAMP_W;
  localparam STAMP_W = `ELD_STAMP_W;
  localparam REC_SUM_W = RATE_W + 2;
  localparam TOTAL_W = OCC_W + 2;
  localparam [OCC_W-1:0] SUM_MAX = {OCC_W{1'b1}};
  localparam [STAMP_W-1:0] ONE_FRAME = 1;
  localparam [STAMP_W-1:0] TWO_FRAMES = 2;
  localparam [STAMP_W-1:0] THREE_FRAMES = 3;
  localparam [STAMP_W:0] OWED_OFFSET = 2;
  localparam [RATE_W-1:0] GRANT_UNKNOWN = {RATE_W{1'b1}};

  // Credit cap of four frames of the rate, taken as a shift
  localparam integer CAP_FRAMES = 4;
  localparam CAP_SHIFT = $clog2(CAP_FRAMES);

  // Lost-report floor of at most four frames of the assured rate
  localparam integer FLOOR_FRAMES = 4;
  localparam FLOOR_FULL_SHIFT = $clog2(FLOOR_FRAMES);
  localparam FRAMES_W = $clog2(FLOOR_FRAMES + 1);
  localparam integer FLOOR_SINCE_VALUE = FLOOR_FRAMES - 1;
  localparam [SINCE_W-1:0] FLOOR_SINCE_FULL = FLOOR_SINCE_VALUE[SINCE_W-1:0];
  localparam [FRAMES_W-1:0] FLOOR_FRAMES_FULL = FLOOR_FRAMES[FRAMES_W-1:0];
  localparam [FRAMES_W-1:0] ONE_FLOOR_FRAME = 1;
  localparam [FRAMES_W-1:0] TWO_FLOOR_FRAMES = 2;
  localparam [FRAMES_W-1:0] THREE_FLOOR_FRAMES = 3;

  // Fields kept from the record to the scratch write. The sums and the hinted
  // words at the bottom join the kept fields at stage B, where they are formed.
  localparam KEEP_HW_LSB = 0;
  localparam KEEP_HSINCE_LSB = KEEP_HW_LSB + RATE_W;
  localparam KEEP_GS_LSB = KEEP_HSINCE_LSB + OCC_W;
  localparam KEEP_FRONT_LSB = KEEP_GS_LSB + OCC_W;
  localparam KEEP_GR3 = KEEP_FRONT_LSB;
  localparam KEEP_H2_LSB = KEEP_GR3 + 1;
  localparam KEEP_G2_LSB = KEEP_H2_LSB + RATE_W;
  localparam KEEP_H1_LSB = KEEP_G2_LSB + RATE_W;
  localparam KEEP_G1_LSB = KEEP_H1_LSB + RATE_W;
  localparam KEEP_SINCE_LSB = KEEP_G1_LSB + RATE_W;
  localparam KEEP_AGE_LSB = KEEP_SINCE_LSB + SINCE_W;
  localparam KEEP_OCC_LSB = KEEP_AGE_LSB + AGE_W;
  localparam KEEP_MAX_LSB = KEEP_OCC_LSB + OCC_W;
  localparam KEEP_NONASSURED_LSB = KEEP_MAX_LSB + RATE_W;
  localparam KEEP_WEIGHT_LSB = KEEP_NONASSURED_LSB + RATE_W;
  localparam KEEP_EQD_LSB = KEEP_WEIGHT_LSB + WEIGHT_W;
  localparam KEEP_DELIM_LSB = KEEP_EQD_LSB + `ELD_EQD_W;
  localparam KEEP_RATE = KEEP_DELIM_LSB + 2;
  localparam KEEP_PRE_LSB = KEEP_RATE + 1;
  localparam KEEP_ONU_LSB = KEEP_PRE_LSB + 6;
  localparam KEEP_BE = KEEP_ONU_LSB + `ELD_ONU_W;
  localparam KEEP_STATE_UE = KEEP_BE + 1;
  localparam KEEP_ACTIVE = KEEP_STATE_UE + 1;
  localparam KEEP_IN_RUN = KEEP_ACTIVE + 1;
  localparam KEEP_RUN_START = KEEP_IN_RUN + 1;
  localparam KEEP_INDEX_LSB = KEEP_RUN_START + 1;
  localparam KEEP_W = KEEP_INDEX_LSB + INDEX_W;
  localparam FRONT_W = KEEP_W - KEEP_FRONT_LSB;

  // Record fields
  wire [                                    RATE_W-1:0] s_fixed;
  wire [                                    RATE_W-1:0] s_assured;
  wire [                                    RATE_W-1:0] s_nonassured;
  wire [                                    RATE_W-1:0] s_max;
  wire [                                  WEIGHT_W-1:0] s_weight;
  wire [                               ONU_INDEX_W-1:0] s_onu;
  wire [                               `ELD_POLL_W-1:0] s_poll;
  wire                                                  s_be;
  wire                                                  s_enable;
  wire                                                  s_coop;
  wire [                                     OCC_W-1:0] r_occ;
  wire [                              `ELD_STAMP_W-1:0] r_stamp;
  wire                                                  r_valid;
  wire [                                    RATE_W-1:0] h_words;
  wire [                              `ELD_STAMP_W-1:0] h_stamp;
  wire                                                  h_valid;
  wire [                                  CREDIT_W-1:0] t_fc;
  wire [                                  CREDIT_W-1:0] t_ac;
  wire [                                     OCC_W-1:0] t_occ;
  wire [                                     AGE_W-1:0] t_age;
  wire [                                     OCC_W-1:0] t_gsince;
  wire [                                   SINCE_W-1:0] t_since;
  wire [                                     OCC_W-1:0] t_hsince;
  wire [                                   STAMP_W-1:0] t_stamp;
  wire [                                    RATE_W-1:0] t_g0;
  wire [                                    RATE_W-1:0] t_h0;
  wire [                                    RATE_W-1:0] t_g1;
  wire [                                    RATE_W-1:0] t_h1;
  wire [                                    RATE_W-1:0] t_g2;
  wire [                                    RATE_W-1:0] t_h2;
  wire                                                  t_gr3;
  wire [                                `ELD_EQD_W-1:0] o_eqd;
  wire [                                           5:0] o_pre;
  wire [                                           1:0] o_delim;
  wire                                                  o_active;
  wire                                                  o_rate;

  // Stage A: freshness, credit sums and caps, overhead, the record's entries
  // after the report, the record moved on to the map frame and the floor's
  // frames
  wire                                                  a_suppressed;
  wire                                                  a_active_in;
  wire                                                  a_fresh;
  wire                                                  a_fresh_used;
  wire [                                     OCC_W-1:0] a_occ_in;
  wire [                                     AGE_W-1:0] a_age_in;
  wire [                                   FRONT_W-1:0] a_keep_in;
  wire                                                  a_hinted;
  wire                                                  a_coop_active;
  wire                                                  a_hint_used;
  wire [                                   STAMP_W-1:0] a_d;
  wire                                                  a_keep0;
  wire                                                  a_keep1;
  wire                                                  a_keep2;
  wire                                                  a_move1;
  wire                                                  a_move2;
  wire [                                    RATE_W-1:0] a_g1_in;
  wire [                                    RATE_W-1:0] a_h1_in;
  wire [                                    RATE_W-1:0] a_g2_in;
  wire [                                    RATE_W-1:0] a_h2_in;
  wire                                                  a_gr3_in;
  wire                                                  a_held0;
  wire                                                  a_held1;
  wire                                                  a_held2;
  wire                                                  a_owes0;
  wire                                                  a_owes1;
  wire                                                  a_owes2;
  wire                                                  a_owes3;
  wire                                                  a_owed;
  wire                                                  a_lost;
  reg                                                   a_valid_reg;
  reg  [                                   FRONT_W-1:0] a_keep_reg;
  reg  [                                    CREDIT_W:0] a_sum_fc_reg;
  reg  [                                  CREDIT_W-1:0] a_cap_fc_reg;
  reg  [                                    CREDIT_W:0] a_sum_ac_reg;
  reg  [                                  CREDIT_W-1:0] a_cap_ac_reg;
  reg                                                   a_due_reg;
  reg  [                                    COST_W-1:0] a_cost_reg;
  reg                                                   a_hint_used_reg;
  reg                                                   a_hint_ignored_reg;
  reg  [                                    RATE_W-1:0] a_hw_reg;
  reg                                                   a_fresh_reg;
  reg  [                                     OCC_W-1:0] a_t_gsince_reg;
  reg  [                                     OCC_W-1:0] a_t_hsince_reg;
  reg  [                                    RATE_W-1:0] a_kept_g0_reg;
  reg  [                                    RATE_W-1:0] a_kept_h0_reg;
  reg  [                                    RATE_W-1:0] a_kept_g1_reg;
  reg  [                                    RATE_W-1:0] a_kept_h1_reg;
  reg  [                                    RATE_W-1:0] a_kept_g2_reg;
  reg  [                                    RATE_W-1:0] a_kept_h2_reg;
  reg                                                   a_lost_reg;
  reg  [                                    RATE_W-1:0] a_assured_reg;
  reg  [                                  FRAMES_W-1:0] a_frames_reg;

  // Stage A2: credits, the sums from the record or the state copy, occupancy
  // plus hinted words, the lost-report floor and whether it applies
  wire [                                     OCC_W-1:0] a_occ;
  wire [                                     AGE_W-1:0] a_age;
  wire                                                  a_active;
  wire                                                  a_flight;
  wire [                                  CREDIT_W-1:0] a_assured_wide;
  wire [                                 REC_SUM_W-1:0] a_rec_g;
  wire [                                 REC_SUM_W-1:0] a_rec_h;
  reg                                                   a2_valid_reg;
  reg  [                                   FRONT_W-1:0] a2_keep_reg;
  reg  [                                  CREDIT_W-1:0] a2_fc_reg;
  reg  [                                  CREDIT_W-1:0] a2_ac_reg;
  reg                                                   a2_due_reg;
  reg  [                                    COST_W-1:0] a2_cost_reg;
  reg  [                                    COST_W+6:0] a2_thr_new_reg;
  reg  [                                    RATE_W-1:0] a2_hw_reg;
  reg  [                                     OCC_W-1:0] a2_gs_reg;
  reg  [                                     OCC_W-1:0] a2_hs_reg;
  reg  [                                       OCC_W:0] a2_occ_hw_reg;
  reg                                                   a2_lgrant_reg;
  reg  [                                  CREDIT_W-1:0] a2_floor_reg;

  // Stage A3: the estimate's terms, whether the estimate is known, whether
  // the report is aged and the floor within the assured credit
  wire [                                     OCC_W-1:0] a2_occ;
  wire [                                     AGE_W-1:0] a2_age;
  wire [                                       OCC_W:0] a2_hs_hw;
  reg                                                   a3_valid_reg;
  reg  [                                   FRONT_W-1:0] a3_keep_reg;
  reg  [                                  CREDIT_W-1:0] a3_fc_reg;
  reg  [                                  CREDIT_W-1:0] a3_ac_reg;
  reg                                                   a3_due_reg;
  reg  [                                    COST_W-1:0] a3_cost_reg;
  reg  [                                    COST_W+6:0] a3_thr_new_reg;
  reg  [                                    RATE_W-1:0] a3_hw_reg;
  reg  [                                     OCC_W-1:0] a3_gs_reg;
  reg  [                                     OCC_W-1:0] a3_hsince_reg;
  reg  [                                   TOTAL_W-1:0] a3_total_reg;
  reg  [                                       OCC_W:0] a3_base_reg;
  reg                                                   a3_unknown_reg;
  reg                                                   a3_aged_reg;
  reg                                                   a3_lgrant_reg;
  reg  [                                  CREDIT_W-1:0] a3_floor_reg;

  // Stage B: demand
  wire [                                   TOTAL_W-1:0] a3_estimate;
  wire                                                  a3_below_hint;
  wire                                                  a3_above_max;
  reg                                                   b_valid_reg;
  reg  [                                    KEEP_W-1:0] b_keep_reg;
  reg  [                                  CREDIT_W-1:0] b_fc_reg;
  reg  [                                  CREDIT_W-1:0] b_ac_reg;
  reg  [                                     OCC_W-1:0] b_demand_reg;
  reg                                                   b_aged_reg;
  reg  [                                  CREDIT_W-1:0] b_floor_reg;
  reg                                                   b_due_reg;
  reg  [                                    COST_W-1:0] b_cost_reg;
  reg  [                                    COST_W+6:0] b_thr_new_reg;

  // Stage C: demand above fixed credit, and the demand for the excess
  wire [                                    RATE_W-1:0] b_hw;
  wire [                                       OCC_W:0] b_dfc_diff;
  reg                                                   c_valid_reg;
  reg  [                                    KEEP_W-1:0] c_keep_reg;
  reg  [                                  CREDIT_W-1:0] c_fc_reg;
  reg  [                                  CREDIT_W-1:0] c_ac_reg;
  reg  [                                     OCC_W-1:0] c_excess_reg;
  reg  [                                     OCC_W-1:0] c_dfc_reg;
  reg  [                                  CREDIT_W-1:0] c_floor_reg;
  reg                                                   c_due_reg;
  reg  [                                    COST_W-1:0] c_cost_reg;
  reg  [                                    COST_W+6:0] c_thr_new_reg;

  // Stage D: assured part
  reg                                                   d_valid_reg;
  reg  [                                    KEEP_W-1:0] d_keep_reg;
  reg  [                                  CREDIT_W-1:0] d_fc_reg;
  reg  [                                  CREDIT_W-1:0] d_ac_reg;
  reg  [                                     OCC_W-1:0] d_excess_reg;
  reg  [                                  CREDIT_W-1:0] d_assured_part_reg;
  reg                                                   d_due_reg;
  reg  [                                    COST_W-1:0] d_cost_reg;
  reg  [                                    COST_W+6:0] d_thr_new_reg;

  // Stage E: raw want
  reg                                                   e_valid_reg;
  reg  [                                    KEEP_W-1:0] e_keep_reg;
  reg  [                                  CREDIT_W-1:0] e_fc_reg;
  reg  [                                  CREDIT_W-1:0] e_ac_reg;
  reg  [                                     OCC_W-1:0] e_excess_reg;
  reg  [                                    WANT_W-1:0] e_want_reg;
  reg                                                   e_due_reg;
  reg  [                                    COST_W-1:0] e_cost_reg;
  reg  [                                    COST_W+6:0] e_thr_new_reg;

  // Stage F: want with minimum grant and its charged sizes
  wire                                                  e_active;
  wire                                                  e_want_zero;
  wire                                                  e_below_min;
  wire                                                  e_pick_min;
  wire                                                  e_rate;
  wire [                                      WANT_W:0] e_report_want;
  wire [                                      WANT_W:0] e_min_open;
  wire [                                      WANT_W:0] e_want_open;
  reg                                                   f_valid_reg;
  reg  [                                    KEEP_W-1:0] f_keep_reg;
  reg  [                                  CREDIT_W-1:0] f_fc_reg;
  reg  [                                  CREDIT_W-1:0] f_ac_reg;
  reg  [                                     OCC_W-1:0] f_excess_reg;
  reg  [                                    WANT_W-1:0] f_want_reg;
  reg  [                                      WANT_W:0] f_want_open_reg;
  reg  [                                      WANT_W:0] f_want_new_reg;
  reg  [                                    COST_W-1:0] f_cost_reg;
  reg  [                                    COST_W+6:0] f_thr_new_reg;
  reg  [                                    COST_W+6:0] f_thr_open_reg;

  // Stage G: budget step
  reg  [                                     POS_W-1:0] budget_reg;
  reg  [                                           9:0] alloc_count_reg;
  reg  [                                           8:0] burst_count_reg;
  reg                                                   open_reg;
  reg  [                                   INDEX_W-1:0] run_reg;
  reg  [                                   INDEX_W-1:0] run_first_reg;
  reg                                                   short_found_reg;
  reg  [                                   INDEX_W-1:0] short_run_reg;
  wire [                                   INDEX_W-1:0] f_index;
  wire                                                  f_run_start;
  wire                                                  f_in_run;
  wire                                                  f_rate;
  wire                                                  open_now;
  wire                                                  eligible;
  wire                                                  slot_limit;
  wire                                                  full_open;
  wire                                                  full_new;
  wire                                                  part_open;
  wire                                                  part_new;
  wire [                                     POS_W-1:0] left_open;
  wire [                                     POS_W-1:0] left_new;
  wire [                                     POS_W-1:0] partial_open;
  wire [                                     POS_W-1:0] partial_new;
  wire                                                  fits_full;
  wire                                                  fits_part;
  wire                                                  granted;
  wire [                                     POS_W-1:0] grant;
  wire [                                     POS_W-1:0] budget_next;
  wire                                                  is_short;
  wire [                                   INDEX_W-1:0] run_now;
  wire [                                   INDEX_W-1:0] run_first_now;
  reg                                                   g_valid_reg;
  reg  [                                    KEEP_W-1:0] g_keep_reg;
  reg  [                                  CREDIT_W-1:0] g_fc_reg;
  reg  [                                  CREDIT_W-1:0] g_ac_reg;
  reg  [                                     OCC_W-1:0] g_excess_reg;
  reg  [                                    RATE_W-1:0] g_grant_reg;
  reg                                                   g_short_reg;
  reg  [                                   INDEX_W-1:0] g_run_reg;

  // Stage H: demand left after the guaranteed grant
  wire [                                       OCC_W:0] g_rem_diff;
  reg                                                   h_valid_reg;
  reg  [                                    KEEP_W-1:0] h_keep_reg;
  reg  [                                  CREDIT_W-1:0] h_fc_reg;
  reg  [                                  CREDIT_W-1:0] h_ac_reg;
  reg  [                                    RATE_W-1:0] h_grant_reg;
  reg  [                                   INDEX_W-1:0] h_run_reg;
  reg  [                                     OCC_W-1:0] h_rem_reg;

  // Stage I: non-assured demand
  wire [                                    RATE_W-1:0] h_nonassured;
  wire [                                       OCC_W:0] h_na_diff;
  reg                                                   i_valid_reg;
  reg  [                                    KEEP_W-1:0] i_keep_reg;
  reg  [                                  CREDIT_W-1:0] i_fc_reg;
  reg  [                                  CREDIT_W-1:0] i_ac_reg;
  reg  [                                    RATE_W-1:0] i_grant_reg;
  reg  [                                   INDEX_W-1:0] i_run_reg;
  reg  [                                    RATE_W-1:0] i_na_reg;
  reg  [                                     OCC_W-1:0] i_rest_reg;

  // Stage J: best-effort demand
  wire [                                    RATE_W-1:0] i_max;
  wire                                                  i_be;
  wire [                                  WEIGHT_W-1:0] i_weight;
  reg                                                   j_valid_reg;
  reg  [                                    KEEP_W-1:0] j_keep_reg;
  reg  [                                  CREDIT_W-1:0] j_fc_reg;
  reg  [                                  CREDIT_W-1:0] j_ac_reg;
  reg  [                                    RATE_W-1:0] j_grant_reg;
  reg  [                                   INDEX_W-1:0] j_run_reg;
  reg  [                                    RATE_W-1:0] j_na_reg;
  reg  [                                    RATE_W-1:0] j_be_reg;

  // Sums and completion
  reg  [                              WEIGHT_SUM_W-1:0] weight_na_reg;
  reg  [                              WEIGHT_SUM_W-1:0] weight_be_reg;
  reg  [                              DEMAND_SUM_W-1:0] demand_na_reg;
  reg  [                              DEMAND_SUM_W-1:0] demand_be_reg;
  reg  [                                   COUNT_W-1:0] processed_reg;
  reg                                                   done_reg;

  // Kept fields at the end of the pipeline
  wire [                                   INDEX_W-1:0] j_index;
  wire                                                  j_run_start;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                                                  j_in_run;
  wire [                                    RATE_W-1:0] j_nonassured;
  wire [                                    RATE_W-1:0] j_max;
  wire                                                  j_be;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                                                  j_active;
  wire                                                  j_state_ue;
  wire [                                `ELD_ONU_W-1:0] j_onu;
  wire [                                           5:0] j_pre;
  wire [                                           1:0] j_delim;
  wire                                                  j_rate;
  wire [                                `ELD_EQD_W-1:0] j_eqd;
  wire [                                  WEIGHT_W-1:0] j_weight;
  wire [                                     OCC_W-1:0] j_occ;
  wire [                                     AGE_W-1:0] j_age;
  wire [                                   SINCE_W-1:0] j_since;
  wire [                                    RATE_W-1:0] j_g1;
  wire [                                    RATE_W-1:0] j_h1;
  wire [                                    RATE_W-1:0] j_g2;
  wire [                                    RATE_W-1:0] j_h2;
  wire                                                  j_gr3;
  wire [                                     OCC_W-1:0] j_gs;
  wire [                                     OCC_W-1:0] j_hsince;
  wire [                                    RATE_W-1:0] j_hw;

  // Unused entry bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`ELD_SLA_ONU_LSB+`ELD_ONU_W-1:`ELD_SLA_ONU_LSB] sla_onu_field;
  wire                                                  slot_spare;
  wire [             `ELD_HSLOT_VALID-1:HINT_SPARE_LSB] hint_spare;
  wire [                                           3:0] onu_spare;
  /* verilator lint_on UNUSEDSIGNAL */

  assign sla_onu_field = rec_sla[`ELD_SLA_ONU_LSB+:`ELD_ONU_W];
  assign slot_spare = rec_slot[`ELD_OCC_W];
  assign hint_spare = rec_hint[`ELD_HSLOT_VALID-1:HINT_SPARE_LSB];
  assign onu_spare = rec_onu[`ELD_ONU_DATA_W-1:`ELD_ONU_RATE+1];

  // Whether entry i of the record holds a map frame from F to M - 1, with d
  // the distance from its newest entry to M
  function record_keep;
    input stale_set;
    input [STAMP_W-1:0] d;
    input [1:0] i;
    input [1:0] lead_frames;
    begin
      record_keep = !stale_set && (d != {STAMP_W{1'b0}})
          && (({1'b0, d} + {{(STAMP_W - 1) {1'b0}}, i}) <= ({{(STAMP_W - 1) {1'b0}}, lead_frames} + 1'b1));
    end
  endfunction

  // Whether entry i of the record holds map frame F - 1, whose burst owed the
  // report of this pass, with i = 3 standing for the frame before the record
  function record_owes;
    input stale_set;
    input [STAMP_W-1:0] d;
    input [1:0] i;
    input [1:0] lead_frames;
    begin
      record_owes = !stale_set && (d != {STAMP_W{1'b0}})
          && (({1'b0, d} + {{(STAMP_W - 1) {1'b0}}, i}) == ({{(STAMP_W - 1) {1'b0}}, lead_frames} + OWED_OFFSET));
    end
  endfunction

  // Split the entries
  assign s_fixed = rec_sla[`ELD_SLA_FIXED_LSB+:RATE_W];
  assign s_assured = rec_sla[`ELD_SLA_ASSURED_LSB+:RATE_W];
  assign s_nonassured = rec_sla[`ELD_SLA_NONASSURED_LSB+:RATE_W];
  assign s_max = rec_sla[`ELD_SLA_MAX_LSB+:RATE_W];
  assign s_weight = rec_sla[`ELD_SLA_WEIGHT_LSB+:WEIGHT_W];
  assign s_onu = rec_sla[`ELD_SLA_ONU_LSB+:ONU_INDEX_W];
  assign s_poll = rec_sla[`ELD_SLA_POLL_LSB+:`ELD_POLL_W];
  assign s_be = rec_sla[`ELD_SLA_BE_ENABLE];
  assign s_enable = rec_sla[`ELD_SLA_ENABLE];
  assign s_coop = rec_sla[`ELD_SLA_COOP];
  assign r_occ = rec_slot[`ELD_SLOT_OCC_LSB+:OCC_W];
  assign r_stamp = rec_slot[`ELD_SLOT_STAMP_LSB+:`ELD_STAMP_W];
  assign r_valid = rec_slot[`ELD_SLOT_VALID];
  assign h_words = rec_hint[`ELD_HSLOT_WORDS_LSB+:RATE_W];
  assign h_stamp = rec_hint[`ELD_HSLOT_STAMP_LSB+:`ELD_STAMP_W];
  assign h_valid = rec_hint[`ELD_HSLOT_VALID];
  assign t_fc = rec_state[`ELD_ST_FIXED_LSB+:CREDIT_W];
  assign t_ac = rec_state[`ELD_ST_ASSURED_LSB+:CREDIT_W];
  assign t_occ = rec_state[`ELD_ST_OCC_LSB+:OCC_W];
  assign t_age = rec_state[`ELD_ST_AGE_LSB+:AGE_W];
  assign t_gsince = rec_state[`ELD_ST_GSINCE_LSB+:OCC_W];
  assign t_since = rec_state[`ELD_ST_SINCE_LSB+:SINCE_W];
  assign t_hsince = rec_state[`ELD_ST_HSINCE_LSB+:OCC_W];
  assign t_stamp = rec_state[`ELD_ST_STAMP_LSB+:STAMP_W];
  assign t_g0 = rec_state[`ELD_ST_GRANT0_LSB+:RATE_W];
  assign t_h0 = rec_state[`ELD_ST_HINT0_LSB+:RATE_W];
  assign t_g1 = rec_state[`ELD_ST_GRANT1_LSB+:RATE_W];
  assign t_h1 = rec_state[`ELD_ST_HINT1_LSB+:RATE_W];
  assign t_g2 = rec_state[`ELD_ST_GRANT2_LSB+:RATE_W];
  assign t_h2 = rec_state[`ELD_ST_HINT2_LSB+:RATE_W];
  assign t_gr3 = rec_state[`ELD_ST_GR3];
  assign o_eqd = rec_onu[`ELD_ONU_EQD_LSB+:`ELD_EQD_W];
  assign o_pre = rec_onu[`ELD_ONU_PRE_LSB+:6];
  assign o_delim = rec_onu[`ELD_ONU_DELIM_LSB+:2];
  assign o_active = rec_onu[`ELD_ONU_ACTIVE];
  assign o_rate = rec_onu[`ELD_ONU_RATE];

  // Classify the allocation
  assign a_suppressed = rec_sla_ue || rec_slot_ue || rec_state_ue || rec_hint_ue || (rec_in_run && rec_onu_ue);
  assign a_active_in = !a_suppressed && s_enable && o_active;

  // Take the hint of the map frame, used by an active cooperative allocation
  // as its hinted words
  assign a_hinted = h_valid && (h_stamp == map_stamp) && !hgap;
  assign a_coop_active = a_active_in && s_coop;
  assign a_hint_used = a_hinted && a_coop_active;

  // Pick the report or the state copy. An allocation that is not active keeps
  // every field of its state entry as read, so it takes no report.
  assign a_fresh = r_valid && (r_stamp == prev_stamp) && !gap;
  assign a_fresh_used = a_fresh && a_active_in;
  assign a_occ_in = a_fresh_used ? r_occ : t_occ;

  // Entry i of the record holds map frame t.stamp - i, and d is the distance
  // from the newest entry to this pass's map frame M. Take the entries of the
  // maps from F to M - 1, built after the report of F - 1, and move the
  // record on to M: entry j of the new record is entry j - d of the old one.
  // Only a port with both report parities unread for 254 frames clears the
  // record, because its stamp may then have wrapped. One parity unread, as
  // for a port that passes only at every other tick, leaves d exact.
  assign a_d = map_stamp - t_stamp;
  assign a_keep0 = record_keep(stale, a_d, 2'd0, lead);
  assign a_keep1 = record_keep(stale, a_d, 2'd1, lead);
  assign a_keep2 = record_keep(stale, a_d, 2'd2, lead);
  assign a_move1 = !stale && (a_d == ONE_FRAME);
  assign a_move2 = !stale && ((a_d == ONE_FRAME) || (a_d == TWO_FRAMES));
  assign a_g1_in = a_move1 ? t_g0 : {RATE_W{1'b0}};
  assign a_h1_in = a_move1 ? t_h0 : {RATE_W{1'b0}};
  assign a_g2_in = !a_move2 ? {RATE_W{1'b0}} : a_move1 ? t_g1 : t_g0;
  assign a_h2_in = !a_move2 ? {RATE_W{1'b0}} : a_move1 ? t_h1 : t_h0;

  // Take a record grant of 65,535, the mark of an uncorrectable entry, as no
  // grant. The frame before the moved record held a grant when old entry
  // 3 - d did.
  assign a_held0 = (t_g0 != {RATE_W{1'b0}}) && (t_g0 != GRANT_UNKNOWN);
  assign a_held1 = (t_g1 != {RATE_W{1'b0}}) && (t_g1 != GRANT_UNKNOWN);
  assign a_held2 = (t_g2 != {RATE_W{1'b0}}) && (t_g2 != GRANT_UNKNOWN);
  assign a_gr3_in = !stale && (((a_d == ONE_FRAME) && a_held2) || ((a_d == TWO_FRAMES) && a_held1)
      || ((a_d == THREE_FRAMES) && a_held0));

  // Find whether map F - 1 held a grant, so that a missing report is lost.
  // Only a lost report ages the newest good one. A suppressed allocation
  // takes no report, so its owed report is lost as well.
  assign a_owes0 = record_owes(stale, a_d, 2'd0, lead);
  assign a_owes1 = record_owes(stale, a_d, 2'd1, lead);
  assign a_owes2 = record_owes(stale, a_d, 2'd2, lead);
  assign a_owes3 = record_owes(stale, a_d, 2'd3, lead);
  assign a_owed = (a_owes0 && a_held0) || (a_owes1 && a_held1) || (a_owes2 && a_held2) || (a_owes3 && t_gr3);
  assign a_lost = a_owed && (a_suppressed || (a_active_in && !a_fresh));
  assign a_age_in = a_fresh_used ? {AGE_W{1'b0}} : (!a_lost || (t_age == AGE_MAX)) ? t_age : t_age + 1'b1;

  assign a_keep_in = {
    rec_index,
    rec_run_start && rec_in_run,
    rec_in_run,
    a_active_in,
    rec_state_ue,
    s_be,
    {{(`ELD_ONU_W - ONU_INDEX_W) {1'b0}}, s_onu},
    o_pre,
    o_rate,
    o_delim,
    o_eqd,
    s_weight,
    s_nonassured,
    s_max,
    a_occ_in,
    a_age_in,
    t_since,
    a_g1_in,
    a_h1_in,
    a_g2_in,
    a_h2_in,
    a_gr3_in
  };

  always @(posedge clk) begin
    if (rst) begin
      a_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= rec_valid;
    end
  end

  // An allocation that is not active adds nothing to its credits and takes no
  // cap, so the clamp of stage A2 keeps them as read, and it takes no floor.
  // The count of the floor's frames is the passes since the last grant, this
  // one included, at most four.
  always @(posedge clk) begin
    a_keep_reg <= a_keep_in;
    a_sum_fc_reg <= {1'b0, t_fc} + {{(CREDIT_W - RATE_W + 1) {1'b0}}, a_active_in ? s_fixed : {RATE_W{1'b0}}};
    a_cap_fc_reg <= !a_active_in ? {CREDIT_W{1'b1}} : {{(CREDIT_W - RATE_W) {1'b0}}, s_fixed} << CAP_SHIFT;
    a_sum_ac_reg <= {1'b0, t_ac} + {{(CREDIT_W - RATE_W + 1) {1'b0}}, a_active_in ? s_assured : {RATE_W{1'b0}}};
    a_cap_ac_reg <= !a_active_in ? {CREDIT_W{1'b1}} : {{(CREDIT_W - RATE_W) {1'b0}}, s_assured} << CAP_SHIFT;
    a_due_reg <= (s_poll != {`ELD_POLL_W{1'b0}}) && (({1'b0, t_since} + 1'b1) >= {1'b0, s_poll});
    a_cost_reg <= {2'b00, guard} + {4'b0000, o_pre} + {8'b0, o_delim} + (o_rate ? REPORT_AND_DELIM_25G : REPORT_AND_DELIM_10G);
    a_hint_used_reg <= a_hint_used;
    a_hint_ignored_reg <= a_hinted && !a_suppressed && !a_coop_active;
    a_hw_reg <= a_hint_used ? h_words : {RATE_W{1'b0}};
    a_fresh_reg <= a_fresh_used;
    a_t_gsince_reg <= t_gsince;
    a_t_hsince_reg <= t_hsince;
    a_kept_g0_reg <= a_keep0 ? t_g0 : {RATE_W{1'b0}};
    a_kept_h0_reg <= a_keep0 ? t_h0 : {RATE_W{1'b0}};
    a_kept_g1_reg <= a_keep1 ? t_g1 : {RATE_W{1'b0}};
    a_kept_h1_reg <= a_keep1 ? t_h1 : {RATE_W{1'b0}};
    a_kept_g2_reg <= a_keep2 ? t_g2 : {RATE_W{1'b0}};
    a_kept_h2_reg <= a_keep2 ? t_h2 : {RATE_W{1'b0}};
    a_lost_reg <= a_lost && a_active_in;
    a_assured_reg <= s_assured;
    a_frames_reg <= (t_since >= FLOOR_SINCE_FULL) ? FLOOR_FRAMES_FULL : t_since[FRAMES_W-1:0] + 1'b1;
  end

  // Flag each hint for the counters
  assign hint_used = a_valid_reg && a_hint_used_reg;
  assign hint_ignored = a_valid_reg && a_hint_ignored_reg;

  // Clamp the credits, take the sums from the record after a fresh report
  // and from the state copy otherwise, add the hinted words to the occupancy
  // and multiply the assured rate by the floor's frames
  assign a_occ = a_keep_reg[KEEP_OCC_LSB-KEEP_FRONT_LSB+:OCC_W];
  assign a_assured_wide = {{(CREDIT_W - RATE_W) {1'b0}}, a_assured_reg};
  assign a_rec_g = {2'b00, a_kept_g0_reg} + {2'b00, a_kept_g1_reg} + {2'b00, a_kept_g2_reg};
  assign a_rec_h = {2'b00, a_kept_h0_reg} + {2'b00, a_kept_h1_reg} + {2'b00, a_kept_h2_reg};

  // Take the floor on a lost report, and on every later pass without a fresh
  // report while no grant of maps F to M - 1 has its report still to come.
  // The kept grants are zero outside those maps, so they alone show a grant
  // in flight.
  assign a_age = a_keep_reg[KEEP_AGE_LSB-KEEP_FRONT_LSB+:AGE_W];
  assign a_active = a_keep_reg[KEEP_ACTIVE-KEEP_FRONT_LSB];
  assign a_flight = ((a_kept_g0_reg != {RATE_W{1'b0}}) && (a_kept_g0_reg != GRANT_UNKNOWN))
      || ((a_kept_g1_reg != {RATE_W{1'b0}}) && (a_kept_g1_reg != GRANT_UNKNOWN))
      || ((a_kept_g2_reg != {RATE_W{1'b0}}) && (a_kept_g2_reg != GRANT_UNKNOWN));

  always @(posedge clk) begin
    if (rst) begin
      a2_valid_reg <= 1'b0;
    end else begin
      a2_valid_reg <= a_valid_reg;
    end
  end

  always @(posedge clk) begin
    a2_keep_reg <= a_keep_reg;
    a2_fc_reg <= (a_sum_fc_reg > {1'b0, a_cap_fc_reg}) ? a_cap_fc_reg : a_sum_fc_reg[CREDIT_W-1:0];
    a2_ac_reg <= (a_sum_ac_reg > {1'b0, a_cap_ac_reg}) ? a_cap_ac_reg : a_sum_ac_reg[CREDIT_W-1:0];
    a2_due_reg <= a_due_reg;
    a2_cost_reg <= a_cost_reg;
    a2_thr_new_reg <= {7'b0, a_cost_reg} + {1'b0, min_grant};
    a2_hw_reg <= a_hw_reg;
    a2_gs_reg <= a_fresh_reg ? {{(OCC_W - REC_SUM_W) {1'b0}}, a_rec_g} : a_t_gsince_reg;
    a2_hs_reg <= a_fresh_reg ? {{(OCC_W - REC_SUM_W) {1'b0}}, a_rec_h} : a_t_hsince_reg;
    a2_occ_hw_reg <= {1'b0, a_occ} + {{(OCC_W - RATE_W + 1) {1'b0}}, a_hw_reg};
    a2_lgrant_reg <= a_lost_reg || (a_active && !a_fresh_reg && (a_age != {AGE_W{1'b0}}) && !a_flight);
    case (a_frames_reg)
      ONE_FLOOR_FRAME: a2_floor_reg <= a_assured_wide;
      TWO_FLOOR_FRAMES: a2_floor_reg <= a_assured_wide << 1;
      THREE_FLOOR_FRAMES: a2_floor_reg <= (a_assured_wide << 1) + a_assured_wide;
      default: a2_floor_reg <= a_assured_wide << FLOOR_FULL_SHIFT;
    endcase
  end

  // Add the hinted sum to the occupancy with and without the hinted words,
  // and to the hinted words for the state entry, and limit the floor to the
  // assured credit. A saturated sum makes the estimate unknown.
  assign a2_occ   = a2_keep_reg[KEEP_OCC_LSB-KEEP_FRONT_LSB+:OCC_W];
  assign a2_age   = a2_keep_reg[KEEP_AGE_LSB-KEEP_FRONT_LSB+:AGE_W];
  assign a2_hs_hw = {1'b0, a2_hs_reg} + {{(OCC_W - RATE_W + 1) {1'b0}}, a2_hw_reg};

  always @(posedge clk) begin
    if (rst) begin
      a3_valid_reg <= 1'b0;
    end else begin
      a3_valid_reg <= a2_valid_reg;
    end
  end

  always @(posedge clk) begin
    a3_keep_reg <= a2_keep_reg;
    a3_fc_reg <= a2_fc_reg;
    a3_ac_reg <= a2_ac_reg;
    a3_due_reg <= a2_due_reg;
    a3_cost_reg <= a2_cost_reg;
    a3_thr_new_reg <= a2_thr_new_reg;
    a3_hw_reg <= a2_hw_reg;
    a3_gs_reg <= a2_gs_reg;
    a3_hsince_reg <= a2_hs_hw[OCC_W] ? SUM_MAX : a2_hs_hw[OCC_W-1:0];
    a3_total_reg <= {1'b0, a2_occ_hw_reg} + {2'b00, a2_hs_reg};
    a3_base_reg <= {1'b0, a2_occ} + {1'b0, a2_hs_reg};
    a3_unknown_reg <= (a2_gs_reg == SUM_MAX) || (a2_hs_reg == SUM_MAX);
    a3_aged_reg <= (a2_age > age_limit);
    a3_lgrant_reg <= a2_lgrant_reg;
    a3_floor_reg <= (a2_floor_reg < a2_ac_reg) ? a2_floor_reg : a2_ac_reg;
  end

  // Subtract the granted words, floor the estimate at the hinted words and
  // clamp it. The estimate is below the hinted words when the occupancy plus
  // the hinted sum is below the granted sum, so that compare runs beside the
  // subtract instead of in a stage of its own.
  assign a3_estimate   = a3_total_reg - {{(TOTAL_W - OCC_W) {1'b0}}, a3_gs_reg};
  assign a3_below_hint = (a3_base_reg < {1'b0, a3_gs_reg});
  assign a3_above_max  = (a3_estimate[TOTAL_W-1:OCC_W] != {(TOTAL_W - OCC_W) {1'b0}});

  always @(posedge clk) begin
    if (rst) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= a3_valid_reg;
    end
  end

  always @(posedge clk) begin
    b_keep_reg <= {a3_keep_reg, a3_gs_reg, a3_hsince_reg, a3_hw_reg};
    b_fc_reg   <= a3_fc_reg;
    b_ac_reg   <= a3_ac_reg;
    if (a3_unknown_reg || a3_below_hint) begin
      b_demand_reg <= {{(OCC_W - RATE_W) {1'b0}}, a3_hw_reg};
    end else if (a3_above_max) begin
      b_demand_reg <= SUM_MAX;
    end else begin
      b_demand_reg <= a3_estimate[OCC_W-1:0];
    end
    b_aged_reg <= a3_aged_reg;
    b_floor_reg <= a3_lgrant_reg ? a3_floor_reg : {CREDIT_W{1'b0}};
    b_due_reg <= a3_due_reg;
    b_cost_reg <= a3_cost_reg;
    b_thr_new_reg <= a3_thr_new_reg;
  end

  // Subtract the fixed credit from the demand. An aged report leaves the
  // excess only the hinted words, while the guaranteed grant still follows
  // the estimate.
  assign b_hw = b_keep_reg[KEEP_HW_LSB+:RATE_W];
  assign b_dfc_diff = {1'b0, b_demand_reg} - {{(OCC_W - CREDIT_W + 1) {1'b0}}, b_fc_reg};

  always @(posedge clk) begin
    if (rst) begin
      c_valid_reg <= 1'b0;
    end else begin
      c_valid_reg <= b_valid_reg;
    end
  end

  always @(posedge clk) begin
    c_keep_reg <= b_keep_reg;
    c_fc_reg <= b_fc_reg;
    c_ac_reg <= b_ac_reg;
    c_excess_reg <= b_aged_reg ? {{(OCC_W - RATE_W) {1'b0}}, b_hw} : b_demand_reg;
    c_dfc_reg <= b_dfc_diff[OCC_W] ? {OCC_W{1'b0}} : b_dfc_diff[OCC_W-1:0];
    c_floor_reg <= b_floor_reg;
    c_due_reg <= b_due_reg;
    c_cost_reg <= b_cost_reg;
    c_thr_new_reg <= b_thr_new_reg;
  end

  // Limit the assured part to its credit, and raise it to the floor of a
  // lost report, which stage A3 has already limited to the credit
  always @(posedge clk) begin
    if (rst) begin
      d_valid_reg <= 1'b0;
    end else begin
      d_valid_reg <= c_valid_reg;
    end
  end

  always @(posedge clk) begin
    d_keep_reg <= c_keep_reg;
    d_fc_reg <= c_fc_reg;
    d_ac_reg <= c_ac_reg;
    d_excess_reg <= c_excess_reg;
    if (c_dfc_reg < {{(OCC_W - CREDIT_W) {1'b0}}, c_floor_reg}) begin
      d_assured_part_reg <= c_floor_reg;
    end else if ({{(OCC_W - CREDIT_W) {1'b0}}, c_ac_reg} < c_dfc_reg) begin
      d_assured_part_reg <= c_ac_reg;
    end else begin
      d_assured_part_reg <= c_dfc_reg[CREDIT_W-1:0];
    end
    d_due_reg <= c_due_reg;
    d_cost_reg <= c_cost_reg;
    d_thr_new_reg <= c_thr_new_reg;
  end

  // Add fixed and assured parts
  always @(posedge clk) begin
    if (rst) begin
      e_valid_reg <= 1'b0;
    end else begin
      e_valid_reg <= d_valid_reg;
    end
  end

  always @(posedge clk) begin
    e_keep_reg <= d_keep_reg;
    e_fc_reg <= d_fc_reg;
    e_ac_reg <= d_ac_reg;
    e_excess_reg <= d_excess_reg;
    e_want_reg <= {1'b0, d_fc_reg} + {1'b0, d_assured_part_reg};
    e_due_reg <= d_due_reg;
    e_cost_reg <= d_cost_reg;
    e_thr_new_reg <= d_thr_new_reg;
  end

  // Apply the minimum grant and the poll. Both sizes with the report words
  // are added beside the compare, so its select comes last.
  assign e_active = e_keep_reg[KEEP_ACTIVE];
  assign e_want_zero = (e_want_reg == {WANT_W{1'b0}});
  assign e_below_min = (e_want_reg < {{(WANT_W - RATE_W) {1'b0}}, min_grant});
  assign e_pick_min = e_want_zero ? e_due_reg : e_below_min;
  assign e_rate = e_keep_reg[KEEP_RATE];
  assign e_report_want = e_rate ? REPORT_WANT_25G : REPORT_WANT_10G;
  assign e_min_open = {{(WANT_W - RATE_W + 1) {1'b0}}, min_grant} + e_report_want;
  assign e_want_open = {1'b0, e_want_reg} + e_report_want;

  always @(posedge clk) begin
    if (rst) begin
      f_valid_reg <= 1'b0;
    end else begin
      f_valid_reg <= e_valid_reg;
    end
  end

  always @(posedge clk) begin
    f_keep_reg <= e_keep_reg;
    f_fc_reg <= e_fc_reg;
    f_ac_reg <= e_ac_reg;
    f_excess_reg <= e_excess_reg;
    if (!e_active || (e_want_zero && !e_due_reg)) begin
      f_want_reg <= {WANT_W{1'b0}};
    end else if (e_pick_min) begin
      f_want_reg <= {{(WANT_W - RATE_W) {1'b0}}, min_grant};
    end else begin
      f_want_reg <= e_want_reg;
    end
    f_want_open_reg <= e_pick_min ? e_min_open : e_want_open;
    f_want_new_reg <= e_pick_min ? {{(WANT_W - COST_W - 6) {1'b0}}, e_thr_new_reg} : {1'b0, e_want_reg} + {{(WANT_W - COST_W + 1) {1'b0}}, e_cost_reg};
    f_cost_reg <= e_cost_reg;
    f_thr_new_reg <= e_thr_new_reg;
    f_thr_open_reg <= {1'b0, min_grant} + {1'b0, e_rate ? REPORT_POS_25G : REPORT_POS_10G};
  end

  // Take the guaranteed grant from the budget. Every candidate is formed in
  // parallel from the budget so the loop holds one subtract and a select.
  assign f_index = f_keep_reg[KEEP_INDEX_LSB+:INDEX_W];
  assign f_run_start = f_keep_reg[KEEP_RUN_START];
  assign f_in_run = f_keep_reg[KEEP_IN_RUN];
  assign f_rate = f_keep_reg[KEEP_RATE];

  assign open_now = f_run_start ? 1'b0 : open_reg;
  assign eligible = f_valid_reg && (f_want_reg != {WANT_W{1'b0}});
  assign slot_limit = (alloc_count_reg == MAX_ALLOCS) || (!open_now && (burst_count_reg == MAX_BURSTS));
  assign full_open = ({{(WANT_W - POS_W + 1) {1'b0}}, budget_reg} >= f_want_open_reg);
  assign full_new = ({{(WANT_W - POS_W + 1) {1'b0}}, budget_reg} >= f_want_new_reg);
  assign part_open = ({1'b0, budget_reg} >= f_thr_open_reg);
  assign part_new = ({1'b0, budget_reg} >= f_thr_new_reg);
  assign left_open = budget_reg - f_want_open_reg[POS_W-1:0];
  assign left_new = budget_reg - f_want_new_reg[POS_W-1:0];
  assign partial_open = f_rate ? budget_reg - REPORT_POS_25G : budget_reg - REPORT_POS_10G;
  assign partial_new = budget_reg - {{(POS_W - COST_W) {1'b0}}, f_cost_reg};
  assign fits_full = open_now ? full_open : full_new;
  assign fits_part = open_now ? part_open : part_new;
  assign granted = eligible && !slot_limit && (fits_full || fits_part);
  assign grant = !granted ? {POS_W{1'b0}} : fits_full ? f_want_reg[POS_W-1:0] : open_now ? partial_open : partial_new;
  assign budget_next = !granted ? budget_reg : !fits_full ? {POS_W{1'b0}} : open_now ? left_open : left_new;
  assign is_short = eligible && (slot_limit || !fits_full);
  assign run_now = f_run_start ? run_reg + 1'b1 : run_reg;
  assign run_first_now = f_run_start ? f_index : run_first_reg;

  always @(posedge clk) begin
    if (rst) begin
      budget_reg <= {POS_W{1'b0}};
      alloc_count_reg <= 10'd0;
      burst_count_reg <= 9'd0;
      open_reg <= 1'b0;
      run_reg <= {INDEX_W{1'b1}};
      run_first_reg <= {INDEX_W{1'b0}};
      short_found_reg <= 1'b0;
      short_run_reg <= {INDEX_W{1'b0}};
    end else if (start) begin
      budget_reg <= budget;
      alloc_count_reg <= 10'd0;
      burst_count_reg <= 9'd0;
      open_reg <= 1'b0;
      run_reg <= {INDEX_W{1'b1}};
      run_first_reg <= {INDEX_W{1'b0}};
      short_found_reg <= 1'b0;
      short_run_reg <= {INDEX_W{1'b0}};
    end else if (f_valid_reg) begin
      budget_reg <= budget_next;
      if (granted) begin
        alloc_count_reg <= alloc_count_reg + 1'b1;
      end
      if (granted && !open_now) begin
        burst_count_reg <= burst_count_reg + 1'b1;
      end
      if (f_in_run) begin
        open_reg <= open_now || granted;
        run_reg <= run_now;
        run_first_reg <= run_first_now;
      end
      if (is_short && !short_found_reg) begin
        short_found_reg <= 1'b1;
        short_run_reg   <= run_first_now;
      end
    end
  end

  assign reserved_we   = f_valid_reg && f_in_run;
  assign reserved_addr = run_now;
  assign reserved_data = open_now || granted;

  always @(posedge clk) begin
    if (rst) begin
      g_valid_reg <= 1'b0;
    end else begin
      g_valid_reg <= f_valid_reg;
    end
  end

  always @(posedge clk) begin
    g_keep_reg <= f_keep_reg;
    g_fc_reg <= f_fc_reg;
    g_ac_reg <= f_ac_reg;
    g_excess_reg <= f_excess_reg;
    g_grant_reg <= grant;
    g_short_reg <= is_short;
    g_run_reg <= run_now;
  end

  // Demand left for the excess, none when short or inactive
  assign g_rem_diff = {1'b0, g_excess_reg} - {{(OCC_W - RATE_W + 1) {1'b0}}, g_grant_reg};

  always @(posedge clk) begin
    if (rst) begin
      h_valid_reg <= 1'b0;
    end else begin
      h_valid_reg <= g_valid_reg;
    end
  end

  always @(posedge clk) begin
    h_keep_reg <= g_keep_reg;
    h_fc_reg <= g_fc_reg;
    h_ac_reg <= g_ac_reg;
    h_grant_reg <= g_grant_reg;
    h_run_reg <= g_run_reg;
    h_rem_reg <= (g_short_reg || !g_keep_reg[KEEP_ACTIVE] || g_rem_diff[OCC_W]) ? {OCC_W{1'b0}} : g_rem_diff[OCC_W-1:0];
  end

  // Split the demand at the non-assured rate
  assign h_nonassured = h_keep_reg[KEEP_NONASSURED_LSB+:RATE_W];
  assign h_na_diff = {1'b0, h_rem_reg} - {{(OCC_W - RATE_W + 1) {1'b0}}, h_nonassured};

  always @(posedge clk) begin
    if (rst) begin
      i_valid_reg <= 1'b0;
    end else begin
      i_valid_reg <= h_valid_reg;
    end
  end

  always @(posedge clk) begin
    i_keep_reg <= h_keep_reg;
    i_fc_reg <= h_fc_reg;
    i_ac_reg <= h_ac_reg;
    i_grant_reg <= h_grant_reg;
    i_run_reg <= h_run_reg;
    i_na_reg <= h_na_diff[OCC_W] ? h_rem_reg[RATE_W-1:0] : h_nonassured;
    i_rest_reg <= h_na_diff[OCC_W] ? {OCC_W{1'b0}} : h_na_diff[OCC_W-1:0];
  end

  // Limit the rest to the best-effort rate
  assign i_weight = i_keep_reg[KEEP_WEIGHT_LSB+:WEIGHT_W];
  assign i_max = i_keep_reg[KEEP_MAX_LSB+:RATE_W];
  assign i_be = i_keep_reg[KEEP_BE];

  always @(posedge clk) begin
    if (rst) begin
      j_valid_reg <= 1'b0;
    end else begin
      j_valid_reg <= i_valid_reg;
    end
  end

  always @(posedge clk) begin
    j_keep_reg <= i_keep_reg;
    j_fc_reg <= i_fc_reg;
    j_ac_reg <= i_ac_reg;
    j_grant_reg <= i_grant_reg;
    j_run_reg <= i_run_reg;
    j_na_reg <= (i_weight == {WEIGHT_W{1'b0}}) ? {RATE_W{1'b0}} : i_na_reg;
    if ((i_weight == {WEIGHT_W{1'b0}}) || !i_be) begin
      j_be_reg <= {RATE_W{1'b0}};
    end else begin
      j_be_reg <= (i_rest_reg < {{(OCC_W - RATE_W) {1'b0}}, i_max}) ? i_rest_reg[RATE_W-1:0] : i_max;
    end
  end

  // Unpack the kept fields for the scratch
  assign {
    j_index,
    j_run_start,
    j_in_run,
    j_active,
    j_state_ue,
    j_be,
    j_onu,
    j_pre,
    j_rate,
    j_delim,
    j_eqd,
    j_weight,
    j_nonassured,
    j_max,
    j_occ,
    j_age,
    j_since,
    j_g1,
    j_h1,
    j_g2,
    j_h2,
    j_gr3,
    j_gs,
    j_hsince,
    j_hw
  } = j_keep_reg;

  // Sum weights and demands per class
  always @(posedge clk) begin
    if (rst) begin
      weight_na_reg <= {WEIGHT_SUM_W{1'b0}};
      weight_be_reg <= {WEIGHT_SUM_W{1'b0}};
      demand_na_reg <= {DEMAND_SUM_W{1'b0}};
      demand_be_reg <= {DEMAND_SUM_W{1'b0}};
      processed_reg <= {COUNT_W{1'b0}};
      done_reg <= 1'b0;
    end else if (start) begin
      weight_na_reg <= {WEIGHT_SUM_W{1'b0}};
      weight_be_reg <= {WEIGHT_SUM_W{1'b0}};
      demand_na_reg <= {DEMAND_SUM_W{1'b0}};
      demand_be_reg <= {DEMAND_SUM_W{1'b0}};
      processed_reg <= {COUNT_W{1'b0}};
      done_reg <= 1'b0;
    end else if (j_valid_reg) begin
      if (j_na_reg != {RATE_W{1'b0}}) begin
        weight_na_reg <= weight_na_reg + {{(WEIGHT_SUM_W - WEIGHT_W) {1'b0}}, j_weight};
      end
      if (j_be_reg != {RATE_W{1'b0}}) begin
        weight_be_reg <= weight_be_reg + {{(WEIGHT_SUM_W - WEIGHT_W) {1'b0}}, j_weight};
      end
      demand_na_reg <= demand_na_reg + {{(DEMAND_SUM_W - RATE_W) {1'b0}}, j_na_reg};
      demand_be_reg <= demand_be_reg + {{(DEMAND_SUM_W - RATE_W) {1'b0}}, j_be_reg};
      processed_reg <= processed_reg + ONE_COUNT;
      done_reg <= (processed_reg == LAST_COUNT);
    end
  end

  assign scratch_we = j_valid_reg;
  assign scratch_addr = j_index;
  assign sc_active = j_active;
  assign sc_state_ue = j_state_ue;
  assign sc_run_start = j_run_start;
  assign sc_run = j_run_reg;
  assign sc_pg = j_grant_reg;
  assign sc_na_demand = j_na_reg;
  assign sc_be_demand = j_be_reg;
  assign sc_weight = j_weight;
  assign sc_onu = j_onu;
  assign sc_preamble = j_pre;
  assign sc_delim = j_delim;
  assign sc_rate = j_rate;
  assign sc_eqd = j_eqd;
  assign sc_fc = j_fc_reg;
  assign sc_ac = j_ac_reg;
  assign sc_occ = j_occ;
  assign sc_age = j_age;
  assign sc_gs = j_gs;
  assign sc_hsince = j_hsince;
  assign sc_since = j_since;
  assign sc_hw = j_hw;
  assign sc_g1 = j_g1;
  assign sc_h1 = j_h1;
  assign sc_g2 = j_g2;
  assign sc_h2 = j_h2;
  assign sc_gr3 = j_gr3;

  assign done = done_reg;
  assign budget_left = budget_reg;
  assign alloc_count = alloc_count_reg;
  assign burst_count = burst_count_reg;
  assign weight_na = weight_na_reg;
  assign weight_be = weight_be_reg;
  assign demand_na = demand_na_reg;
  assign demand_be = demand_be_reg;
  assign short_found = short_found_reg;
  assign short_run_index = short_run_reg;

endmodule
