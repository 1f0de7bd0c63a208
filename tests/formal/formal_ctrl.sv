// Formal harness of the control path: usher_cfg_store and usher_issue connected as
// usher_demod connects them, free s_smp and s_cfg inputs (the sync word from a fixed set),
// the issue-stage reference model (tests/checkers/usher_issue_model.sv) and reference
// enables and restart flags written from the specification (Issue stage, Configuration).
module formal_ctrl #(
    parameter CHANNELS = 3,
    parameter SMP_W = 8,
    parameter PHASE_W = 20,
    parameter MAXLEN = 4,
    parameter SYNC_ERRS = 2
) (
    input clk,
    input rst,
    input s_smp_valid,
    input [3:0] s_smp_channel,
    input [SMP_W-1:0] s_smp_data,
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
    input [15:0] s_cfg_frame_len
);

  `include "usher_defs.vh"

  localparam LEN_W = ((MAXLEN > 1) ? $clog2(MAXLEN) : 1) + 1;
  // Accepted bit-rate words (specification, Parameters: derived values)
  localparam [63:0] RATE_MIN = ((64'd1 << PHASE_W) + 64'd2500) / 64'd5000;
  localparam [63:0] RATE_MAX = ((64'd1 << PHASE_W) * 64'd8 + 64'd312) / 64'd625;

  formal_clock_toggle u_toggle (.clk(clk));

  wire s_smp_ready;
  wire s_cfg_ready;
  wire cfg_hold;
  wire [3:0] cfg_hold_channel;
  wire cfg_hold_enable;
  wire cfg_accepted;
  wire cfg_apply_allowed;
  wire apply_valid;
  wire [3:0] apply_channel;
  wire [CHANNELS-1:0] channel_enable;
  wire [CHANNELS-1:0] restart_flags;
  wire cfg_error;
  wire issue_valid;
  wire [3:0] issue_channel;
  wire [SMP_W-1:0] issue_data;
  wire issue_restart;
  wire bad_channel;
  wire [PIPE_STAGES-1:0] stage_valid;
  wire [PIPE_STAGES*CHANNEL_W-1:0] stage_channel;

  usher_cfg_store #(
      .CHANNELS(CHANNELS),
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
      .cfg_hold         (cfg_hold),
      .cfg_hold_channel (cfg_hold_channel),
      .cfg_hold_enable  (cfg_hold_enable),
      .cfg_accepted     (cfg_accepted),
      .apply_valid      (apply_valid),
      .apply_channel    (apply_channel),
      .channel_enable   (channel_enable),
      .restart_flags    (restart_flags),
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

  usher_issue #(
      .CHANNELS(CHANNELS),
      .SMP_W   (SMP_W)
  ) u_issue (
      .clk              (clk),
      .rst              (rst),
      .s_smp_valid      (s_smp_valid),
      .s_smp_ready      (s_smp_ready),
      .s_smp_channel    (s_smp_channel),
      .s_smp_data       (s_smp_data),
      .channel_enable   (channel_enable),
      .restart_flags    (restart_flags),
      .cfg_hold         (cfg_hold),
      .cfg_hold_channel (cfg_hold_channel),
      .cfg_hold_enable  (cfg_hold_enable),
      .cfg_accepted     (cfg_accepted),
      .cfg_apply_allowed(cfg_apply_allowed),
      .issue_valid      (issue_valid),
      .issue_channel    (issue_channel),
      .issue_data       (issue_data),
      .issue_restart    (issue_restart),
      .bad_channel      (bad_channel),
      .stage_valid      (stage_valid),
      .stage_channel    (stage_channel)
  );

  wire model_ready;
  wire model_bad_channel;
  wire model_issue_valid;
  wire [3:0] model_issue_channel;
  wire [SMP_W-1:0] model_issue_data;
  wire model_issue_restart;
  wire model_apply_allowed;
  wire [1:0] model_skid_count;
  wire model_skid_push;
  wire model_waits_cfg;
  wire model_waits_hazard;
  wire model_dropped;

  usher_issue_model #(
      .CHANNELS(CHANNELS),
      .SMP_W   (SMP_W)
  ) u_model (
      .clk              (clk),
      .rst              (rst),
      .s_smp_valid      (s_smp_valid),
      .s_smp_channel    (s_smp_channel),
      .s_smp_data       (s_smp_data),
      .channel_enable   (channel_enable),
      .restart_flags    (restart_flags),
      .cfg_hold         (cfg_hold),
      .cfg_hold_channel (cfg_hold_channel),
      .cfg_hold_enable  (cfg_hold_enable),
      .cfg_accepted     (cfg_accepted),
      .ready            (model_ready),
      .bad_channel      (model_bad_channel),
      .issue_valid      (model_issue_valid),
      .issue_channel    (model_issue_channel),
      .issue_data       (model_issue_data),
      .issue_restart    (model_issue_restart),
      .apply_allowed    (model_apply_allowed),
      .skid_count       (model_skid_count),
      .skid_push        (model_skid_push),
      .head_waits_cfg   (model_waits_cfg),
      .head_waits_hazard(model_waits_hazard),
      .head_dropped     (model_dropped)
  );

  // History of the P1 register: history_valid[k] / channel k cycles ago (stage P(k+1) now)
  reg [PIPE_STAGES-1:1] history_valid;
  reg [3:0] history_channel[1:PIPE_STAGES-1];
  integer history_index;

  always @(posedge clk) begin
    if (rst) begin
      history_valid <= {(PIPE_STAGES - 1) {1'b0}};
    end else begin
      history_valid[1] <= issue_valid;
      for (history_index = 2; history_index < PIPE_STAGES; history_index = history_index + 1) begin
        history_valid[history_index] <= history_valid[history_index-1];
      end
    end
    history_channel[1] <= issue_channel;
    for (history_index = 2; history_index < PIPE_STAGES; history_index = history_index + 1) begin
      history_channel[history_index] <= history_channel[history_index-1];
    end
  end

  reg hazard_conflict;
  reg apply_channel_in_flight;
  reg scoreboard_differs;
  integer stage_index;

  always @* begin
    hazard_conflict = 1'b0;
    apply_channel_in_flight = issue_valid && (issue_channel == apply_channel);
    scoreboard_differs = (stage_valid[0] != issue_valid) ||
        (issue_valid && (stage_channel[3:0] != issue_channel));
    for (stage_index = 1; stage_index < PIPE_STAGES; stage_index = stage_index + 1) begin
      if (history_valid[stage_index] && (history_channel[stage_index] == issue_channel) &&
          (stage_index <= HAZARD_STAGES)) begin
        hazard_conflict = 1'b1;
      end
      if (history_valid[stage_index] && (history_channel[stage_index] == apply_channel)) begin
        apply_channel_in_flight = 1'b1;
      end
      if ((stage_valid[stage_index] != history_valid[stage_index]) ||
          (history_valid[stage_index] &&
           (stage_channel[stage_index*CHANNEL_W+:CHANNEL_W] != history_channel[stage_index]))) begin
        scoreboard_differs = 1'b1;
      end
    end
  end

  // Reference of the cfg store: the check at the handshake, the held write, and the
  // enables and restart flags that its apply leaves.
  wire cfg_handshake = s_cfg_valid && s_cfg_ready;
  wire cfg_in_range = s_cfg_channel < CHANNELS;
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
  wire cfg_sync_word_ok = sync_word_accepted(s_cfg_sync_word);
  wire cfg_settings_ok = (s_cfg_frame_len >= 1) && (s_cfg_frame_len <= MAXLEN) &&
      (s_cfg_bit_rate >= RATE_MIN) && (s_cfg_bit_rate <= RATE_MAX) && cfg_sync_word_ok;
  reg ref_hold_reg;
  reg [3:0] ref_hold_channel_reg;
  reg ref_hold_enable_reg;
  reg ref_hold_rejected_reg;
  reg [CHANNELS-1:0] ref_enable_reg;
  reg [CHANNELS-1:0] ref_restart_reg;
  reg [CHANNELS-1:0] ref_rejected_reg;
  reg first_cycle_reg;
  integer channel_index;

  always @(posedge clk) begin
    if (rst) begin
      ref_hold_reg     <= 1'b0;
      ref_enable_reg   <= {CHANNELS{1'b0}};
      ref_restart_reg  <= {CHANNELS{1'b0}};
      ref_rejected_reg <= {CHANNELS{1'b0}};
      first_cycle_reg  <= 1'b1;
    end else begin
      first_cycle_reg <= 1'b0;
      if (cfg_handshake && cfg_in_range) begin
        ref_hold_reg          <= 1'b1;
        ref_hold_channel_reg  <= s_cfg_channel;
        ref_hold_enable_reg   <= s_cfg_enable && cfg_settings_ok;
        ref_hold_rejected_reg <= s_cfg_enable && !cfg_settings_ok;
      end else if (apply_valid) begin
        ref_hold_reg <= 1'b0;
      end
      for (channel_index = 0; channel_index < CHANNELS; channel_index = channel_index + 1) begin
        if (apply_valid && (apply_channel == channel_index)) begin
          ref_enable_reg[channel_index]   <= ref_hold_enable_reg;
          ref_rejected_reg[channel_index] <= ref_hold_rejected_reg;
          ref_restart_reg[channel_index]  <= 1'b1;
        end else if (issue_valid && (issue_channel == channel_index)) begin
          ref_restart_reg[channel_index] <= 1'b0;
        end
      end
    end
  end

  reg reset_done;
  initial reset_done = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_done <= 1'b1;
  end

  always @* begin
    if (!reset_done) assume (rst);
  end

  // The sync word takes one of six fixed words, so that the solver does not prove the eight
  // popcount comparisons of the check equal to the reference in every step; the check over
  // every 32-bit word is proved by the sync-check proof (formal_sync_check.sv). Here the
  // reference function still decides the error flag and the held enable for these words:
  // two accepted, and rejected by d_1 = 1 (0x0000FFFF), by d_1 + 1 = 32 (0x55555555), by
  // d_4 = 0 (0x33333333) and only at k = 8, by d_8 = SYNC_ERRS = 2 (0x0B0B0B3B, d_1 .. d_7 =
  // 15, 16, 14, 17, 13, 14, 13).
  always @* begin
    assume ((s_cfg_sync_word == 32'h1ACFFC1D) || (s_cfg_sync_word == 32'hFE6B2840) ||
        (s_cfg_sync_word == 32'h0000FFFF) || (s_cfg_sync_word == 32'h55555555) ||
        (s_cfg_sync_word == 32'h33333333) || (s_cfg_sync_word == 32'h0B0B0B3B));
  end

  wire check = reset_done && !rst;

  // usher_issue
  iss_hazard_window :
  assert property (@(posedge clk) !check || !(issue_valid && hazard_conflict));
  iss_order_and_content :
  assert property (@(posedge clk)
      !check || ((issue_valid == model_issue_valid) && (!issue_valid ||
      ((issue_channel == model_issue_channel) && (issue_data == model_issue_data) &&
      (issue_restart == model_issue_restart)))));
  iss_ready_as_specified :
  assert property (@(posedge clk) !check || (s_smp_ready == model_ready));
  iss_ready_low_only_full :
  assert property (@(posedge clk) !check || s_smp_ready || first_cycle_reg || (model_skid_count == 2));
  iss_skid_no_overflow :
  assert property (@(posedge clk) !check || !(s_smp_valid && s_smp_ready && (model_skid_count == 2)));
  iss_bad_channel_flag :
  assert property (@(posedge clk) !check || (bad_channel == model_bad_channel));
  iss_apply_allowed :
  assert property (@(posedge clk) !check || (cfg_apply_allowed == model_apply_allowed));
  iss_scoreboard :
  assert property (@(posedge clk) !check || !scoreboard_differs);

  // usher_cfg_store
  cfg_apply_not_in_flight :
  assert property (@(posedge clk) !check || !(apply_valid && apply_channel_in_flight));
  cfg_apply_only_allowed :
  assert property (@(posedge clk) !check || !apply_valid || (cfg_hold && cfg_apply_allowed));
  cfg_ready_while_empty :
  assert property (@(posedge clk) !check || (s_cfg_ready == (!cfg_hold && !first_cycle_reg)));
  cfg_hold_as_specified :
  assert property (@(posedge clk)
      !check || ((cfg_hold == ref_hold_reg) && (!cfg_hold || ((cfg_hold_channel == ref_hold_channel_reg) &&
      (cfg_hold_enable == ref_hold_enable_reg)))));
  cfg_error_flag :
  assert property (@(posedge clk)
      !check || (cfg_error == (cfg_handshake && (!cfg_in_range || (s_cfg_enable && !cfg_settings_ok)))));
  cfg_enables :
  assert property (@(posedge clk) !check || (channel_enable == ref_enable_reg));
  cfg_rejected_left_disabled :
  assert property (@(posedge clk) !check || !(|(ref_rejected_reg & channel_enable)));
  cfg_restart_flags :
  assert property (@(posedge clk) !check || (restart_flags == ref_restart_reg));

endmodule
