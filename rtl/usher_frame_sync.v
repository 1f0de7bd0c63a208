// Frame synchronizer for one channel and one decided bit: sync-word search in both
// polarities, frame boundary tracking (SCAN, CHECK, VERIFY, LOCK), the false-alignment
// exit from LOCK, 16-bit word assembly and frame close. Combinational; the frame context
// is stored by the context pipeline.
module usher_frame_sync #(
    parameter MAXLEN = 256,
    parameter SYNC_ERRS = 2,
    parameter MISS_LIMIT = 3
) (
    bit_valid,
    bit_decision,
    sync_word,
    frame_len,
    fs_state,
    shift_reg,
    polarity,
    bit_count,
    miss_count,
    sync_seen,
    suspect_count,
    check_match,
    fs_state_next,
    shift_reg_next,
    polarity_next,
    bit_count_next,
    miss_count_next,
    sync_seen_next,
    suspect_count_next,
    word_valid,
    word_index,
    word_data,
    word_first,
    word_is_data,
    word_is_sum2,
    word_is_sum1,
    lock_next,
    frame_boundary,
    sync_errors,
    frame_close,
    frame_confirmed
);

  `include "usher_defs.vh"
  `include "usher_popcount.vh"

  localparam WORD_IDX_W = (MAXLEN > 1) ? $clog2(MAXLEN) : 1;
  localparam LEN_W = WORD_IDX_W + 1;
  localparam FRAME_CNT_W = $clog2(16 * (MAXLEN + 4) + 1);
  // Frame bit positions are compared in a width that holds both the counter and
  // 16 (frame_len + 4) for any frame_len value of the port.
  localparam POS_W = (LEN_W + 5 > FRAME_CNT_W) ? LEN_W + 5 : FRAME_CNT_W;
  localparam WORD_BITS_LOG2 = 4;
  localparam [POS_W-1:0] SYNC_WORDS = 2;
  localparam [POS_W-1:0] CHECK_WORDS = 2;
  localparam [POS_W-1:0] ONE_BIT = 1;
  localparam [MISS_W-1:0] ONE_MISS = 1;
  localparam [LEN_W-1:0] ONE_WORD = 1;
  // Mismatch count of the 32-bit compare, 0 .. 32
  localparam [SYNC_ERR_W-1:0] ERRS_FULL = SYNC_W[SYNC_ERR_W-1:0];
  localparam [SYNC_ERR_W-1:0] ERRS_MATCH_MAX = SYNC_ERRS[SYNC_ERR_W-1:0];
  localparam [SYNC_ERR_W-1:0] ERRS_INVERTED_MIN = ERRS_FULL - ERRS_MATCH_MAX;
  localparam [MISS_W-1:0] MISS_END = MISS_LIMIT[MISS_W-1:0];
  // The suspect count is incremented one bit wider, so that FALSE_LOCK_FRAMES = 2^SUSPECT_W
  // is reached without a wrap.
  localparam [SUSPECT_W:0] ONE_SUSPECT = 1;
  localparam [SUSPECT_W:0] SUSPECT_END = FALSE_LOCK_FRAMES[SUSPECT_W:0];

  input bit_valid;
  input bit_decision;
  input [SYNC_W-1:0] sync_word;
  input [LEN_W-1:0] frame_len;
  input [FS_STATE_W-1:0] fs_state;
  input [SYNC_W-1:0] shift_reg;
  input polarity;
  input [FRAME_CNT_W-1:0] bit_count;
  input [MISS_W-1:0] miss_count;
  input sync_seen;
  input [SUSPECT_W-1:0] suspect_count;
  input check_match;
  output reg [FS_STATE_W-1:0] fs_state_next;
  output reg [SYNC_W-1:0] shift_reg_next;
  output reg polarity_next;
  output reg [FRAME_CNT_W-1:0] bit_count_next;
  output reg [MISS_W-1:0] miss_count_next;
  output reg sync_seen_next;
  output reg [SUSPECT_W-1:0] suspect_count_next;
  output word_valid;
  output [LEN_W-1:0] word_index;
  output [WORD_W-1:0] word_data;
  output word_first;
  output word_is_data;
  output word_is_sum2;
  output word_is_sum1;
  output lock_next;
  output frame_boundary;
  output [SYNC_ERR_W-1:0] sync_errors;
  output frame_close;
  output frame_confirmed;

  function [POS_W-1:0] widen_len;
    input [LEN_W-1:0] value;
    begin
      widen_len = {POS_W{1'b0}};
      widen_len[LEN_W-1:0] = value;
    end
  endfunction

  function [POS_W-1:0] widen_count;
    input [FRAME_CNT_W-1:0] value;
    begin
      widen_count = {POS_W{1'b0}};
      widen_count[FRAME_CNT_W-1:0] = value;
    end
  endfunction

  // The data bit after the polarity flip enters the shift register MSB first.
  wire data_bit = bit_decision ^ polarity;
  wire [SYNC_W-1:0] shift_reg_shifted = {shift_reg[SYNC_W-2:0], data_bit};
  wire [SYNC_W-1:0] sync_mismatch = shift_reg_shifted ^ sync_word;

  // Mismatch count of the compare (a balanced adder tree: the compare sits on one of the
  // longest paths of stage P8)
  wire [SYNC_ERR_W-1:0] sync_errs = popcount32(sync_mismatch);

  // A match of the inverted word is a match with the data flipped (180 degree
  // ambiguity of the Costas loop).
  wire sync_match = sync_errs <= ERRS_MATCH_MAX;
  wire sync_inverted = sync_errs >= ERRS_INVERTED_MIN;

  // Position in the frame: c = bit_count + 1 bits since the end of the sync word;
  // the frame ends at c = 16 (N + 4), the received sum1 word at c = 16 (N + 2).
  wire [POS_W-1:0] frame_pos = widen_count(bit_count) + ONE_BIT;
  wire [POS_W-1:0] frame_len_wide = widen_len(frame_len);
  wire [POS_W-1:0] frame_bits = (frame_len_wide + SYNC_WORDS + CHECK_WORDS) << WORD_BITS_LOG2;
  wire [POS_W-1:0] words_end_bits = (frame_len_wide + CHECK_WORDS) << WORD_BITS_LOG2;
  wire frame_end = frame_pos == frame_bits;
  wire word_complete = frame_pos[WORD_BITS_LOG2-1:0] == {WORD_BITS_LOG2{1'b0}};
  wire word_in_frame = frame_pos <= words_end_bits;
  wire [FRAME_CNT_W-1:0] bit_count_inc = frame_pos[FRAME_CNT_W-1:0];
  wire [MISS_W-1:0] miss_count_inc = miss_count + ONE_MISS;

  // False alignment: a LOCK on a copy of the sync word in the payload keeps matching at its
  // boundary, so only two signs together tell it from a true alignment. A checksum failure
  // alone is noise at low Eb/N0, and a copy seen off the boundary alone is a payload field
  // of a true alignment; a slot with both is suspect, and FALSE_LOCK_FRAMES suspect slots
  // in a row mark a false alignment. The exit uses only the context before the bit and the
  // frame position, none of the correlator, so it stays off the popcount path.
  wire seen_here = sync_match || sync_inverted;
  wire suspect = !check_match && sync_seen;
  wire [SUSPECT_W:0] suspect_count_inc = {1'b0, suspect_count} + ONE_SUSPECT;
  wire false_lock_exit = (fs_state == FS_LOCK) && frame_end && suspect &&
      (suspect_count_inc >= SUSPECT_END);
  wire [SUSPECT_W-1:0] suspect_count_slot = suspect ? suspect_count_inc[SUSPECT_W-1:0] :
      {SUSPECT_W{1'b0}};
  // The MISS_LIMIT row, the only correlator-dependent way out of LOCK
  wire lock_miss_end = !seen_here && (miss_count_inc >= MISS_END);

  // At a word event c is a multiple of 16, so k = c / 16 - 1 = bit_count / 16.
  generate
    if (FRAME_CNT_W - WORD_BITS_LOG2 >= LEN_W) begin : g_index_narrow
      assign word_index = bit_count[WORD_BITS_LOG2+:LEN_W];
    end else begin : g_index_wide
      assign word_index = {
        {(LEN_W - FRAME_CNT_W + WORD_BITS_LOG2) {1'b0}}, bit_count[FRAME_CNT_W-1:WORD_BITS_LOG2]
      };
    end
  endgenerate

  always @* begin
    fs_state_next   = fs_state;
    shift_reg_next  = shift_reg;
    polarity_next   = polarity;
    bit_count_next  = bit_count;
    miss_count_next = miss_count;
    if (bit_valid) begin
      shift_reg_next = shift_reg_shifted;
      case (fs_state)
        FS_SCAN: begin
          bit_count_next = {FRAME_CNT_W{1'b0}};
          if (sync_match) begin
            fs_state_next = FS_CHECK;
          end else if (sync_inverted) begin
            fs_state_next = FS_CHECK;
            polarity_next = ~polarity;
          end
        end
        FS_CHECK, FS_VERIFY: begin
          // The word again at the next boundary: CHECK goes on to VERIFY, VERIFY to LOCK.
          if (frame_end) begin
            bit_count_next = {FRAME_CNT_W{1'b0}};
            if (!sync_match) begin
              fs_state_next = FS_SCAN;
            end else if (fs_state == FS_CHECK) begin
              fs_state_next = FS_VERIFY;
            end else begin
              fs_state_next   = FS_LOCK;
              miss_count_next = {MISS_W{1'b0}};
            end
          end else begin
            bit_count_next = bit_count_inc;
          end
        end
        FS_LOCK: begin
          // LOCK: the frame slot keeps its timing through missed sync words
          // (flywheel) until MISS_LIMIT consecutive misses. A false alignment ends first:
          // its boundary keeps matching, so the miss rows would never end it.
          if (false_lock_exit) begin
            fs_state_next   = FS_SCAN;
            bit_count_next  = {FRAME_CNT_W{1'b0}};
            miss_count_next = {MISS_W{1'b0}};
          end else if (frame_end) begin
            bit_count_next = {FRAME_CNT_W{1'b0}};
            if (sync_match) begin
              miss_count_next = {MISS_W{1'b0}};
            end else if (sync_inverted) begin
              // Cycle slip of the carrier loop: follow it and count a hit.
              polarity_next   = ~polarity;
              miss_count_next = {MISS_W{1'b0}};
            end else if (miss_count_inc >= MISS_END) begin
              fs_state_next   = FS_SCAN;
              miss_count_next = {MISS_W{1'b0}};
            end else begin
              miss_count_next = miss_count_inc;
            end
          end else begin
            bit_count_next = bit_count_inc;
          end
        end
      endcase
    end
  end

  // The false-alignment fields are 0 outside LOCK and start over at every boundary, so a
  // LOCK that is left, by either row, leaves both 0. The off-boundary match adds one OR
  // after the two compares; the count at a boundary takes from the correlator only the
  // MISS_LIMIT row, not the decoded next state.
  always @* begin
    sync_seen_next = sync_seen;
    suspect_count_next = suspect_count;
    if (bit_valid) begin
      sync_seen_next = 1'b0;
      suspect_count_next = {SUSPECT_W{1'b0}};
      if ((fs_state == FS_LOCK) && !frame_end) begin
        sync_seen_next = sync_seen || seen_here;
        suspect_count_next = suspect_count;
      end else if ((fs_state == FS_LOCK) && !false_lock_exit && !lock_miss_end) begin
        suspect_count_next = suspect_count_slot;
      end
    end
  end

  // Words are delivered only for frame slots that run in LOCK; the boundary
  // itself is never a word event since 16 (N + 2) < 16 (N + 4).
  assign word_valid = bit_valid && (fs_state == FS_LOCK) && word_complete && word_in_frame;
  assign word_data = shift_reg_shifted[WORD_W-1:0];
  assign word_first = word_valid && (word_index == {LEN_W{1'b0}});
  assign word_is_data = word_valid && (word_index < frame_len);
  assign word_is_sum2 = word_valid && (word_index == frame_len);
  assign word_is_sum1 = word_valid && (word_index == frame_len + ONE_WORD);
  assign lock_next = fs_state_next == FS_LOCK;

  // A frame boundary is the last bit of a frame slot in CHECK, VERIFY or LOCK, including
  // the bit that falls back to SCAN. In LOCK an inverted hit counts its errors against
  // the flipped polarity, so the reported count is that of the polarity that matched.
  wire tracking = fs_state != FS_SCAN;
  wire inverted_hit = (fs_state == FS_LOCK) && !sync_match && sync_inverted;
  assign frame_boundary = bit_valid && tracking && frame_end;
  assign sync_errors = inverted_hit ? ERRS_FULL - sync_errs : sync_errs;

  // A LOCK slot's frame closes at the boundary that ends the slot, once the next sync word
  // has been judged. Fletcher-32 modulo 65535 cannot see a frame complemented whole by a
  // cycle slip, so only a match in the polarity the frame was read with confirms it; an
  // inverted hit or a miss does not.
  assign frame_close = bit_valid && (fs_state == FS_LOCK) && frame_end;
  assign frame_confirmed = sync_match;

  // The suspect count holds 0 .. FALSE_LOCK_FRAMES - 1 in SUSPECT_W bits; other constants
  // stop elaboration.
  generate
    if (FALSE_LOCK_FRAMES < 1 || FALSE_LOCK_FRAMES > (1 << SUSPECT_W)) begin : g_illegal_false_lock
      usher_illegal_FALSE_LOCK_FRAMES u_illegal ();
    end
  endgenerate

endmodule
