// Bound checker of the timing lock detector and gear in usher_demod (Verilator only): the
// unit's function on its ports at P6 (specification, Timing lock detector and gear), and per
// channel, in the checker's own state from each restart sample on, the partition C values
// timing_average and timing_lock and the proportional shift that reaches the timing filter.
module usher_timing_lock_checker #(
    parameter integer CHANNELS = 8,
    parameter integer C_W      = 89
) (
    clk,
    rst,
    unit_norm_i,
    unit_prev_norm_i,
    unit_timing_average,
    unit_timing_lock,
    unit_timing_average_next,
    unit_timing_lock_next,
    unit_gear_bit_kp,
    unit_gear_timing_lock,
    unit_bit_kp_gear,
    p6_valid,
    p6_channel,
    p6_restart,
    p6_mid,
    p6_boundary,
    p7_valid,
    p7_channel,
    p7_restart,
    p7_mid,
    p7_boundary,
    c_write_enable,
    c_write_data,
    p7_filter_bit_kp,
    bit_kp_all
);

  `include "usher_defs.vh"

  input clk;
  input rst;
  // usher_timing_lock's ports (P6)
  input signed [NORM_W-1:0] unit_norm_i;
  input signed [NORM_W-1:0] unit_prev_norm_i;
  input [TL_AVG_W-1:0] unit_timing_average;
  input unit_timing_lock;
  input [TL_AVG_W-1:0] unit_timing_average_next;
  input unit_timing_lock_next;
  input [LOOP_SHIFT_W-1:0] unit_gear_bit_kp;
  input unit_gear_timing_lock;
  input [LOOP_SHIFT_W-1:0] unit_bit_kp_gear;
  // P6: the sample whose partition C values the unit reads
  input p6_valid;
  input [3:0] p6_channel;
  input p6_restart;
  input p6_mid;
  input p6_boundary;
  // P7: the partition C write port and the proportional shift at the timing filter
  input p7_valid;
  input [3:0] p7_channel;
  input p7_restart;
  input p7_mid;
  input p7_boundary;
  input c_write_enable;
  input [C_W-1:0] c_write_data;
  input [LOOP_SHIFT_W-1:0] p7_filter_bit_kp;
  // The channels' bit_kp settings (cfg store), stable while a sample of the channel is in
  // flight: a cfg write applies only with its channel out of P1 .. P9
  input [CHANNELS*LOOP_SHIFT_W-1:0] bit_kp_all;

  localparam integer CALC_W = TL_AVG_W + 2;
  // Partition C in the order of the specification's context table, last field in bit 0:
  // ..., prev_norm_i, prev_norm_q, lock_average, carrier_lock, timing_average, timing_lock
  localparam integer C_TIMING_LOCK = 0;
  localparam integer C_TIMING_AVERAGE = 1;
  localparam integer C_PREV_NORM_I = 1 + TL_AVG_W + 1 + CL_AVG_W + NORM_W;
  localparam [TL_AVG_W-1:0] AVERAGE_INITIAL = TL_INIT;

  // Detector on a boundary, from the specification's equations in a width that holds the
  // signed difference
  function automatic [TL_AVG_W-1:0] average_update(input split, input [TL_AVG_W-1:0] average);
    reg signed [CALC_W-1:0] level;
    reg signed [CALC_W-1:0] current;
    reg signed [CALC_W-1:0] updated;
    begin
      level = split ? TL_FULL : 0;
      current = {2'b00, average};
      updated = current + ((level - current) >>> TL_AVG_SHIFT);
      average_update = updated[TL_AVG_W-1:0];
    end
  endfunction

  function automatic lock_update(input lock, input [TL_AVG_W-1:0] average_next);
    lock_update = lock ? (average_next < TL_OFF) : (average_next < TL_ON);
  endfunction

  // Gear at mid: bit_kp locked, max(bit_kp - TL_GEAR_SHIFT, 0) unlocked (the difference in
  // integer arithmetic, so that the maximum is the specification's)
  function automatic [LOOP_SHIFT_W-1:0] gear(input [LOOP_SHIFT_W-1:0] bit_kp, input lock);
    integer shift_less;
    begin
      shift_less = $signed({1'b0, bit_kp}) - TL_GEAR_SHIFT;
      if (shift_less < 0) shift_less = 0;
      gear = lock ? bit_kp : shift_less[LOOP_SHIFT_W-1:0];
    end
  endfunction

  // The field positions above follow the specification's partition C table
  localparam integer C_TABLE_W = C_PREV_NORM_I + NORM_W + ABS_W + AGC_AVG_W + AGC_CODE_W;
  initial begin
    if (C_W != C_TABLE_W)
      $fatal(
          1,
          "usher_timing_lock_checker: partition C is %0d bits, its table gives %0d",
          C_W,
          C_TABLE_W
      );
  end

  reg seen_reset;
  initial seen_reset = 1'b0;
  always @(posedge clk) if (rst) seen_reset <= 1'b1;
  wire active = seen_reset && !rst;

  // ------------------------------------------------------------ the unit on its ports
  wire unit_split = unit_norm_i[NORM_W-1] ^ unit_prev_norm_i[NORM_W-1];
  wire [TL_AVG_W-1:0] expected_average = average_update(unit_split, unit_timing_average);
  wire [TL_AVG_W-1:0] split_level = unit_split ? TL_FULL[TL_AVG_W-1:0] : {TL_AVG_W{1'b0}};

  // The next average lies between the current one and the split level (a part of the way
  // towards 0 or TL_FULL): it stays in 0 .. TL_FULL and never wraps around the register
  a_tl_average_toward_level :
  assert property (@(posedge clk) disable iff (!active)
      unit_split ? (unit_timing_average_next >= unit_timing_average)
                 : (unit_timing_average_next <= unit_timing_average))
  else
    $error(
        "usher_timing_lock_checker: average %0d from %0d moves away from the level %0d",
        unit_timing_average_next,
        unit_timing_average,
        split_level
    );
  a_tl_average_step :
  assert property (@(posedge clk) disable iff (!active) unit_timing_average_next == expected_average)
  else
    $error(
        "usher_timing_lock_checker: average %0d from %0d (split %0d), expected %0d",
        unit_timing_average_next,
        unit_timing_average,
        unit_split,
        expected_average
    );
  // Hysteresis: unlocked, the lock sets below TL_ON; locked, it holds below TL_OFF
  a_tl_lock_on :
  assert property (@(posedge clk) disable iff (!active)
      !unit_timing_lock |-> unit_timing_lock_next == (unit_timing_average_next < TL_ON))
  else
    $error(
        "usher_timing_lock_checker: unlocked, average %0d gives lock %0d (TL_ON %0d)",
        unit_timing_average_next,
        unit_timing_lock_next,
        TL_ON
    );
  a_tl_lock_off :
  assert property (@(posedge clk) disable iff (!active)
      unit_timing_lock |-> unit_timing_lock_next == (unit_timing_average_next < TL_OFF))
  else
    $error(
        "usher_timing_lock_checker: locked, average %0d gives lock %0d (TL_OFF %0d)",
        unit_timing_average_next,
        unit_timing_lock_next,
        TL_OFF
    );
  a_tl_gear :
  assert property (@(posedge clk) disable iff (!active) unit_bit_kp_gear == gear(
      unit_gear_bit_kp, unit_gear_timing_lock
  ))
  else
    $error(
        "usher_timing_lock_checker: gear %0d from bit_kp %0d, timing lock %0d",
        unit_bit_kp_gear,
        unit_gear_bit_kp,
        unit_gear_timing_lock
    );

  // ------------------------------------------------------------ per channel in usher_demod
  // The values the channel's last partition C write left, from its restart sample on. A
  // channel's next sample reaches P1 only after its previous one has left P6, so the value
  // written at P7 is the one its next sample reads.
  reg tracked_reg[0:15];
  reg [TL_AVG_W-1:0] average_written_reg[0:15];
  reg lock_written_reg[0:15];
  reg [NORM_W-1:0] prev_norm_i_written_reg[0:15];
  integer channel_index;

  wire [TL_AVG_W-1:0] write_average = c_write_data[C_TIMING_AVERAGE+:TL_AVG_W];
  wire write_lock = c_write_data[C_TIMING_LOCK];
  wire [NORM_W-1:0] write_prev_norm_i = c_write_data[C_PREV_NORM_I+:NORM_W];

  always @(posedge clk) begin
    if (rst) begin
      for (channel_index = 0; channel_index < 16; channel_index = channel_index + 1)
      tracked_reg[channel_index] <= 1'b0;
    end else if (c_write_enable) begin
      if (p7_restart) tracked_reg[p7_channel] <= 1'b1;
      average_written_reg[p7_channel] <= write_average;
      lock_written_reg[p7_channel] <= write_lock;
      prev_norm_i_written_reg[p7_channel] <= write_prev_norm_i;
    end
  end

  // At P7: the values this sample read (the initial ones on restart) and its update
  wire p7_tracked = p7_restart || tracked_reg[p7_channel];
  wire [TL_AVG_W-1:0] p7_average_read = p7_restart ? AVERAGE_INITIAL : average_written_reg[p7_channel];
  wire p7_lock_read = p7_restart ? 1'b0 : lock_written_reg[p7_channel];
  wire [NORM_W-1:0] p7_prev_norm_i_read = p7_restart ? {NORM_W{1'b0}} : prev_norm_i_written_reg[p7_channel];
  // On a strobe the sample writes its own normalized I as the next prev_norm_i
  wire p7_split = write_prev_norm_i[NORM_W-1] ^ p7_prev_norm_i_read[NORM_W-1];
  wire [TL_AVG_W-1:0] p7_average_update = average_update(p7_split, p7_average_read);
  wire p7_lock_update = lock_update(p7_lock_read, p7_average_update);
  wire [LOOP_SHIFT_W-1:0] p7_bit_kp_setting = bit_kp_all[p7_channel*LOOP_SHIFT_W+:LOOP_SHIFT_W];
  wire [LOOP_SHIFT_W-1:0] p7_expected_gear = gear(p7_bit_kp_setting, p7_lock_read);

  // Partition C is written exactly on a strobe or restart sample
  a_tl_ctx_write_enable :
  assert property (@(posedge clk) disable iff (!active)
      c_write_enable == (p7_valid && (p7_mid || p7_boundary || p7_restart)))
  else
    $error(
        "usher_timing_lock_checker: partition C write %0d with valid %0d, mid %0d, boundary %0d, restart %0d",
        c_write_enable,
        p7_valid,
        p7_mid,
        p7_boundary,
        p7_restart
    );
  a_tl_ctx_restart_initial :
  assert property (@(posedge clk) disable iff (!active)
      c_write_enable && p7_restart && !p7_boundary |-> write_average == AVERAGE_INITIAL && !write_lock)
  else
    $error(
        "usher_timing_lock_checker: restart sample of channel %0d writes average %0d, lock %0d (TL_INIT, 0)",
        p7_channel,
        write_average,
        write_lock
    );
  a_tl_ctx_hold :
  assert property (@(posedge clk) disable iff (!active)
      c_write_enable && !p7_restart && !p7_boundary && p7_tracked |->
      write_average == p7_average_read && write_lock == p7_lock_read)
  else
    $error(
        "usher_timing_lock_checker: channel %0d writes average %0d, lock %0d without a boundary; it read %0d, %0d",
        p7_channel,
        write_average,
        write_lock,
        p7_average_read,
        p7_lock_read
    );
  a_tl_ctx_boundary :
  assert property (@(posedge clk) disable iff (!active)
      c_write_enable && p7_boundary && p7_tracked |->
      write_average == p7_average_update && write_lock == p7_lock_update)
  else
    $error(
        "usher_timing_lock_checker: channel %0d boundary writes average %0d, lock %0d; from %0d, %0d (split %0d) expected %0d, %0d",
        p7_channel,
        write_average,
        write_lock,
        p7_average_read,
        p7_lock_read,
        p7_split,
        p7_average_update,
        p7_lock_update
    );
  a_tl_gear_at_mid :
  assert property (@(posedge clk) disable iff (!active)
      p7_valid && p7_mid && p7_tracked |-> p7_filter_bit_kp == p7_expected_gear)
  else
    $error(
        "usher_timing_lock_checker: channel %0d mid with shift %0d at the filter; bit_kp %0d, timing lock read %0d give %0d",
        p7_channel,
        p7_filter_bit_kp,
        p7_bit_kp_setting,
        p7_lock_read,
        p7_expected_gear
    );

  // At P6, on a strobe: the unit reads the channel's values (the initial ones on restart)
  // and the sample's predecessor's normalized I as prev_norm_i
  wire p6_tracked = p6_restart || tracked_reg[p6_channel];
  wire [TL_AVG_W-1:0] p6_average_read = p6_restart ? AVERAGE_INITIAL : average_written_reg[p6_channel];
  wire p6_lock_read = p6_restart ? 1'b0 : lock_written_reg[p6_channel];
  wire [NORM_W-1:0] p6_prev_norm_i_read = p6_restart ? {NORM_W{1'b0}} : prev_norm_i_written_reg[p6_channel];

  a_tl_unit_reads_context :
  assert property (@(posedge clk) disable iff (!active)
      p6_valid && (p6_mid || p6_boundary) && p6_tracked |->
      unit_timing_average == p6_average_read && unit_timing_lock == p6_lock_read &&
      unit_prev_norm_i == p6_prev_norm_i_read)
  else
    $error(
        "usher_timing_lock_checker: channel %0d unit reads average %0d, lock %0d, prev_norm_i %0d; context holds %0d, %0d, %0d",
        p6_channel,
        unit_timing_average,
        unit_timing_lock,
        unit_prev_norm_i,
        p6_average_read,
        p6_lock_read,
        p6_prev_norm_i_read
    );
  a_tl_unit_gear_reads_lock :
  assert property (@(posedge clk) disable iff (!active)
      p6_valid && p6_mid && p6_tracked |-> unit_gear_timing_lock == p6_lock_read)
  else
    $error(
        "usher_timing_lock_checker: channel %0d mid, gear timing lock %0d, context holds %0d",
        p6_channel,
        unit_gear_timing_lock,
        p6_lock_read
    );

endmodule
