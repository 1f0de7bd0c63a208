// Formal harness of one channel's timing lock detector and gear: usher_timing_lock with
// timing_average and timing_lock held in registers as partition C holds them (restart gives
// the initial values, the update is written back only on a boundary), any normalized sums and
// any strobe pattern, and a reference written from the specification (Timing lock detector
// and gear) to state the properties against.
module formal_timing_lock (
    clk,
    restart,
    boundary,
    norm_i,
    prev_norm_i,
    bit_kp
);

  `include "usher_defs.vh"

  // One clock step is one sample of the channel. restart: the sample uses the initial
  // context, as after a cfg write. boundary: the sample is a boundary strobe; on a mid or
  // without a strobe the context values pass unchanged, so the harness needs no other
  // strobe. The sums and the setting may change at every sample.
  input clk;
  input restart;
  input boundary;
  input signed [NORM_W-1:0] norm_i;
  input signed [NORM_W-1:0] prev_norm_i;
  input [LOOP_SHIFT_W-1:0] bit_kp;

  // Reference arithmetic: signed and wide enough for every difference and product
  localparam REF_W = TL_AVG_W + 8;
  localparam signed [REF_W-1:0] REF_ZERO = 0;
  localparam signed [REF_W-1:0] REF_FULL = TL_FULL;
  localparam signed [REF_W-1:0] REF_ON = TL_ON;
  localparam signed [REF_W-1:0] REF_OFF = TL_OFF;
  localparam signed [REF_W-1:0] REF_STEP_DIVISOR = 1 << TL_AVG_SHIFT;

  // Partition C's timing fields: not reset (context), so they start from any value
  reg [TL_AVG_W-1:0] timing_average_reg;
  reg timing_lock_reg;

  // Current values: the initial context on a restart
  localparam [TL_AVG_W-1:0] AVERAGE_INITIAL = TL_INIT;
  wire [TL_AVG_W-1:0] timing_average = restart ? AVERAGE_INITIAL : timing_average_reg;
  wire timing_lock = restart ? 1'b0 : timing_lock_reg;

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

  // Written back with partition C: the detector's update on a boundary, the current values
  // otherwise
  always @(posedge clk) begin
    timing_average_reg <= boundary ? timing_average_next : timing_average;
    timing_lock_reg <= boundary ? timing_lock_next : timing_lock;
  end

  // Reference detector (Timing lock detector and gear), on the unit's inputs
  wire split = norm_i[NORM_W-1] ^ prev_norm_i[NORM_W-1];
  wire signed [REF_W-1:0] ref_average = {{(REF_W - TL_AVG_W) {1'b0}}, timing_average};
  wire signed [REF_W-1:0] ref_split_level = split ? REF_FULL : REF_ZERO;
  wire signed [REF_W-1:0] ref_distance = ref_split_level - ref_average;
  wire signed [REF_W-1:0] ref_average_next = ref_average + (ref_distance >>> TL_AVG_SHIFT);
  wire ref_lock_next = timing_lock ? (ref_average_next < REF_OFF) : (ref_average_next < REF_ON);
  // Reference gear: max(bit_kp - TL_GEAR_SHIFT, 0) while unlocked, the difference taken
  // signed so that the maximum is the specification's
  localparam signed [REF_W-1:0] REF_GEAR_SHIFT = TL_GEAR_SHIFT;
  wire signed [REF_W-1:0] ref_kp_less = $signed(
      {{(REF_W - LOOP_SHIFT_W) {1'b0}}, bit_kp}
  ) - REF_GEAR_SHIFT;
  wire [LOOP_SHIFT_W-1:0] ref_kp_wide = (ref_kp_less < REF_ZERO) ? {LOOP_SHIFT_W{1'b0}} :
      ref_kp_less[LOOP_SHIFT_W-1:0];
  wire [LOOP_SHIFT_W-1:0] ref_kp_gear = timing_lock ? bit_kp : ref_kp_wide;

  // The unit's update, widened without wrap, and its step
  wire signed [REF_W-1:0] unit_average_next = {{(REF_W - TL_AVG_W) {1'b0}}, timing_average_next};
  wire signed [REF_W-1:0] unit_step = unit_average_next - ref_average;
  wire signed [REF_W-1:0] unit_step_scaled = unit_step * REF_STEP_DIVISOR;
  // The top of the rounding: a split step of less than one LSB (distance below 2^TL_AVG_SHIFT)
  wire at_top_of_rounding = (ref_distance < REF_STEP_DIVISOR);

  // Observers. tracked: a restart has been seen, so the stored values are reachable ones.
  // lock_seen: the stored lock has been set since the restart (cover task).
  reg first_sample_reg;
  reg tracked_reg;
  reg lock_seen_reg;
  initial begin
    first_sample_reg = 1'b1;
    tracked_reg = 1'b0;
    lock_seen_reg = 1'b0;
  end
  wire tracked = restart || tracked_reg;
  always @(posedge clk) begin
    first_sample_reg <= 1'b0;
    tracked_reg <= tracked;
    lock_seen_reg <= !restart && (lock_seen_reg || timing_lock);
  end

  // Cover task only: one restart, at the first sample, so that the covers start from TL_INIT
  // and unlocked. This only narrows the inputs.
`ifdef TIMING_LOCK_COVER
  always @(*) begin
    assume (restart == first_sample_reg);
  end
