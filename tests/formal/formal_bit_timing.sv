// Formal harness of one channel's bit-timing loop: usher_bit_nco, the gear of
// usher_timing_lock and the filter of usher_bit_sync composed as the pipeline composes them,
// bit_phase, bit_second_half and bit_rate_adjust held in registers as partition A holds them,
// any legal settings, timing lock and timing error in every sample, and references written
// from the specification (Bit NCO, Integrate and dump, Bit synchronizer, Timing lock detector
// and gear) to state the properties against.
module formal_bit_timing #(
    parameter PHASE_W = 24,
    parameter SMP_W   = 12
) (
    clk,
    restart,
    bit_rate_word,
    bit_kp,
    bit_ki,
    timing_lock,
    timing_error,
    norm_i,
    prev_norm_i,
    timing_average,
    prev_abs_i,
    filter_abs_i,
    filter_prev_abs_i,
    bit_sum
);

  `include "usher_defs.vh"

  // One clock step is one sample of the channel (its context is written back at every
  // sample). restart: the sample uses the initial context (Configuration), as after a cfg write;
  // settings, the timing lock and the timing error may change at every sample, which includes
  // settings held between cfg writes and a lock held between boundaries. bit_kp is the
  // channel's setting; the filter takes it through the gear, as in the pipeline.
  //
  // PHASE_W. The window bounds do not shrink with the width: BIT_RATE_MIN scales with
  // 2^PHASE_W, so a first half window is at most 2,946 to 2,951 samples and a second half
  // at most twice that at every legal PHASE_W (20 .. 28). No width makes them reachable by
  // unrolling, so the harness carries invariants instead (chiefly bt_inv_window_phase: the
  // phase is at least the samples of the current window times the smallest increment),
  // which make every property inductive in one step at any width. The runs take the default
  // PHASE_W = 24 and both ends of the legal range, 20 and 28; the widths in between use the
  // same formulas.
  input clk;
  input restart;
  input [PHASE_W-1:0] bit_rate_word;
  input [LOOP_SHIFT_W-1:0] bit_kp;
  input [LOOP_SHIFT_W-1:0] bit_ki;
  input timing_lock;
  input signed [TED_W-1:0] timing_error;
  // Detector and decision inputs of usher_bit_sync and usher_timing_lock: no property reads
  // their outputs
  input signed [NORM_W-1:0] norm_i;
  input signed [NORM_W-1:0] prev_norm_i;
  input [TL_AVG_W-1:0] timing_average;
  input [ABS_W-1:0] prev_abs_i;
  input [ABS_W-1:0] filter_abs_i;
  input [ABS_W-1:0] filter_prev_abs_i;
  input signed [SMP_W+ACC_GUARD_W:0] bit_sum;

  // Derived values (specification, Parameters)
  localparam RATE_W = PHASE_W - 5;
  localparam RATE_LIMIT = 1 << (PHASE_W - 7);
  localparam TED_SHIFT = PHASE_W - 12;
  localparam [63:0] TURN = 64'd1 << PHASE_W;
  localparam [63:0] HALF_TURN = TURN >> 1;
  localparam [63:0] BIT_RATE_MIN = (TURN + 64'd2500) / 64'd5000;
  localparam [63:0] BIT_RATE_MAX = (TURN * 64'd8 + 64'd312) / 64'd625;
  // Window bounds of Integrate and dump: the smallest increment per sample is the lowest
  // rate word less the largest rate term, 512 * 2^(PHASE_W-24) = RATE_LIMIT >>> RATE_FRAC
  localparam [63:0] RATE_TERM_MAX = (64'd512 << PHASE_W) >> 24;
  localparam [63:0] INCREMENT_MIN = BIT_RATE_MIN - RATE_TERM_MAX;
  localparam [63:0] FIRST_HALF_MAX = (HALF_TURN + INCREMENT_MIN - 64'd1) / INCREMENT_MIN;
  localparam [63:0] SECOND_HALF_MAX = 64'd2 * FIRST_HALF_MAX;
  localparam COUNT_W = $clog2(SECOND_HALF_MAX + 1) + 1;
  localparam PRODUCT_W = PHASE_W + COUNT_W;
  // Reference arithmetic: signed and wide enough for every sum and step
  localparam REF_W = PHASE_W + 8;
  localparam signed [REF_W-1:0] REF_ZERO = 0;
  localparam signed [REF_W-1:0] REF_PHASE_TOP = TURN - 64'd1;
  localparam signed [REF_W-1:0] REF_RATE_UPPER = RATE_LIMIT;
  localparam signed [REF_W-1:0] REF_RATE_LOWER = -RATE_LIMIT;
  // The detector's error lies in [-NORM_MAX, NORM_MAX] (a difference of two magnitudes of
  // normalized sums); with it a step at mid leaves the phase at or above 2^(PHASE_W-12)
  localparam signed [TED_W-1:0] ERROR_LOWEST = -NORM_MAX;
  localparam signed [TED_W-1:0] ERROR_HIGHEST = NORM_MAX;
  localparam [PHASE_W-1:0] PHASE_LOWEST_AT_MID = 1 << (PHASE_W - 12);

  // Partition A's timing fields: not reset (context), so they start from any value
  reg [PHASE_W-1:0] bit_phase_reg;
  reg bit_second_half_reg;
  reg signed [RATE_W-1:0] bit_rate_adjust_reg;

  // Current values: the initial context (all zero) on a restart
  wire [PHASE_W-1:0] bit_phase = restart ? {PHASE_W{1'b0}} : bit_phase_reg;
  wire bit_second_half = restart ? 1'b0 : bit_second_half_reg;
  wire signed [RATE_W-1:0] bit_rate_adjust = restart ? {RATE_W{1'b0}} : bit_rate_adjust_reg;

  wire [PHASE_W-1:0] bit_phase_advanced;
  wire bit_second_half_advanced;
  wire mid_strobe;
  wire boundary_strobe;

  usher_bit_nco #(
      .PHASE_W(PHASE_W)
  ) u_bit_nco (
      .bit_phase               (bit_phase),
      .bit_rate_word           (bit_rate_word),
      .bit_rate_adjust         (bit_rate_adjust),
      .bit_second_half         (bit_second_half),
      .bit_phase_advanced      (bit_phase_advanced),
      .bit_second_half_advanced(bit_second_half_advanced),
      .mid_strobe              (mid_strobe),
      .boundary_strobe         (boundary_strobe)
  );

  // The gear: the proportional shift as read with partition C's timing_lock
  wire [TL_AVG_W-1:0] timing_average_next;
  wire timing_lock_next;
  wire [LOOP_SHIFT_W-1:0] bit_kp_gear;

  usher_timing_lock u_timing_lock (
      .norm_i             (norm_i),
      .prev_norm_i        (prev_norm_i),
      .timing_average     (timing_average),
      .timing_lock        (timing_lock),
      .timing_average_next(timing_average_next),
      .timing_lock_next   (timing_lock_next),
      .gear_bit_kp        (bit_kp),
      .gear_timing_lock   (timing_lock),
      .bit_kp_gear        (bit_kp_gear)
  );

  wire [ABS_W-1:0] abs_i;
  wire signed [TED_W-1:0] detector_error;
  wire [PHASE_W-1:0] bit_phase_next;
  wire signed [RATE_W-1:0] bit_rate_adjust_next;
  wire [ABS_W-1:0] prev_abs_i_next;
  wire bit_decision;

  usher_bit_sync #(
      .PHASE_W(PHASE_W),
      .SMP_W  (SMP_W)
  ) u_bit_sync (
      .norm_i              (norm_i),
      .prev_abs_i          (prev_abs_i),
      .abs_i               (abs_i),
      .timing_error        (detector_error),
      .filter_timing_error (timing_error),
      .filter_abs_i        (filter_abs_i),
      .filter_prev_abs_i   (filter_prev_abs_i),
      .mid_strobe          (mid_strobe),
      .boundary_strobe     (boundary_strobe),
      .bit_kp              (bit_kp_gear),
      .bit_ki              (bit_ki),
      .bit_phase_advanced  (bit_phase_advanced),
      .bit_rate_adjust     (bit_rate_adjust),
      .bit_phase_next      (bit_phase_next),
      .bit_rate_adjust_next(bit_rate_adjust_next),
      .prev_abs_i_next     (prev_abs_i_next),
      .bit_sum             (bit_sum),
      .bit_decision        (bit_decision)
  );

  // Written back with partition A at every sample (Bit NCO)
  always @(posedge clk) begin
    bit_phase_reg <= bit_phase_next;
    bit_second_half_reg <= bit_second_half_advanced;
    bit_rate_adjust_reg <= bit_rate_adjust_next;
  end

  // Reference Bit NCO
  wire signed [REF_W-1:0] ref_phase = {8'd0, bit_phase};
  wire signed [REF_W-1:0] ref_rate_word = {8'd0, bit_rate_word};
  wire signed [REF_W-1:0] ref_rate_adjust = bit_rate_adjust;
  wire signed [REF_W-1:0] ref_rate_term = ref_rate_adjust >>> RATE_FRAC;
  wire signed [REF_W-1:0] ref_bit_sum = ref_phase + ref_rate_word + ref_rate_term;
  wire ref_boundary = ref_bit_sum[PHASE_W];
  wire ref_mid = !bit_second_half && !bit_phase[PHASE_W-1] && ref_bit_sum[PHASE_W-1];
  wire [PHASE_W-1:0] ref_phase_advanced = ref_bit_sum[PHASE_W-1:0];
  wire ref_second_half_advanced = ref_mid ? 1'b1 : ref_boundary ? 1'b0 : bit_second_half;

  // Reference gear (Timing lock detector and gear): max(bit_kp - TL_GEAR_SHIFT, 0) while
  // unlocked, the difference taken signed so that the maximum is the specification's
  localparam signed [REF_W-1:0] REF_GEAR_SHIFT = TL_GEAR_SHIFT;
  wire signed [REF_W-1:0] ref_kp_less = $signed(
      {{(REF_W - LOOP_SHIFT_W) {1'b0}}, bit_kp}
  ) - REF_GEAR_SHIFT;
  wire [LOOP_SHIFT_W-1:0] ref_kp_wide = (ref_kp_less < REF_ZERO) ? {LOOP_SHIFT_W{1'b0}} :
      ref_kp_less[LOOP_SHIFT_W-1:0];
  wire [LOOP_SHIFT_W-1:0] ref_kp_gear = timing_lock ? bit_kp : ref_kp_wide;

  // Reference filter at mid (Bit synchronizer): the step may retard the phase below the half
  // turn; the clamp is the phase register's range
  wire signed [REF_W-1:0] ref_error = timing_error;
  wire signed [REF_W-1:0] ref_error_scaled = ref_error <<< TED_SHIFT;
  wire signed [REF_W-1:0] ref_phase_step = ref_error_scaled >>> ref_kp_gear;
  wire signed [REF_W-1:0] ref_rate_step = ref_error_scaled >>> bit_ki;
  wire signed [REF_W-1:0] ref_advanced_wide = {8'd0, ref_phase_advanced};
  wire signed [REF_W-1:0] ref_phase_target = ref_advanced_wide + ref_phase_step;
  wire [PHASE_W-1:0] ref_phase_at_mid = (ref_phase_target < REF_ZERO) ? {PHASE_W{1'b0}} :
      (ref_phase_target > REF_PHASE_TOP) ? REF_PHASE_TOP[PHASE_W-1:0] :
      ref_phase_target[PHASE_W-1:0];
  wire signed [REF_W-1:0] ref_rate_target = ref_rate_adjust + ref_rate_step;
  wire signed [RATE_W-1:0] ref_rate_at_mid = (ref_rate_target > REF_RATE_UPPER) ?
      REF_RATE_UPPER[RATE_W-1:0] : (ref_rate_target < REF_RATE_LOWER) ?
      REF_RATE_LOWER[RATE_W-1:0] : ref_rate_target[RATE_W-1:0];

  // Strobe observers. tracked: a restart or a strobe has been seen, so the order of the
  // strobes and the start of the current window are known (from any state they are known
  // only after the first strobe). expect_mid: the next strobe must be a mid. window_count:
  // samples of the current half-bit window before this one. mid_open: a mid has been seen
  // and no boundary or restart since.
  reg first_sample_reg;
  reg tracked_reg;
  reg expect_mid_reg;
  reg [COUNT_W-1:0] window_count_reg;
  reg mid_open_reg;
  initial begin
    first_sample_reg = 1'b1;
    tracked_reg = 1'b0;
    mid_open_reg = 1'b0;
  end

  wire tracked = restart || tracked_reg;
  wire expect_mid = restart || expect_mid_reg;
  wire [COUNT_W-1:0] window_count = restart ? {COUNT_W{1'b0}} : window_count_reg;
  wire mid_open = !restart && mid_open_reg;
  wire strobe = mid_strobe || boundary_strobe;
  wire [63:0] window_length = {{(64 - COUNT_W) {1'b0}}, window_count} + 64'd1;
  localparam [PRODUCT_W-1:0] INCREMENT_MIN_P = INCREMENT_MIN[PRODUCT_W-1:0];
  wire [PRODUCT_W-1:0] window_phase_min = {{PHASE_W{1'b0}}, window_count} * INCREMENT_MIN_P;
  wire [PRODUCT_W-1:0] phase_wide = {{COUNT_W{1'b0}}, bit_phase};

  always @(posedge clk) begin
    first_sample_reg <= 1'b0;
    tracked_reg <= tracked || strobe;
    expect_mid_reg <= mid_strobe ? 1'b0 : boundary_strobe ? 1'b1 : expect_mid;
    window_count_reg <= strobe ? {COUNT_W{1'b0}} : window_count + 1'b1;
    mid_open_reg <= mid_strobe ? 1'b1 : boundary_strobe ? 1'b0 : mid_open;
  end

  // Legal settings in every sample (Configuration: a cfg write outside the range is
  // rejected); the first sample's stored rate integrator inside its clamp, the range the
  // filter writes
  always @(*) begin
    assume (bit_rate_word >= BIT_RATE_MIN && bit_rate_word <= BIT_RATE_MAX);
    if (first_sample_reg) begin
      assume (bit_rate_adjust_reg >= -RATE_LIMIT && bit_rate_adjust_reg <= RATE_LIMIT);
    end
  end

  // Cover task only: from the restart state, one restart, the 64 kbit/s word (the fastest
  // legal rate, so the first mid comes 40 samples after the restart) and timing errors the
  // detector can give. These assumptions only narrow the inputs, so a reached cover is
  // still a trace of the loop in a channel.
`ifdef BIT_TIMING_COVER
  always @(*) begin
    assume (restart == first_sample_reg);
    assume (bit_rate_word == BIT_RATE_MAX);
    assume (timing_error >= ERROR_LOWEST && timing_error <= ERROR_HIGHEST);
  end
