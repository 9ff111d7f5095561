// Checker binds of the DBA engine

bind eld_dba eld_dba_checker #(
    .NUM_PORTS      (NUM_PORTS),
    .ALLOCS_PER_PORT(ALLOCS_PER_PORT),
    .INDEX_W        (INDEX_W)
) u_dba_checker (
    .clk                    (clk),
    .rst                    (rst),
    .frame_tick             (frame_tick),
    .pass_start             (pass_start),
    .pass_running           (pass_running),
    .frame_number           (frame_number),
    .map_lead               (map_lead),
    .port_active            (port_active),
    .port_stale             (port_stale),
    .sla_rd_valid           (sla_rd_valid),
    .sla_rd_ready           (sla_rd_ready),
    .sla_rd_port            (sla_rd_port),
    .sla_rd_index           (sla_rd_index),
    .rpt_rd_valid           (rpt_rd_valid),
    .rpt_rd_ready           (rpt_rd_ready),
    .rpt_rd_port            (rpt_rd_port),
    .rpt_rd_index           (rpt_rd_index),
    .rpt_rd_slot            (rpt_rd_slot),
    .state_rd_valid         (state_rd_valid),
    .state_rd_ready         (state_rd_ready),
    .state_rd_port          (state_rd_port),
    .state_rd_index         (state_rd_index),
    .state_wr_valid         (state_wr_valid),
    .state_wr_ready         (state_wr_ready),
    .state_wr_port          (state_wr_port),
    .state_wr_index         (state_wr_index),
    .state_wr_data          (state_wr_data),
    .onu_rd_valid           (onu_rd_valid),
    .onu_rd_ready           (onu_rd_ready),
    .onu_rd_port            (onu_rd_port),
    .onu_rd_index           (onu_rd_index),
    .hint_rd_valid          (hint_rd_valid),
    .hint_rd_ready          (hint_rd_ready),
    .hint_rd_port           (hint_rd_port),
    .hint_rd_index          (hint_rd_index),
    .hint_rd_slot           (hint_rd_slot),
    .hint_write_pending     (hint_write_pending),
    .hint_pass_enable       (hint_pass_enable),
    .pass_hint_slot         (pass_hint_slot),
    .pass_hint_active       (pass_hint_active),
    .hint_used_last         (hint_used_last),
    .hint_used_total        (hint_used_total),
    .hint_ignored           (hint_ignored),
    .map_frame_valid        (map_frame_valid),
    .map_frame_ready        (map_frame_ready),
    .map_frame_port         (map_frame_port),
    .map_frame_number       (map_frame_number),
    .map_frame_usable_end   (map_frame_usable_end),
    .map_frame_window_length(map_frame_window_length),
    .map_frame_window_kind  (map_frame_window_kind),
    .map_frame_guard        (map_frame_guard),
    .map_grant_valid        (map_grant_valid),
    .map_grant_ready        (map_grant_ready),
    .map_grant_alloc        (map_grant_alloc),
    .map_grant_onu          (map_grant_onu),
    .map_grant_len          (map_grant_len),
    .map_grant_preamble     (map_grant_preamble),
    .map_grant_delim        (map_grant_delim),
    .map_grant_rate         (map_grant_rate),
    .map_grant_eqd          (map_grant_eqd),
    .map_grant_last         (map_grant_last),
    .ev_valid               (ev_valid),
    .ev_ready               (ev_ready),
    .ev_addr                (ev_addr),
    .port_rotation          (port_rotation_reg),
    .budget                 (budget_reg),
    .gap                    (gap_reg),
    .stale                  (record_stale_reg),
    .hgap                   (hgap_reg),
    .pass1_start            (pass1_start),
    .pass1_end              (share_start)
);

bind eld_dba eld_dba_window_checker #(
    .NUM_PORTS(NUM_PORTS)
) u_window_checker (
    .clk                       (clk),
    .rst                       (rst),
    .map_frame_valid           (map_frame_valid),
    .map_frame_ready           (map_frame_ready),
    .map_frame_withhold        (map_frame_withhold),
    .map_frame_port            (map_frame_port),
    .map_frame_number          (map_frame_number),
    .map_frame_window_kind     (map_frame_window_kind),
    .map_frame_window_onu      (map_frame_window_onu),
    .map_frame_window_length   (map_frame_window_length),
    .map_frame_window_continued(map_frame_window_continued),
    .map_frame_window_rate     (map_frame_window_rate)
);