`endif

  // The update equals the specification's, computed without wrap, and stays in 0 .. TL_FULL
  tl_average_next :
  assert property (@(posedge clk) unit_average_next == ref_average_next);
  tl_average_in_range :
  assert property (@(posedge clk) (ref_average_next >= REF_ZERO) && (ref_average_next <= REF_FULL));
  // The step is the distance to the split level divided by 2^TL_AVG_SHIFT, rounded towards
  // minus infinity: step * 2^TL_AVG_SHIFT <= distance < (step + 1) * 2^TL_AVG_SHIFT
  tl_step_floor :
  assert property (@(posedge clk)
      (unit_step_scaled <= ref_distance) && (ref_distance < unit_step_scaled + REF_STEP_DIVISOR));
  // Never away from the split level it steps towards, never past it
  tl_towards_full :
  assert property (@(posedge clk)
      !split || ((unit_average_next >= ref_average) && (unit_average_next <= REF_FULL)));
  tl_towards_zero :
  assert property (@(posedge clk)
      split || ((unit_average_next <= ref_average) && (unit_average_next >= REF_ZERO)));
  // A split step raises the average unless it is at the top of its rounding, where it holds
  tl_split_raises :
  assert property (@(posedge clk)
      !split || at_top_of_rounding || (unit_average_next > ref_average));
  tl_split_holds_at_top :
  assert property (@(posedge clk)
      !split || !at_top_of_rounding || (unit_average_next == ref_average));
  // An unsplit step lowers the average unless it is 0, where it stays
  tl_unsplit_lowers :
  assert property (@(posedge clk)
      split || (ref_average == REF_ZERO) || (unit_average_next < ref_average));
  tl_unsplit_holds_at_zero :
  assert property (@(posedge clk)
      split || (ref_average != REF_ZERO) || (unit_average_next == REF_ZERO));
  // Hysteresis: unlocked, the timing locks when the new average is below TL_ON; locked, it
  // stays locked while the new average is below TL_OFF
  tl_lock_on :
  assert property (@(posedge clk) timing_lock || (timing_lock_next == (ref_average_next < REF_ON)));
  tl_lock_off :
  assert property (@(posedge clk)
      !timing_lock || (timing_lock_next == (ref_average_next < REF_OFF)));
  tl_lock_next :
  assert property (@(posedge clk) timing_lock_next == ref_lock_next);
  // Gear: bit_kp locked, max(bit_kp - TL_GEAR_SHIFT, 0) unlocked, for every 5-bit bit_kp
  tl_gear_locked :
  assert property (@(posedge clk) !timing_lock || (bit_kp_gear == bit_kp));
  tl_gear_unlocked :
  assert property (@(posedge clk) timing_lock || (bit_kp_gear == ref_kp_gear));
  // After a restart the stored lock agrees with the stored average's band: locked below
  // TL_OFF, unlocked at or above TL_ON
  tl_lock_band :
  assert property (@(posedge clk)
      !tracked || (timing_lock ? (ref_average < REF_OFF) : (ref_average >= REF_ON)));

  // Reachability (cover task): from TL_INIT, the boundary that locks the timing, and after
  // a lock, the boundary that unlocks it
  tl_cover_lock :
  cover property (@(posedge clk) tracked && boundary && !timing_lock && timing_lock_next);
  tl_cover_unlock_after_lock :
  cover property (@(posedge clk)
      tracked && lock_seen_reg && boundary && timing_lock && !timing_lock_next);

endmodule
