// Cover points of the timing lock detector and gear (make coverage only; bound by
// usher_bind_cover.sv): the lock set and cleared, mid steps in the wide and the narrow gear,
// and the average at 0 and at its top.
module usher_cover_timing_lock (
    clk,
    rst,
    lock_valid,
    gear_valid,
    average_valid,
    timing_lock,
    timing_average_next,
    timing_lock_next,
    gear_bit_kp,
    gear_timing_lock
);

  `include "usher_defs.vh"

  input clk;
  input rst;
  // A boundary sample of a channel or a chained bit of the unit's bench (the lock points), a
  // mid sample of a channel (the gear points), and a detector update (the average points; a
  // channel's boundary, or any vector of the unit's bench)
  input lock_valid;
  input gear_valid;
  input average_valid;
  input timing_lock;
  input [TL_AVG_W-1:0] timing_average_next;
  input timing_lock_next;
  input [LOOP_SHIFT_W-1:0] gear_bit_kp;
  input gear_timing_lock;

  // From its top a split bit no longer raises the average: the step rounds to 0 within
  // 2^TL_AVG_SHIFT - 1 of TL_FULL. A channel, which starts from TL_INIT, reaches 992 there.
  localparam [TL_AVG_W-1:0] AVERAGE_TOP = TL_FULL - ((1 << TL_AVG_SHIFT) - 1);

  cp_tl_lock_set :
  cover property (@(posedge clk) disable iff (rst) lock_valid && !timing_lock && timing_lock_next);
  cp_tl_lock_cleared :
  cover property (@(posedge clk) disable iff (rst) lock_valid && timing_lock && !timing_lock_next);
  // The full wide gear, TL_GEAR_SHIFT shifts less; below TL_GEAR_SHIFT it ends at a shift of 0
  cp_tl_mid_wide_gear :
  cover property (@(posedge clk) disable iff (rst)
      gear_valid && !gear_timing_lock && gear_bit_kp >= TL_GEAR_SHIFT);
  cp_tl_mid_narrow_gear :
  cover property (@(posedge clk) disable iff (rst) gear_valid && gear_timing_lock);
  cp_tl_average_zero :
  cover property (@(posedge clk) disable iff (rst) average_valid && timing_average_next == 0);
  cp_tl_average_top :
  cover property (@(posedge clk) disable iff (rst) average_valid && timing_average_next >= AVERAGE_TOP);

endmodule
