// Binds the loop probe into every usher_demod instance of the loop tests' build. No implicit
// nets: a probe port naming a signal that usher_demod no longer has must stop the build.
`default_nettype none
bind usher_demod usher_loop_probe #(
    .CH_W    (CH_W),
    .PHASE_W (PHASE_W),
    .ACC_W   (ACC_W),
    .A_W     (A_W),
    .C_W     (C_W),
    .TL_AVG_W(TL_AVG_W)
) u_loop_probe (
    .clk                      (clk),
    .rst                      (rst),
    .p4_valid                 (p4_valid),
    .p4_channel               (p4_index),
    .p4_mid                   (p4_mid_reg),
    .p4_boundary              (p4_boundary_reg),
    .p4_dump_i                (p4_dump_i),
    .p4_dump_q                (p4_dump_q),
    .p4_bit_sum               (p4_bit_sum),
    .p6_valid                 (p6_valid),
    .p6_mid                   (p6_mid_reg),
    .p6_boundary              (p6_boundary_reg),
    .p6_norm_i                (p6_norm_i_reg),
    .p6_norm_q                (p6_norm_q_reg),
    .a_write_enable           (a_write_enable),
    .p7_channel               (p7_index),
    .a_write_data             (a_write_data),
    .p7_carrier_phase_advanced(p7_carrier_phase_advanced),
    .c_write_enable           (c_write_enable),
    .c_write_data             (c_write_data),
    .p7_mid                   (p7_mid_reg),
    .p7_boundary              (p7_boundary_reg),
    .p7_restart               (p7_restart_reg),
    .p7_phase_error           (p7_phase_error_reg),
    .p7_fll_error             (p7_fll_error_reg),
    .p7_timing_error          (p7_timing_error_reg),
    .p7_bit_decision          (p7_bit_decision)
);
`default_nettype wire