`endif

  // At most one strobe per sample
  bt_one_strobe :
  assert property (@(posedge clk) !(mid_strobe && boundary_strobe));

  // Bit NCO equations; the sum is never negative
  bt_nco_sum_not_negative :
  assert property (@(posedge clk) ref_bit_sum >= REF_ZERO);
  bt_nco_boundary :
  assert property (@(posedge clk) boundary_strobe == ref_boundary);
  bt_nco_mid :
  assert property (@(posedge clk) mid_strobe == ref_mid);
  bt_nco_phase_advanced :
  assert property (@(posedge clk) bit_phase_advanced == ref_phase_advanced);
  bt_nco_second_half :
  assert property (@(posedge clk) bit_second_half_advanced == ref_second_half_advanced);

  // The filter's proportional shift is the gear's: bit_kp locked, max(bit_kp - TL_GEAR_SHIFT,
  // 0) unlocked
  bt_gear :
  assert property (@(posedge clk) bit_kp_gear == ref_kp_gear);

  // Bit synchronizer filter: at mid the phase is clamp(advanced + step, 0, 2^PHASE_W - 1)
  // and the rate integrator clamp(adjust + rate step, -RATE_LIMIT, RATE_LIMIT); elsewhere
  // both pass
  bt_phase_at_mid :
  assert property (@(posedge clk) !mid_strobe || (bit_phase_next == ref_phase_at_mid));
  bt_phase_without_mid :
  assert property (@(posedge clk) mid_strobe || (bit_phase_next == ref_phase_advanced));
  bt_rate_at_mid :
  assert property (@(posedge clk) !mid_strobe || (bit_rate_adjust_next == ref_rate_at_mid));
  bt_rate_without_mid :
  assert property (@(posedge clk) mid_strobe || (bit_rate_adjust_next == bit_rate_adjust));
  // In a channel only the upper bound of the clamp acts: with an error the detector can
  // give, the phase after a step at mid stays at or above 2^(PHASE_W-12), in either gear
  bt_phase_floor_in_channel :
  assert property (@(posedge clk)
      !mid_strobe || (timing_error < ERROR_LOWEST) || (bit_phase_next >= PHASE_LOWEST_AT_MID));
  bt_rate_in_range :
  assert property (@(posedge clk)
      (bit_rate_adjust >= -RATE_LIMIT) && (bit_rate_adjust <= RATE_LIMIT));
  // A mid never follows a mid without a boundary between (from any state)
  bt_no_mid_after_mid :
  assert property (@(posedge clk) !(mid_strobe && mid_open));

  // After a restart (and from any state after the first strobe) the strobes strictly
  // alternate mid, boundary, mid, ...
  bt_mid_when_expected :
  assert property (@(posedge clk) !tracked || !mid_strobe || expect_mid);
  bt_boundary_when_expected :
  assert property (@(posedge clk) !tracked || !boundary_strobe || !expect_mid);

  // Half-bit windows (Integrate and dump), counted in samples, the strobe's sample included:
  // a first half (ends at mid) at most FIRST_HALF_MAX, a second half (ends at boundary) at
  // most twice that
  bt_first_half_window :
  assert property (@(posedge clk) !tracked || !mid_strobe || (window_length <= FIRST_HALF_MAX));
  bt_second_half_window :
  assert property (@(posedge clk)
      !tracked || !boundary_strobe || (window_length <= SECOND_HALF_MAX));

  // Invariants that make the properties inductive, each asserted and proved with them.
  // The flag is the strobe order: set after a mid, clear after a boundary or a restart.
  bt_inv_flag_is_order :
  assert property (@(posedge clk) !tracked || (bit_second_half == !expect_mid));
  bt_inv_open_mid_flag :
  assert property (@(posedge clk) !mid_open || bit_second_half);
  // In a first half the phase is below the half turn (a boundary leaves it below one
  // increment, less than half a turn)
  bt_inv_first_half_below_half_turn :
  assert property (@(posedge clk) !tracked || bit_second_half || !bit_phase[PHASE_W-1]);
  // A window starts at a phase of 0 or more and each sample adds at least INCREMENT_MIN
  bt_inv_window_phase :
  assert property (@(posedge clk) !tracked || (phase_wide >= window_phase_min));

  // Reachability (cover task): a retarded mid (the step puts the phase below the half turn),
  // the suppressed second crossing of the half turn, and the boundary that ends that bit
  reg crossing_suppressed_reg;
  initial crossing_suppressed_reg = 1'b0;
  wire crossing_suppressed = bit_second_half && !bit_phase[PHASE_W-1]
      && bit_phase_advanced[PHASE_W-1] && !strobe;
  always @(posedge clk) begin
    crossing_suppressed_reg <= !restart && !boundary_strobe
        && (crossing_suppressed_reg || crossing_suppressed);
  end

  bt_cover_retarded_mid :
  cover property (@(posedge clk) tracked && mid_strobe && !bit_phase_next[PHASE_W-1]);
  bt_cover_suppressed_crossing :
  cover property (@(posedge clk) tracked && crossing_suppressed);
  bt_cover_boundary_after_suppressed :
  cover property (@(posedge clk) tracked && !restart && crossing_suppressed_reg && boundary_strobe);

endmodule
