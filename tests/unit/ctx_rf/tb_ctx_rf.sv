// Unit test of usher_ctx_rf: writes land only in the addressed entry, the read port is
// combinational, an entry without a write holds, and each entry's clock gate pulses only
// for its writes; ENTRIES of 1, 8 and 16 at several widths. Runs in Verilator and Icarus.
`timescale 1ns / 1ps
module tb_ctx_rf;

  localparam BENCH_NAME = "tb_ctx_rf";
  localparam integer HALF_PERIOD = 50;
  localparam integer WRITE_CYCLES = 3000;
  localparam integer HOLD_CYCLES = 500;
  localparam integer WATCHDOG_CYCLES = 10000;
  localparam integer MAX_REPORTS = 20;
  localparam integer LANES = 6;
  // Shape of each lane, 8 bits a lane, lane 0 in the lowest byte
  localparam [8*LANES-1:0] LANE_ENTRIES = {8'd16, 8'd16, 8'd8, 8'd8, 8'd1, 8'd1};
  localparam [8*LANES-1:0] LANE_WIDTHS = {8'd28, 8'd85, 8'd5, 8'd87, 8'd33, 8'd1};

  wire clk;
  reg run;
  reg writes_on;
  reg [31:0] seed;
  integer cycle_count;
  wire [32*LANES-1:0] lane_errors_all;
  wire [32*LANES-1:0] lane_writes_all;
  wire [32*LANES-1:0] lane_reads_all;
  integer error_count;
  integer lane;
  integer writes_before_hold;

  tb_clock #(
      .HALF_PERIOD    (HALF_PERIOD),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES)
  ) u_clock (
      .clk(clk)
  );

  `include "tb_report.svh"

  always @(posedge clk) cycle_count = cycle_count + 1;

  genvar lane_index;
  generate
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin : g_lane
      tb_ctx_rf_lane #(
          .ENTRIES(LANE_ENTRIES[8*lane_index+:8]),
          .WIDTH  (LANE_WIDTHS[8*lane_index+:8]),
          .LANE   (lane_index)
      ) u_lane (
          .clk          (clk),
          .run          (run),
          .seed         (seed),
          .writes_on    (writes_on),
          .error_count  (lane_errors_all[32*lane_index+:32]),
          .write_count  (lane_writes_all[32*lane_index+:32]),
          .checked_reads(lane_reads_all[32*lane_index+:32])
      );
    end
  endgenerate

  initial begin
    cycle_count = 0;
    run = 1'b0;
    writes_on = 1'b0;
    read_seed(seed);
    repeat (3) @(negedge clk);
    // Random writes, then a stretch without writes in which every entry must hold
    run = 1'b1;
    writes_on = 1'b1;
    repeat (WRITE_CYCLES) @(posedge clk);
    #1 writes_on = 1'b0;
    // the write driven before writes_on fell lands at the edge just passed
    @(posedge clk);
    #1 writes_before_hold = 0;
    for (lane = 0; lane < LANES; lane = lane + 1)
    writes_before_hold = writes_before_hold + lane_writes_all[lane*32+:32];
    repeat (HOLD_CYCLES) @(posedge clk);
    @(negedge clk);
    #20;
    error_count = 0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      error_count = error_count + lane_errors_all[lane*32+:32];
      if (lane_writes_all[lane*32+:32] == 0 || lane_reads_all[lane*32+:32] == 0) begin
        $display("ERROR tb_ctx_rf lane %0d: no writes or no checked reads", lane);
        error_count = error_count + 1;
      end
    end
    for (lane = 0; lane < LANES; lane = lane + 1)
    writes_before_hold = writes_before_hold - lane_writes_all[lane*32+:32];
    if (writes_before_hold != 0) begin
      $display("ERROR tb_ctx_rf: writes counted while write_enable was low");
      error_count = error_count + 1;
    end
    $display(
        "FIGURE ctx_rf_coverage lanes=%0d writes=%0d,%0d,%0d,%0d,%0d,%0d checked_reads=%0d,%0d,%0d,%0d,%0d,%0d",
        LANES, lane_writes_all[0*32+:32], lane_writes_all[1*32+:32], lane_writes_all[2*32+:32],
        lane_writes_all[3*32+:32], lane_writes_all[4*32+:32], lane_writes_all[5*32+:32],
        lane_reads_all[0*32+:32], lane_reads_all[1*32+:32], lane_reads_all[2*32+:32],
        lane_reads_all[3*32+:32], lane_reads_all[4*32+:32], lane_reads_all[5*32+:32]);
    finish_test($sformatf("seed=%0d", seed));
  end

endmodule
