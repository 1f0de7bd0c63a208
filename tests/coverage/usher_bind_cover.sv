// Binds the cover checkers of make coverage into usher_demod, usher_issue, usher_cfg_store
// and the frame-sync unit bench; a build without one of those modules leaves its bind unused.
bind usher_demod usher_cover_frame_sync u_cover_frame_sync (
    .clk                  (clk),
    .rst                  (rst),
    .fs_bit_valid         (p8_bit_valid),
    .fs_state             (p8_fs_state),
    .fs_state_next        (p8_fs_state_next),
    .fs_polarity          (p8_polarity),
    .fs_polarity_next     (p8_polarity_next),
    .fs_miss_count_next   (p8_miss_count_next),
    .fs_frame_boundary    (p8_frame_boundary),
    .fs_check_match       (p8_check_match),
    .fs_sync_seen         (p8_sync_seen),
    .fs_suspect_count     (p8_suspect_count),
    .fs_suspect_count_next(p8_suspect_count_next)
);

bind tb_frame_sync usher_cover_frame_sync u_cover_frame_sync (
    .clk                  (clk),
    .rst                  (1'b0),
    .fs_bit_valid         (dut.bit_valid),
    .fs_state             (dut.fs_state),
    .fs_state_next        (dut.fs_state_next),
    .fs_polarity          (dut.polarity),
    .fs_polarity_next     (dut.polarity_next),
    .fs_miss_count_next   (dut.miss_count_next),
    .fs_frame_boundary    (dut.frame_boundary),
    .fs_check_match       (dut.check_match),
    .fs_sync_seen         (dut.sync_seen),
    .fs_suspect_count     (dut.suspect_count),
    .fs_suspect_count_next(dut.suspect_count_next)
);

bind usher_demod usher_cover_demod #(
    .CHANNELS(CHANNELS)
) u_cover_demod (
    .clk              (clk),
    .rst              (rst),
    .agc_valid        (p6_valid),
    .agc_strobe       (p6_strobe),
    .agc_code         (p6_agc_code),
    .agc_code_next    (p6_agc_code_next),
    .carrier_lock     (p6_carrier_lock),
    .carrier_lock_next(p6_carrier_lock_next),
    .bad_channel      (bad_channel),
    .overrun          (overrun),
    .cfg_hold         (cfg_hold),
    .cfg_hold_channel (cfg_hold_channel),
    .cfg_apply_allowed(cfg_apply_allowed),
    .stage_valid      (stage_valid),
    .stage_channel    (stage_channel),
    .m_frm_valid      (m_frm_valid),
    .m_frm_ready      (m_frm_ready),
    .m_frm_first      (m_frm_first),
    .m_frm_last       (m_frm_last),
    .m_sts_valid      (m_sts_valid),
    .m_sts_ready      (m_sts_ready),
    .m_sts_dropped    (m_sts_dropped)
);

bind usher_issue usher_cover_issue u_cover_issue (
    .clk              (clk),
    .rst              (rst),
    .head_waits_hazard(head_ruled && head_enabled && head_hazard),
    .skid_full        (skid_count_reg == SKID_FULL),
    .head_dropped     (head_drop_disabled)
);

bind usher_cfg_store usher_cover_cfg_store #(
    .CHANNELS (CHANNELS),
    .PHASE_W  (PHASE_W),
    .MAXLEN   (MAXLEN),
    .SYNC_ERRS(SYNC_ERRS)
) u_cover_cfg_store (
    .clk            (clk),
    .rst            (rst),
    .s_cfg_valid    (s_cfg_valid),
    .s_cfg_ready    (s_cfg_ready),
    .s_cfg_channel  (s_cfg_channel),
    .s_cfg_enable   (s_cfg_enable),
    .s_cfg_bit_rate (s_cfg_bit_rate),
    .s_cfg_sync_word(s_cfg_sync_word),
    .s_cfg_frame_len(s_cfg_frame_len)
);
