// Unit test of usher_fifo: one lane per shape (DEPTH 1, 2, 4, 5, 32 and 64; WIDTH 1, 16
// and 37), each against its own queue model (tb_fifo_lane.sv). Runs in Verilator and
// Icarus; the seed comes from +seed.
`timescale 1ns / 1ps
module tb_fifo;

  localparam BENCH_NAME = "tb_fifo";
  localparam integer LANES = 9;
  localparam integer WATCHDOG_CYCLES = 200000;
  localparam integer MAX_REPORTS = 20;
  // Shape of each lane, 8 bits a lane, lane 0 in the lowest byte
  localparam [8*LANES-1:0] LANE_WIDTHS = {
    8'd1, 8'd37, 8'd16, 8'd37, 8'd16, 8'd37, 8'd16, 8'd37, 8'd16
  };
  localparam [8*LANES-1:0] LANE_DEPTHS = {8'd64, 8'd32, 8'd32, 8'd5, 8'd5, 8'd4, 8'd2, 8'd1, 8'd1};

  wire clk;
  reg start;
  reg [31:0] seed;
  integer cycle_count;
  wire [LANES-1:0] lane_done;
  wire [32*LANES-1:0] lane_errors_all;
  wire [32*LANES-1:0] lane_transfers_all;
  wire [32*LANES-1:0] lane_levels_all;
  integer error_count;
  integer lane;

  tb_clock #(.WATCHDOG_CYCLES(WATCHDOG_CYCLES)) u_clock (.clk(clk));

  `include "tb_report.svh"

  always @(posedge clk) cycle_count = cycle_count + 1;

  genvar lane_index;
  generate
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin : g_lane
      tb_fifo_lane #(
          .WIDTH(LANE_WIDTHS[8*lane_index+:8]),
          .DEPTH(LANE_DEPTHS[8*lane_index+:8]),
          .LANE (lane_index)
      ) u_lane (
          .clk           (clk),
          .start         (start),
          .seed          (seed),
          .done          (lane_done[lane_index]),
          .error_count   (lane_errors_all[32*lane_index+:32]),
          .transfer_count(lane_transfers_all[32*lane_index+:32]),
          .both_levels   (lane_levels_all[32*lane_index+:32])
      );
    end
  endgenerate

  initial begin
    cycle_count = 0;
    start = 1'b0;
    read_seed(seed);
    repeat (2) @(negedge clk);
    start = 1'b1;
    wait (&lane_done);
    @(negedge clk);
    error_count = 0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      error_count = error_count + lane_errors_all[lane*32+:32];
      $display("tb_fifo lane %0d: %0d transfers, push and pop taken together at %0d levels", lane,
               lane_transfers_all[lane*32+:32], lane_levels_all[lane*32+:32]);
      if (lane_transfers_all[lane*32+:32] < 1000) begin
        $display("FAIL tb_fifo lane %0d: only %0d transfers", lane,
                 lane_transfers_all[lane*32+:32]);
        error_count = error_count + 1;
      end
    end
    finish_test($sformatf("seed=%0d (%0d lanes, %0d cycles)", seed, LANES, cycle_count));
  end

endmodule
