// Configuration store: one-entry holding register on s_cfg with the validation of each
// write (frame length, bit rate, sync-word autocorrelation), per-channel settings, enable
// and restart flags, and the apply of a held write once the issue stage allows it.
module usher_cfg_store #(
    parameter CHANNELS  = 8,
    parameter PHASE_W   = 24,
    parameter MAXLEN    = 256,
    parameter SYNC_ERRS = 2
) (
    clk,
    rst,
    s_cfg_valid,
    s_cfg_ready,
    s_cfg_channel,
    s_cfg_enable,
    s_cfg_bit_rate,
    s_cfg_carrier_kp,
    s_cfg_carrier_ki,
    s_cfg_carrier_kf,
    s_cfg_bit_kp,
    s_cfg_bit_ki,
    s_cfg_sync_word,
    s_cfg_frame_len,
    cfg_apply_allowed,
    issue_valid,
    issue_channel,
    cfg_hold,
    cfg_hold_channel,
    cfg_hold_enable,
    cfg_accepted,
    apply_valid,
    apply_channel,
    channel_enable,
    restart_flags,
    cfg_error,
    bit_rate_all,
    carrier_kp_all,
    carrier_ki_all,
    carrier_kf_all,
    bit_kp_all,
    bit_ki_all,
    sync_word_all,
    frame_len_all
);

  `include "usher_defs.vh"
  `include "usher_popcount.vh"

  localparam WORD_IDX_W = (MAXLEN > 1) ? $clog2(MAXLEN) : 1;
  // Stored frame length: N of 1 .. MAXLEN, as the frame synchronizer takes it.
  localparam LEN_W = WORD_IDX_W + 1;

  input clk;
  input rst;
  input s_cfg_valid;
  output s_cfg_ready;
  input [CHANNEL_W-1:0] s_cfg_channel;
  input s_cfg_enable;
  input [PHASE_W-1:0] s_cfg_bit_rate;
  input [LOOP_SHIFT_W-1:0] s_cfg_carrier_kp;
  input [LOOP_SHIFT_W-1:0] s_cfg_carrier_ki;
  input [LOOP_SHIFT_W-1:0] s_cfg_carrier_kf;
  input [LOOP_SHIFT_W-1:0] s_cfg_bit_kp;
  input [LOOP_SHIFT_W-1:0] s_cfg_bit_ki;
  input [SYNC_W-1:0] s_cfg_sync_word;
  input [FRAME_LEN_W-1:0] s_cfg_frame_len;
  input cfg_apply_allowed;
  input issue_valid;
  input [CHANNEL_W-1:0] issue_channel;
  output cfg_hold;
  output [CHANNEL_W-1:0] cfg_hold_channel;
  output cfg_hold_enable;
  output cfg_accepted;
  output apply_valid;
  output [CHANNEL_W-1:0] apply_channel;
  output [CHANNELS-1:0] channel_enable;
  output [CHANNELS-1:0] restart_flags;
  output cfg_error;
  output [CHANNELS*PHASE_W-1:0] bit_rate_all;
  output [CHANNELS*LOOP_SHIFT_W-1:0] carrier_kp_all;
  output [CHANNELS*LOOP_SHIFT_W-1:0] carrier_ki_all;
  output [CHANNELS*LOOP_SHIFT_W-1:0] carrier_kf_all;
  output [CHANNELS*LOOP_SHIFT_W-1:0] bit_kp_all;
  output [CHANNELS*LOOP_SHIFT_W-1:0] bit_ki_all;
  output [CHANNELS*SYNC_W-1:0] sync_word_all;
  output [CHANNELS*LEN_W-1:0] frame_len_all;
  localparam [CHANNEL_W:0] CHANNEL_LIMIT = CHANNELS[CHANNEL_W:0];

  // Accepted bit-rate words, 1 kbit/s and 64 kbit/s rounded to the nearest word
  // (specification, Parameters: derived values). 64-bit arithmetic for PHASE_W up to 28.
  localparam [63:0] PHASE_SCALE = 64'd1 << PHASE_W;
  localparam [63:0] BIT_RATE_MIN_WIDE = (PHASE_SCALE + 64'd2500) / 64'd5000;
  localparam [63:0] BIT_RATE_MAX_WIDE = (PHASE_SCALE * 64'd8 + 64'd312) / 64'd625;
  localparam [PHASE_W-1:0] BIT_RATE_MIN = BIT_RATE_MIN_WIDE[PHASE_W-1:0];
  localparam [PHASE_W-1:0] BIT_RATE_MAX = BIT_RATE_MAX_WIDE[PHASE_W-1:0];
  localparam [FRAME_LEN_W-1:0] FRAME_LEN_MIN = 1;
  localparam [FRAME_LEN_W-1:0] FRAME_LEN_MAX = MAXLEN[FRAME_LEN_W-1:0];

  // Width of one channel's settings in the holding register and the per-channel store.
  localparam SETTINGS_W = PHASE_W + 5 * LOOP_SHIFT_W + SYNC_W + LEN_W;

  // Sync-word check: the word against itself shifted by 1 to SYNC_CHECK_OFFSETS bits, i.e.
  // its autocorrelation away from zero offset. A window k bits off holds 32 - k bits of
  // the word and k line bits, so it differs from the word in d_k to d_k + k bits; with
  // SYNC_ERRS < d_k and d_k + k < 32 - SYNC_ERRS it matches in neither polarity, so a
  // slip of the bit timing meets a miss at the next sync word and the frame close catches
  // it, and SCAN cannot lock a few bits off on the word's own pattern.
  localparam SYNC_CHECK_OFFSETS = 8;
  localparam [SYNC_ERR_W-1:0] DISTANCE_MIN_EXCLUDED = SYNC_ERRS[SYNC_ERR_W-1:0];

  wire [SYNC_CHECK_OFFSETS-1:0] sync_offset_ok;

  genvar offset;
  generate
    for (offset = 1; offset <= SYNC_CHECK_OFFSETS; offset = offset + 1) begin : g_sync_offset
      localparam [SYNC_ERR_W-1:0] DISTANCE_LIMIT_EXCLUDED = SYNC_W - SYNC_ERRS - offset;
      // The 32 - k overlapping bits, padded to 32 with zeros
      wire [SYNC_W-1:0] overlap_mismatch = {
        {offset{1'b0}}, s_cfg_sync_word[SYNC_W-1-offset:0] ^ s_cfg_sync_word[SYNC_W-1:offset]
      };
      wire [SYNC_ERR_W-1:0] overlap_distance = popcount32(overlap_mismatch);
      assign sync_offset_ok[offset-1] = (overlap_distance > DISTANCE_MIN_EXCLUDED) &&
          (overlap_distance < DISTANCE_LIMIT_EXCLUDED);
    end
  endgenerate

  // Check of the write at the handshake.
  wire cfg_channel_in_range = ({1'b0, s_cfg_channel} < CHANNEL_LIMIT);
  wire cfg_frame_len_ok = (s_cfg_frame_len >= FRAME_LEN_MIN) && (s_cfg_frame_len <= FRAME_LEN_MAX);
  wire cfg_bit_rate_ok = (s_cfg_bit_rate >= BIT_RATE_MIN) && (s_cfg_bit_rate <= BIT_RATE_MAX);
  wire cfg_sync_word_ok = &sync_offset_ok;
  wire cfg_settings_ok = cfg_frame_len_ok && cfg_bit_rate_ok && cfg_sync_word_ok;

  reg s_cfg_ready_reg;
  reg hold_valid_reg;
  reg [CHANNEL_W-1:0] hold_channel_reg;
  reg hold_enable_reg;
  reg [SETTINGS_W-1:0] hold_settings_reg;

  wire cfg_handshake = s_cfg_valid && s_cfg_ready_reg;
  wire hold_load = cfg_handshake && cfg_channel_in_range;
  // A rejected enable write is held and applies as a disable.
  wire hold_enable_next = hold_load ? (s_cfg_enable && cfg_settings_ok) : hold_enable_reg;
  wire [CHANNEL_W-1:0] hold_channel_next = hold_load ? s_cfg_channel : hold_channel_reg;
  wire apply_now = hold_valid_reg && cfg_apply_allowed;
  // The holding register is empty while s_cfg_ready is high, so a new write and the
  // apply of the held one never meet in one cycle.
  wire hold_valid_next = hold_load || (hold_valid_reg && !apply_now);
  wire s_cfg_ready_next = !hold_valid_next;

  // Only values 1 .. MAXLEN are ever stored for an enabled channel, so the truncated
  // length of a rejected write is never read.
  wire [LEN_W-1:0] cfg_frame_len_stored = s_cfg_frame_len[LEN_W-1:0];

  always @(posedge clk) begin
    if (rst) begin
      // Low after each edge with rst high; a write taken as rst rises is lost with the reset
      s_cfg_ready_reg  <= 1'b0;
      hold_valid_reg   <= 1'b0;
      hold_channel_reg <= {CHANNEL_W{1'b0}};
      hold_enable_reg  <= 1'b0;
    end else begin
      s_cfg_ready_reg  <= s_cfg_ready_next;
      hold_valid_reg   <= hold_valid_next;
      hold_channel_reg <= hold_channel_next;
      hold_enable_reg  <= hold_enable_next;
    end
  end

  // Held settings: datapath values, clocked only at an accepted handshake.
  wire hold_clk;

  usher_clock_gate u_hold_gate (
      .clk        (clk),
      .enable     (hold_load),
      .test_enable(GATE_TEST_OFF),
      .gated_clk  (hold_clk)
  );

  always @(posedge hold_clk) begin
    hold_settings_reg <= {
      s_cfg_bit_rate,
      s_cfg_carrier_kp,
      s_cfg_carrier_ki,
      s_cfg_carrier_kf,
      s_cfg_bit_kp,
      s_cfg_bit_ki,
      s_cfg_sync_word,
      cfg_frame_len_stored
    };
  end

  // Per-channel state. Settings are read only while the channel is enabled, so they
  // carry no reset; enable and restart flags are control state.
  genvar channel_index;
  generate
    for (
        channel_index = 0; channel_index < CHANNELS; channel_index = channel_index + 1
    ) begin : g_channel

      localparam [CHANNEL_W-1:0] CHANNEL_NUMBER = channel_index;

      wire channel_apply = apply_now && (hold_channel_reg == CHANNEL_NUMBER);
      // The restart sample clears the flag while it sits in the P1 register, the cycle
      // after it issued; that is also the cycle after the apply for a sample that issues
      // in the apply cycle. The apply waits until the channel has no sample in P1..P9, so
      // a set and a clear of one channel never meet.
      wire channel_restart_taken = issue_valid && (issue_channel == CHANNEL_NUMBER);

      reg enable_reg;
      reg restart_reg;
      reg [SETTINGS_W-1:0] settings_reg;

      wire enable_next = channel_apply ? hold_enable_reg : enable_reg;
      wire restart_next = channel_apply || (restart_reg && !channel_restart_taken);

      always @(posedge clk) begin
        if (rst) begin
          enable_reg  <= 1'b0;
          restart_reg <= 1'b0;
        end else begin
          enable_reg  <= enable_next;
          restart_reg <= restart_next;
        end
      end

      wire settings_clk;

      usher_clock_gate u_settings_gate (
          .clk        (clk),
          .enable     (channel_apply),
          .test_enable(GATE_TEST_OFF),
          .gated_clk  (settings_clk)
      );

      always @(posedge settings_clk) begin
        settings_reg <= hold_settings_reg;
      end

      assign channel_enable[channel_index] = enable_reg;
      assign restart_flags[channel_index] = restart_reg;
      assign {
        bit_rate_all[channel_index*PHASE_W+:PHASE_W],
        carrier_kp_all[channel_index*LOOP_SHIFT_W+:LOOP_SHIFT_W],
        carrier_ki_all[channel_index*LOOP_SHIFT_W+:LOOP_SHIFT_W],
        carrier_kf_all[channel_index*LOOP_SHIFT_W+:LOOP_SHIFT_W],
        bit_kp_all[channel_index*LOOP_SHIFT_W+:LOOP_SHIFT_W],
        bit_ki_all[channel_index*LOOP_SHIFT_W+:LOOP_SHIFT_W],
        sync_word_all[channel_index*SYNC_W+:SYNC_W],
        frame_len_all[channel_index*LEN_W+:LEN_W]
      } = settings_reg;

    end
  endgenerate

  assign s_cfg_ready = s_cfg_ready_reg;
  assign cfg_hold = hold_valid_reg;
  assign cfg_hold_channel = hold_channel_reg;
  // The issue stage passes a head behind the held write in the apply cycle with this enable
  assign cfg_hold_enable = hold_enable_reg;
  assign cfg_accepted = cfg_handshake;
  assign apply_valid = apply_now;
  assign apply_channel = hold_channel_reg;
  assign cfg_error = cfg_handshake && (!cfg_channel_in_range || (s_cfg_enable && !cfg_settings_ok));

endmodule
