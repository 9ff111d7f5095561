// Checker binds for the whole design

bind eld_async_fifo eld_async_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .PTR_W(PTR_W)
) u_checker (
    .wr_clk         (wr_clk),
    .wr_rst         (wr_rst),
    .wr_flush       (wr_flush),
    .wr_valid       (wr_valid),
    .wr_ready       (wr_ready),
    .wr_overflow    (wr_overflow),
    .wr_full_reg    (wr_full_reg),
    .wr_ptr_bin_reg (wr_ptr_bin_reg),
    .wr_ptr_gray_reg(wr_ptr_gray_reg),
    .rd_clk         (rd_clk),
    .rd_rst         (rd_rst),
    .rd_flush       (rd_flush),
    .rd_valid       (rd_valid),
    .rd_ready       (rd_ready),
    .rd_data        (rd_data),
    .rd_ptr_bin_reg (rd_ptr_bin_reg),
    .rd_ptr_gray_reg(rd_ptr_gray_reg)
);

bind eld_reg_slice eld_reg_slice_checker #(.WIDTH(WIDTH)) u_checker (.*);

bind eld_fifo_flops eld_fifo_flops_checker #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W),
    .ADDR_W (ADDR_W)
) u_checker (
    .clk       (clk),
    .rst       (rst),
    .s_valid   (s_valid),
    .s_ready   (s_ready),
    .m_valid   (m_valid),
    .m_ready   (m_ready),
    .m_data    (m_data),
    .count     (count),
    .wr_ptr_reg(wr_ptr_reg),
    .rd_ptr_reg(rd_ptr_reg)
);

bind eld_fifo_ram eld_fifo_ram_checker #(
    .WIDTH         (WIDTH),
    .DEPTH         (DEPTH),
    .COUNT_W       (COUNT_W),
    .OUTPUT_COUNT_W(OUTPUT_COUNT_W)
) u_checker (
    .clk           (clk),
    .rst           (rst),
    .s_valid       (s_valid),
    .s_ready       (s_ready),
    .m_valid       (m_valid),
    .m_ready       (m_ready),
    .m_data        (m_data),
    .count         (count),
    .ram_count_reg (ram_count_reg),
    .inflight_reg  (inflight_reg),
    .output_count  (output_count),
    .output_push   (output_push),
    .output_s_ready(output_s_ready),
    .ram_read      (ram_read),
    .ram_write     (ram_write)
);

bind eld_fifo_skip eld_fifo_skip_checker #(
    .WIDTH         (WIDTH),
    .DEPTH         (DEPTH),
    .MARK_DEPTH    (MARK_DEPTH),
    .COUNT_W       (COUNT_W),
    .OUTPUT_COUNT_W(OUTPUT_COUNT_W),
    .MARK_COUNT_W  (MARK_COUNT_W)
) u_checker (.*);

`include "eld_dba_binds.svh"

`include "eld_hint_binds.svh"

bind eld_err_record eld_err_record_checker #(.RECORD(RECORD)) u_checker (.*);

bind eld_err_records eld_err_checker #(.NUM_EVENT_CHANNELS(NUM_EVENT_CHANNELS)) u_checker (.*);

bind eld_regs eld_regs_checker #(.NUM_PORTS(NUM_PORTS)) u_checker (.*);

bind eld_regs_port eld_regs_port_checker u_checker (.*);

