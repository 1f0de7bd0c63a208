// Binds the bit timing checker into usher_demod (Verilator only; Icarus has no bind). P1 and
// P7 are the issue stage's scoreboard positions (stage s at bit s - 1); the bit NCO outputs
// are P1's, the timing filter's inputs and output P7's.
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