bind eld_dba eld_dba_ahead_checker #(
    .NUM_PORTS(NUM_PORTS)
) u_ahead_checker (
    .clk         (clk),
    .rst         (rst),
    .next_target (next_target_reg),
    .mapped_frame(mapped_frame_reg),
    .mapped_valid(mapped_valid_reg),
    .rest_valid  (rest_valid_reg),
    .hold_ahead  (hold_ahead_reg),
    .stale_ahead (stale_ahead_reg)
);

bind eld_dba eld_dba_state_checker #(
    .ALLOCS_PER_PORT(ALLOCS_PER_PORT),
    .INDEX_W        (INDEX_W)
) u_state_checker (
    .clk            (clk),
    .rst            (rst),
    .pass1_start    (pass1_start),
    .pass2_end      ((state_reg == STATE_PASS2) && p2_done),
    .port_rotation  (port_rotation_reg),
    .gap            (gap_reg),
    .stale          (record_stale_reg),
    .map_frame      (map_frame_number_reg),
    .lead           (lead_reg),
    .rec_valid      (rec_valid),
    .rec_index      (rec_index),
    .rec_state      (rec_state),
    .rec_state_ue   (rec_state_ue),
    .state_wr_valid (state_wr_valid),
    .state_wr_ready (state_wr_ready),
    .state_wr_index (state_wr_index),
    .state_wr_data  (state_wr_data),
    .map_grant_valid(map_grant_valid),
    .map_grant_ready(map_grant_ready),
    .map_grant_alloc(map_grant_alloc),
    .map_grant_len  (map_grant_len),
    .map_grant_last (map_grant_last)
);

bind eld_dba_pass1 eld_dba_pass1_checker #(
    .COST_W         (COST_W),
    .ALLOCS_PER_PORT(ALLOCS_PER_PORT),
    .INDEX_W        (INDEX_W)
) u_pass1_checker (
    .clk            (clk),
    .rst            (rst),
    .f_valid_reg    (f_valid_reg),
    .granted        (granted),
    .is_short       (is_short),
    .open_now       (open_now),
    .f_rate         (f_rate),
    .grant          (grant),
    .budget_reg     (budget_reg),
    .budget_next    (budget_next),
    .f_cost_reg     (f_cost_reg),
    .alloc_count_reg(alloc_count_reg),
    .burst_count_reg(burst_count_reg),
    .rec_valid      (rec_valid),
    .scratch_we     (scratch_we),
    .rec_index      (rec_index),
    .rec_sla        (rec_sla),
    .rec_state      (rec_state),
    .scratch_addr   (scratch_addr),
    .sc_active      (sc_active),
    .sc_state_ue    (sc_state_ue),
    .sc_fc          (sc_fc),
    .sc_ac          (sc_ac),
    .sc_age         (sc_age),
    .prev_stamp     (prev_stamp),
    .map_stamp      (map_stamp),
    .gap            (gap),
    .stale          (stale),
    .lead           (lead),
    .age_limit      (age_limit),
    .rec_sla_ue     (rec_sla_ue),
    .rec_slot       (rec_slot),
    .rec_slot_ue    (rec_slot_ue),
    .rec_state_ue   (rec_state_ue),
    .rec_hint_ue    (rec_hint_ue),
    .rec_onu        (rec_onu),
    .rec_onu_ue     (rec_onu_ue),
    .rec_in_run     (rec_in_run),
    .b_valid_reg    (b_valid_reg),
    .b_index        (b_keep_reg[KEEP_INDEX_LSB+:INDEX_W]),
    .b_floor_reg    (b_floor_reg)
);

bind eld_dba_pass2 eld_dba_pass2_checker #(
    .COST_W(COST_W)
) u_pass2_checker (
    .clk             (clk),
    .rst             (rst),
    .x_valid_reg     (x_valid_reg),
    .x_new_reg       (x_new_reg),
    .granted         (granted),
    .charged         (charged),
    .x_rate_reg      (x_rate_reg),
    .excess_grant    (excess_grant),
    .budget_reg      (budget_reg),
    .budget_next     (budget_next),
    .x_extra_paid_reg(x_extra_paid_reg),
    .x_extra_open_reg(x_extra_open_reg),
    .alloc_count_reg (alloc_count_reg),
    .burst_count_reg (burst_count_reg)
);

bind eld_dba_read_channel eld_dba_read_channel_checker #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_channel_checker (
    .clk            (clk),
    .rst            (rst),
    .rsp_valid      (rsp_valid),
    .rsp_room       (rsp_room),
    .outstanding_reg(outstanding_reg)
);
