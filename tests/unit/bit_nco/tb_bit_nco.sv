// Unit test of usher_bit_nco: replays the vectors of gen_bit_nco.py (+vectors=FILE), one
// per cycle, and compares the advanced phase, the advanced second-half flag and both
// strobes with the receiver model.
`timescale 1ns / 1ps

module tb_bit_nco;

  parameter PHASE_W = 24;

  localparam BENCH_NAME = "unit_bit_nco";
  localparam RATE_W = PHASE_W - 5;
  localparam FIELDS = 4 + 4;  // inputs, then expected outputs
  localparam WATCHDOG_CYCLES = 1000000;

  wire clk;
  reg [PHASE_W-1:0] bit_phase;
  reg [PHASE_W-1:0] bit_rate_word;
  reg signed [RATE_W-1:0] bit_rate_adjust;
  reg bit_second_half;
  wire [PHASE_W-1:0] bit_phase_advanced;
  wire bit_second_half_advanced;
  wire mid_strobe;
  wire boundary_strobe;

  tb_clock #(.WATCHDOG_CYCLES(WATCHDOG_CYCLES)) u_clock (.clk(clk));

  usher_bit_nco #(
      .PHASE_W(PHASE_W)
  ) dut (
      .bit_phase               (bit_phase),
      .bit_rate_word           (bit_rate_word),
      .bit_rate_adjust         (bit_rate_adjust),
      .bit_second_half         (bit_second_half),
      .bit_phase_advanced      (bit_phase_advanced),
      .bit_second_half_advanced(bit_second_half_advanced),
      .mid_strobe              (mid_strobe),
      .boundary_strobe         (boundary_strobe)
  );

  `include "tb_replay.svh"

  task automatic apply_vector;
    begin
      bit_phase = field[0][PHASE_W-1:0];
      bit_rate_word = field[1][PHASE_W-1:0];
      bit_rate_adjust = field[2][RATE_W-1:0];
      bit_second_half = field[3][0];
      #1;
      check("bit_phase_advanced", {1'b0, bit_phase_advanced}, field[4]);
      check("bit_second_half_advanced", {1'b0, bit_second_half_advanced}, field[5]);
      check("mid_strobe", {1'b0, mid_strobe}, field[6]);
      check("boundary_strobe", {1'b0, boundary_strobe}, field[7]);
    end
  endtask

  initial begin
    replay_vectors("bit_phase bit_rate_word bit_rate_adjust bit_second_half", FIELDS);
    finish_replay($sformatf("PHASE_W=%0d", PHASE_W));
  end

endmodule
