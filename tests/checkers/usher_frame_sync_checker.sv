// Bound checker of the frame synchronizer at P8 of usher_demod (Verilator only), the concurrent
// twins of the formal frame-sync properties: legal transitions, only on a bit; LOCK only through
// CHECK and VERIFY; SCAN again at a missed CHECK or VERIFY boundary, and from LOCK exactly at the
// MISS_LIMIT-th miss or, first, the FALSE_LOCK_FRAMES-th suspect frame; sync_seen and
// suspect_count by the False alignment equations, 0 outside LOCK; the frame close.
module usher_frame_sync_checker #(
    parameter integer MAXLEN = 256,
    parameter integer SYNC_ERRS = 2,
    parameter integer MISS_LIMIT = 3,
    parameter integer LEN_W = 9,
    parameter integer FRAME_CNT_W = 13
) (
    input wire                   clk,
    input wire                   rst,
    input wire                   bit_valid,
    input wire                   bit_decision,
    input wire [           31:0] sync_word,
    input wire [      LEN_W-1:0] frame_len,
    input wire [            1:0] fs_state,
    input wire [            1:0] fs_state_next,
    input wire [           31:0] shift_reg,
    input wire                   polarity,
    input wire                   polarity_next,
    input wire [FRAME_CNT_W-1:0] bit_count,
    input wire [            3:0] miss_count,
    input wire [            3:0] miss_count_next,
    input wire                   sync_seen,
    input wire                   sync_seen_next,
    input wire [            1:0] suspect_count,
    input wire [            1:0] suspect_count_next,
    input wire                   frame_boundary,
    input wire [            5:0] sync_errors,
    input wire                   lock_next,
    input wire                   word_valid,
    input wire                   frame_close,
    input wire                   frame_confirmed,
    input wire                   check_match,
    input wire                   sum_ok
);

  `include "usher_defs.vh"

  localparam [1:0] SCAN = 2'd0;
  localparam [1:0] CHECK = 2'd1;
  localparam [1:0] VERIFY = 2'd2;
  localparam [1:0] LOCK = 2'd3;

  wire [31:0] shifted = {shift_reg[30:0], bit_decision ^ polarity};
  wire [31:0] mismatch = shifted ^ sync_word;
  integer errs;
  integer bit_index;
  always @* begin
    errs = 0;
    for (bit_index = 0; bit_index < 32; bit_index = bit_index + 1)
    errs = errs + mismatch[bit_index];
  end

  wire match = errs <= SYNC_ERRS;
  wire inverted = errs >= 32 - SYNC_ERRS;
  wire boundary = bit_valid && fs_state != SCAN && (bit_count + 1 == 16 * (frame_len + 4));
  wire lock_boundary = boundary && fs_state == LOCK;
  wire lock_miss = lock_boundary && !match && !inverted;
  wire miss_exit = lock_miss && miss_count + 1 == MISS_LIMIT;
  // False alignment: a suspect frame failed its checksum and saw the sync word off the
  // boundary; the count is compared in integer width, as suspect_count + 1 can exceed
  // SUSPECT_W bits
  wire seen_here = match || inverted;
  wire suspect = !check_match && sync_seen;
  wire false_exit = lock_boundary && suspect && (suspect_count + 1 == FALSE_LOCK_FRAMES);
  wire lock_exit = false_exit || miss_exit;
  wire sync_seen_expected = fs_state == LOCK && !boundary && (sync_seen || seen_here);
  wire [1:0] suspect_count_expected = (fs_state != LOCK) ? 2'd0 : !boundary ? suspect_count :
      (lock_exit || !suspect) ? 2'd0 : suspect_count + 2'd1;
  wire changes = fs_state_next != fs_state;

  reg seen_reset;
  initial seen_reset = 1'b0;
  always @(posedge clk) if (rst) seen_reset <= 1'b1;
  wire active = seen_reset && !rst;

  a_fs_no_change_without_bit :
  assert property (@(posedge clk) disable iff (!active) !bit_valid |-> !changes)
  else $error("usher_frame_sync_checker: frame state changed without a bit");
  a_fs_legal_transition :
  assert property (@(posedge clk) disable iff (!active)
      changes |-> (fs_state == SCAN && fs_state_next == CHECK) ||
      (fs_state == CHECK && (fs_state_next == VERIFY || fs_state_next == SCAN)) ||
      (fs_state == VERIFY && (fs_state_next == LOCK || fs_state_next == SCAN)) ||
      (fs_state == LOCK && fs_state_next == SCAN))
  else $error("usher_frame_sync_checker: transition %0d to %0d", fs_state, fs_state_next);
  a_fs_check_on_scan_match :
  assert property (@(posedge clk) disable iff (!active)
      fs_state == SCAN && fs_state_next == CHECK |-> match || inverted)
  else $error("usher_frame_sync_checker: CHECK without a sync-word match");
  a_fs_verify_through_check :
  assert property (@(posedge clk) disable iff (!active)
      fs_state != VERIFY && fs_state_next == VERIFY |-> fs_state == CHECK && boundary && match)
  else $error("usher_frame_sync_checker: VERIFY not from a CHECK boundary match");
  a_fs_lock_through_verify :
  assert property (@(posedge clk) disable iff (!active)
      fs_state != LOCK && fs_state_next == LOCK |-> fs_state == VERIFY && boundary && match)
  else $error("usher_frame_sync_checker: LOCK not from a VERIFY boundary match");
  a_fs_check_verify_fall_back :
  assert property (@(posedge clk) disable iff (!active)
      fs_state == CHECK || fs_state == VERIFY |-> (fs_state_next == SCAN) == (boundary && !match))
  else
    $error("usher_frame_sync_checker: CHECK or VERIFY fell back other than at a missed boundary");
  // LOCK ends exactly at the MISS_LIMIT-th consecutive miss or at the FALSE_LOCK_FRAMES-th
  // consecutive suspect frame
  a_fs_lock_exit :
  assert property (@(posedge clk) disable iff (!active)
      fs_state == LOCK |-> (fs_state_next == SCAN) == lock_exit)
  else
    $error(
        "usher_frame_sync_checker: LOCK left %0d, miss exit %0d, false-lock exit %0d",
        fs_state_next == SCAN,
        miss_exit,
        false_exit
    );
  // The false-lock exit comes before the rows that judge the sync word: SCAN, misses
  // cleared, polarity kept even on an inverted word, and the frame of the slot not good
  a_fs_false_lock_exit :
  assert property (@(posedge clk) disable iff (!active)
      false_exit |-> fs_state_next == SCAN && miss_count_next == 4'd0 &&
      polarity_next == polarity && !sum_ok)
  else
    $error(
        "usher_frame_sync_checker: false-lock exit to state %0d, miss count %0d, polarity %0d",
        fs_state_next,
        miss_count_next,
        polarity_next
    );
  a_fs_miss_count_consecutive :
  assert property (@(posedge clk) disable iff (!active)
      bit_valid && fs_state == LOCK |-> miss_count_next == (!boundary ? miss_count :
      (false_exit || !lock_miss || miss_count + 1 == MISS_LIMIT) ? 4'd0 : miss_count + 4'd1))
  else $error("usher_frame_sync_checker: miss count %0d after %0d", miss_count_next, miss_count);
  a_fs_sync_seen_next :
  assert property (@(posedge clk) disable iff (!active)
      bit_valid |-> sync_seen_next == sync_seen_expected)
  else
    $error(
        "usher_frame_sync_checker: sync_seen_next %0d, expected %0d",
        sync_seen_next,
        sync_seen_expected
    );
  a_fs_suspect_count_next :
  assert property (@(posedge clk) disable iff (!active)
      bit_valid |-> suspect_count_next == suspect_count_expected)
  else
    $error(
        "usher_frame_sync_checker: suspect_count_next %0d after %0d, expected %0d",
        suspect_count_next,
        suspect_count,
        suspect_count_expected
    );
  a_fs_suspect_hold_without_bit :
  assert property (@(posedge clk) disable iff (!active)
      !bit_valid |-> sync_seen_next == sync_seen && suspect_count_next == suspect_count)
  else $error("usher_frame_sync_checker: sync_seen or suspect_count changed without a bit");
  // The context read at P8 is the channel's only when P8 holds a bit, so the fields are
  // checked there
  a_fs_suspect_zero_outside_lock :
  assert property (@(posedge clk) disable iff (!active)
      bit_valid |-> (fs_state == LOCK || (!sync_seen && suspect_count == 2'd0)) &&
      (fs_state_next == LOCK || (!sync_seen_next && suspect_count_next == 2'd0)))
  else
    $error(
        "usher_frame_sync_checker: sync_seen %0d, suspect_count %0d in state %0d",
        sync_seen,
        suspect_count,
        fs_state
    );
  a_fs_sync_errors :
  assert property (@(posedge clk) disable iff (!active)
      boundary |-> sync_errors == ((fs_state == LOCK && !match && inverted) ? 32 - errs : errs))
  else
    $error(
        "usher_frame_sync_checker: sync_errors %0d at a boundary with %0d errors", sync_errors, errs
    );
  a_fs_bit_count_in_frame :
  assert property (@(posedge clk) disable iff (!active)
      bit_valid |-> (fs_state == SCAN) ? bit_count == 0 : bit_count + 1 <= 16 * (frame_len + 4))
  else $error("usher_frame_sync_checker: bit count %0d outside the frame", bit_count);
  a_fs_lock_flag :
  assert property (@(posedge clk) disable iff (!active) lock_next == (fs_state_next == LOCK))
  else $error("usher_frame_sync_checker: lock_next %0d in state %0d", lock_next, fs_state_next);
  a_fs_words_only_in_lock :
  assert property (@(posedge clk) disable iff (!active) word_valid |-> fs_state == LOCK)
  else $error("usher_frame_sync_checker: word event in state %0d", fs_state);
  a_fs_frame_boundary :
  assert property (@(posedge clk) disable iff (!active) frame_boundary == boundary)
  else
    $error("usher_frame_sync_checker: frame_boundary %0d, expected %0d", frame_boundary, boundary);

  a_fs_frame_close :
  assert property (@(posedge clk) disable iff (!active)
      frame_close == (boundary && fs_state == LOCK))
  else $error("usher_frame_sync_checker: frame_close %0d in state %0d", frame_close, fs_state);
  a_fs_close_confirmed :
  assert property (@(posedge clk) disable iff (!active) frame_close |-> frame_confirmed == match)
  else
    $error("usher_frame_sync_checker: close confirmed %0d with %0d errors", frame_confirmed, errs);
  a_fs_close_not_on_word :
  assert property (@(posedge clk) disable iff (!active) !(frame_close && word_valid))
  else $error("usher_frame_sync_checker: frame close on a word event");
  a_fs_good_close_confirmed :
  assert property (@(posedge clk) disable iff (!active)
      sum_ok |-> frame_close && frame_confirmed && check_match)
  else $error("usher_frame_sync_checker: frame marked good outside a confirmed close");

endmodule
