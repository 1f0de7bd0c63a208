// Unit test of usher_agc: replays the vectors of gen_agc.py (+vectors=FILE), one per
// cycle; each drives normalization, level update and initial code at once and checks
// every output against the receiver model.
`timescale 1ns / 1ps

module tb_agc;

  parameter SMP_W = 12;
  parameter PHASE_W = 24;

  localparam BENCH_NAME = "unit_agc";
  localparam ACC_W = SMP_W + 13;
  localparam NORM_W = 12;
  localparam AGC_CODE_W = 8;
  localparam AGC_AVG_W = 18;
  localparam FIELDS = 9 + 5;  // inputs, then expected outputs
  localparam WATCHDOG_CYCLES = 1000000;

  wire clk;
  reg signed [ACC_W-1:0] dump_i;
  reg signed [ACC_W-1:0] dump_q;
  reg [AGC_CODE_W-1:0] agc_code;
  wire signed [NORM_W-1:0] norm_i;
  wire signed [NORM_W-1:0] norm_q;
  reg signed [NORM_W-1:0] level_norm_i;
  reg signed [NORM_W-1:0] level_norm_q;
  reg [AGC_CODE_W-1:0] level_agc_code;
  reg [AGC_AVG_W-1:0] agc_average;
  reg level_carrier_lock;
  wire [AGC_CODE_W-1:0] agc_code_next;
  wire [AGC_AVG_W-1:0] agc_average_next;
  reg [PHASE_W-1:0] bit_rate_word;
  wire [AGC_CODE_W-1:0] agc_code_initial;

  tb_clock #(.WATCHDOG_CYCLES(WATCHDOG_CYCLES)) u_clock (.clk(clk));

  usher_agc #(
      .SMP_W  (SMP_W),
      .PHASE_W(PHASE_W)
  ) dut (
      .dump_i            (dump_i),
      .dump_q            (dump_q),
      .agc_code          (agc_code),
      .norm_i            (norm_i),
      .norm_q            (norm_q),
      .level_norm_i      (level_norm_i),
      .level_norm_q      (level_norm_q),
      .level_agc_code    (level_agc_code),
      .agc_average       (agc_average),
      .level_carrier_lock(level_carrier_lock),
      .agc_code_next     (agc_code_next),
      .agc_average_next  (agc_average_next),
      .bit_rate_word     (bit_rate_word),
      .agc_code_initial  (agc_code_initial)
  );

  `include "tb_replay.svh"

  task automatic apply_vector;
    begin
      dump_i = field[0][ACC_W-1:0];
      dump_q = field[1][ACC_W-1:0];
      agc_code = field[2][AGC_CODE_W-1:0];
      level_norm_i = field[3][NORM_W-1:0];
      level_norm_q = field[4][NORM_W-1:0];
      level_agc_code = field[5][AGC_CODE_W-1:0];
      agc_average = field[6][AGC_AVG_W-1:0];
      level_carrier_lock = field[7][0];
      bit_rate_word = field[8][PHASE_W-1:0];
      #1;
      check("norm_i", norm_i, field[9]);
      check("norm_q", norm_q, field[10]);
      check("agc_code_next", {1'b0, agc_code_next}, field[11]);
      check("agc_average_next", {1'b0, agc_average_next}, field[12]);
      check("agc_code_initial", {1'b0, agc_code_initial}, field[13]);
    end
  endtask

  initial begin
    replay_vectors({
                   "dump_i dump_q agc_code level_norm_i",
                   " level_norm_q level_agc_code agc_average level_carrier_lock bit_rate_word"
                   }, FIELDS);
    finish_replay($sformatf("SMP_W=%0d PHASE_W=%0d", SMP_W, PHASE_W));
  end

endmodule
