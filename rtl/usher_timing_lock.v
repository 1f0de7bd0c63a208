// Timing lock detector (P6) and timing gear (P6, into the P7 register): an average of the
// bits whose two half-bit gates differ in sign, against two thresholds. Half a bit off the
// bit edge every transition splits a bit, at the edge only noise does; while the timing is
// unlocked the proportional step of the early-late loop is one shift wider.
module usher_timing_lock (
    norm_i,
    prev_norm_i,
    timing_average,
    timing_lock,
    timing_average_next,
    timing_lock_next,
    gear_bit_kp,
    gear_timing_lock,
    bit_kp_gear
);

  // Each unit uses only some of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "usher_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Signed room for the average and a step towards 0 or TL_FULL, which lies in
  // [-TL_FULL, TL_FULL]
  localparam AVERAGE_CALC_W = TL_AVG_W + 2;

  input signed [NORM_W-1:0] norm_i;
  input signed [NORM_W-1:0] prev_norm_i;
  input [TL_AVG_W-1:0] timing_average;
  input timing_lock;
  output [TL_AVG_W-1:0] timing_average_next;
  output timing_lock_next;
  input [LOOP_SHIFT_W-1:0] gear_bit_kp;
  input gear_timing_lock;
  output [LOOP_SHIFT_W-1:0] bit_kp_gear;

  localparam signed [AVERAGE_CALC_W-1:0] SPLIT_FULL = TL_FULL;
  localparam signed [AVERAGE_CALC_W-1:0] SPLIT_NONE = 0;
  localparam signed [AVERAGE_CALC_W-1:0] THRESHOLD_ON = TL_ON;
  localparam signed [AVERAGE_CALC_W-1:0] THRESHOLD_OFF = TL_OFF;
  localparam [LOOP_SHIFT_W-1:0] SHIFT_NARROWEST = 0;
  localparam [LOOP_SHIFT_W-1:0] SHIFT_ONE = 1;

  // At a boundary prev_norm_i is the first half of the bit and norm_i the second, so
  // opposite signs mean that a line bit edge lies between the two gates
  wire split = norm_i[NORM_W-1] ^ prev_norm_i[NORM_W-1];
  wire signed [AVERAGE_CALC_W-1:0] split_level = split ? SPLIT_FULL : SPLIT_NONE;

  wire signed [AVERAGE_CALC_W-1:0] average_extended = {
    {(AVERAGE_CALC_W - TL_AVG_W) {1'b0}}, timing_average
  };
  wire signed [AVERAGE_CALC_W-1:0] average_difference = split_level - average_extended;
  wire signed [AVERAGE_CALC_W-1:0] average_step = average_difference >>> TL_AVG_SHIFT;
  // A flooring step of a 2^-TL_AVG_SHIFT part of the way towards 0 or TL_FULL keeps the
  // average in 0 .. TL_FULL, which fits TL_AVG_W bits
  wire signed [AVERAGE_CALC_W-1:0] average_updated = average_extended + average_step;

  // Hysteresis: locked timing stays locked until the average reaches the upper threshold,
  // so a burst of noise does not throw a tracking loop into the wide gear
  wire signed [AVERAGE_CALC_W-1:0] threshold = timing_lock ? THRESHOLD_OFF : THRESHOLD_ON;

  assign timing_average_next = average_updated[TL_AVG_W-1:0];
  assign timing_lock_next = (average_updated < threshold);

  // Unlocked, one shift less doubles the proportional step; a shift of 0 has no wider gear
  wire [LOOP_SHIFT_W-1:0] bit_kp_wide = (gear_bit_kp == SHIFT_NARROWEST) ? SHIFT_NARROWEST :
      gear_bit_kp - SHIFT_ONE;

  assign bit_kp_gear = gear_timing_lock ? gear_bit_kp : bit_kp_wide;

endmodule
