// Bound checker of usher_cfg_store against reference enables, restart flags and a reference
// holding register written from the specification (Configuration), Verilator only: the
// concurrent twins of the cfg-store properties of the formal proof of the control path.
// A rejected write is held, applies as a disable and leaves its channel disabled; the held
// enable that the issue stage passes a head with (cfg_hold_enable) is the checked one.
module usher_cfg_store_ref_checker #(
    parameter integer CHANNELS  = 8,
    parameter integer PHASE_W   = 24,
    parameter integer MAXLEN    = 256,
    parameter integer SYNC_ERRS = 2
) (
    input wire                clk,
    input wire                rst,
    input wire                s_cfg_valid,
    input wire                s_cfg_ready,
    input wire [         3:0] s_cfg_channel,
    input wire                s_cfg_enable,
    input wire [ PHASE_W-1:0] s_cfg_bit_rate,
    input wire [        31:0] s_cfg_sync_word,
    input wire [        15:0] s_cfg_frame_len,
    input wire                issue_valid,
    input wire [         3:0] issue_channel,
    input wire                cfg_hold,
    input wire [         3:0] cfg_hold_channel,
    input wire                cfg_hold_enable,
    input wire                apply_valid,
    input wire [         3:0] apply_channel,
    input wire [CHANNELS-1:0] channel_enable,
    input wire [CHANNELS-1:0] restart_flags,
    input wire                cfg_error
);

  localparam [63:0] RATE_MIN = ((64'd1 << PHASE_W) + 64'd2500) / 64'd5000;
  localparam [63:0] RATE_MAX = ((64'd1 << PHASE_W) * 64'd8 + 64'd312) / 64'd625;

  wire handshake = s_cfg_valid && s_cfg_ready;
  wire in_range = s_cfg_channel < CHANNELS;
  // Sync-word check: with d_k = popcount(S[31-k:0] xor S[31:k]), counted bit by bit, a word
  // is accepted only if SYNC_ERRS < d_k and d_k + k < 32 - SYNC_ERRS for every k = 1 .. 8
  function automatic sync_word_accepted(input [31:0] word);
    integer offset;
    integer bit_index;
    integer distance;
    begin
      sync_word_accepted = 1'b1;
      for (offset = 1; offset <= 8; offset = offset + 1) begin
        distance = 0;
        for (bit_index = 0; bit_index < 32 - offset; bit_index = bit_index + 1) begin
          distance = distance + (word[bit_index] ^ word[bit_index+offset]);
        end
        if (distance <= SYNC_ERRS || distance + offset >= 32 - SYNC_ERRS) begin
          sync_word_accepted = 1'b0;
        end
      end
    end
  endfunction
  wire sync_word_ok = sync_word_accepted(s_cfg_sync_word);
  wire settings_ok = s_cfg_frame_len >= 1 && s_cfg_frame_len <= MAXLEN &&
      s_cfg_bit_rate >= RATE_MIN && s_cfg_bit_rate <= RATE_MAX && sync_word_ok;

  reg seen_reset;
  initial seen_reset = 1'b0;
  reg first_cycle;
  reg ref_hold;
  reg [3:0] ref_hold_channel;
  reg ref_hold_enable;
  reg ref_hold_rejected;
  reg [CHANNELS-1:0] ref_enable;
  reg [CHANNELS-1:0] ref_restart;
  reg [CHANNELS-1:0] ref_rejected;
  integer channel_index;

  always @(posedge clk) begin
    if (rst) begin
      seen_reset   <= 1'b1;
      first_cycle  <= 1'b1;
      ref_hold     <= 1'b0;
      ref_enable   <= {CHANNELS{1'b0}};
      ref_restart  <= {CHANNELS{1'b0}};
      ref_rejected <= {CHANNELS{1'b0}};
    end else begin
      first_cycle <= 1'b0;
      if (handshake && in_range) begin
        ref_hold          <= 1'b1;
        ref_hold_channel  <= s_cfg_channel;
        ref_hold_enable   <= s_cfg_enable && settings_ok;
        ref_hold_rejected <= s_cfg_enable && !settings_ok;
      end else if (apply_valid) begin
        ref_hold <= 1'b0;
      end
      for (channel_index = 0; channel_index < CHANNELS; channel_index = channel_index + 1) begin
        if (apply_valid && apply_channel == channel_index) begin
          ref_enable[channel_index]   <= ref_hold_enable;
          ref_rejected[channel_index] <= ref_hold_rejected;
          ref_restart[channel_index]  <= 1'b1;
        end else if (issue_valid && issue_channel == channel_index) begin
          ref_restart[channel_index] <= 1'b0;
        end
      end
    end
  end

  wire active = seen_reset && !rst;

  a_cfg_ready_while_empty :
  assert property (@(posedge clk) disable iff (!active) s_cfg_ready == (!cfg_hold && !first_cycle))
  else
    $error("usher_cfg_store_ref_checker: s_cfg_ready %0d with cfg_hold %0d", s_cfg_ready, cfg_hold);

  a_cfg_hold_as_specified :
  assert property (@(posedge clk) disable iff (!active)
      cfg_hold == ref_hold && (!cfg_hold || (cfg_hold_channel == ref_hold_channel &&
      cfg_hold_enable == ref_hold_enable)))
  else $error("usher_cfg_store_ref_checker: holding register differs from the reference");

  a_cfg_error_flag :
  assert property (@(posedge clk) disable iff (!active)
      cfg_error == (handshake && (!in_range || (s_cfg_enable && !settings_ok))))
  else $error("usher_cfg_store_ref_checker: cfg_error %0d at a write that is not so", cfg_error);

  a_cfg_apply_only_held :
  assert property (@(posedge clk) disable iff (!active) apply_valid |-> cfg_hold)
  else $error("usher_cfg_store_ref_checker: apply without a held write");

  a_cfg_enables :
  assert property (@(posedge clk) disable iff (!active) channel_enable == ref_enable)
  else $error("usher_cfg_store_ref_checker: enables %b, reference %b", channel_enable, ref_enable);

  a_cfg_rejected_left_disabled :
  assert property (@(posedge clk) disable iff (!active) (ref_rejected & channel_enable) == 0)
  else
    $error("usher_cfg_store_ref_checker: a channel enabled by a rejected write (%b)", ref_rejected);

  a_cfg_restart_flags :
  assert property (@(posedge clk) disable iff (!active) restart_flags == ref_restart)
  else
    $error(
        "usher_cfg_store_ref_checker: restart flags %b, reference %b", restart_flags, ref_restart
    );

endmodule
