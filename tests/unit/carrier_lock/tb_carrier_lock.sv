// Unit test of usher_carrier_lock: replays the vectors of gen_carrier_lock.py
// (+vectors=FILE), one per cycle, and checks the next lock average and the lock decision
// against the receiver model.
`timescale 1ns / 1ps

module tb_carrier_lock;

  localparam BENCH_NAME = "unit_carrier_lock";
  localparam NORM_W = 12;
  localparam CL_AVG_W = 16;
  localparam FIELDS = 4 + 2;  // inputs, then expected outputs
  localparam WATCHDOG_CYCLES = 1000000;

  wire clk;
  reg signed [NORM_W-1:0] norm_i;
  reg signed [NORM_W-1:0] norm_q;
  reg signed [CL_AVG_W-1:0] lock_average;
  reg carrier_lock;
  wire signed [CL_AVG_W-1:0] lock_average_next;
  wire carrier_lock_next;

  tb_clock #(.WATCHDOG_CYCLES(WATCHDOG_CYCLES)) u_clock (.clk(clk));

  usher_carrier_lock dut (
      .norm_i           (norm_i),
      .norm_q           (norm_q),
      .lock_average     (lock_average),
      .carrier_lock     (carrier_lock),
      .lock_average_next(lock_average_next),
      .carrier_lock_next(carrier_lock_next)
  );

  `include "tb_replay.svh"

  task automatic apply_vector;
    begin
      norm_i = field[0][NORM_W-1:0];
      norm_q = field[1][NORM_W-1:0];
      lock_average = field[2][CL_AVG_W-1:0];
      carrier_lock = field[3][0];
      #1;
      check("lock_average_next", lock_average_next, field[4]);
      check("carrier_lock_next", {1'b0, carrier_lock_next}, field[5]);
    end
  endtask

  initial begin
    replay_vectors("norm_i norm_q lock_average carrier_lock", FIELDS);
    finish_replay("");
  end

endmodule
