// Mixer: sample times the DCO cosine and negated sine, exact products rounded half up
// to SMP_W bits, the one value above the SMP_W range limited to its maximum (P3).
module usher_mixer #(
    parameter SMP_W = 12
) (
    sample,
    dco_sin,
    dco_cos,
    mix_i,
    mix_q
);

  // Each unit uses only some of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "usher_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PRODUCT_W = SMP_W + DCO_W;

  input signed [SMP_W-1:0] sample;
  input signed [DCO_W-1:0] dco_sin;
  input signed [DCO_W-1:0] dco_cos;
  output signed [SMP_W-1:0] mix_i;
  output signed [SMP_W-1:0] mix_q;

  localparam signed [PRODUCT_W-1:0] ROUND_BIAS = MIX_ROUND;
  localparam signed [SMP_W-1:0] MIX_MAX = {1'b0, {(SMP_W - 1) {1'b1}}};
  localparam [1:0] TOP_BITS_POSITIVE_OVERFLOW = 2'b01;

  // The two SMP_W x 12 multiplies are the long path of P3.
  wire signed [PRODUCT_W-1:0] product_i = sample * dco_cos;
  // Negating the exact product (not the rounded one) keeps Q rounded half up too
  wire signed [PRODUCT_W-1:0] product_q = -(sample * dco_sin);

  // The rounding shift drops the low MIX_SHIFT bits. Because |dco| <= 2047 < 2^11 the
  // rounded value (the SMP_W + 1 bits above them) lies in [-2^(SMP_W-1), 2^(SMP_W-1)];
  // only the top end, reached by x = -2^(SMP_W-1) with |dco| at or near 2047 below
  // SMP_W = 12, leaves SMP_W bits, and is saturated by one LSB. The negative end cannot
  // overflow.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PRODUCT_W-1:0] biased_i = product_i + ROUND_BIAS;
  wire signed [PRODUCT_W-1:0] biased_q = product_q + ROUND_BIAS;
  /* verilator lint_on UNUSEDSIGNAL */

  // Within that range the two top bits of the rounded value differ only for
  // +2^(SMP_W-1), so one 2-bit compare finds it.
  wire overflow_i = (biased_i[MIX_SHIFT+SMP_W-:2] == TOP_BITS_POSITIVE_OVERFLOW);
  wire overflow_q = (biased_q[MIX_SHIFT+SMP_W-:2] == TOP_BITS_POSITIVE_OVERFLOW);

  assign mix_i = overflow_i ? MIX_MAX : biased_i[MIX_SHIFT+:SMP_W];
  assign mix_q = overflow_q ? MIX_MAX : biased_q[MIX_SHIFT+:SMP_W];

endmodule
