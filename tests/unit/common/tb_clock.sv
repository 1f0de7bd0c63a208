// Bench clock of the unit testbenches with their cycle watchdog: a free-running clock of
// period 2 x HALF_PERIOD; the run fails once WATCHDOG_CYCLES rising edges have passed, so
// that a hung bench ends with a FAIL line instead of a wall-clock time-out.
`timescale 1ns / 1ps
module tb_clock #(
    parameter integer HALF_PERIOD = 5,
    parameter integer WATCHDOG_CYCLES = 1000000
) (
    clk
);

  output clk;
  // A bench sees the first edges it would see from a clock of its own: Verilator can run the
  // bench's processes at time 0 before this module's, so there the clock starts low (from a
  // random start value of 1 they would see a falling edge at time 0); Icarus starts it at x
  // and orders the start as for a clock in the bench.
`ifdef VERILATOR
  reg clk = 1'b0;
`else
  reg clk;
`endif

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL %m: cycle watchdog after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1);
  end

endmodule
