// Fletcher-32 over the data words of a frame (both sums modulo 65535), the check of the
// received sum2 and sum1 words and the frame's good mark at its close. Combinational; the
// sums and the check are frame context.
module usher_fletcher (
    word_valid,
    word_first,
    word_is_data,
    word_is_sum2,
    word_is_sum1,
    word_data,
    sum1,
    sum2,
    check_match,
    frame_close,
    frame_confirmed,
    sum1_next,
    sum2_next,
    check_match_next,
    sum_ok
);

  `include "usher_defs.vh"

  localparam WIDE_W = WORD_W + 1;
  localparam [WIDE_W-1:0] FLETCHER_MOD_WIDE = {1'b0, FLETCHER_MOD};

  input word_valid;
  input word_first;
  input word_is_data;
  input word_is_sum2;
  input word_is_sum1;
  input [WORD_W-1:0] word_data;
  input [WORD_W-1:0] sum1;
  input [WORD_W-1:0] sum2;
  input check_match;
  input frame_close;
  input frame_confirmed;
  output [WORD_W-1:0] sum1_next;
  output [WORD_W-1:0] sum2_next;
  output check_match_next;
  output sum_ok;

  // Both operands are at most 65535, so their sum is below 2 * 65535 and one
  // conditional subtraction reduces it; the difference fits 16 bits.
  function [WORD_W-1:0] mod_reduce;
    input [WIDE_W-1:0] value;
    begin
      if (value >= FLETCHER_MOD_WIDE) begin
        mod_reduce = value[WORD_W-1:0] - FLETCHER_MOD;
      end else begin
        mod_reduce = value[WORD_W-1:0];
      end
    end
  endfunction

  wire data_word = word_valid && word_is_data;
  wire sum2_word = word_valid && word_is_sum2;
  wire sum1_word = word_valid && word_is_sum1;

  // The sums start from 0 at the first data word of every frame.
  wire [WORD_W-1:0] sum1_base = word_first ? {WORD_W{1'b0}} : sum1;
  wire [WORD_W-1:0] sum2_base = word_first ? {WORD_W{1'b0}} : sum2;
  wire [WORD_W-1:0] sum1_updated = mod_reduce({1'b0, sum1_base} + {1'b0, word_data});
  wire [WORD_W-1:0] sum2_updated = mod_reduce({1'b0, sum2_base} + {1'b0, sum1_updated});

  // 65535 and 0 are the same residue; the stored sums are always below 65535.
  wire [WORD_W-1:0] word_residue = (word_data == FLETCHER_MOD) ? {WORD_W{1'b0}} : word_data;

  assign sum1_next = data_word ? sum1_updated : sum1;
  assign sum2_next = data_word ? sum2_updated : sum2;

  // The received sum2 word starts the check and the sum1 word narrows it; the check then
  // waits in the context for the frame close, where the next sync word must also match in
  // the frame's polarity, because a frame complemented whole passes both checksum compares.
  wire sum2_matched = word_residue == sum2;
  wire sum1_matched = word_residue == sum1;
  wire check_match_sum1 = check_match && sum1_matched;

  assign check_match_next = sum2_word ? sum2_matched : (sum1_word ? check_match_sum1 : check_match);
  assign sum_ok = frame_close && frame_confirmed && check_match;

endmodule
