// Bit NCO: bit-timing phase advance by the rate word plus the timing loop's rate term,
// with the half-bit (mid) and end-of-bit (boundary) strobes and the bit's second-half flag (P1).
module usher_bit_nco #(
    parameter PHASE_W = 24
) (
    bit_phase,
    bit_rate_word,
    bit_rate_adjust,
    bit_second_half,
    bit_phase_advanced,
    bit_second_half_advanced,
    mid_strobe,
    boundary_strobe
);

  // Each unit uses only some of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "usher_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Derived from the parameters by the formulas of the specification
  localparam RATE_W = PHASE_W - 5;

  localparam SUM_W = PHASE_W + 1;

  input [PHASE_W-1:0] bit_phase;
  input [PHASE_W-1:0] bit_rate_word;
  input signed [RATE_W-1:0] bit_rate_adjust;
  input bit_second_half;
  output [PHASE_W-1:0] bit_phase_advanced;
  output bit_second_half_advanced;
  output mid_strobe;
  output boundary_strobe;

  wire signed [SUM_W-1:0] rate_extended = {
    {(SUM_W - RATE_W) {bit_rate_adjust[RATE_W-1]}}, bit_rate_adjust
  };
  wire signed [SUM_W-1:0] rate_term = rate_extended >>> RATE_FRAC;

  // One bit wider than the phase: the carry is the end of a bit. The sum is never
  // negative because the smallest accepted rate word exceeds the largest rate term.
  wire [SUM_W-1:0] phase_sum = {1'b0, bit_phase} + {1'b0, bit_rate_word} + $unsigned(rate_term);

  assign boundary_strobe = phase_sum[PHASE_W];
  // A retarding timing step at mid may put the phase back below the half turn; the flag
  // keeps its second crossing from being a second mid, so mid and boundary alternate.
  assign mid_strobe = !bit_second_half && !bit_phase[PHASE_W-1] && phase_sum[PHASE_W-1];
  assign bit_phase_advanced = phase_sum[PHASE_W-1:0];
  assign bit_second_half_advanced = mid_strobe ? 1'b1 : boundary_strobe ? 1'b0 : bit_second_half;

endmodule
