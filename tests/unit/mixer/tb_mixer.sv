// Unit test of usher_mixer: replays the vectors of gen_mixer.py (+vectors=FILE), one per
// cycle, and compares both rounded products with the receiver model's values.
`timescale 1ns / 1ps

module tb_mixer;

  parameter SMP_W = 12;

  localparam BENCH_NAME = "unit_mixer";
  localparam DCO_W = 12;
  localparam FIELDS = 3 + 2;  // inputs, then expected outputs
  localparam WATCHDOG_CYCLES = 1000000;

  wire clk;
  reg signed [SMP_W-1:0] sample;
  reg signed [DCO_W-1:0] dco_sin;
  reg signed [DCO_W-1:0] dco_cos;
  wire signed [SMP_W-1:0] mix_i;
  wire signed [SMP_W-1:0] mix_q;

  tb_clock #(.WATCHDOG_CYCLES(WATCHDOG_CYCLES)) u_clock (.clk(clk));

  usher_mixer #(
      .SMP_W(SMP_W)
  ) dut (
      .sample (sample),
      .dco_sin(dco_sin),
      .dco_cos(dco_cos),
      .mix_i  (mix_i),
      .mix_q  (mix_q)
  );

  `include "tb_replay.svh"

  task automatic apply_vector;
    begin
      sample  = field[0][SMP_W-1:0];
      dco_sin = field[1][DCO_W-1:0];
      dco_cos = field[2][DCO_W-1:0];
      #1;
      check("mix_i", mix_i, field[3]);
      check("mix_q", mix_q, field[4]);
    end
  endtask

  initial begin
    replay_vectors("sample dco_sin dco_cos", FIELDS);
    finish_replay($sformatf("SMP_W=%0d", SMP_W));
  end

endmodule
