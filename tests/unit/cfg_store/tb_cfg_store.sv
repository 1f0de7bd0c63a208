// Unit test of usher_cfg_store against a reference written from the specification
// (Configuration; Errors and reset): validation table at its edges, holding register and
// registered s_cfg_ready, the checked enable of the held write, the sync-word check at offsets
// 1 .. 8 (both limits, at and next to each), deferred apply, per-channel settings, enables and
// restart flags (also for a sample in P1 right after the apply), reset in operation. Runs
// in Verilator and Icarus.
`timescale 1ns / 1ps
module tb_cfg_store;

  parameter integer CHANNELS = 8;
  parameter integer PHASE_W = 24;
  parameter integer MAXLEN = 256;
  parameter integer SYNC_ERRS = 2;

  localparam BENCH_NAME = "tb_cfg_store";
  localparam integer LEN_W = ((MAXLEN > 1) ? $clog2(MAXLEN) : 1) + 1;
  localparam integer PIPE_DEPTH = 9;
  localparam integer RANDOM_CYCLES = 20000;
  localparam integer WATCHDOG_CYCLES = 200000;
  localparam integer MAX_REPORTS = 20;
  // Offsets of the sync-word check (Configuration, sync-word check)
  localparam integer SYNC_CHECK_OFFSETS = 8;

  wire clk;
  reg  rst;

  `include "tb_cfg_port.svh"
  reg cfg_apply_allowed;
  reg issue_valid;
  reg [3:0] issue_channel;

  wire cfg_hold;
  wire [3:0] cfg_hold_channel;
  wire cfg_hold_enable;
  wire cfg_accepted;
  wire apply_valid;
  wire [3:0] apply_channel;
  wire [CHANNELS-1:0] channel_enable;
  wire [CHANNELS-1:0] restart_flags;
  wire cfg_error;
  wire [CHANNELS*PHASE_W-1:0] bit_rate_all;
  wire [CHANNELS*5-1:0] carrier_kp_all;
  wire [CHANNELS*5-1:0] carrier_ki_all;
  wire [CHANNELS*5-1:0] carrier_kf_all;
  wire [CHANNELS*5-1:0] bit_kp_all;
  wire [CHANNELS*5-1:0] bit_ki_all;
  wire [CHANNELS*32-1:0] sync_word_all;
  wire [CHANNELS*LEN_W-1:0] frame_len_all;

  tb_clock #(.WATCHDOG_CYCLES(WATCHDOG_CYCLES)) u_clock (.clk(clk));

  usher_cfg_store #(
      .CHANNELS (CHANNELS),
      .PHASE_W  (PHASE_W),
      .MAXLEN   (MAXLEN),
      .SYNC_ERRS(SYNC_ERRS)
  ) dut (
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
      .bit_rate_all     (bit_rate_all),
      .carrier_kp_all   (carrier_kp_all),
      .carrier_ki_all   (carrier_ki_all),
      .carrier_kf_all   (carrier_kf_all),
      .bit_kp_all       (bit_kp_all),
      .bit_ki_all       (bit_ki_all),
      .sync_word_all    (sync_word_all),
      .frame_len_all    (frame_len_all)
  );

  // Accepted bit-rate range (specification, Parameters), from PHASE_W alone
  reg [63:0] bit_rate_min;
  reg [63:0] bit_rate_max;

  integer error_count;
  integer cycle_count;
  integer seed;
  reg [8*16-1:0] case_name;
  reg strict_reset_ready;
  reg strict_accepted_bad;
  integer accepted_bad_mismatches;
  integer reset_ready_errors;

  // Source: write queue of the directed table, or random writes
  localparam integer QUEUE_MAX = 512;
  integer queue_length;
  integer queue_index;
  reg [3:0] queue_channel[0:QUEUE_MAX-1];
  reg queue_enable[0:QUEUE_MAX-1];
  reg [PHASE_W-1:0] queue_bit_rate[0:QUEUE_MAX-1];
  reg [15:0] queue_frame_len[0:QUEUE_MAX-1];
  // The entry's sync word, or none given: an accepted word is drawn when it is presented
  reg queue_sync_given[0:QUEUE_MAX-1];
  reg [31:0] queue_sync_word[0:QUEUE_MAX-1];
  reg random_source;
  integer gap_left;
  integer hold_age;
  integer allow_per_mille;
  integer issue_per_mille;
  reg cfg_fired;

  // Reference model
  reg model_live;
  reg first_after_reset;
  reg model_hold;
  reg [3:0] model_hold_channel;
  reg model_hold_enable;
  reg [PHASE_W-1:0] model_hold_bit_rate;
  reg [4:0] model_hold_shift[0:4];
  reg [31:0] model_hold_sync;
  reg [15:0] model_hold_frame_len;
  reg [CHANNELS-1:0] model_enable;
  reg [CHANNELS-1:0] model_restart;
  reg [CHANNELS-1:0] model_known;
  reg [PHASE_W-1:0] model_bit_rate[0:CHANNELS-1];
  reg [4:0] model_carrier_kp[0:CHANNELS-1];
  reg [4:0] model_carrier_ki[0:CHANNELS-1];
  reg [4:0] model_carrier_kf[0:CHANNELS-1];
  reg [4:0] model_bit_kp[0:CHANNELS-1];
  reg [4:0] model_bit_ki[0:CHANNELS-1];
  reg [31:0] model_sync[0:CHANNELS-1];
  reg [15:0] model_frame_len[0:CHANNELS-1];
  reg [PIPE_DEPTH:1] flight_valid;
  reg [3:0] flight_channel[1:PIPE_DEPTH];
  integer error_pending_count;
  integer error_pending_cycle[0:3];
  integer apply_pending_count;
  integer apply_pending_cycle[0:3];
  reg [3:0] apply_pending_channel[0:3];

  // Coverage counters
  integer rejected_writes;
  integer sync_rejected_writes;
  // Sync words rejected at the same-polarity limit (d_k <= SYNC_ERRS) at some k, at the
  // inverted limit (d_k + k >= 32 - SYNC_ERRS) at some k, and with k = 1 passed
  integer sync_same_rejected;
  integer sync_inverted_rejected;
  integer sync_beyond_first_rejected;
  integer bad_channel_writes;
  integer enable_applies;
  integer disable_applies;
  integer deferred_cycles;
  integer restart_clears;
  integer apply_cycle_issues;
  // The apply of the last edge enabled this channel (for the source's next sample)
  reg applied_enable_valid;
  reg [3:0] applied_channel;
  integer resets_in_operation;
  integer ready_glitches;

  `include "tb_report.svh"
  `include "tb_random.svh"
  `include "tb_cycles.svh"

  task automatic report_error(input string what);
    report_failure($sformatf(
                   "ERROR tb_cfg_store CHANNELS=%0d cycle %0d: %0s", CHANNELS, cycle_count, what));
  endtask

  // ---------------------------------------------------------------------------------
  // Sources on the falling edge: s_cfg writes, apply permission, issued samples
  // ---------------------------------------------------------------------------------
  // d_k of a sync word (Configuration, sync-word check), counted bit by bit: the positions
  // i = 0 .. 31 - k where bit i differs from bit i + k (d_1 counts the transitions)
  function automatic integer sync_distance(input [31:0] word, input integer offset);
    integer bit_index;
    begin
      sync_distance = 0;
      for (bit_index = 0; bit_index < 32 - offset; bit_index = bit_index + 1) begin
        if (word[bit_index] != word[bit_index+offset]) sync_distance = sync_distance + 1;
      end
    end
  endfunction

  // A word with exactly count transitions (0 .. 31) at random positions, random first bit
  function automatic [31:0] sync_word_with(input integer count);
    reg [30:0] change;
    integer position[0:30];
    integer pick;
    integer swap;
    integer index;
    begin
      for (index = 0; index < 31; index = index + 1) position[index] = index;
      change = 31'd0;
      for (index = 0; index < count; index = index + 1) begin
        pick = index + rand_below(31 - index);
        swap = position[index];
        position[index] = position[pick];
        position[pick] = swap;
        change[position[index]] = 1'b1;
      end
      sync_word_with[31] = rand_below(2);
      for (index = 30; index >= 0; index = index - 1) begin
        sync_word_with[index] = sync_word_with[index+1] ^ change[index];
      end
    end
  endfunction

  // A word near a limit at one offset k (1 .. 8): periodic with period k (d_k = flips) or
  // anti-periodic (d_k = 32 - k - flips), then flips (0 .. 2k) distinct bits among the k
  // lowest and the k highest flipped, each of which changes d_k by exactly one
  function automatic [31:0] sync_word_near(input integer offset, input inverted,
                                           input integer flips);
    reg [31:0] word;
    integer position[0:15];
    integer pick;
    integer swap;
    integer index;
    begin
      for (index = 0; index < 32; index = index + 1) begin
        if (index < offset) word[index] = rand_below(2);
        else word[index] = word[index-offset] ^ inverted;
      end
      for (index = 0; index < 2 * offset; index = index + 1) begin
        position[index] = (index < offset) ? index : 32 - 2 * offset + index;
      end
      for (index = 0; index < flips; index = index + 1) begin
        pick = index + rand_below(2 * offset - index);
        swap = position[index];
        position[index] = position[pick];
        position[pick] = swap;
        word[position[index]] = !word[position[index]];
      end
      sync_word_near = word;
    end
  endfunction

  // The check at one limit: some k = 1 .. 8 with d_k <= SYNC_ERRS (same polarity) or
  // with d_k + k >= 32 - SYNC_ERRS (inverted); first_only looks at k = 1 alone
  function automatic sync_word_fails(input [31:0] word, input inverted, input first_only);
    integer offset;
    integer distance;
    begin
      sync_word_fails = 1'b0;
      for (offset = 1; offset <= (first_only ? 1 : SYNC_CHECK_OFFSETS); offset = offset + 1) begin
        distance = sync_distance(word, offset);
        if (inverted ? (distance + offset >= 32 - SYNC_ERRS) : (distance <= SYNC_ERRS)) begin
          sync_word_fails = 1'b1;
        end
      end
    end
  endfunction

  // The check accepts a word only if SYNC_ERRS < d_k and d_k + k < 32 - SYNC_ERRS for every
  // k = 1 .. 8
  function automatic sync_word_accepted(input [31:0] word);
    begin
      sync_word_accepted = !sync_word_fails(word, 1'b0, 1'b0) && !sync_word_fails(word, 1'b1, 1'b0);
    end
  endfunction

  // The same verdict from typed-in distances {d_1, .., d_8}
  function automatic distances_accepted(input [63:0] distances);
    integer offset;
    integer distance;
    begin
      distances_accepted = 1'b1;
      for (offset = 1; offset <= SYNC_CHECK_OFFSETS; offset = offset + 1) begin
        distance = distances[(SYNC_CHECK_OFFSETS-offset)*8+:8];
        if (distance <= SYNC_ERRS || distance + offset >= 32 - SYNC_ERRS) begin
          distances_accepted = 1'b0;
        end
      end
    end
  endfunction

  // A uniform word that the check accepts (at SYNC_ERRS = 7 about 84 % do)
  function automatic [31:0] accepted_sync_word(input integer unused);
    integer guard;
    reg accepted;
    begin
      accepted_sync_word = rand32(0);
      accepted = sync_word_accepted(accepted_sync_word);
      for (guard = 0; guard < 1000 && !accepted; guard = guard + 1) begin
        accepted_sync_word = rand32(0);
        accepted = sync_word_accepted(accepted_sync_word);
      end
    end
  endfunction

  // Random traffic: one write in six at or next to a limit at a random offset (d_k or
  // 32 - k - d_k of SYNC_ERRS - 1 .. SYNC_ERRS + 1), the others uniform
  function automatic [31:0] random_sync_word(input integer unused);
    integer offset;
    integer flips;
    begin
      if (rand_below(6) == 0) begin
        offset = 1 + rand_below(SYNC_CHECK_OFFSETS);
        flips = SYNC_ERRS - 1 + rand_below(3);
        flips = (flips < 0) ? 0 : ((flips > 2 * offset) ? 2 * offset : flips);
        random_sync_word = sync_word_near(offset, rand_below(2), flips);
      end else begin
        random_sync_word = rand32(0);
      end
    end
  endfunction

  task automatic present_write(input [3:0] channel, input enable, input [PHASE_W-1:0] bit_rate,
                               input [15:0] frame_len, input [31:0] sync_word);
    begin
      s_cfg_valid = 1'b1;
      s_cfg_channel = channel;
      s_cfg_enable = enable;
      s_cfg_bit_rate = bit_rate;
      s_cfg_frame_len = frame_len;
      s_cfg_carrier_kp = rand_below(32);
      s_cfg_carrier_ki = rand_below(32);
      s_cfg_carrier_kf = rand_below(32);
      s_cfg_bit_kp = rand_below(32);
      s_cfg_bit_ki = rand_below(32);
      s_cfg_sync_word = sync_word;
    end
  endtask

  function automatic [PHASE_W-1:0] random_bit_rate(input integer unused);
    integer draw;
    begin
      draw = rand_below(6);
      case (draw)
        0: random_bit_rate = bit_rate_min - 1;
        1: random_bit_rate = bit_rate_max + 1;
        2: random_bit_rate = rand32(0);
        default: random_bit_rate = bit_rate_min + (rand32(0) % (bit_rate_max - bit_rate_min + 1));
      endcase
    end
  endfunction

  function automatic [15:0] random_frame_len(input integer unused);
    integer draw;
    begin
      draw = rand_below(8);
      case (draw)
        0: random_frame_len = 16'd0;
        1: random_frame_len = MAXLEN + 1;
        2: random_frame_len = rand32(0);
        default: random_frame_len = 1 + rand_below(MAXLEN);
      endcase
    end
  endfunction

  function automatic held_in_flight(input [3:0] channel, input include_now);
    integer stage;
    begin
      held_in_flight = include_now && issue_valid && issue_channel == channel;
      for (stage = 1; stage < PIPE_DEPTH; stage = stage + 1) begin
        if (flight_valid[stage] && flight_channel[stage] == channel) held_in_flight = 1'b1;
      end
    end
  endfunction

  always @(negedge clk) begin : source
    reg ready_before;
    reg [3:0] channel_draw;
    if (rst) begin
      s_cfg_valid = 1'b0;
      issue_valid = 1'b0;
      cfg_apply_allowed = 1'b0;
      gap_left = 0;
    end else begin
      ready_before = s_cfg_ready;
      if (!s_cfg_valid || cfg_fired) begin
        s_cfg_valid = 1'b0;
        if (gap_left > 0) begin
          gap_left = gap_left - 1;
        end else if (random_source) begin
          if (CHANNELS < 16 && rand_below(12) == 0) begin
            channel_draw = CHANNELS + rand_below(16 - CHANNELS);
          end else begin
            channel_draw = rand_below(CHANNELS);
          end
          present_write(channel_draw, rand_below(10) < 8, random_bit_rate(0), random_frame_len(0),
                        random_sync_word(0));
          gap_left = rand_below(12);
        end else if (queue_index < queue_length) begin
          present_write(
              queue_channel[queue_index], queue_enable[queue_index], queue_bit_rate[queue_index],
              queue_frame_len[queue_index],
              queue_sync_given[queue_index] ? queue_sync_word[queue_index] : accepted_sync_word(0));
          queue_index = queue_index + 1;
          gap_left = rand_below(4);
        end
      end
      // Issued samples: enabled channels only, never the held channel inside its window
      // (as in the issue stage, at most the two samples accepted before a held write of
      // the channel still issue, early in the hold)
      hold_age = model_hold ? hold_age + 1 : 0;
      issue_valid = 1'b0;
      if (rand_below(1000) < issue_per_mille) begin
        issue_channel = rand_below(CHANNELS);
        issue_valid   = model_enable[issue_channel];
        if (model_hold && issue_channel == model_hold_channel && hold_age > 2) begin
          issue_valid = 1'b0;
        end
      end
      // A head behind the held write goes on in the cycle the write applies (Issue stage,
      // rule 1), so its channel's sample may sit in P1 in the very next cycle
      if (applied_enable_valid && !issue_valid && rand_below(2) == 0) begin
        issue_valid = 1'b1;
        issue_channel = applied_channel;
        apply_cycle_issues = apply_cycle_issues + 1;
      end
      applied_enable_valid = 1'b0;
      // Apply permission only when the held channel has nothing in P1..P9
      cfg_apply_allowed = (rand_below(1000) < allow_per_mille);
      if (model_hold && (held_in_flight(model_hold_channel, 1'b1))) begin
        cfg_apply_allowed = 1'b0;
      end
      if (cfg_apply_allowed && issue_valid && model_hold && issue_channel == model_hold_channel) begin
        cfg_apply_allowed = 1'b0;
      end
      if (model_hold && !cfg_apply_allowed) begin
        deferred_cycles = deferred_cycles + 1;
      end
      // s_cfg_ready is registered: the new inputs of this cycle must not move it
      #1;
      if (model_live && s_cfg_ready !== ready_before) begin
        ready_glitches = ready_glitches + 1;
        report_error("s_cfg_ready moved with the inputs between clock edges");
      end
    end
  end

  // ---------------------------------------------------------------------------------
  // Reference model, checked every cycle
  // ---------------------------------------------------------------------------------
  task automatic check_outputs;
    integer channel_index;
    begin
      if (cfg_hold !== model_hold) begin
        report_error("cfg_hold differs from the reference");
      end else if (model_hold && cfg_hold_channel !== model_hold_channel) begin
        report_error("cfg_hold_channel differs from the reference");
      end else if (model_hold && cfg_hold_enable !== model_hold_enable) begin
        report_error("cfg_hold_enable differs from the checked enable of the held write");
      end
      if (channel_enable !== model_enable) begin
        report_error("channel_enable differs from the reference");
      end
      if (restart_flags !== model_restart) begin
        report_error("restart_flags differ from the reference");
      end
      for (channel_index = 0; channel_index < CHANNELS; channel_index = channel_index + 1) begin
        if (model_known[channel_index]) begin
          if (bit_rate_all[channel_index*PHASE_W+:PHASE_W] !== model_bit_rate[channel_index]
              || carrier_kp_all[channel_index*5+:5] !== model_carrier_kp[channel_index]
              || carrier_ki_all[channel_index*5+:5] !== model_carrier_ki[channel_index]
              || carrier_kf_all[channel_index*5+:5] !== model_carrier_kf[channel_index]
              || bit_kp_all[channel_index*5+:5] !== model_bit_kp[channel_index]
              || bit_ki_all[channel_index*5+:5] !== model_bit_ki[channel_index]
              || sync_word_all[channel_index*32+:32] !== model_sync[channel_index]
              || frame_len_all[channel_index*LEN_W+:LEN_W] !== model_frame_len[channel_index][LEN_W-1:0]) begin
            report_error("settings of an enabled channel differ from its last applied write");
          end
        end
      end
    end
  endtask

  always @(posedge clk) begin : reference
    integer stage;
    integer entry;
    reg valid_settings;
    reg apply_now;
    reg first_fails;
    cycle_count = cycle_count + 1;
    cfg_fired   = s_cfg_valid && s_cfg_ready;
    if (rst) begin
      model_live = 1'b1;
      first_after_reset = 1'b1;
      model_hold = 1'b0;
      model_enable = {CHANNELS{1'b0}};
      model_restart = {CHANNELS{1'b0}};
      model_known = {CHANNELS{1'b0}};
      flight_valid = {PIPE_DEPTH{1'b0}};
      error_pending_count = 0;
      apply_pending_count = 0;
      applied_enable_valid = 1'b0;
      cfg_fired = 1'b0;
    end else if (model_live) begin
      check_outputs;
      // s_cfg_ready: high exactly while the holding register is empty; the first cycle
      // after a reset edge is compared by the reset_ready case only
      if (s_cfg_ready !== !model_hold) begin
        if (first_after_reset) begin
          reset_ready_errors = reset_ready_errors + 1;
          if (strict_reset_ready) begin
            report_error("s_cfg_ready low in the first cycle after reset, holding register empty");
          end
        end else begin
          report_error("s_cfg_ready is not the empty holding register");
        end
      end
      first_after_reset = 1'b0;
      // cfg_accepted is the s_cfg handshake (Unit interfaces); for a dropped write of a
      // channel >= CHANNELS the mismatch is counted here and failed by the accepted_bad case
      if (cfg_accepted !== (s_cfg_valid && s_cfg_ready)) begin
        if (s_cfg_valid && s_cfg_ready && s_cfg_channel >= CHANNELS && cfg_accepted === 1'b0) begin
          accepted_bad_mismatches = accepted_bad_mismatches + 1;
          if (strict_accepted_bad) begin
            report_error("cfg_accepted low at the handshake of a write of a bad channel");
          end
        end else begin
          report_error("cfg_accepted is not the s_cfg handshake");
        end
      end
      // Apply of the held write (in this cycle: hold and allowed)
      apply_now = model_hold && cfg_apply_allowed;
      if (apply_now) begin
        apply_pending_cycle[apply_pending_count] = cycle_count;
        apply_pending_channel[apply_pending_count] = model_hold_channel;
        apply_pending_count = apply_pending_count + 1;
      end
      // Pulses: apply_valid and cfg_error, in the cycle of their cause or the next
      if (apply_valid === 1'b1) begin
        if (apply_pending_count == 0) begin
          report_error("apply_valid without an allowed apply");
        end else begin
          if (apply_channel !== apply_pending_channel[0]) begin
            report_error("apply_channel differs from the held channel");
          end
          for (entry = 0; entry < 3; entry = entry + 1) begin
            apply_pending_cycle[entry]   = apply_pending_cycle[entry+1];
            apply_pending_channel[entry] = apply_pending_channel[entry+1];
          end
          apply_pending_count = apply_pending_count - 1;
        end
      end else if (apply_valid !== 1'b0) begin
        report_error("apply_valid unknown");
      end
      if (apply_pending_count > 0 && cycle_count - apply_pending_cycle[0] >= 1) begin
        report_error("allowed apply without an apply_valid pulse");
        apply_pending_count = 0;
      end
      // Write accepted this cycle
      if (s_cfg_valid && s_cfg_ready) begin
        valid_settings = s_cfg_frame_len >= 1 && s_cfg_frame_len <= MAXLEN
                         && s_cfg_bit_rate >= bit_rate_min && s_cfg_bit_rate <= bit_rate_max
                         && sync_word_accepted(s_cfg_sync_word);
        if (s_cfg_channel >= CHANNELS) begin
          bad_channel_writes = bad_channel_writes + 1;
          error_pending_cycle[error_pending_count] = cycle_count;
          error_pending_count = error_pending_count + 1;
        end else begin
          if (s_cfg_enable && !valid_settings) begin
            rejected_writes = rejected_writes + 1;
            if (!sync_word_accepted(s_cfg_sync_word)) begin
              sync_rejected_writes = sync_rejected_writes + 1;
              if (sync_word_fails(s_cfg_sync_word, 1'b0, 1'b0)) begin
                sync_same_rejected = sync_same_rejected + 1;
              end
              if (sync_word_fails(s_cfg_sync_word, 1'b1, 1'b0)) begin
                sync_inverted_rejected = sync_inverted_rejected + 1;
              end
              first_fails = sync_word_fails(s_cfg_sync_word, 1'b0, 1'b1) ||
                  sync_word_fails(s_cfg_sync_word, 1'b1, 1'b1);
              if (!first_fails) sync_beyond_first_rejected = sync_beyond_first_rejected + 1;
            end
            error_pending_cycle[error_pending_count] = cycle_count;
            error_pending_count = error_pending_count + 1;
          end
          model_hold = 1'b1;
          model_hold_channel = s_cfg_channel;
          model_hold_enable = s_cfg_enable && valid_settings;
          model_hold_bit_rate = s_cfg_bit_rate;
          model_hold_shift[0] = s_cfg_carrier_kp;
          model_hold_shift[1] = s_cfg_carrier_ki;
          model_hold_shift[2] = s_cfg_bit_kp;
          model_hold_shift[3] = s_cfg_bit_ki;
          model_hold_shift[4] = s_cfg_carrier_kf;
          model_hold_sync = s_cfg_sync_word;
          model_hold_frame_len = s_cfg_frame_len;
        end
      end
      if (cfg_error === 1'b1) begin
        if (error_pending_count == 0) begin
          report_error("cfg_error without a bad channel or rejected write");
        end else begin
          for (entry = 0; entry < 3; entry = entry + 1) begin
            error_pending_cycle[entry] = error_pending_cycle[entry+1];
          end
          error_pending_count = error_pending_count - 1;
        end
      end else if (cfg_error !== 1'b0) begin
        report_error("cfg_error unknown");
      end
      if (error_pending_count > 0 && cycle_count - error_pending_cycle[0] >= 1) begin
        report_error("bad channel or rejected write without a cfg_error pulse");
        error_pending_count = 0;
      end
      // State after the edge: restart cleared by the channel's first issued sample, then
      // the apply writes its channel
      if (issue_valid && issue_channel < CHANNELS) begin
        if (model_restart[issue_channel]) begin
          restart_clears = restart_clears + 1;
        end
        model_restart[issue_channel] = 1'b0;
      end
      applied_enable_valid = 1'b0;
      if (apply_now) begin
        model_enable[model_hold_channel] = model_hold_enable;
        model_restart[model_hold_channel] = 1'b1;
        model_known[model_hold_channel] = model_hold_enable;
        applied_enable_valid = model_hold_enable;
        applied_channel = model_hold_channel;
        if (model_hold_enable) begin
          enable_applies = enable_applies + 1;
          model_bit_rate[model_hold_channel] = model_hold_bit_rate;
          model_carrier_kp[model_hold_channel] = model_hold_shift[0];
          model_carrier_ki[model_hold_channel] = model_hold_shift[1];
          model_bit_kp[model_hold_channel] = model_hold_shift[2];
          model_bit_ki[model_hold_channel] = model_hold_shift[3];
          model_carrier_kf[model_hold_channel] = model_hold_shift[4];
          model_sync[model_hold_channel] = model_hold_sync;
          model_frame_len[model_hold_channel] = model_hold_frame_len;
        end else begin
          disable_applies = disable_applies + 1;
        end
        // A write accepted in this cycle is impossible (ready was low); the hold empties
        model_hold = 1'b0;
      end
      for (stage = PIPE_DEPTH; stage >= 2; stage = stage - 1) begin
        flight_valid[stage]   = flight_valid[stage-1];
        flight_channel[stage] = flight_channel[stage-1];
      end
      flight_valid[1]   = issue_valid;
      flight_channel[1] = issue_channel;
    end
  end

  // ---------------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------------
  task automatic queue_add(input [3:0] channel, input enable, input [PHASE_W-1:0] bit_rate,
                           input [15:0] frame_len);
    begin
      queue_channel[queue_length] = channel;
      queue_enable[queue_length] = enable;
      queue_bit_rate[queue_length] = bit_rate;
      queue_frame_len[queue_length] = frame_len;
      queue_sync_given[queue_length] = 1'b0;
      queue_length = queue_length + 1;
    end
  endtask

  task automatic queue_add_sync(input [3:0] channel, input enable, input [31:0] sync_word);
    begin
      queue_add(channel, enable, bit_rate_min + (rand32(0) % (bit_rate_max - bit_rate_min + 1)),
                1 + rand_below(MAXLEN));
      queue_sync_given[queue_length-1] = 1'b1;
      queue_sync_word[queue_length-1]  = sync_word;
    end
  endtask

  task automatic run_queue;
    integer guard;
    begin
      queue_index = 0;
      guard = 0;
      while ((queue_index < queue_length || s_cfg_valid || model_hold) && guard < 20000) begin
        @(negedge clk);
        guard = guard + 1;
      end
      if (guard >= 20000) report_error("directed writes did not drain");
      queue_length = 0;
      queue_index  = 0;
    end
  endtask

  integer length_index;
  integer rate_index;
  integer enable_index;
  integer reset_index;
  integer rejected_before;
  reg [15:0] edge_length[0:4];
  reg [PHASE_W-1:0] edge_rate[0:3];
  integer word_index;
  integer offset_index;
  integer inverted_index;
  integer flips;
  integer typed_distance;
  integer near_words;
  reg drawn_accepted;
  integer transition_count;
  integer sync_writes;
  integer sync_rejected_before;
  integer sync_same_before;
  integer sync_inverted_before;
  integer sync_beyond_first_before;
  integer sync_expected;
  reg [31:0] drawn_word;
  // Sync words of the check table and their distances {d_1, .., d_8}, typed in
  // (Configuration, sync-word check): words rejected at k = 1, words that pass k = 1 and fail
  // at one k of 2 .. 8 at SYNC_ERRS = 2 only, at the same-polarity limit (d_k = 2) or the
  // inverted one (d_k + k = 30), words accepted one step inside those limits, and the CCSDS
  // word 0x1ACFFC1D and 0xFE6B2840, accepted at every SYNC_ERRS
  localparam integer NAMED_WORDS = 37;
  reg [31:0] named_word[0:NAMED_WORDS-1];
  reg [63:0] named_distances[0:NAMED_WORDS-1];

  // The verdict line's summary of the run
  function automatic string run_summary();
    run_summary = $sformatf(
        "CHANNELS=%0d PHASE_W=%0d MAXLEN=%0d SYNC_ERRS=%0d seed=%0d case=%0s",
        CHANNELS,
        PHASE_W,
        MAXLEN,
        SYNC_ERRS,
        seed,
        case_name
    );
  endfunction

  initial begin
    read_seed(seed);
    if (!$value$plusargs("case=%s", case_name)) begin
      case_name = "main";
    end
    strict_reset_ready = (case_name == "reset_ready");
    strict_accepted_bad = (case_name == "accepted_bad");
    accepted_bad_mismatches = 0;
    seed_random(seed ^ 32'h2545f491);
    bit_rate_min = ((64'd1 << PHASE_W) + 64'd2500) / 64'd5000;
    bit_rate_max = ((64'd1 << PHASE_W) * 64'd8 + 64'd312) / 64'd625;
    $display("NOTE tb_cfg_store PHASE_W=%0d BIT_RATE_MIN=%0d BIT_RATE_MAX=%0d MAXLEN=%0d", PHASE_W,
             bit_rate_min, bit_rate_max, MAXLEN);
    error_count = 0;
    cycle_count = 0;
    reset_ready_errors = 0;
    model_live = 1'b0;
    first_after_reset = 1'b0;
    model_hold = 1'b0;
    model_enable = {CHANNELS{1'b0}};
    rst = 1'b0;
    cfg_port_idle();
    cfg_apply_allowed = 1'b0;
    issue_valid = 1'b0;
    issue_channel = 4'd0;
    cfg_fired = 1'b0;
    queue_length = 0;
    queue_index = 0;
    random_source = 1'b0;
    gap_left = 0;
    hold_age = 0;
    allow_per_mille = 0;
    issue_per_mille = 0;
    rejected_writes = 0;
    sync_rejected_writes = 0;
    sync_same_rejected = 0;
    sync_inverted_rejected = 0;
    sync_beyond_first_rejected = 0;
    bad_channel_writes = 0;
    enable_applies = 0;
    disable_applies = 0;
    deferred_cycles = 0;
    restart_clears = 0;
    apply_cycle_issues = 0;
    applied_enable_valid = 1'b0;
    applied_channel = 4'd0;
    resets_in_operation = 0;
    ready_glitches = 0;

    wait_cycles(3);
    apply_reset(2 + rand_below(3));
    wait_cycles(2);

    if (strict_reset_ready) begin
      // Case reset_ready: the holding register is empty after every reset edge, so
      // s_cfg_ready is high in the first cycle after reset, also after a reset in operation
      allow_per_mille = 300;
      issue_per_mille = 300;
      random_source   = 1'b1;
      for (reset_index = 0; reset_index < 4; reset_index = reset_index + 1) begin
        wait_cycles(40 + rand_below(40));
        apply_reset(1 + rand_below(3));
      end
      wait_cycles(20);
      $display("FIGURE cfg_store_reset_ready channels=%0d resets=5 first_cycle_ready_low=%0d",
               CHANNELS, reset_ready_errors);
      finish_test(run_summary());
    end

    // Validation table at its edges, each write applied before the next (apply allowed
    // often, samples of enabled channels flowing)
    edge_length[0] = 16'd0;
    edge_length[1] = 16'd1;
    edge_length[2] = MAXLEN;
    edge_length[3] = MAXLEN + 1;
    edge_length[4] = 16'hFFFF;
    edge_rate[0] = bit_rate_min - 1;
    edge_rate[1] = bit_rate_min;
    edge_rate[2] = bit_rate_max;
    edge_rate[3] = bit_rate_max + 1;
    allow_per_mille = 400;
    issue_per_mille = 500;
    for (enable_index = 0; enable_index < 2; enable_index = enable_index + 1) begin
      for (length_index = 0; length_index < 5; length_index = length_index + 1) begin
        for (rate_index = 0; rate_index < 4; rate_index = rate_index + 1) begin
          queue_add(rand_below(CHANNELS), enable_index, edge_rate[rate_index],
                    edge_length[length_index]);
        end
      end
    end
    if (CHANNELS < 16) begin
      queue_add(CHANNELS, 1'b1, bit_rate_min, 16'd1);
      queue_add(15, 1'b0, bit_rate_min, 16'd1);
    end
    rejected_before = rejected_writes;
    run_queue;
    wait_cycles(20);
    // enable = 1 rejects 16 of the 20 edge pairs (frame_len 0, MAXLEN+1, 65535 or a rate
    // outside the range); with MAXLEN = 1 the lengths 1 and MAXLEN coincide
    $display(
        "FIGURE cfg_store_validation channels=%0d maxlen=%0d phase_w=%0d writes=40 rejected=%0d",
        CHANNELS, MAXLEN, PHASE_W, rejected_writes - rejected_before);
    if (rejected_writes - rejected_before != 16) begin
      report_error("edge table: the number of rejected writes is not 16");
    end

    // Sync-word check: enable writes with valid frame length and bit rate; the named words
    // against their typed distances, drawn words of every transition count, and words at and
    // next to each limit at every offset. Disable writes are not checked.
    named_word[0] = 32'h00000000;
    named_distances[0] = {8'd0, 8'd0, 8'd0, 8'd0, 8'd0, 8'd0, 8'd0, 8'd0};
    named_word[1] = 32'hFFFFFFFF;
    named_distances[1] = {8'd0, 8'd0, 8'd0, 8'd0, 8'd0, 8'd0, 8'd0, 8'd0};
    named_word[2] = 32'h80000000;
    named_distances[2] = {8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1};
    named_word[3] = 32'h00000001;
    named_distances[3] = {8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1};
    named_word[4] = 32'h0000FFFF;
    named_distances[4] = {8'd1, 8'd2, 8'd3, 8'd4, 8'd5, 8'd6, 8'd7, 8'd8};
    named_word[5] = 32'h00FFFF00;
    named_distances[5] = {8'd2, 8'd4, 8'd6, 8'd8, 8'd10, 8'd12, 8'd14, 8'd16};
    named_word[6] = 32'hC0000003;
    named_distances[6] = {8'd2, 8'd4, 8'd4, 8'd4, 8'd4, 8'd4, 8'd4, 8'd4};
    named_word[7] = 32'h00FF00FF;
    named_distances[7] = {8'd3, 8'd6, 8'd9, 8'd12, 8'd15, 8'd18, 8'd21, 8'd24};
    named_word[8] = 32'h0F0F0F0F;
    named_distances[8] = {8'd7, 8'd14, 8'd21, 8'd28, 8'd21, 8'd14, 8'd7, 8'd0};
    named_word[9] = 32'h0F0F0F0E;
    named_distances[9] = {8'd8, 8'd15, 8'd22, 8'd27, 8'd20, 8'd13, 8'd6, 8'd1};
    named_word[10] = 32'h1ACFFC1D;
    named_distances[10] = {8'd11, 8'd13, 8'd14, 8'd14, 8'd14, 8'd14, 8'd15, 8'd13};
    named_word[11] = 32'hFE6B2840;
    named_distances[11] = {8'd13, 8'd12, 8'd11, 8'd12, 8'd9, 8'd10, 8'd14, 8'd10};
    named_word[12] = 32'h55555555;
    named_distances[12] = {8'd31, 8'd0, 8'd29, 8'd0, 8'd27, 8'd0, 8'd25, 8'd0};
    named_word[13] = 32'hAAAAAAAA;
    named_distances[13] = {8'd31, 8'd0, 8'd29, 8'd0, 8'd27, 8'd0, 8'd25, 8'd0};
    named_word[14] = 32'h55555554;
    named_distances[14] = {8'd30, 8'd1, 8'd28, 8'd1, 8'd26, 8'd1, 8'd24, 8'd1};
    named_word[15] = 32'h55555557;
    named_distances[15] = {8'd29, 8'd1, 8'd28, 8'd1, 8'd26, 8'd1, 8'd24, 8'd1};
    named_word[16] = 32'h5555555E;
    named_distances[16] = {8'd28, 8'd2, 8'd27, 8'd3, 8'd24, 8'd3, 8'd22, 8'd3};
    named_word[17] = 32'h5555555F;
    named_distances[17] = {8'd27, 8'd1, 8'd26, 8'd2, 8'd25, 8'd2, 8'd23, 8'd2};
    named_word[18] = 32'h33333333;
    named_distances[18] = {8'd15, 8'd30, 8'd15, 8'd0, 8'd13, 8'd26, 8'd13, 8'd0};
    named_word[19] = 32'h5555AAAA;
    named_distances[19] = {8'd30, 8'd2, 8'd26, 8'd4, 8'd22, 8'd6, 8'd18, 8'd8};
    named_word[20] = 32'h80000002;
    named_distances[20] = {8'd3, 8'd2, 8'd2, 8'd2, 8'd2, 8'd2, 8'd2, 8'd2};
    named_word[21] = 32'h44924924;
    named_distances[21] = {8'd20, 8'd19, 8'd2, 8'd16, 8'd18, 8'd2, 8'd14, 8'd16};
    named_word[22] = 32'h5DDDDDDF;
    named_distances[22] = {8'd15, 8'd13, 8'd14, 8'd2, 8'd14, 8'd11, 8'd12, 8'd2};
    named_word[23] = 32'hD6B5AD6D;
    named_distances[23] = {8'd24, 8'd13, 8'd10, 8'd22, 8'd2, 8'd18, 8'd12, 8'd8};
    named_word[24] = 32'h9E38E38F;
    named_distances[24] = {8'd10, 8'd19, 8'd26, 8'd20, 8'd11, 8'd2, 8'd7, 8'd14};
    named_word[25] = 32'h2AD1A346;
    named_distances[25] = {8'd20, 8'd15, 8'd17, 8'd15, 8'd14, 8'd16, 8'd2, 8'd16};
    named_word[26] = 32'hE2E2E2CA;
    named_distances[26] = {8'd17, 8'd15, 8'd20, 8'd15, 8'd19, 8'd11, 8'd13, 8'd2};
    named_word[27] = 32'h99364D83;
    named_distances[27] = {8'd16, 8'd23, 8'd9, 8'd12, 8'd25, 8'd13, 8'd5, 8'd17};
    named_word[28] = 32'hC6E46E56;
    named_distances[28] = {8'd17, 8'd19, 8'd16, 8'd12, 8'd11, 8'd24, 8'd12, 8'd8};
    named_word[29] = 32'hAC86F23B;
    named_distances[29] = {8'd16, 8'd17, 8'd14, 8'd13, 8'd13, 8'd15, 8'd23, 8'd11};
    named_word[30] = 32'hB2CD32C5;
    named_distances[30] = {8'd20, 8'd20, 8'd12, 8'd15, 8'd17, 8'd7, 8'd9, 8'd22};
    named_word[31] = 32'hC0000002;
    named_distances[31] = {8'd3, 8'd3, 8'd3, 8'd3, 8'd3, 8'd3, 8'd3, 8'd3};
    named_word[32] = 32'h1AD6B5B5;
    named_distances[32] = {8'd23, 8'd13, 8'd12, 8'd21, 8'd3, 8'd18, 8'd13, 8'd8};
    named_word[33] = 32'h171717DF;
    named_distances[33] = {8'd13, 8'd12, 8'd17, 8'd13, 8'd18, 8'd11, 8'd13, 8'd3};
    named_word[34] = 32'h2A6C9B26;
    named_distances[34] = {8'd20, 8'd21, 8'd9, 8'd11, 8'd24, 8'd11, 8'd6, 8'd16};
    named_word[35] = 32'h11FE01BF;
    named_distances[35] = {8'd7, 8'd10, 8'd11, 8'd11, 8'd14, 8'd17, 8'd19, 8'd21};
    named_word[36] = 32'hB017D07F;
    named_distances[36] = {8'd10, 8'd9, 8'd11, 8'd15, 8'd18, 8'd17, 8'd22, 8'd16};
    sync_expected = 0;
    sync_writes = 0;
    for (word_index = 0; word_index < NAMED_WORDS; word_index = word_index + 1) begin
      for (
          offset_index = 1; offset_index <= SYNC_CHECK_OFFSETS; offset_index = offset_index + 1
      ) begin
        typed_distance = named_distances[word_index][(SYNC_CHECK_OFFSETS-offset_index)*8+:8];
        if (sync_distance(named_word[word_index], offset_index) != typed_distance) begin
          report_error($sformatf(
                       "bench distance d_%0d of %08h is not the typed %0d",
                       offset_index,
                       named_word[word_index],
                       typed_distance
                       ));
        end
      end
      if (!distances_accepted(named_distances[word_index])) sync_expected = sync_expected + 1;
      queue_add_sync(rand_below(CHANNELS), 1'b1, named_word[word_index]);
      sync_writes = sync_writes + 1;
    end
    if ((SYNC_ERRS == 2) && (sync_expected != NAMED_WORDS - 8)) begin
      report_error("named sync words: not 29 of 37 rejected at SYNC_ERRS = 2");
    end
    // Two drawn words of every transition count: the 2 (SYNC_ERRS + 1) at each end of d_1 are
    // rejected, the others as the check at k = 2 .. 8 finds them
    for (transition_count = 0; transition_count < 32; transition_count = transition_count + 1) begin
      for (word_index = 0; word_index < 2; word_index = word_index + 1) begin
        drawn_word = sync_word_with(transition_count);
        if (sync_distance(drawn_word, 1) != transition_count) begin
          report_error($sformatf(
                       "drawn word %08h does not have %0d transitions", drawn_word, transition_count
                       ));
        end
        drawn_accepted = sync_word_accepted(drawn_word);
        if ((transition_count <= SYNC_ERRS || transition_count >= 31 - SYNC_ERRS)
            && drawn_accepted) begin
          report_error($sformatf(
                       "bench accepts %08h of %0d transitions", drawn_word, transition_count));
        end
        if (!drawn_accepted) sync_expected = sync_expected + 1;
        queue_add_sync(rand_below(CHANNELS), 1'b1, drawn_word);
        sync_writes = sync_writes + 1;
      end
    end
    // Words at each limit (SYNC_ERRS flips: d_k = SYNC_ERRS or d_k + k = 32 - SYNC_ERRS,
    // rejected) and one step inside it (SYNC_ERRS + 1 flips), at every offset, both kinds
    for (
        offset_index = 1; offset_index <= SYNC_CHECK_OFFSETS; offset_index = offset_index + 1
    ) begin
      for (inverted_index = 0; inverted_index < 2; inverted_index = inverted_index + 1) begin
        for (flips = SYNC_ERRS; flips <= SYNC_ERRS + 1; flips = flips + 1) begin
          // d_k moves by one per flip only up to 2k flips
          near_words = (flips <= 2 * offset_index) ? 2 : 0;
          for (word_index = 0; word_index < near_words; word_index = word_index + 1) begin
            drawn_word = sync_word_near(offset_index, inverted_index, flips);
            typed_distance = inverted_index ? 32 - offset_index - flips : flips;
            drawn_accepted = sync_word_accepted(drawn_word);
            if (sync_distance(drawn_word, offset_index) != typed_distance) begin
              report_error($sformatf(
                           "near word %08h: d_%0d is not as built", drawn_word, offset_index));
            end
            if ((flips == SYNC_ERRS) && drawn_accepted) begin
              report_error($sformatf(
                           "bench accepts %08h at its limit at k = %0d", drawn_word, offset_index));
            end
            if (!drawn_accepted) sync_expected = sync_expected + 1;
            queue_add_sync(rand_below(CHANNELS), 1'b1, drawn_word);
            sync_writes = sync_writes + 1;
          end
        end
      end
    end
    queue_add_sync(rand_below(CHANNELS), 1'b0, 32'h00000000);
    queue_add_sync(rand_below(CHANNELS), 1'b0, 32'h0000FFFF);
    rejected_before = rejected_writes;
    sync_rejected_before = sync_rejected_writes;
    sync_same_before = sync_same_rejected;
    sync_inverted_before = sync_inverted_rejected;
    sync_beyond_first_before = sync_beyond_first_rejected;
    run_queue;
    wait_cycles(20);
    $display(
        "FIGURE cfg_store_sync_check channels=%0d sync_errs=%0d writes=%0d rejected=%0d expected=%0d same_limit=%0d inverted_limit=%0d passing_k1=%0d",
        CHANNELS, SYNC_ERRS, sync_writes + 2, rejected_writes - rejected_before, sync_expected,
        sync_same_rejected - sync_same_before, sync_inverted_rejected - sync_inverted_before,
        sync_beyond_first_rejected - sync_beyond_first_before);
    if (rejected_writes - rejected_before != sync_expected
        || sync_rejected_writes - sync_rejected_before != sync_expected) begin
      report_error("sync-word table: the number of rejected writes is not the expected one");
    end
    if (sync_same_rejected == sync_same_before || sync_inverted_rejected == sync_inverted_before
        || sync_beyond_first_rejected == sync_beyond_first_before) begin
      report_error("sync-word table: a limit, or a word failing beyond k = 1, is missing");
    end

    // Deferred apply: the held write waits while permission is withheld
    allow_per_mille = 20;
    issue_per_mille = 700;
    queue_add(0, 1'b1, bit_rate_max, MAXLEN);
    queue_add(CHANNELS - 1, 1'b1, bit_rate_min, 16'd1);
    queue_add(0, 1'b0, bit_rate_min, 16'd1);
    run_queue;

    // Random writes, permissions and samples
    allow_per_mille = 250;
    issue_per_mille = 400;
    random_source   = 1'b1;
    wait_cycles(RANDOM_CYCLES);

    // Reset in operation
    for (reset_index = 0; reset_index < 8; reset_index = reset_index + 1) begin
      wait_cycles(400 + rand_below(400));
      apply_reset(1 + rand_below(3));
      resets_in_operation = resets_in_operation + 1;
    end
    random_source = 1'b0;
    wait_cycles(200);

    $display(
        "FIGURE cfg_store_coverage channels=%0d rejected=%0d bad_channel=%0d enable_applies=%0d disable_applies=%0d deferred_cycles=%0d restart_clears=%0d apply_cycle_issues=%0d resets=%0d sync_rejected=%0d",
        CHANNELS, rejected_writes, bad_channel_writes, enable_applies, disable_applies,
        deferred_cycles, restart_clears, apply_cycle_issues, resets_in_operation,
        sync_rejected_writes);
    if (rejected_writes == 0 || sync_rejected_writes == 0 || enable_applies == 0
        || disable_applies == 0 || deferred_cycles == 0
        || restart_clears == 0 || apply_cycle_issues == 0
        || (CHANNELS < 16 && bad_channel_writes == 0)) begin
      report_error("a rule of the configuration store was never exercised");
    end
    finish_test(run_summary());
  end

endmodule