bind eld_sup_lane eld_sup_lane_checker u_lane_checker (
    .clk          (clk),
    .rst          (rst),
    .m_rpt_valid  (m_rpt_valid),
    .m_rpt_ready  (m_rpt_ready),
    .m_rpt_word0  (m_rpt_word0),
    .m_rpt_word1  (m_rpt_word1),
    .m_rpt_frame  (m_rpt_frame),
    .m_rpt_galloc (m_rpt_galloc),
    .m_rpt_missing(m_rpt_missing),
    .m_rpt_fec    (m_rpt_fec),
    .m_rpt_rate   (m_rpt_rate),
    .m_bnd_valid  (m_bnd_valid),
    .m_bnd_ready  (m_bnd_ready),
    .m_bnd_frame  (m_bnd_frame),
    .m_drift_valid(m_drift_valid),
    .m_drift_ready(m_drift_ready),
    .m_drift_onu  (m_drift_onu),
    .m_drift_offset(m_drift_offset),
    .m_drift_eqd  (m_drift_eqd),
    .m_ev_valid   (m_ev_valid),
    .m_ev_ready   (m_ev_ready),
    .m_ev_sev     (m_ev_sev),
    .m_ev_ierr    (m_ev_ierr),
    .m_ev_addr    (m_ev_addr),
    .m_pl_valid   (m_pl_valid),
    .m_pl_first   (m_pl_first),
    .m_pl_last    (m_pl_last),
    .m_pl_close   (m_pl_close),
    .m_pl_rate    (m_pl_rate),
    .m_pl_galloc  (m_pl_galloc),
    .boundary_push(boundary_push),
    .queue_s_ready(queue_s_ready),
    .drift_valid  (drift_valid),
    .drift_load   (drift_load),
    .wrec_checked (wrec_checked),
    .ent_live     (ent_live),
    .rec_valid    (u_track.rec_valid),
    .parse_idle   (parse_idle),
    .rpt_can_wait (rpt_can_wait),
    .alc_last     (alc_last)
);

bind eld_sup_lane eld_sup_entry_checker u_entry_checker (
    .clk          (clk),
    .rst          (rst),
    .hold         (entry_hold),
    .line_fall    (line_fall),
    .ent_live     (ent_live),
    .hand_walk    (hand_walk),
    .hand_drain   (hand_drain),
    .push         (u_entry_queue.push),
    .room         (u_entry_queue.room),
    .empty        (entry_empty),
    .boundary_push(boundary_push)
);

bind eld_sup_entry_queue eld_sup_entry_order_checker u_order_checker (.*);

bind eld_sup_parse eld_sup_parse_checker u_parse_checker (
    .clk            (clk),
    .rst            (rst),
    .state_reg      (state_reg),
    .hand_walk      (hand_walk),
    .hand_drain     (hand_drain),
    .pend_reg       (pend_reg),
    .pend_fall_reg  (pend_fall_reg),
    .fall_due_reg   (fall_due_reg),
    .line_fall      (line_fall),
    .start_from_pend(start_from_pend),
    .walk_entry     (walk_entry),
    .alc_valid      (alc_valid),
    .ent_live       (ent_live),
    .start_walk     (start_walk),
    .class_fire     (class_fire),
    .entry_overflow (entry_overflow),
    .drop_reg       (drop_reg),
    .queued_reg     (queued_reg),
    .word_reg       (word_reg),
    .word_before_reg(word_before_reg),
    .hand_fields    ({hand_offset, hand_overlap, hand_delim, hand_onu, hand_eqd, hand_rate, hand_received, hand_frame}),
    .pend_fields    ({pend_offset, pend_overlap, pend_delim, pend_onu, pend_eqd, pend_rate, pend_received, pend_frame})
);

bind eld_sup_window eld_sup_window_checker u_window_checker (
    .clk              (clk),
    .rst              (rst),
    .ctx_valid_reg    (ctx_valid_reg),
    .ctx_continued_reg(ctx_continued_reg),
    .ctx_long_reg     (ctx_long_reg),
    .ctx_kind_reg     (ctx_kind_reg),
    .resp_active_reg  (resp_active_reg),
    .resp_count_reg   (resp_count_reg),
    .range_valid_reg  (range_valid_reg),
    .outcome_valid_reg(outcome_valid_reg),
    .outcome_ierr_reg (outcome_ierr_reg),
    .disc_valid_reg   (disc_valid_reg)
);

bind eld_sup_timeline eld_sup_timeline_checker u_timeline_checker (
    .clk           (clk),
    .rst           (rst),
    .s_tl_valid    (s_tl_valid),
    .skip_frame_reg(skip_frame_reg),
    .skipping_reg  (skipping_reg)
);

bind eld_sup_track eld_sup_track_checker u_track_checker (
    .clk           (clk),
    .rst           (rst),
    .state_reg     (state_reg),
    .frame_reg     (frame_reg),
    .held_frame_reg(held_frame_reg),
    .ent_live      (ent_live),
    .hand_walk     (hand_walk),
    .hand_drain    (hand_drain),
    .missing_valid (missing_valid),
    .held_cut      (held_cut)
);

