// Unit test of usher_frame_sync: replays generated bit streams with the channel context
// held in the bench (fed back from the unit's _next outputs, as the frame context
// partition does), drives check_match from the vectors, and compares every output (frame
// boundary, sync error count, frame close and the false-alignment fields included) with
// the receiver model's step.
`timescale 1ns / 1ps

module tb_frame_sync;

  parameter MAXLEN = 256;
  parameter SYNC_ERRS = 2;
  parameter MISS_LIMIT = 3;

  localparam BENCH_NAME = "tb_frame_sync";
  localparam STEP_TAG = "B";
  localparam TITLE_KIND = "scenario";
  `include "usher_defs.vh"
  localparam WORD_IDX_W = (MAXLEN > 1) ? $clog2(MAXLEN) : 1;
  localparam LEN_W = WORD_IDX_W + 1;
  localparam FRAME_CNT_W = $clog2(16 * (MAXLEN + 4) + 1);
  localparam WATCHDOG_CYCLES = 2000000;
  localparam MAX_REPORTS = 20;

  wire clk;
  reg bit_valid;
  reg bit_decision;
  reg [SYNC_W-1:0] sync_word;
  reg [LEN_W-1:0] frame_len;
  reg [1:0] fs_state;
  reg [SYNC_W-1:0] shift_reg;
  reg polarity;
  reg [FRAME_CNT_W-1:0] bit_count;
  reg [MISS_W-1:0] miss_count;
  reg sync_seen;
  reg [SUSPECT_W-1:0] suspect_count;
  reg check_match;
  wire [1:0] fs_state_next;
  wire [SYNC_W-1:0] shift_reg_next;
  wire polarity_next;
  wire [FRAME_CNT_W-1:0] bit_count_next;
  wire [MISS_W-1:0] miss_count_next;
  wire sync_seen_next;
  wire [SUSPECT_W-1:0] suspect_count_next;
  wire word_valid;
  wire [LEN_W-1:0] word_index;
  wire [WORD_W-1:0] word_data;
  wire word_first;
  wire word_is_data;
  wire word_is_sum2;
  wire word_is_sum1;
  wire lock_next;
  wire frame_boundary;
  wire [SYNC_ERR_W-1:0] sync_errors;
  wire frame_close;
  wire frame_confirmed;

  tb_clock #(.WATCHDOG_CYCLES(WATCHDOG_CYCLES)) u_clock (.clk(clk));

  usher_frame_sync #(
      .MAXLEN    (MAXLEN),
      .SYNC_ERRS (SYNC_ERRS),
      .MISS_LIMIT(MISS_LIMIT)
  ) dut (
      .bit_valid         (bit_valid),
      .bit_decision      (bit_decision),
      .sync_word         (sync_word),
      .frame_len         (frame_len),
      .fs_state          (fs_state),
      .shift_reg         (shift_reg),
      .polarity          (polarity),
      .bit_count         (bit_count),
      .miss_count        (miss_count),
      .sync_seen         (sync_seen),
      .suspect_count     (suspect_count),
      .check_match       (check_match),
      .fs_state_next     (fs_state_next),
      .shift_reg_next    (shift_reg_next),
      .polarity_next     (polarity_next),
      .bit_count_next    (bit_count_next),
      .miss_count_next   (miss_count_next),
      .sync_seen_next    (sync_seen_next),
      .suspect_count_next(suspect_count_next),
      .word_valid        (word_valid),
      .word_index        (word_index),
      .word_data         (word_data),
      .word_first        (word_first),
      .word_is_data      (word_is_data),
      .word_is_sum2      (word_is_sum2),
      .word_is_sum1      (word_is_sum1),
      .lock_next         (lock_next),
      .frame_boundary    (frame_boundary),
      .sync_errors       (sync_errors),
      .frame_close       (frame_close),
      .frame_confirmed   (frame_confirmed)
  );

  integer error_count;
  integer word_count;
  integer lock_steps;
  integer boundary_count;
  integer close_count;
  integer suspect_closes;

  `include "tb_report.svh"
  `include "tb_stream.svh"

  // L: the channel context held in the bench, the sync word and the frame length
  task automatic load_line;
    integer load_state, load_polarity, load_count, load_miss, load_len, load_seen, load_suspect;
    reg [31:0] load_shift, load_sync;
    begin
      if ($fscanf(
              vector_file,
              "%d %h %d %d %d %h %d %d %d",
              load_state,
              load_shift,
              load_polarity,
              load_count,
              load_miss,
              load_sync,
              load_len,
              load_seen,
              load_suspect
          ) != 9)
        fatal_failure($sformatf("unparsed load line after step %0d", step_count));
      fs_state = load_state;
      shift_reg = load_shift;
      polarity = load_polarity;
      bit_count = load_count;
      miss_count = load_miss;
      sync_word = load_sync;
      frame_len = load_len;
      sync_seen = load_seen;
      suspect_count = load_suspect;
    end
  endtask

  // B: one bit step against the model's step; check_match is the Fletcher context of the
  // slot, an input that the vectors plant
  task automatic step_line;
    integer in_valid, in_decision, in_check;
    integer exp_state, exp_polarity, exp_count, exp_miss, exp_word_valid, exp_index, exp_first;
    integer exp_is_data, exp_is_sum2, exp_is_sum1, exp_lock, exp_boundary, exp_sync_errors;
    integer exp_close, exp_confirmed, exp_seen, exp_suspect;
    reg [31:0] exp_shift;
    reg [15:0] exp_data;
    begin
      if ($fscanf(
              vector_file,
              "%d %d %d %d %h %d %d %d %d %d %h %d %d %d %d %d %d %d %d %d %d %d",
              in_valid,
              in_decision,
              in_check,
              exp_state,
              exp_shift,
              exp_polarity,
              exp_count,
              exp_miss,
              exp_word_valid,
              exp_index,
              exp_data,
              exp_first,
              exp_is_data,
              exp_is_sum2,
              exp_is_sum1,
              exp_lock,
              exp_boundary,
              exp_sync_errors,
              exp_close,
              exp_confirmed,
              exp_seen,
              exp_suspect
          ) != 22)
        fatal_failure($sformatf("unparsed step line after step %0d", step_count));
      @(negedge clk);
      bit_valid = in_valid;
      bit_decision = in_decision;
      check_match = in_check;
      #1;
      step_count = step_count + 1;
      if (fs_state_next !== exp_state[1:0]) report_step("fs_state_next", fs_state_next, exp_state);
      if (shift_reg_next !== exp_shift) report_step("shift_reg_next", shift_reg_next, exp_shift);
      if (polarity_next !== exp_polarity[0])
        report_step("polarity_next", polarity_next, exp_polarity);
      if (bit_count_next !== exp_count[FRAME_CNT_W-1:0])
        report_step("bit_count_next", bit_count_next, exp_count);
      if (miss_count_next !== exp_miss[MISS_W-1:0])
        report_step("miss_count_next", miss_count_next, exp_miss);
      if (sync_seen_next !== exp_seen[0]) report_step("sync_seen_next", sync_seen_next, exp_seen);
      if (suspect_count_next !== exp_suspect[SUSPECT_W-1:0])
        report_step("suspect_count_next", suspect_count_next, exp_suspect);
      if (lock_next !== exp_lock[0]) report_step("lock_next", lock_next, exp_lock);
      if (word_valid !== exp_word_valid[0]) report_step("word_valid", word_valid, exp_word_valid);
      if (frame_boundary !== exp_boundary[0])
        report_step("frame_boundary", frame_boundary, exp_boundary);
      // sync_errors is meaningful only with frame_boundary (specification section 10)
      if (exp_boundary != 0) begin
        boundary_count = boundary_count + 1;
        if (sync_errors !== exp_sync_errors[SYNC_ERR_W-1:0])
          report_step("sync_errors", sync_errors, exp_sync_errors);
      end
      if (frame_close !== exp_close[0]) report_step("frame_close", frame_close, exp_close);
      // frame_confirmed is meaningful only with frame_close (specification section 10)
      if (exp_close != 0) begin
        close_count = close_count + 1;
        // a suspect frame (section 6, False alignment): from the context and the input only
        if (!check_match && sync_seen) suspect_closes = suspect_closes + 1;
        if (frame_confirmed !== exp_confirmed[0])
          report_step("frame_confirmed", frame_confirmed, exp_confirmed);
      end
      // The word fields are meaningful only with word_valid (specification section 6)
      if (exp_word_valid != 0) begin
        word_count = word_count + 1;
        if (word_index !== exp_index[LEN_W-1:0]) report_step("word_index", word_index, exp_index);
        if (word_data !== exp_data) report_step("word_data", word_data, exp_data);
        if (word_first !== exp_first[0]) report_step("word_first", word_first, exp_first);
        if (word_is_data !== exp_is_data[0]) report_step("word_is_data", word_is_data, exp_is_data);
        if (word_is_sum2 !== exp_is_sum2[0]) report_step("word_is_sum2", word_is_sum2, exp_is_sum2);
        if (word_is_sum1 !== exp_is_sum1[0]) report_step("word_is_sum1", word_is_sum1, exp_is_sum1);
      end
      if (exp_lock != 0) lock_steps = lock_steps + 1;
      // Context held in the bench: the unit's outputs when they agree with the model,
      // the model's values otherwise, so that one slip is reported once.
      fs_state = exp_state;
      shift_reg = exp_shift;
      polarity = exp_polarity;
      bit_count = exp_count;
      miss_count = exp_miss;
      sync_seen = exp_seen;
      suspect_count = exp_suspect;
    end
  endtask

  initial begin
    error_count = 0;
    word_count = 0;
    lock_steps = 0;
    boundary_count = 0;
    close_count = 0;
    suspect_closes = 0;
    bit_valid = 1'b0;
    bit_decision = 1'b0;
    check_match = 1'b0;
    replay_stream();
    if (step_count < 1000 || word_count < 100 || lock_steps < 100 || boundary_count < 100
        || close_count < 50 || suspect_closes < 4 * FALSE_LOCK_FRAMES) begin
      error_count = error_count + 1;
      $display(
          "FAIL tb_frame_sync: too little exercised (%0d steps, %0d words, %0d in LOCK, %0d boundaries, %0d closes, %0d suspect)",
          step_count, word_count, lock_steps, boundary_count, close_count, suspect_closes);
    end
    finish_test($sformatf(
                "MAXLEN=%0d SYNC_ERRS=%0d MISS_LIMIT=%0d (%0d scenarios, %0d steps, %0d words, %0d boundaries, %0d closes, %0d suspect)",
                MAXLEN,
                SYNC_ERRS,
                MISS_LIMIT,
                title_count,
                step_count,
                word_count,
                boundary_count,
                close_count,
                suspect_closes
                ));
  end

endmodule
