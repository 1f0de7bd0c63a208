// Unit test of usher_timing_lock: replays the vectors of gen_timing_lock.py (+vectors=FILE),
// one per cycle, and checks the next timing average, the lock decision and the geared
// proportional shift. A chained vector takes timing_average and timing_lock from the unit's
// previous outputs, as the context does, and feeds that timing_lock to the gear. Every
// gear input (each bit_kp with timing_lock 0 and 1) must have been checked.
`timescale 1ns / 1ps

module tb_timing_lock;

  localparam BENCH_NAME = "unit_timing_lock";
  localparam NORM_W = 12;
  localparam TL_AVG_W = 10;
  localparam LOOP_SHIFT_W = 5;
  localparam FIELDS = 8 + 3;  // chain flag, inputs, settled lock, then expected outputs
  localparam NO_SETTLE = -1;
  localparam WATCHDOG_CYCLES = 1000000;
  localparam GEAR_INPUTS = 2 << LOOP_SHIFT_W;  // {gear_timing_lock, gear_bit_kp}

  wire clk;
  reg signed [NORM_W-1:0] norm_i;
  reg signed [NORM_W-1:0] prev_norm_i;
  reg [TL_AVG_W-1:0] timing_average;
  reg timing_lock;
  reg [LOOP_SHIFT_W-1:0] gear_bit_kp;
  reg gear_timing_lock;
  wire [TL_AVG_W-1:0] timing_average_next;
  wire timing_lock_next;
  wire [LOOP_SHIFT_W-1:0] bit_kp_gear;

  tb_clock #(.WATCHDOG_CYCLES(WATCHDOG_CYCLES)) u_clock (.clk(clk));

  usher_timing_lock dut (
      .norm_i             (norm_i),
      .prev_norm_i        (prev_norm_i),
      .timing_average     (timing_average),
      .timing_lock        (timing_lock),
      .timing_average_next(timing_average_next),
      .timing_lock_next   (timing_lock_next),
      .gear_bit_kp        (gear_bit_kp),
      .gear_timing_lock   (gear_timing_lock),
      .bit_kp_gear        (bit_kp_gear)
  );

  integer sequence_count;
  integer settle_count;
  // Chained detector state, loaded from the unit's next values after every vector
  reg [TL_AVG_W-1:0] chain_average;
  reg chain_lock;
  // Gear inputs checked so far, one bit each
  reg [GEAR_INPUTS-1:0] gear_seen;
  integer gear_count;
  integer gear_index;

  `include "tb_replay.svh"

  task automatic apply_vector;
    begin
      norm_i = field[1][NORM_W-1:0];
      prev_norm_i = field[2][NORM_W-1:0];
      gear_bit_kp = field[5][LOOP_SHIFT_W-1:0];
      if (field[0] != 0) begin
        timing_average = chain_average;
        timing_lock = chain_lock;
        gear_timing_lock = chain_lock;
      end else begin
        timing_average = field[3][TL_AVG_W-1:0];
        timing_lock = field[4][0];
        gear_timing_lock = field[6][0];
      end
      #1;
      vector_text = {
        $sformatf("chain=%0d norm_i=%0d prev_norm_i=%0d ", field[0], norm_i, prev_norm_i),
        $sformatf("timing_average=%0d timing_lock=%0d ", timing_average, timing_lock),
        $sformatf("gear_bit_kp=%0d gear_timing_lock=%0d", gear_bit_kp, gear_timing_lock)
      };
      check("timing_average_next", {1'b0, timing_average_next}, field[8]);
      check("timing_lock_next", {1'b0, timing_lock_next}, field[9]);
      check("bit_kp_gear", {1'b0, bit_kp_gear}, field[10]);
      gear_seen[{gear_timing_lock, gear_bit_kp}] = 1'b1;
      if (vector_tag == "sequence") sequence_count = sequence_count + 1;
      // The lock flag that a run of bits at one split probability settles to
      if (field[7] != NO_SETTLE) begin
        check("settled timing_lock_next", {1'b0, timing_lock_next}, field[7]);
        settle_count = settle_count + 1;
      end
      chain_average = timing_average_next;
      chain_lock = timing_lock_next;
    end
  endtask

  initial begin
    sequence_count = 0;
    settle_count   = 0;
    gear_seen      = {GEAR_INPUTS{1'b0}};
    replay_vectors("", FIELDS);
    gear_count = 0;
    for (gear_index = 0; gear_index < GEAR_INPUTS; gear_index = gear_index + 1) begin
      if (gear_seen[gear_index]) gear_count = gear_count + 1;
    end
    replay_note = $sformatf(
        ", %0d of them chained sequence bits, %0d settled-lock checks, %0d of %0d gear inputs",
        sequence_count,
        settle_count,
        gear_count,
        GEAR_INPUTS
    );
    if (sequence_count == 0 || settle_count == 0)
      report_failure($sformatf(
                     "FAIL %0s: no sequence vector or no settled-lock check ran", BENCH_NAME));
    if (gear_count != GEAR_INPUTS)
      report_failure($sformatf(
                     "FAIL %0s: %0d of %0d gear inputs checked", BENCH_NAME, gear_count, GEAR_INPUTS
                     ));
    finish_replay("");
  end

endmodule
