// Unit test of usher_costas_loop: replays the vectors of gen_costas_loop.py
// (+vectors=FILE), one per cycle; each drives the detector and the PI filter with the
// frequency-aid term at once and checks the product, the next phase and the next
// frequency against the receiver model.
`timescale 1ns / 1ps

module tb_costas_loop;

  parameter PHASE_W = 24;

  localparam BENCH_NAME = "unit_costas_loop";
  localparam FREQ_W = PHASE_W - 4;
  localparam NORM_W = 12;
  localparam PD_W = 23;
  localparam FLL_W = 24;
  localparam LOOP_SHIFT_W = 5;
  localparam FIELDS = 11 + 3;  // inputs, then expected outputs
  localparam WATCHDOG_CYCLES = 1000000;

  wire clk;
  reg signed [NORM_W-1:0] norm_i;
  reg signed [NORM_W-1:0] norm_q;
  wire signed [PD_W-1:0] phase_error;
  reg signed [PD_W-1:0] filter_phase_error;
  reg signed [FLL_W-1:0] filter_fll_error;
  reg fll_enable;
  reg strobe;
  reg [LOOP_SHIFT_W-1:0] carrier_kp;
  reg [LOOP_SHIFT_W-1:0] carrier_ki;
  reg [LOOP_SHIFT_W-1:0] carrier_kf;
  reg [PHASE_W-1:0] carrier_phase_advanced;
  reg signed [FREQ_W-1:0] carrier_freq;
  wire [PHASE_W-1:0] carrier_phase_next;
  wire signed [FREQ_W-1:0] carrier_freq_next;

  tb_clock #(.WATCHDOG_CYCLES(WATCHDOG_CYCLES)) u_clock (.clk(clk));

  usher_costas_loop #(
      .PHASE_W(PHASE_W)
  ) dut (
      .norm_i                (norm_i),
      .norm_q                (norm_q),
      .phase_error           (phase_error),
      .filter_phase_error    (filter_phase_error),
      .filter_fll_error      (filter_fll_error),
      .fll_enable            (fll_enable),
      .strobe                (strobe),
      .carrier_kp            (carrier_kp),
      .carrier_ki            (carrier_ki),
      .carrier_kf            (carrier_kf),
      .carrier_phase_advanced(carrier_phase_advanced),
      .carrier_freq          (carrier_freq),
      .carrier_phase_next    (carrier_phase_next),
      .carrier_freq_next     (carrier_freq_next)
  );

  `include "tb_replay.svh"

  task automatic apply_vector;
    begin
      norm_i = field[0][NORM_W-1:0];
      norm_q = field[1][NORM_W-1:0];
      filter_phase_error = field[2][PD_W-1:0];
      filter_fll_error = field[3][FLL_W-1:0];
      fll_enable = field[4][0];
      strobe = field[5][0];
      carrier_kp = field[6][LOOP_SHIFT_W-1:0];
      carrier_ki = field[7][LOOP_SHIFT_W-1:0];
      carrier_kf = field[8][LOOP_SHIFT_W-1:0];
      carrier_phase_advanced = field[9][PHASE_W-1:0];
      carrier_freq = field[10][FREQ_W-1:0];
      #1;
      check("phase_error", phase_error, field[11]);
      check("carrier_phase_next", {1'b0, carrier_phase_next}, field[12]);
      check("carrier_freq_next", carrier_freq_next, field[13]);
    end
  endtask

  initial begin
    replay_vectors({
                   "norm_i norm_q filter_phase_error filter_fll_error fll_enable",
                   " strobe carrier_kp carrier_ki carrier_kf carrier_phase_advanced carrier_freq"
                   }, FIELDS);
    finish_replay($sformatf("PHASE_W=%0d", PHASE_W));
  end

endmodule
