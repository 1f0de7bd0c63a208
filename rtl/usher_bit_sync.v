// Early-late gate bit synchronizer: timing error detector (P6), PI filter on the bit NCO
// phase and rate (P7), and the hard bit decision on the whole-bit I sum (P7).
module usher_bit_sync #(
    parameter PHASE_W = 24,
    parameter SMP_W   = 12
) (
    norm_i,
    prev_abs_i,
    abs_i,
    timing_error,
    filter_timing_error,
    filter_abs_i,
    filter_prev_abs_i,
    mid_strobe,
    boundary_strobe,
    bit_kp,
    bit_ki,
    bit_phase_advanced,
    bit_rate_adjust,
    bit_phase_next,
    bit_rate_adjust_next,
    prev_abs_i_next,
    bit_sum,
    bit_decision
);

  // Each unit uses only some of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "usher_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Derived from the parameters by the formulas of the specification
  localparam ACC_W = SMP_W + ACC_GUARD_W;
  localparam RATE_W = PHASE_W - 5;
  localparam RATE_LIMIT = 1 << (PHASE_W - 7);
  localparam TED_SHIFT = PHASE_W - 12;

  localparam STEP_W = TED_W + TED_SHIFT;
  localparam SUM_W = PHASE_W + 2;

  input signed [NORM_W-1:0] norm_i;
  input [ABS_W-1:0] prev_abs_i;
  output [ABS_W-1:0] abs_i;
  output signed [TED_W-1:0] timing_error;
  input signed [TED_W-1:0] filter_timing_error;
  input [ABS_W-1:0] filter_abs_i;
  input [ABS_W-1:0] filter_prev_abs_i;
  input mid_strobe;
  input boundary_strobe;
  input [LOOP_SHIFT_W-1:0] bit_kp;
  input [LOOP_SHIFT_W-1:0] bit_ki;
  input [PHASE_W-1:0] bit_phase_advanced;
  input signed [RATE_W-1:0] bit_rate_adjust;
  output [PHASE_W-1:0] bit_phase_next;
  output signed [RATE_W-1:0] bit_rate_adjust_next;
  output [ABS_W-1:0] prev_abs_i_next;
  input signed [ACC_W:0] bit_sum;
  output bit_decision;

  // Detector: normalized values lie in [-2047, 2047], so the magnitude fits ABS_W bits
  assign abs_i = norm_i[NORM_W-1] ? -norm_i[ABS_W-1:0] : norm_i[ABS_W-1:0];

  wire signed [TED_W-1:0] abs_extended = {{(TED_W - ABS_W) {1'b0}}, abs_i};
  wire signed [TED_W-1:0] prev_abs_extended = {{(TED_W - ABS_W) {1'b0}}, prev_abs_i};

  assign timing_error = abs_extended - prev_abs_extended;

  // Filter, applied at the mid-bit strobe. The 5-level shifters, the adders and the
  // clamp compares are the long path of P7.
  localparam signed [SUM_W-1:0] PHASE_FLOOR = 0;
  localparam signed [SUM_W-1:0] PHASE_CEILING = (1 << PHASE_W) - 1;
  localparam signed [SUM_W-1:0] RATE_UPPER = RATE_LIMIT[SUM_W-1:0];
  localparam signed [SUM_W-1:0] RATE_LOWER = -RATE_UPPER;

  wire signed [STEP_W-1:0] error_scaled = {filter_timing_error, {TED_SHIFT{1'b0}}};
  wire signed [STEP_W-1:0] phase_step = error_scaled >>> bit_kp;
  wire signed [STEP_W-1:0] rate_step = error_scaled >>> bit_ki;

  // At mid the phase has just crossed the half turn, so the step moves the coming boundary
  // by up to half a bit either way: an advance shortens the second half of the bit, a
  // retard may put the phase back below the half turn and lengthens it (the NCO's
  // second-half flag keeps that second crossing from being a mid). The clamp to the phase
  // register's range keeps the boundary after this mid and before the next bit's mid, so a
  // step never repeats or skips a strobe.
  wire signed [SUM_W-1:0] phase_extended = {2'b00, bit_phase_advanced};
  wire signed [SUM_W-1:0] phase_step_extended = {phase_step[STEP_W-1], phase_step};
  wire signed [SUM_W-1:0] phase_sum = phase_extended + phase_step_extended;
  wire [PHASE_W-1:0] phase_clamped = (phase_sum < PHASE_FLOOR) ? PHASE_FLOOR[PHASE_W-1:0] :
                                     (phase_sum > PHASE_CEILING) ? PHASE_CEILING[PHASE_W-1:0] :
                                     phase_sum[PHASE_W-1:0];

  wire signed [SUM_W-1:0] rate_extended = {
    {(SUM_W - RATE_W) {bit_rate_adjust[RATE_W-1]}}, bit_rate_adjust
  };
  wire signed [SUM_W-1:0] rate_step_extended = {rate_step[STEP_W-1], rate_step};
  wire signed [SUM_W-1:0] rate_sum = rate_extended + rate_step_extended;
  wire signed [RATE_W-1:0] rate_clamped = (rate_sum > RATE_UPPER) ? RATE_UPPER[RATE_W-1:0] :
                                          (rate_sum < RATE_LOWER) ? RATE_LOWER[RATE_W-1:0] :
                                          rate_sum[RATE_W-1:0];

  assign bit_phase_next = mid_strobe ? phase_clamped : bit_phase_advanced;
  assign bit_rate_adjust_next = mid_strobe ? rate_clamped : bit_rate_adjust;
  // The second half of this bit is the gate before the next estimated boundary
  assign prev_abs_i_next = boundary_strobe ? filter_abs_i : filter_prev_abs_i;

  // Decision on the raw whole-bit sum; a sum of zero decides 1
  localparam signed [ACC_W:0] BIT_SUM_ZERO = 0;

  assign bit_decision = (bit_sum >= BIT_SUM_ZERO);

endmodule
