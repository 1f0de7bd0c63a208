// Unit test of usher_fll: replays the vectors of gen_fll.py (+vectors=FILE), one per
// cycle, and checks the sign-corrected cross-product error against the receiver model.
`timescale 1ns / 1ps

module tb_fll;

  localparam BENCH_NAME = "unit_fll";
  localparam NORM_W = 12;
  localparam FLL_W = 24;
  localparam FIELDS = 4 + 1;  // inputs, then expected outputs
  localparam WATCHDOG_CYCLES = 1000000;

  wire clk;
  reg signed [NORM_W-1:0] norm_i;
  reg signed [NORM_W-1:0] norm_q;
  reg signed [NORM_W-1:0] prev_norm_i;
  reg signed [NORM_W-1:0] prev_norm_q;
  wire signed [FLL_W-1:0] fll_error;

  tb_clock #(.WATCHDOG_CYCLES(WATCHDOG_CYCLES)) u_clock (.clk(clk));

  usher_fll dut (
      .norm_i     (norm_i),
      .norm_q     (norm_q),
      .prev_norm_i(prev_norm_i),
      .prev_norm_q(prev_norm_q),
      .fll_error  (fll_error)
  );

  `include "tb_replay.svh"

  task automatic apply_vector;
    begin
      norm_i = field[0][NORM_W-1:0];
      norm_q = field[1][NORM_W-1:0];
      prev_norm_i = field[2][NORM_W-1:0];
      prev_norm_q = field[3][NORM_W-1:0];
      #1;
      check("fll_error", fll_error, field[4]);
    end
  endtask

  initial begin
    replay_vectors("norm_i norm_q prev_norm_i prev_norm_q", FIELDS);
    finish_replay("");
  end

endmodule
