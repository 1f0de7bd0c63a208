// Unit test of usher_bit_sync: replays the vectors of gen_bit_sync.py (+vectors=FILE),
// one per cycle; each drives the early-late detector, the PI filter and the decision at
// once and checks every output against the receiver model.
`timescale 1ns / 1ps

module tb_bit_sync;

  parameter PHASE_W = 24;
  parameter SMP_W = 12;

  localparam BENCH_NAME = "unit_bit_sync";
  localparam ACC_W = SMP_W + 13;
  localparam RATE_W = PHASE_W - 5;
  localparam NORM_W = 12;
  localparam ABS_W = 11;
  localparam TED_W = 13;
  localparam LOOP_SHIFT_W = 5;
  localparam FIELDS = 12 + 6;  // inputs, then expected outputs
  localparam WATCHDOG_CYCLES = 1000000;

  wire clk;
  reg signed [NORM_W-1:0] norm_i;
  reg [ABS_W-1:0] prev_abs_i;
  wire [ABS_W-1:0] abs_i;
  wire signed [TED_W-1:0] timing_error;
  reg signed [TED_W-1:0] filter_timing_error;
  reg [ABS_W-1:0] filter_abs_i;
  reg [ABS_W-1:0] filter_prev_abs_i;
  reg mid_strobe;
  reg boundary_strobe;
  reg [LOOP_SHIFT_W-1:0] bit_kp;
  reg [LOOP_SHIFT_W-1:0] bit_ki;
  reg [PHASE_W-1:0] bit_phase_advanced;
  reg signed [RATE_W-1:0] bit_rate_adjust;
  wire [PHASE_W-1:0] bit_phase_next;
  wire signed [RATE_W-1:0] bit_rate_adjust_next;
  wire [ABS_W-1:0] prev_abs_i_next;
  reg signed [ACC_W:0] bit_sum;
  wire bit_decision;

  tb_clock #(.WATCHDOG_CYCLES(WATCHDOG_CYCLES)) u_clock (.clk(clk));

  usher_bit_sync #(
      .PHASE_W(PHASE_W),
      .SMP_W  (SMP_W)
  ) dut (
      .norm_i              (norm_i),
      .prev_abs_i          (prev_abs_i),
      .abs_i               (abs_i),
      .timing_error        (timing_error),
      .filter_timing_error (filter_timing_error),
      .filter_abs_i        (filter_abs_i),
      .filter_prev_abs_i   (filter_prev_abs_i),
      .mid_strobe          (mid_strobe),
      .boundary_strobe     (boundary_strobe),
      .bit_kp              (bit_kp),
      .bit_ki              (bit_ki),
      .bit_phase_advanced  (bit_phase_advanced),
      .bit_rate_adjust     (bit_rate_adjust),
      .bit_phase_next      (bit_phase_next),
      .bit_rate_adjust_next(bit_rate_adjust_next),
      .prev_abs_i_next     (prev_abs_i_next),
      .bit_sum             (bit_sum),
      .bit_decision        (bit_decision)
  );

  `include "tb_replay.svh"

  task automatic apply_vector;
    begin
      norm_i = field[0][NORM_W-1:0];
      prev_abs_i = field[1][ABS_W-1:0];
      filter_timing_error = field[2][TED_W-1:0];
      filter_abs_i = field[3][ABS_W-1:0];
      filter_prev_abs_i = field[4][ABS_W-1:0];
      mid_strobe = field[5][0];
      boundary_strobe = field[6][0];
      bit_kp = field[7][LOOP_SHIFT_W-1:0];
      bit_ki = field[8][LOOP_SHIFT_W-1:0];
      bit_phase_advanced = field[9][PHASE_W-1:0];
      bit_rate_adjust = field[10][RATE_W-1:0];
      bit_sum = field[11][ACC_W:0];
      #1;
      check("abs_i", {1'b0, abs_i}, field[12]);
      check("timing_error", timing_error, field[13]);
      check("bit_phase_next", {1'b0, bit_phase_next}, field[14]);
      check("bit_rate_adjust_next", bit_rate_adjust_next, field[15]);
      check("prev_abs_i_next", {1'b0, prev_abs_i_next}, field[16]);
      check("bit_decision", {1'b0, bit_decision}, field[17]);
    end
  endtask

  initial begin
    replay_vectors({
                   "norm_i prev_abs_i filter_timing_error filter_abs_i filter_prev_abs_i mid",
                   " boundary bit_kp bit_ki bit_phase_advanced bit_rate_adjust bit_sum"
                   }, FIELDS);
    finish_replay($sformatf("PHASE_W=%0d SMP_W=%0d", PHASE_W, SMP_W));
  end

endmodule
