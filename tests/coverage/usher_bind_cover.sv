// Binds the cover checkers of make coverage into usher_demod, usher_issue, usher_cfg_store
// and the frame-sync, bit-synchronizer and timing-lock unit benches; a build without one of
// those modules leaves its bind unused.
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
    .CHANNELS(CHANNELS),
    .PHASE_W (PHASE_W)
) u_cover_demod (
    .clk                      (clk),
    .rst                      (rst),
    .agc_valid                (p6_valid),
    .agc_strobe               (p6_strobe),
    .agc_code                 (p6_agc_code),
    .agc_code_next            (p6_agc_code_next),
    .carrier_lock             (p6_carrier_lock),
    .carrier_lock_next        (p6_carrier_lock_next),
    .bad_channel              (bad_channel),
    .overrun                  (overrun),
    .cfg_hold                 (cfg_hold),
    .cfg_hold_channel         (cfg_hold_channel),
    .cfg_apply_allowed        (cfg_apply_allowed),
    .stage_valid              (stage_valid),
    .stage_channel            (stage_channel),
    .m_frm_valid              (m_frm_valid),
    .m_frm_ready              (m_frm_ready),
    .m_frm_first              (m_frm_first),
    .m_frm_last               (m_frm_last),
    .m_sts_valid              (m_sts_valid),
    .m_sts_ready              (m_sts_ready),
    .m_sts_dropped            (m_sts_dropped),
    .nco_valid                (stage_valid[0]),
    .nco_bit_phase            (p1_bit_phase),
    .nco_bit_second_half      (p1_bit_second_half),
    .timing_valid             (stage_valid[6]),
    .timing_mid               (p7_mid_reg),
    .timing_error             (p7_timing_error_reg),
    .timing_bit_kp            (p7_bit_kp_reg),
    .timing_bit_phase_advanced(p7_bit_phase_advanced),
    .timing_bit_phase_next    (p7_bit_phase_next)
);

// The bit synchronizer bench drives the timing filter with phases below the half turn at
// mid, which the pipeline never gives, so it alone reaches the floor of the phase clamp
// (cp_bit_phase_clamp_zero); the module's other inputs are held inactive here.
bind tb_bit_sync usher_cover_demod #(
    .CHANNELS(1),
    .PHASE_W (PHASE_W)
) u_cover_demod (
    .clk                      (clk),
    .rst                      (1'b0),
    .agc_valid                (1'b0),
    .agc_strobe               (1'b0),
    .agc_code                 (8'd0),
    .agc_code_next            (8'd0),
    .carrier_lock             (1'b0),
    .carrier_lock_next        (1'b0),
    .bad_channel              (1'b0),
    .overrun                  (1'b0),
    .cfg_hold                 (1'b0),
    .cfg_hold_channel         (4'd0),
    .cfg_apply_allowed        (1'b0),
    .stage_valid              (9'd0),
    .stage_channel            (36'd0),
    .m_frm_valid              (1'b0),
    .m_frm_ready              (1'b0),
    .m_frm_first              (1'b0),
    .m_frm_last               (1'b0),
    .m_sts_valid              (1'b0),
    .m_sts_ready              (1'b0),
    .m_sts_dropped            (8'd0),
    .nco_valid                (1'b0),
    .nco_bit_phase            ({PHASE_W{1'b0}}),
    .nco_bit_second_half      (1'b0),
    .timing_valid             (1'b1),
    .timing_mid               (mid_strobe),
    .timing_error             (filter_timing_error),
    .timing_bit_kp            (bit_kp),
    .timing_bit_phase_advanced(bit_phase_advanced),
    .timing_bit_phase_next    (bit_phase_next)
);

// Timing lock detector and gear at P6 (stage_valid bit 5), on the unit's ports
bind usher_demod usher_cover_timing_lock u_cover_timing_lock (
    .clk                (clk),
    .rst                (rst),
    .lock_valid         (stage_valid[5] && p6_boundary_reg),
    .gear_valid         (stage_valid[5] && p6_mid_reg),
    .average_valid      (stage_valid[5] && p6_boundary_reg),
    .timing_lock        (u_timing_lock.timing_lock),
    .timing_average_next(u_timing_lock.timing_average_next),
    .timing_lock_next   (u_timing_lock.timing_lock_next),
    .gear_bit_kp        (u_timing_lock.gear_bit_kp),
    .gear_timing_lock   (u_timing_lock.gear_timing_lock)
);

// The timing lock bench drives every average with and without a split, so it reaches the
// top of the average, which a channel reaches only after a long run of split bits. Its
// chained vectors (field 0 set) carry the average and the lock from bit to bit as a
// channel's context does, which is where the lock points count: no run of the coverage list
// has a line poor enough to clear a channel's timing lock. Its vectors are no mid samples,
// so the gear points are held inactive here.
bind tb_timing_lock usher_cover_timing_lock u_cover_timing_lock (
    .clk                (clk),
    .rst                (1'b0),
    .lock_valid         (field[0] != 0),
    .gear_valid         (1'b0),
    .average_valid      (1'b1),
    .timing_lock        (timing_lock),
    .timing_average_next(timing_average_next),
    .timing_lock_next   (timing_lock_next),
    .gear_bit_kp        (gear_bit_kp),
    .gear_timing_lock   (gear_timing_lock)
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