bind eld_up_input eld_up_input_checker #(
    .NUM_PORTS(NUM_PORTS)
) u_input_checker (
    .clk       (clk),
    .rst       (rst),
    .line_up   (line_up),
    .hold_reg  (hold_reg),
    .line_valid(line_valid),
    .line_entry(line_entry)
);

bind eld_up_input eld_up_event_checker u_event_checker (
    .clk       (clk),
    .rst       (rst),
    .ev_valid  (ev_valid),
    .ev_ready  (ev_ready),
    .ev_record (ev_record),
    .ev_sev    (ev_sev),
    .ev_ierr   (ev_ierr),
    .ev_addr   (ev_addr),
    .ev_covered(ev_covered)
);

bind eld_up_payload eld_up_stream_checker #(
    .NUM_PORTS(NUM_PORTS)
) u_stream_checker (
    .clk             (clk),
    .rst             (rst),
    .m_axis_up_tvalid(m_axis_up_tvalid),
    .m_axis_up_tready(m_axis_up_tready),
    .m_axis_up_tdata (m_axis_up_tdata),
    .m_axis_up_tkeep (m_axis_up_tkeep),
    .m_axis_up_tlast (m_axis_up_tlast),
    .m_axis_up_tdest (m_axis_up_tdest),
    .m_axis_up_tid   (m_axis_up_tid),
    .m_axis_up_tuser (m_axis_up_tuser)
);

bind eld_up_pack eld_up_pack_checker u_pack_checker (
    .clk          (clk),
    .rst          (rst),
    .s_pay_valid  (s_pay_valid),
    .s_pay_rate   (s_pay_rate),
    .s_pay_first  (s_pay_first),
    .s_pay_last   (s_pay_last),
    .s_pay_close  (s_pay_close),
    .open_reg     (open_reg),
    .spill_reg    (spill_reg),
    .fill_reg     (fill_reg),
    .m_beat_valid (m_beat_valid),
    .m_beat_halves(m_beat_halves),
    .m_beat_user  (m_beat_user),
    .m_beat_last  (m_beat_last),
    .m_beat_close (m_beat_close)
);

bind eld_up_buffer eld_up_buffer_checker #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_buffer_checker (
    .clk         (clk),
    .rst         (rst),
    .s_beat_valid(s_beat_valid),
    .s_beat_first(s_beat_first),
    .s_beat_last (s_beat_last),
    .write_beat  (write_beat),
    .write_close (write_close),
    .drop_whole  (drop_whole),
    .dropping_reg(dropping_reg),
    .push        (push),
    .push_ready  (push_ready),
    .m_beat_valid(m_beat_valid),
    .m_beat_ready(m_beat_ready),
    .count       (count),
    .data_room   (data_room)
);

bind eld_up_event eld_up_event_checker u_event_checker (
    .clk       (clk),
    .rst       (rst),
    .ev_valid  (ev_valid),
    .ev_ready  (ev_ready),
    .ev_record (ev_record),
    .ev_sev    (ev_sev),
    .ev_ierr   (ev_ierr),
    .ev_addr   (ev_addr),
    .ev_covered(ev_covered)
);

bind eld_up_event eld_up_loss_checker u_loss_checker (
    .clk     (clk),
    .rst     (rst),
    .lost_now(lost_now)
);

bind eld_ingest eld_ingest_checker #(
    .NUM_PORTS(NUM_PORTS)
) u_checker (
    .clk          (clk),
    .rst          (rst),
    .s_rpt_valid  (s_rpt_valid),
    .s_rpt_ready  (s_rpt_ready),
    .s_bnd_valid  (s_bnd_valid),
    .s_bnd_ready  (s_bnd_ready),
    .m_wr_valid   (m_wr_valid),
    .m_wr_ready   (m_wr_ready),
    .m_wr_port    (m_wr_port),
    .m_wr_index   (m_wr_index),
    .m_wr_slot    (m_wr_slot),
    .m_wr_data    (m_wr_data),
    .m_ev_valid   (m_ev_valid),
    .m_ev_ready   (m_ev_ready),
    .m_ev_ierr    (m_ev_ierr),
    .m_ev_addr    (m_ev_addr),
    .barrier_frame(barrier_frame),
    .frame_number (frame_number),
    .a_valid      (a_valid_reg),
    .a_boundary   (a_boundary_reg),
    .a_frame      (a_frame_reg)
);
