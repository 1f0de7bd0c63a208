// Formal harness of usher_frame_sync and usher_fletcher: one channel's frame context held in
// registers as the pipeline holds partition D, free bits, and a reference frame counter, miss
// counter, sync-seen flag and suspect counter written from the specification (Frame
// synchronization, False alignment) to state the properties against, the frame close included.
module formal_frame_sync #(
    parameter MAXLEN = 2,
    parameter SYNC_ERRS = 2,
    parameter MISS_LIMIT = 3
) (
    input clk,
    input rst,
    input bit_valid,
    input bit_decision,
    input [31:0] sync_word,
    input [((MAXLEN > 1) ? $clog2(MAXLEN) : 1):0] frame_len
);

  `include "usher_defs.vh"

  localparam WORD_IDX_W = (MAXLEN > 1) ? $clog2(MAXLEN) : 1;
  localparam LEN_W = WORD_IDX_W + 1;
  localparam FRAME_CNT_W = $clog2(16 * (MAXLEN + 4) + 1);
  localparam REF_POS_W = 16;
  localparam ERRS_W = 6;

  // Settings of the channel: any legal value, held for the whole run (assumed below).
  reg [SYNC_W-1:0] sync_word_prev;
  reg [ LEN_W-1:0] frame_len_prev;

  always @(posedge clk) begin
    sync_word_prev <= sync_word;
    frame_len_prev <= frame_len;
  end

  reg [FS_STATE_W-1:0] fs_state_reg;
  reg [SYNC_W-1:0] shift_reg_reg;
  reg polarity_reg;
  reg [FRAME_CNT_W-1:0] bit_count_reg;
  reg [MISS_W-1:0] miss_count_reg;
  reg sync_seen_reg;
  reg [SUSPECT_W-1:0] suspect_count_reg;

  wire [FS_STATE_W-1:0] fs_state_next;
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
  // Fletcher check match of partition D, declared here as the frame synchronizer reads it
  reg check_match_reg;

  usher_frame_sync #(
      .MAXLEN    (MAXLEN),
      .SYNC_ERRS (SYNC_ERRS),
      .MISS_LIMIT(MISS_LIMIT)
  ) dut (
      .bit_valid         (bit_valid),
      .bit_decision      (bit_decision),
      .sync_word         (sync_word),
      .frame_len         (frame_len),
      .fs_state          (fs_state_reg),
      .shift_reg         (shift_reg_reg),
      .polarity          (polarity_reg),
      .bit_count         (bit_count_reg),
      .miss_count        (miss_count_reg),
      .sync_seen         (sync_seen_reg),
      .suspect_count     (suspect_count_reg),
      .check_match       (check_match_reg),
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

  // Fletcher sums and check match of partition D: not reset (datapath), so they start free.
  reg [WORD_W-1:0] sum1_reg;
  reg [WORD_W-1:0] sum2_reg;
  wire [WORD_W-1:0] sum1_next;
  wire [WORD_W-1:0] sum2_next;
  wire check_match_next;
  wire sum_ok;

  usher_fletcher u_fletcher (
      .word_valid      (word_valid),
      .word_first      (word_first),
      .word_is_data    (word_is_data),
      .word_is_sum2    (word_is_sum2),
      .word_is_sum1    (word_is_sum1),
      .word_data       (word_data),
      .sum1            (sum1_reg),
      .sum2            (sum2_reg),
      .check_match     (check_match_reg),
      .frame_close     (frame_close),
      .frame_confirmed (frame_confirmed),
      .sum1_next       (sum1_next),
      .sum2_next       (sum2_next),
      .check_match_next(check_match_next),
      .sum_ok          (sum_ok)
  );

  always @(posedge clk) begin
    sum1_reg <= sum1_next;
    sum2_reg <= sum2_next;
    check_match_reg <= check_match_next;
  end

  // Reference: the shifted word, its error count, and the bits since the sync word end.
  wire ref_data_bit = bit_decision ^ polarity_reg;
  wire [SYNC_W-1:0] ref_shifted = {shift_reg_reg[SYNC_W-2:0], ref_data_bit};
  wire [SYNC_W-1:0] ref_mismatch = ref_shifted ^ sync_word;
  reg [ERRS_W-1:0] ref_errs;
  integer bit_index;

  always @* begin
    ref_errs = 0;
    for (bit_index = 0; bit_index < SYNC_W; bit_index = bit_index + 1) begin
      ref_errs = ref_errs + {5'd0, ref_mismatch[bit_index]};
    end
  end

  wire ref_match = ref_errs <= SYNC_ERRS;
  wire ref_inverted = ref_errs >= SYNC_W - SYNC_ERRS;
  wire [REF_POS_W-1:0] ref_frame_bits = 16 * ({{(REF_POS_W - LEN_W) {1'b0}}, frame_len} + 4);
  reg [REF_POS_W-1:0] ref_pos_reg;
  reg [MISS_W-1:0] ref_misses_reg;
  wire ref_tracking = fs_state_reg != FS_SCAN;
  wire ref_boundary = bit_valid && ref_tracking && (ref_pos_reg + 1 == ref_frame_bits);
  wire ref_hit = ref_match || ((fs_state_reg == FS_LOCK) && ref_inverted);
  wire ref_lock_miss = ref_boundary && (fs_state_reg == FS_LOCK) && !ref_hit;
  // False alignment: the sync word in either polarity at this bit; a suspect frame at a LOCK
  // boundary failed its checksum and saw the word off the boundary (reference flag). The
  // comparison with FALSE_LOCK_FRAMES is in integer width (the count is SUSPECT_W bits).
  reg ref_seen_reg;
  reg [SUSPECT_W-1:0] ref_suspect_reg;
  wire ref_seen_here = ref_match || ref_inverted;
  wire ref_lock_boundary = ref_boundary && (fs_state_reg == FS_LOCK);
  wire ref_suspect = !check_match_reg && ref_seen_reg;
  wire ref_false_exit = ref_lock_boundary && ref_suspect
      && ({{(32 - SUSPECT_W) {1'b0}}, ref_suspect_reg} + 1 == FALSE_LOCK_FRAMES);
  wire ref_miss_exit = ref_lock_miss && (ref_misses_reg + 1 == MISS_LIMIT);
  wire ref_lock_exit = ref_false_exit || ref_miss_exit;
  wire ref_seen_next = (fs_state_reg == FS_LOCK) && !ref_boundary
      && (ref_seen_reg || ref_seen_here);
  // The same equations on the unit's own context, for the next-value properties
  wire dut_suspect = !check_match_reg && sync_seen_reg;
  wire dut_false_exit = ref_lock_boundary && dut_suspect
      && ({{(32 - SUSPECT_W) {1'b0}}, suspect_count_reg} + 1 == FALSE_LOCK_FRAMES);
  wire dut_lock_exit = dut_false_exit || (ref_lock_miss && (miss_count_reg + 1 == MISS_LIMIT));
  wire sync_seen_expected = (fs_state_reg == FS_LOCK) && !ref_boundary
      && (sync_seen_reg || ref_seen_here);
  wire [SUSPECT_W-1:0] suspect_count_expected = (fs_state_reg != FS_LOCK) ? {SUSPECT_W{1'b0}}
      : !ref_boundary ? suspect_count_reg
      : (dut_lock_exit || !dut_suspect) ? {SUSPECT_W{1'b0}}
      : suspect_count_reg + {{(SUSPECT_W - 1) {1'b0}}, 1'b1};
  wire state_changes = fs_state_next != fs_state_reg;

  always @(posedge clk) begin
    if (rst) begin
      fs_state_reg   <= FS_SCAN;
      shift_reg_reg  <= {SYNC_W{1'b0}};
      polarity_reg   <= 1'b0;
      bit_count_reg  <= {FRAME_CNT_W{1'b0}};
      miss_count_reg <= {MISS_W{1'b0}};
      sync_seen_reg <= 1'b0;
      suspect_count_reg <= {SUSPECT_W{1'b0}};
      ref_pos_reg    <= {REF_POS_W{1'b0}};
      ref_misses_reg <= {MISS_W{1'b0}};
      ref_seen_reg <= 1'b0;
      ref_suspect_reg <= {SUSPECT_W{1'b0}};
    end else begin
      fs_state_reg <= fs_state_next;
      shift_reg_reg <= shift_reg_next;
      polarity_reg <= polarity_next;
      bit_count_reg <= bit_count_next;
      miss_count_reg <= miss_count_next;
      sync_seen_reg <= sync_seen_next;
      suspect_count_reg <= suspect_count_next;
      if (bit_valid) begin
        ref_pos_reg <= (!ref_tracking || ref_boundary) ? {REF_POS_W{1'b0}} : ref_pos_reg + 1;
        if (ref_lock_boundary) begin
          ref_misses_reg <= (ref_false_exit || ref_hit || (ref_misses_reg + 1 == MISS_LIMIT))
              ? {MISS_W{1'b0}} : ref_misses_reg + 1;
          ref_suspect_reg <= (ref_lock_exit || !ref_suspect) ? {SUSPECT_W{1'b0}}
              : ref_suspect_reg + 1;
        end else if (fs_state_reg != FS_LOCK) begin
          ref_misses_reg  <= {MISS_W{1'b0}};
          ref_suspect_reg <= {SUSPECT_W{1'b0}};
        end
        ref_seen_reg <= ref_seen_next;
      end
    end
  end

  reg reset_done;
  initial reset_done = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_done <= 1'b1;
  end

  always @(*) begin
    assume (frame_len >= 1 && frame_len <= MAXLEN);
    if (!reset_done) assume (rst);
    if (reset_done) assume (sync_word == sync_word_prev && frame_len == frame_len_prev);
  end

  // Cover task only: the false-lock exit lies six frames (480 bits or more) after the first
  // match, too deep for a free search.
  // These assumptions only narrow the environment (shortest frames, a bit in every cycle after
  // reset, one legal sync word), so a reached cover is still a trace of the unit.
`ifdef FRAME_SYNC_COVER
  always @(*) begin
    if (reset_done) assume (!rst && bit_valid);
    assume (frame_len == 1);
    assume (sync_word == 32'h1ACFFC1D);
  end
`endif

  wire check = reset_done && !rst;

  // Legal transitions only, and only on a bit
  fs_no_change_without_bit :
  assert property (@(posedge clk) !check || bit_valid || !state_changes);
  fs_scan_exits_to_check :
  assert property (@(posedge clk)
      !check || !(fs_state_reg == FS_SCAN && state_changes) || fs_state_next == FS_CHECK);
  fs_check_exits_to_verify_or_scan :
  assert property (@(posedge clk)
      !check || !(fs_state_reg == FS_CHECK && state_changes) || fs_state_next != FS_LOCK);
  fs_verify_exits_to_lock_or_scan :
  assert property (@(posedge clk)
      !check || !(fs_state_reg == FS_VERIFY && state_changes) || fs_state_next != FS_CHECK);
  fs_lock_exits_to_scan :
  assert property (@(posedge clk)
      !check || !(fs_state_reg == FS_LOCK && state_changes) || fs_state_next == FS_SCAN);
  // CHECK only from a match in SCAN, VERIFY and LOCK only from a match at a frame boundary
  fs_check_on_scan_match :
  assert property (@(posedge clk)
      !check || !(fs_state_reg == FS_SCAN && fs_state_next == FS_CHECK)
      || (bit_valid && (ref_match || ref_inverted)));
  fs_verify_through_check :
  assert property (@(posedge clk)
      !check || !(fs_state_next == FS_VERIFY && fs_state_reg != FS_VERIFY)
      || (fs_state_reg == FS_CHECK && ref_boundary && ref_match));
  fs_lock_through_verify :
  assert property (@(posedge clk)
      !check || !(fs_state_next == FS_LOCK && fs_state_reg != FS_LOCK)
      || (fs_state_reg == FS_VERIFY && ref_boundary && ref_match));
  // CHECK and VERIFY leave for SCAN exactly at a missed frame boundary
  fs_check_verify_fall_back :
  assert property (@(posedge clk)
      !check || !(fs_state_reg == FS_CHECK || fs_state_reg == FS_VERIFY)
      || ((fs_state_next == FS_SCAN) == (ref_boundary && !ref_match)));
  // LOCK leaves for SCAN exactly at the MISS_LIMIT-th consecutive missed sync word or at the
  // FALSE_LOCK_FRAMES-th consecutive suspect frame
  fs_lock_exit :
  assert property (@(posedge clk)
      !check || (fs_state_reg != FS_LOCK) || ((fs_state_next == FS_SCAN) == ref_lock_exit));
  // The false-lock exit comes before the rows that judge the sync word: SCAN, misses cleared,
  // polarity kept even on an inverted word, and the frame of the slot not good
  fs_false_lock_exit :
  assert property (@(posedge clk)
      !check || !ref_false_exit || ((fs_state_next == FS_SCAN) && (miss_count_next == 0)
      && (polarity_next == polarity_reg) && !sum_ok));
  fs_miss_count_consecutive :
  assert property (@(posedge clk) !check || (miss_count_reg == ref_misses_reg));
  fs_miss_count_below_limit :
  assert property (@(posedge clk)
      !check || ((ref_misses_reg < MISS_LIMIT) && (fs_state_reg == FS_LOCK || ref_misses_reg == 0)));
  // sync_seen and suspect_count: the False alignment equations on the unit's context, held
  // without a bit, equal to the reference, and 0 outside LOCK (an invariant of the context
  // and of every next value)
  fs_sync_seen_next :
  assert property (@(posedge clk) !check || !bit_valid || (sync_seen_next == sync_seen_expected));
  fs_suspect_count_next :
  assert property (@(posedge clk)
      !check || !bit_valid || (suspect_count_next == suspect_count_expected));
  fs_suspect_hold_without_bit :
  assert property (@(posedge clk)
      !check || bit_valid
      || ((sync_seen_next == sync_seen_reg) && (suspect_count_next == suspect_count_reg)));
  fs_suspect_count_consecutive :
  assert property (@(posedge clk)
      !check || ((sync_seen_reg == ref_seen_reg) && (suspect_count_reg == ref_suspect_reg)));
  fs_suspect_zero_outside_lock :
  assert property (@(posedge clk)
      !check || (fs_state_reg == FS_LOCK) || (!sync_seen_reg && (suspect_count_reg == 0)));
  fs_suspect_next_zero_outside_lock :
  assert property (@(posedge clk)
      !check || (fs_state_next == FS_LOCK) || (!sync_seen_next && (suspect_count_next == 0)));
  // The frame counter follows the frame: zero in SCAN, inside the frame elsewhere
  fs_bit_count_in_frame :
  assert property (@(posedge clk)
      !check || ({{(REF_POS_W - FRAME_CNT_W) {1'b0}}, bit_count_reg} == ref_pos_reg));
  fs_position_inside_frame :
  assert property (@(posedge clk) !check || (ref_pos_reg < ref_frame_bits));
  // lock follows LOCK; words only in LOCK
  fs_lock_flag :
  assert property (@(posedge clk) !check || (lock_next == (fs_state_next == FS_LOCK)));
  // Frame boundary and its matched-polarity error count
  fs_frame_boundary :
  assert property (@(posedge clk) !check || (frame_boundary == ref_boundary));
  fs_sync_errors :
  assert property (@(posedge clk)
      !check || !ref_boundary
      || (sync_errors == ((fs_state_reg == FS_LOCK && !ref_match && ref_inverted) ?
      SYNC_W - ref_errs : ref_errs)));
  fs_words_only_in_lock :
  assert property (@(posedge clk) !check || !word_valid || (fs_state_reg == FS_LOCK));
  // Frame close: at a frame boundary in LOCK, confirmed by a match in the frame's polarity;
  // never on the bit of a word event
  fs_frame_close :
  assert property (@(posedge clk)
      !check || (frame_close == (ref_boundary && (fs_state_reg == FS_LOCK))));
  fs_frame_confirmed :
  assert property (@(posedge clk) !check || !frame_close || (frame_confirmed == ref_match));
  fs_close_not_on_word :
  assert property (@(posedge clk) !check || !(frame_close && word_valid));
  // A frame is marked good only at a confirmed close with matched checksum words
  fs_good_close_confirmed :
  assert property (@(posedge clk)
      !check || !sum_ok || (frame_close && frame_confirmed && check_match_reg));

  // Reachability (cover task): the false-lock exit, at a boundary that is not the MISS_LIMIT-th
  // miss (which leaves LOCK by itself)
  fs_cover_false_lock_exit :
  cover property (@(posedge clk)
      check && ref_false_exit && !ref_miss_exit && (fs_state_next == FS_SCAN));

endmodule
