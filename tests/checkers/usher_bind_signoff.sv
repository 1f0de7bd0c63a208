// Binds the checkers that carry the concurrent twins of the formal properties
// (tests/formal) into usher_issue, usher_cfg_store, usher_demod (frame synchronizer at P8)
// and usher_frame_buffer (Verilator only; Icarus has no bind).
bind usher_issue usher_issue_order_checker #(
    .CHANNELS(CHANNELS),
    .SMP_W   (SMP_W)
) u_issue_order_checker (
    .clk              (clk),
    .rst              (rst),
    .s_smp_valid      (s_smp_valid),
    .s_smp_ready      (s_smp_ready),
    .s_smp_channel    (s_smp_channel),
    .s_smp_data       (s_smp_data),
    .channel_enable   (channel_enable),
    .restart_flags    (restart_flags),
    .cfg_hold         (cfg_hold),
    .cfg_hold_channel (cfg_hold_channel),
    .cfg_hold_enable  (cfg_hold_enable),
    .cfg_accepted     (cfg_accepted),
    .cfg_apply_allowed(cfg_apply_allowed),
    .issue_valid      (issue_valid),
    .issue_channel    (issue_channel),
    .issue_data       (issue_data),
    .issue_restart    (issue_restart),
    .bad_channel      (bad_channel)
);

bind usher_cfg_store usher_cfg_store_ref_checker #(
    .CHANNELS (CHANNELS),
    .PHASE_W  (PHASE_W),
    .MAXLEN   (MAXLEN),
    .SYNC_ERRS(SYNC_ERRS)
) u_cfg_store_ref_checker (
    .clk             (clk),
    .rst             (rst),
    .s_cfg_valid     (s_cfg_valid),
    .s_cfg_ready     (s_cfg_ready),
    .s_cfg_channel   (s_cfg_channel),
    .s_cfg_enable    (s_cfg_enable),
    .s_cfg_bit_rate  (s_cfg_bit_rate),
    .s_cfg_sync_word (s_cfg_sync_word),
    .s_cfg_frame_len (s_cfg_frame_len),
    .issue_valid     (issue_valid),
    .issue_channel   (issue_channel),
    .cfg_hold        (cfg_hold),
    .cfg_hold_channel(cfg_hold_channel),
    .cfg_hold_enable (cfg_hold_enable),
    .apply_valid     (apply_valid),
    .apply_channel   (apply_channel),
    .channel_enable  (channel_enable),
    .restart_flags   (restart_flags),
    .cfg_error       (cfg_error)
);

bind usher_demod usher_frame_sync_checker #(
    .MAXLEN     (MAXLEN),
    .SYNC_ERRS  (SYNC_ERRS),
    .MISS_LIMIT (MISS_LIMIT),
    .LEN_W      (LEN_W),
    .FRAME_CNT_W(FRAME_CNT_W)
) u_frame_sync_checker (
    .clk               (clk),
    .rst               (rst),
    .bit_valid         (p8_bit_valid),
    .bit_decision      (p8_bit_decision_reg),
    .sync_word         (p8_sync_word),
    .frame_len         (p8_frame_len),
    .fs_state          (p8_fs_state),
    .fs_state_next     (p8_fs_state_next),
    .shift_reg         (p8_shift_reg),
    .polarity          (p8_polarity),
    .polarity_next     (p8_polarity_next),
    .bit_count         (p8_bit_count),
    .miss_count        (p8_miss_count),
    .miss_count_next   (p8_miss_count_next),
    .sync_seen         (p8_sync_seen),
    .sync_seen_next    (p8_sync_seen_next),
    .suspect_count     (p8_suspect_count),
    .suspect_count_next(p8_suspect_count_next),
    .frame_boundary    (p8_frame_boundary),
    .sync_errors       (p8_sync_errors),
    .lock_next         (p8_lock_next),
    .word_valid        (p8_bit_valid && p8_word_valid),
    .frame_close       (p8_frame_close),
    .frame_confirmed   (p8_frame_confirmed),
    .check_match       (p8_check_match),
    .sum_ok            (p8_sum_ok)
);

bind usher_frame_buffer usher_frame_buffer_ref_checker #(
    .CHANNELS  (CHANNELS),
    .WORD_IDX_W(WORD_IDX_W),
    .RAM_ADDR_W(RAM_ADDR_W)
) u_frame_buffer_ref_checker (
    .clk              (clk),
    .rst              (rst),
    .page_state       (page_state_reg),
    .word_valid       (word_valid),
    .word_channel     (word_channel),
    .word_take        (word_take),
    .word_is_end      (word_is_end),
    .word_write       (word_write),
    .write_address    (write_address),
    .ram_write        (ram_write),
    .ram_write_address(ram_write_address),
    .desc_push        (desc_push),
    .release_valid    (release_valid),
    .release_channel  (release_channel),
    .free_valid       (free_valid),
    .free_channel     (free_channel),
    .free_page        (free_page),
    .wq_push_ready    (wq_push_ready)
);
