// Cover points of the test plan in the cfg store (make coverage only; bound into
// usher_cfg_store by usher_bind_cover.sv): each rejected cfg write of the specification
// (Configuration; the sync-word check at each of its two limits, and a word that passes
// offset 1 and fails at a larger one), and a write that disables a channel.
module usher_cover_cfg_store #(
    parameter integer CHANNELS = 8,
    parameter integer PHASE_W = 24,
    parameter integer MAXLEN = 256,
    parameter integer SYNC_ERRS = 2
) (
    input wire               clk,
    input wire               rst,
    input wire               s_cfg_valid,
    input wire               s_cfg_ready,
    input wire [        3:0] s_cfg_channel,
    input wire               s_cfg_enable,
    input wire [PHASE_W-1:0] s_cfg_bit_rate,
    input wire [       31:0] s_cfg_sync_word,
    input wire [       15:0] s_cfg_frame_len
);

  localparam [63:0] RATE_MIN = ((64'd1 << PHASE_W) + 64'd2500) / 64'd5000;
  localparam [63:0] RATE_MAX = ((64'd1 << PHASE_W) * 64'd8 + 64'd312) / 64'd625;

  wire write = s_cfg_valid && s_cfg_ready;
  wire enable_write = write && s_cfg_channel < CHANNELS && s_cfg_enable;
  // Sync-word check at each offset k = 1 .. 8, d_k = popcount(S[31-k:0] xor S[31:k]): the
  // same-polarity limit fails at d_k <= SYNC_ERRS, the inverted one at
  // d_k + k >= 32 - SYNC_ERRS
  wire [8:1] sync_same_fails;
  wire [8:1] sync_inverted_fails;
  genvar offset;
  generate
    for (offset = 1; offset <= 8; offset = offset + 1) begin : g_sync_offset
      wire [31-offset:0] mismatch = s_cfg_sync_word[31-offset:0] ^ s_cfg_sync_word[31:offset];
      wire [5:0] distance = 6'($countones(mismatch));
      assign sync_same_fails[offset] = distance <= SYNC_ERRS;
      assign sync_inverted_fails[offset] = distance + offset >= 32 - SYNC_ERRS;
    end
  endgenerate
  wire sync_first_fails = sync_same_fails[1] || sync_inverted_fails[1];

  cp_err_cfg_channel :
  cover property (@(posedge clk) disable iff (rst) write && s_cfg_channel >= CHANNELS);
  cp_err_cfg_frame_len_zero :
  cover property (@(posedge clk) disable iff (rst) enable_write && s_cfg_frame_len == 0);
  cp_err_cfg_frame_len_long :
  cover property (@(posedge clk) disable iff (rst) enable_write && s_cfg_frame_len > MAXLEN);
  cp_err_cfg_rate_low :
  cover property (@(posedge clk) disable iff (rst) enable_write && s_cfg_bit_rate < RATE_MIN);
  cp_err_cfg_rate_high :
  cover property (@(posedge clk) disable iff (rst) enable_write && s_cfg_bit_rate > RATE_MAX);
  cp_err_cfg_sync_same_limit :
  cover property (@(posedge clk) disable iff (rst) enable_write && (sync_same_fails != 0));
  cp_err_cfg_sync_inverted_limit :
  cover property (@(posedge clk) disable iff (rst) enable_write && (sync_inverted_fails != 0));
  cp_err_cfg_sync_beyond_first :
  cover property (@(posedge clk) disable iff (rst)
      enable_write && !sync_first_fails && ((sync_same_fails | sync_inverted_fails) != 0));
  cp_cfg_disable_write :
  cover property (@(posedge clk) disable iff (rst)
      write && s_cfg_channel < CHANNELS && !s_cfg_enable);

endmodule
