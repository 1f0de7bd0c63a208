// Binds the bit timing and timing lock checkers into usher_demod (Verilator only; Icarus has
// no bind). P1 and P7 are the issue stage's scoreboard positions (stage s at bit s - 1); the
// bit NCO outputs are P1's, the timing filter's inputs and output P7's.
bind usher_demod usher_bit_timing_checker #(
    .PHASE_W(PHASE_W)
) u_bit_timing_checker (
    .clk                        (clk),
    .rst                        (rst),
    .p1_valid                   (stage_valid[0]),
    .p1_channel                 (stage_channel[3:0]),
    .p1_restart                 (issue_restart),
    .p1_bit_phase               (p1_bit_phase),
    .p1_bit_second_half         (p1_bit_second_half),
    .p1_mid                     (p1_mid),
    .p1_boundary                (p1_boundary),
    .p1_bit_second_half_advanced(p1_bit_second_half_advanced),
    .p7_valid                   (stage_valid[6]),
    .p7_channel                 (stage_channel[27:24]),
    .p7_mid                     (p7_mid_reg),
    .p7_timing_error            (p7_timing_error_reg),
    .p7_bit_kp                  (p7_bit_kp_reg),
    .p7_bit_phase_advanced      (p7_bit_phase_advanced),
    .p7_bit_phase_next          (p7_bit_phase_next)
);

// Binds the timing lock checker into usher_demod: the unit's ports through its instance, the
// P6 and P7 samples from the scoreboard (P6 at bit 5, P7 at bit 6), the partition C write
// port, the shift at the timing filter and the channels' bit_kp settings.
bind usher_demod usher_timing_lock_checker #(
    .CHANNELS(CHANNELS),
    .C_W     (C_W)
) u_timing_lock_checker (
    .clk                     (clk),
    .rst                     (rst),
    .unit_norm_i             (u_timing_lock.norm_i),
    .unit_prev_norm_i        (u_timing_lock.prev_norm_i),
    .unit_timing_average     (u_timing_lock.timing_average),
    .unit_timing_lock        (u_timing_lock.timing_lock),
    .unit_timing_average_next(u_timing_lock.timing_average_next),
    .unit_timing_lock_next   (u_timing_lock.timing_lock_next),
    .unit_gear_bit_kp        (u_timing_lock.gear_bit_kp),
    .unit_gear_timing_lock   (u_timing_lock.gear_timing_lock),
    .unit_bit_kp_gear        (u_timing_lock.bit_kp_gear),
    .p6_valid                (stage_valid[5]),
    .p6_channel              (stage_channel[23:20]),
    .p6_restart              (p6_restart_reg),
    .p6_mid                  (p6_mid_reg),
    .p6_boundary             (p6_boundary_reg),
    .p7_valid                (stage_valid[6]),
    .p7_channel              (stage_channel[27:24]),
    .p7_restart              (p7_restart_reg),
    .p7_mid                  (p7_mid_reg),
    .p7_boundary             (p7_boundary_reg),
    .c_write_enable          (c_write_enable),
    .c_write_data            (c_write_data),
    .p7_filter_bit_kp        (u_bit_sync.bit_kp),
    .bit_kp_all              (bit_kp_all)
);
