// Unit test of usher_fletcher: replays generated word streams (published check values,
// modulo edges, single bit flips, random frames) with the sums held in the bench and
// compares the next sums, the check match and sum_ok at each frame close with the
// generator's expectation.
`timescale 1ns / 1ps

module tb_fletcher;

  localparam BENCH_NAME = "tb_fletcher";
  localparam STEP_TAG = "W";
  localparam TITLE_KIND = "frame";
  localparam WORD_W = 16;
  localparam WATCHDOG_CYCLES = 500000;
  localparam MAX_REPORTS = 20;

  wire clk;
  reg word_valid;
  reg word_first;
  reg word_is_data;
  reg word_is_sum2;
  reg word_is_sum1;
  reg [WORD_W-1:0] word_data;
  reg [WORD_W-1:0] sum1;
  reg [WORD_W-1:0] sum2;
  reg check_match;
  reg frame_close;
  reg frame_confirmed;
  wire [WORD_W-1:0] sum1_next;
  wire [WORD_W-1:0] sum2_next;
  wire check_match_next;
  wire sum_ok;

  tb_clock #(.WATCHDOG_CYCLES(WATCHDOG_CYCLES)) u_clock (.clk(clk));

  usher_fletcher dut (
      .word_valid      (word_valid),
      .word_first      (word_first),
      .word_is_data    (word_is_data),
      .word_is_sum2    (word_is_sum2),
      .word_is_sum1    (word_is_sum1),
      .word_data       (word_data),
      .sum1            (sum1),
      .sum2            (sum2),
      .check_match     (check_match),
      .frame_close     (frame_close),
      .frame_confirmed (frame_confirmed),
      .sum1_next       (sum1_next),
      .sum2_next       (sum2_next),
      .check_match_next(check_match_next),
      .sum_ok          (sum_ok)
  );

  integer error_count;
  integer good_count;
  integer bad_count;

  `include "tb_report.svh"
  `include "tb_stream.svh"

  // L: the sums held in the bench
  task automatic load_line;
    reg [15:0] load_sum1;
    reg [15:0] load_sum2;
    integer load_match;
    begin
      if ($fscanf(vector_file, "%h %h %d", load_sum1, load_sum2, load_match) != 3)
        fatal_failure($sformatf("unparsed load line after step %0d", step_count));
      sum1 = load_sum1;
      sum2 = load_sum2;
      check_match = load_match;
    end
  endtask

  // W: one word; the sums held in the bench follow the model
  task automatic step_line;
    integer in_valid, in_first, in_is_data, in_is_sum2, in_is_sum1, exp_match, exp_ok;
    integer in_close, in_confirmed;
    reg [15:0] in_data, exp_sum1, exp_sum2;
    begin
      if ($fscanf(
              vector_file,
              "%d %d %d %d %d %d %d %h %h %h %d %d",
              in_valid,
              in_first,
              in_is_data,
              in_is_sum2,
              in_is_sum1,
              in_close,
              in_confirmed,
              in_data,
              exp_sum1,
              exp_sum2,
              exp_match,
              exp_ok
          ) != 12)
        fatal_failure($sformatf("unparsed word line after step %0d", step_count));
      @(negedge clk);
      word_valid = in_valid;
      word_first = in_first;
      word_is_data = in_is_data;
      word_is_sum2 = in_is_sum2;
      word_is_sum1 = in_is_sum1;
      word_data = in_data;
      frame_close = in_close;
      frame_confirmed = in_confirmed;
      #1;
      step_count = step_count + 1;
      if (sum1_next !== exp_sum1) report_step("sum1_next", sum1_next, exp_sum1);
      if (sum2_next !== exp_sum2) report_step("sum2_next", sum2_next, exp_sum2);
      if (check_match_next !== exp_match[0])
        report_step("check_match_next", check_match_next, exp_match);
      // sum_ok is meaningful with frame_close only
      if (exp_ok >= 0) begin
        if (sum_ok !== exp_ok[0]) report_step("sum_ok", sum_ok, exp_ok);
        if (exp_ok != 0) good_count = good_count + 1;
        else bad_count = bad_count + 1;
      end
      sum1 = exp_sum1;
      sum2 = exp_sum2;
      check_match = exp_match;
    end
  endtask

  initial begin
    error_count = 0;
    good_count = 0;
    bad_count = 0;
    word_valid = 1'b0;
    word_first = 1'b0;
    word_is_data = 1'b0;
    word_is_sum2 = 1'b0;
    word_is_sum1 = 1'b0;
    word_data = 0;
    frame_close = 1'b0;
    frame_confirmed = 1'b0;
    replay_stream();
    if (good_count < 50 || bad_count < 50) begin
      error_count = error_count + 1;
      $display("FAIL tb_fletcher: too few checks (%0d good, %0d bad frames)", good_count,
               bad_count);
    end
    finish_test(
        $sformatf(
        "(%0d frames, %0d good, %0d bad, %0d steps)", title_count, good_count, bad_count, step_count
        ));
  end

endmodule
