// Formal harness of the cfg sync-word check: usher_cfg_store with free inputs and free
// register state; at a handshake of a write to a channel in range with a legal frame length
// and bit-rate word, cfg_error is set exactly for an enabling write whose sync word fails
// the check of the specification (Configuration, Sync-word check), for any 32-bit word.
module formal_sync_check #(
    parameter CHANNELS = 1,
    parameter PHASE_W = 20,
    parameter MAXLEN = 4,
    parameter SYNC_ERRS = 2
) (
    input clk,
    input rst,
    input s_cfg_valid,
    input [3:0] s_cfg_channel,
    input s_cfg_enable,
    input [PHASE_W-1:0] s_cfg_bit_rate,
    input [4:0] s_cfg_carrier_kp,
    input [4:0] s_cfg_carrier_ki,
    input [4:0] s_cfg_carrier_kf,
    input [4:0] s_cfg_bit_kp,
    input [4:0] s_cfg_bit_ki,
    input [31:0] s_cfg_sync_word,
    input [15:0] s_cfg_frame_len,
    input cfg_apply_allowed,
    input issue_valid,
    input [3:0] issue_channel
);

  // Accepted bit-rate words (specification, Parameters: derived values)
  localparam [63:0] RATE_MIN = ((64'd1 << PHASE_W) + 64'd2500) / 64'd5000;
  localparam [63:0] RATE_MAX = ((64'd1 << PHASE_W) * 64'd8 + 64'd312) / 64'd625;

  formal_clock_toggle u_toggle (.clk(clk));

  wire s_cfg_ready;
  wire cfg_error;

  usher_cfg_store #(
      .CHANNELS (CHANNELS),
      .PHASE_W  (PHASE_W),
      .MAXLEN   (MAXLEN),
      .SYNC_ERRS(SYNC_ERRS)
  ) u_cfg_store (
      .clk              (clk),
      .rst              (rst),
      .s_cfg_valid      (s_cfg_valid),
      .s_cfg_ready      (s_cfg_ready),
      .s_cfg_channel    (s_cfg_channel),
      .s_cfg_enable     (s_cfg_enable),
      .s_cfg_bit_rate   (s_cfg_bit_rate),
      .s_cfg_carrier_kp (s_cfg_carrier_kp),
      .s_cfg_carrier_ki (s_cfg_carrier_ki),
      .s_cfg_carrier_kf (s_cfg_carrier_kf),
      .s_cfg_bit_kp     (s_cfg_bit_kp),
      .s_cfg_bit_ki     (s_cfg_bit_ki),
      .s_cfg_sync_word  (s_cfg_sync_word),
      .s_cfg_frame_len  (s_cfg_frame_len),
      .cfg_apply_allowed(cfg_apply_allowed),
      .issue_valid      (issue_valid),
      .issue_channel    (issue_channel),
      .cfg_hold         (),
      .cfg_hold_channel (),
      .cfg_hold_enable  (),
      .cfg_accepted     (),
      .apply_valid      (),
      .apply_channel    (),
      .channel_enable   (),
      .restart_flags    (),
      .cfg_error        (cfg_error),
      .bit_rate_all     (),
      .carrier_kp_all   (),
      .carrier_ki_all   (),
      .carrier_kf_all   (),
      .bit_kp_all       (),
      .bit_ki_all       (),
      .sync_word_all    (),
      .frame_len_all    ()
  );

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
        if ((distance <= SYNC_ERRS) || (distance + offset >= 32 - SYNC_ERRS)) begin
          sync_word_accepted = 1'b0;
        end
      end
    end
  endfunction

  wire cfg_handshake = s_cfg_valid && s_cfg_ready;
  wire cfg_sync_word_ok = sync_word_accepted(s_cfg_sync_word);
  wire cfg_other_fields_ok = (s_cfg_channel < CHANNELS) && (s_cfg_frame_len >= 1) &&
      (s_cfg_frame_len <= MAXLEN) && (s_cfg_bit_rate >= RATE_MIN) && (s_cfg_bit_rate <= RATE_MAX);

  // The flag is a function of the handshake and the write alone, so the property is checked
  // in every solver step from any register state: no reset and no earlier step constrain it.
  always @* begin
    if (cfg_handshake && cfg_other_fields_ok) begin
      sync_error_flag : assert (cfg_error == (s_cfg_enable && !cfg_sync_word_ok));
    end
  end

endmodule
