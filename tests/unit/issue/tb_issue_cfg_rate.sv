// Directed test of usher_issue and usher_cfg_store connected as in usher_demod: a steady
// 16-slot multiplexer at one sample per clock, cfg writes to one channel raised at each of
// the 16 offsets against its slot (enable with new settings, disable, rejected); s_smp_ready
// stays high outside reset (Issue stage, rule 1). Every cycle is compared with the issue-stage
// reference model and with reference enables, restart flags and settings. Verilator and Icarus.
`timescale 1ns / 1ps
module tb_issue_cfg_rate;

  parameter integer CHANNELS = 16;
  parameter integer TARGET_CHANNEL = 5;

  localparam BENCH_NAME = "tb_issue_cfg_rate";
  localparam integer SMP_W = 12;
  localparam integer PHASE_W = 24;
  localparam integer MAXLEN = 256;
  localparam integer LEN_W = $clog2(MAXLEN) + 1;
  localparam integer PIPE_DEPTH = 9;
  localparam integer MUX_SLOTS = 16;
  localparam integer OFFSETS = MUX_SLOTS;
  localparam integer WRITES_PER_OFFSET = 7;
  localparam integer SETTLE_CYCLES = 2 * MUX_SLOTS;
  localparam integer WRITE_GUARD_CYCLES = 200;
  localparam integer WATCHDOG_CYCLES = 100000;
  localparam integer MAX_REPORTS = 20;
  // Bit-rate words of 64 and 1 kbit/s (Parameters: derived values at PHASE_W = 24)
  localparam [PHASE_W-1:0] BIT_RATE_64K = 214748;
  localparam [PHASE_W-1:0] BIT_RATE_1K = 3355;
  localparam [PHASE_W-1:0] BIT_RATE_BELOW_MIN = 3354;
  localparam integer OFFSET_ANY = -1;

  // Write kinds
  localparam [2:0] WRITE_ENABLE_FAST = 3'd0;  // enable, 64 kbit/s settings
  localparam [2:0] WRITE_ENABLE_SLOW = 3'd1;  // enable, 1 kbit/s settings
  localparam [2:0] WRITE_DISABLE = 3'd2;
  localparam [2:0] WRITE_REJECT_LENGTH = 3'd3;  // enable with frame length 0
  localparam [2:0] WRITE_REJECT_RATE = 3'd4;  // enable with a bit-rate word below the range

  wire clk;
  reg rst;
  reg s_smp_valid;
  wire s_smp_ready;
  reg [3:0] s_smp_channel;
  reg [SMP_W-1:0] s_smp_data;
  `include "tb_cfg_port.svh"

  wire cfg_apply_allowed;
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
  wire issue_valid;
  wire [3:0] issue_channel;
  wire [SMP_W-1:0] issue_data;
  wire issue_restart;
  wire bad_channel;
  wire [PIPE_DEPTH-1:0] stage_valid;
  wire [PIPE_DEPTH*4-1:0] stage_channel;

  tb_clock #(.WATCHDOG_CYCLES(WATCHDOG_CYCLES)) u_clock (.clk(clk));

  usher_cfg_store #(
      .CHANNELS(CHANNELS),
      .PHASE_W (PHASE_W),
      .MAXLEN  (MAXLEN)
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
      .bit_rate_all     (bit_rate_all),
      .carrier_kp_all   (carrier_kp_all),
      .carrier_ki_all   (carrier_ki_all),
      .carrier_kf_all   (carrier_kf_all),
      .bit_kp_all       (bit_kp_all),
      .bit_ki_all       (bit_ki_all),
      .sync_word_all    (sync_word_all),
      .frame_len_all    (frame_len_all)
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

  // Issue-stage reference model on the same inputs as the unit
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

  integer error_count;
  integer cycle_count;
  integer seed;
  reg mux_running;
  reg seen_reset;
  reg first_after_reset;
  integer mux_slot;
  integer presented_slot;
  reg smp_fired;
  reg cfg_fired;

  // The write being raised: channel, kind and the offset against the target's slot
  reg write_pending;
  reg [3:0] write_channel;
  reg [2:0] write_kind;
  integer write_offset;
  integer writes_done;

  // Reference of the configuration store (Configuration): held write, enables, restart
  // flags, settings of the last enabling write of each channel
  localparam [63:0] RATE_MIN = ((64'd1 << PHASE_W) + 64'd2500) / 64'd5000;
  localparam [63:0] RATE_MAX = ((64'd1 << PHASE_W) * 64'd8 + 64'd312) / 64'd625;
  localparam integer SYNC_ERRS = 2;
  reg ref_hold;
  reg [3:0] ref_hold_channel;
  reg ref_hold_enable;
  reg [PHASE_W-1:0] ref_hold_bit_rate;
  reg [31:0] ref_hold_sync_word;
  reg [15:0] ref_hold_frame_len;
  reg [CHANNELS-1:0] ref_enable;
  reg [CHANNELS-1:0] ref_restart;
  reg [CHANNELS-1:0] ref_known;
  reg [PHASE_W-1:0] ref_bit_rate[0:CHANNELS-1];
  reg [31:0] ref_sync_word[0:CHANNELS-1];
  reg [15:0] ref_frame_len[0:CHANNELS-1];
  integer rejected_writes;
  integer cfg_error_pulses;

  // Figures and coverage
  integer ready_low_cycles;
  integer mux_slips;
  integer issued_samples;
  integer restart_issues;
  integer offset_hits[0:OFFSETS-1];
  integer apply_cycle_passes[0:OFFSETS-1];
  integer kind_at_offset_zero[0:4];

  `include "tb_report.svh"
  `include "tb_random.svh"
  `include "tb_cycles.svh"

  task automatic report_error(input string what);
    report_failure($sformatf(
                   "ERROR %0s CHANNELS=%0d cycle %0d: %0s", BENCH_NAME, CHANNELS, cycle_count, what
                   ));
  endtask

  // ---------------------------------------------------------------------------------
  // Sources on the falling edge: the multiplexer, and the cfg write at its offset
  // ---------------------------------------------------------------------------------
  task automatic present_write;
    begin
      s_cfg_valid = 1'b1;
      s_cfg_channel = write_channel;
      s_cfg_carrier_kp = rand_below(8);
      s_cfg_carrier_ki = rand_below(12);
      s_cfg_carrier_kf = rand_below(8);
      s_cfg_bit_kp = rand_below(8);
      s_cfg_bit_ki = rand_below(12);
      s_cfg_sync_word = rand32(0);
      case (write_kind)
        WRITE_ENABLE_FAST: begin
          s_cfg_enable = 1'b1;
          s_cfg_bit_rate = BIT_RATE_64K;
          s_cfg_frame_len = 1 + rand_below(8);
        end
        WRITE_ENABLE_SLOW: begin
          s_cfg_enable = 1'b1;
          s_cfg_bit_rate = BIT_RATE_1K;
          s_cfg_frame_len = MAXLEN;
        end
        WRITE_DISABLE: begin
          s_cfg_enable = 1'b0;
          s_cfg_bit_rate = BIT_RATE_64K;
          s_cfg_frame_len = 16'd4;
        end
        WRITE_REJECT_LENGTH: begin
          s_cfg_enable = 1'b1;
          s_cfg_bit_rate = BIT_RATE_64K;
          s_cfg_frame_len = 16'd0;
        end
        default: begin
          s_cfg_enable = 1'b1;
          s_cfg_bit_rate = BIT_RATE_BELOW_MIN;
          s_cfg_frame_len = 16'd4;
        end
      endcase
    end
  endtask

  always @(negedge clk) begin : source
    if (rst || !mux_running) begin
      s_smp_valid = 1'b0;
      if (cfg_fired) s_cfg_valid = 1'b0;
    end else begin
      if (cfg_fired) s_cfg_valid = 1'b0;
      if (!s_smp_valid || smp_fired) begin
        // One slot per clock; slots at or above CHANNELS are empty
        presented_slot = mux_slot;
        mux_slot = (mux_slot + 1) % MUX_SLOTS;
        s_smp_valid = presented_slot < CHANNELS;
        s_smp_channel = presented_slot;
        s_smp_data = rand32(0);
        if (write_pending && !s_cfg_valid && (write_offset == OFFSET_ANY ||
            presented_slot == (TARGET_CHANNEL + write_offset) % MUX_SLOTS)) begin
          present_write;
          write_pending = 1'b0;
        end
      end else begin
        // A real multiplexer cannot wait: a held sample is a slip of its schedule
        mux_slips = mux_slips + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------------
  // Checks every cycle against the reference model and the cfg reference
  // ---------------------------------------------------------------------------------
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

  function automatic integer slot_offset(input integer slot);
    slot_offset = (slot - TARGET_CHANNEL + MUX_SLOTS) % MUX_SLOTS;
  endfunction

  always @(posedge clk) begin : reference
    integer channel_index;
    integer handshake_offset;
    reg settings_ok;
    cycle_count = cycle_count + 1;
    smp_fired   = s_smp_valid && s_smp_ready;
    cfg_fired   = s_cfg_valid && s_cfg_ready;
    if (rst) begin
      seen_reset = 1'b1;
      first_after_reset = 1'b1;
      ref_hold = 1'b0;
      ref_enable = {CHANNELS{1'b0}};
      ref_restart = {CHANNELS{1'b0}};
      ref_known = {CHANNELS{1'b0}};
      smp_fired = 1'b0;
      cfg_fired = 1'b0;
    end else if (seen_reset) begin
      // s_smp_ready: low only after an edge with rst high, so in the first cycle after reset
      if (!first_after_reset && s_smp_ready !== 1'b1) begin
        ready_low_cycles = ready_low_cycles + 1;
        report_error("s_smp_ready low outside reset under a steady multiplexer");
      end
      first_after_reset = 1'b0;
      if (s_smp_ready !== model_ready) report_error("s_smp_ready differs from the reference model");
      if (issue_valid !== model_issue_valid) begin
        report_error("issue_valid differs from the reference model");
      end else if (issue_valid && (issue_channel !== model_issue_channel ||
                                   issue_data !== model_issue_data ||
                                   issue_restart !== model_issue_restart)) begin
        report_error($sformatf(
                     "issued sample differs from the reference model (channel %0d restart %0d)",
                     issue_channel,
                     issue_restart
                     ));
      end
      if (cfg_apply_allowed !== model_apply_allowed) begin
        report_error("cfg_apply_allowed differs from the reference model");
      end
      if (bad_channel !== 1'b0 || model_bad_channel !== 1'b0) begin
        report_error("bad_channel raised without a sample of a bad channel");
      end
      if (issue_valid) begin
        issued_samples = issued_samples + 1;
        if (issue_restart) restart_issues = restart_issues + 1;
      end
      // cfg store against its reference
      if (cfg_hold !== ref_hold) begin
        report_error("cfg_hold differs from the reference");
      end else if (ref_hold && (cfg_hold_channel !== ref_hold_channel ||
                                cfg_hold_enable !== ref_hold_enable)) begin
        report_error("held channel or enable differs from the reference");
      end
      if (channel_enable !== ref_enable) report_error("channel_enable differs from the reference");
      if (restart_flags !== ref_restart) report_error("restart_flags differ from the reference");
      for (channel_index = 0; channel_index < CHANNELS; channel_index = channel_index + 1) begin
        if (ref_known[channel_index] &&
            (bit_rate_all[channel_index*PHASE_W+:PHASE_W] !== ref_bit_rate[channel_index] ||
             sync_word_all[channel_index*32+:32] !== ref_sync_word[channel_index] ||
             frame_len_all[channel_index*LEN_W+:LEN_W] !== ref_frame_len[channel_index][LEN_W-1:0])) begin
          report_error($sformatf(
                       "settings of channel %0d differ from its last enabling write", channel_index
                       ));
        end
      end
      if (cfg_error === 1'b1) cfg_error_pulses = cfg_error_pulses + 1;
      // A head that goes on in the cycle its write applies (Issue stage, rule 1)
      if (u_model.head_with_apply && write_offset != OFFSET_ANY) begin
        apply_cycle_passes[write_offset] = apply_cycle_passes[write_offset] + 1;
      end
      // Reference state after the edge: restart cleared by the channel's sample in P1, then
      // the apply writes its channel, then the write taken now is held
      if (issue_valid && issue_channel < CHANNELS) ref_restart[issue_channel] = 1'b0;
      if (ref_hold && cfg_apply_allowed) begin
        ref_enable[ref_hold_channel]  = ref_hold_enable;
        ref_restart[ref_hold_channel] = 1'b1;
        // Settings are compared while the channel is enabled: then they are the last
        // enabling write's
        ref_known[ref_hold_channel]   = ref_hold_enable;
        if (ref_hold_enable) begin
          ref_bit_rate[ref_hold_channel]  = ref_hold_bit_rate;
          ref_sync_word[ref_hold_channel] = ref_hold_sync_word;
          ref_frame_len[ref_hold_channel] = ref_hold_frame_len;
        end
        ref_hold = 1'b0;
      end
      if (s_cfg_valid && s_cfg_ready) begin
        settings_ok = s_cfg_frame_len >= 1 && s_cfg_frame_len <= MAXLEN &&
            s_cfg_bit_rate >= RATE_MIN && s_cfg_bit_rate <= RATE_MAX &&
            sync_word_accepted(s_cfg_sync_word);
        if (s_cfg_enable && !settings_ok) rejected_writes = rejected_writes + 1;
        ref_hold = 1'b1;
        ref_hold_channel = s_cfg_channel;
        ref_hold_enable = s_cfg_enable && settings_ok;
        ref_hold_bit_rate = s_cfg_bit_rate;
        ref_hold_sync_word = s_cfg_sync_word;
        ref_hold_frame_len = s_cfg_frame_len;
        writes_done = writes_done + 1;
        if (write_offset != OFFSET_ANY) begin
          handshake_offset = slot_offset(presented_slot);
          if (handshake_offset != write_offset) begin
            report_error($sformatf(
                         "cfg handshake at offset %0d, not at the planned %0d",
                         handshake_offset,
                         write_offset
                         ));
          end else begin
            offset_hits[write_offset] = offset_hits[write_offset] + 1;
            if (write_offset == 0) begin
              kind_at_offset_zero[write_kind] = kind_at_offset_zero[write_kind] + 1;
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------------
  // One write: raised at the planned offset, then held until it has applied and the
  // multiplexer has run on for SETTLE_CYCLES
  task automatic do_write(input [3:0] channel, input [2:0] kind, input integer offset);
    integer guard;
    integer done_before;
    begin
      done_before = writes_done;
      write_channel = channel;
      write_kind = kind;
      write_offset = offset;
      write_pending = 1'b1;
      guard = 0;
      while ((writes_done == done_before || cfg_hold) && guard < WRITE_GUARD_CYCLES) begin
        @(negedge clk);
        guard = guard + 1;
      end
      if (guard >= WRITE_GUARD_CYCLES) begin
        report_error($sformatf(
                     "write to channel %0d at offset %0d was not taken and applied", channel, offset
                     ));
        write_pending = 1'b0;
      end
      wait_cycles(SETTLE_CYCLES);
    end
  endtask

  reg [2:0] write_plan[0:WRITES_PER_OFFSET-1];
  integer offset_index;
  integer plan_index;
  integer channel_index;
  integer passes_elsewhere;
  integer missing_offsets;

  initial begin
    read_seed(seed);
    seed_random(seed ^ 32'h1b873593);
    error_count = 0;
    cycle_count = 0;
    rst = 1'b0;
    mux_running = 1'b0;
    seen_reset = 1'b0;
    first_after_reset = 1'b0;
    mux_slot = 0;
    presented_slot = 0;
    smp_fired = 1'b0;
    cfg_fired = 1'b0;
    s_smp_valid = 1'b0;
    s_smp_channel = 4'd0;
    s_smp_data = {SMP_W{1'b0}};
    cfg_port_idle();
    write_pending = 1'b0;
    write_channel = 4'd0;
    write_kind = WRITE_ENABLE_FAST;
    write_offset = OFFSET_ANY;
    writes_done = 0;
    rejected_writes = 0;
    cfg_error_pulses = 0;
    ready_low_cycles = 0;
    mux_slips = 0;
    issued_samples = 0;
    restart_issues = 0;
    for (offset_index = 0; offset_index < OFFSETS; offset_index = offset_index + 1) begin
      offset_hits[offset_index] = 0;
      apply_cycle_passes[offset_index] = 0;
    end
    for (plan_index = 0; plan_index < 5; plan_index = plan_index + 1) begin
      kind_at_offset_zero[plan_index] = 0;
    end
    // At each offset, from the channel enabled: new settings while enabled, disable,
    // rejected while disabled, enable while disabled, rejected while enabled, enable while
    // disabled, new settings while enabled (it ends enabled)
    write_plan[0] = WRITE_ENABLE_SLOW;
    write_plan[1] = WRITE_DISABLE;
    write_plan[2] = WRITE_REJECT_LENGTH;
    write_plan[3] = WRITE_ENABLE_FAST;
    write_plan[4] = WRITE_REJECT_RATE;
    write_plan[5] = WRITE_ENABLE_SLOW;
    write_plan[6] = WRITE_ENABLE_FAST;

    // Leave the random initial state through reset, then start the multiplexer
    wait_cycles(3);
    apply_reset(2 + rand_below(3));
    // The multiplexer starts once s_smp_ready is up after reset (Errors and reset)
    wait_cycles(2);
    mux_running = 1'b1;
    // Enable every channel while the multiplexer runs
    for (channel_index = 0; channel_index < CHANNELS; channel_index = channel_index + 1) begin
      do_write(channel_index, WRITE_ENABLE_FAST, OFFSET_ANY);
    end
    for (offset_index = 0; offset_index < OFFSETS; offset_index = offset_index + 1) begin
      for (plan_index = 0; plan_index < WRITES_PER_OFFSET; plan_index = plan_index + 1) begin
        do_write(TARGET_CHANNEL, write_plan[plan_index], offset_index);
      end
    end
    write_offset = OFFSET_ANY;
    mux_running  = 1'b0;
    wait_cycles(PIPE_DEPTH + 4);

    passes_elsewhere = 0;
    missing_offsets  = 0;
    for (offset_index = 0; offset_index < OFFSETS; offset_index = offset_index + 1) begin
      if (offset_index != 0) passes_elsewhere = passes_elsewhere + apply_cycle_passes[offset_index];
      if (offset_hits[offset_index] != WRITES_PER_OFFSET) missing_offsets = missing_offsets + 1;
    end
    $display(
        "FIGURE issue_cfg_rate channels=%0d target=%0d writes=%0d rejected=%0d ready_low_cycles=%0d mux_slips=%0d issued=%0d restart_issues=%0d apply_cycle_passes_offset0=%0d apply_cycle_passes_other=%0d",
        CHANNELS, TARGET_CHANNEL, writes_done, rejected_writes, ready_low_cycles, mux_slips,
        issued_samples, restart_issues, apply_cycle_passes[0], passes_elsewhere);
    if (mux_slips != 0) report_error("the multiplexer had to hold a sample");
    if (missing_offsets != 0) begin
      report_error($sformatf(
                   "%0d offsets did not take all %0d writes", missing_offsets, WRITES_PER_OFFSET));
    end
    // Offset 0 is the corner: the channel's sample and the write share a handshake cycle,
    // so the sample is the head behind the write in the cycle it applies
    if (kind_at_offset_zero[WRITE_ENABLE_FAST] == 0 || kind_at_offset_zero[WRITE_ENABLE_SLOW] == 0
        || kind_at_offset_zero[WRITE_DISABLE] == 0 || kind_at_offset_zero[WRITE_REJECT_LENGTH] == 0
        || kind_at_offset_zero[WRITE_REJECT_RATE] == 0 || apply_cycle_passes[0] == 0) begin
      report_error("a write kind at offset 0, or a head going on in an apply cycle, was not seen");
    end
    if (cfg_error_pulses != rejected_writes) begin
      report_error($sformatf(
                   "%0d cfg_error pulses for %0d rejected writes", cfg_error_pulses, rejected_writes
                   ));
    end
    finish_test($sformatf("CHANNELS=%0d target=%0d seed=%0d", CHANNELS, TARGET_CHANNEL, seed));
  end

endmodule
