// Unit test of usher_issue against a cycle-level reference of the issue rules written
// from the specification (Context pipeline: Stages, Issue stage): skid and registered ready,
// range and enable drops, cfg hold ordering, hazard stall and restart hand-over. The P1..P9
// occupancy is rebuilt from the unit's own issue outputs. Runs in Verilator and Icarus.
`timescale 1ns / 1ps
module tb_issue;

  parameter integer CHANNELS = 8;
  parameter integer SMP_W = 12;

  localparam BENCH_NAME = "tb_issue";
  localparam integer PIPE_DEPTH = 9;
  localparam integer HAZARD_DEPTH = 6;
  localparam integer MUX_SLOTS = 16;
  localparam integer MUX_FRAMES = 300;
  localparam integer RANDOM_CYCLES = 30000;
  localparam integer RESET_TRAFFIC_CYCLES = 6000;
  localparam integer WATCHDOG_CYCLES = 200000;
  localparam integer MAX_REPORTS = 20;

  // Stimulus modes of the sample source
  localparam [2:0] MODE_IDLE = 3'd0;
  localparam [2:0] MODE_MUX = 3'd1;
  localparam [2:0] MODE_ROUND_ROBIN = 3'd2;
  localparam [2:0] MODE_RANDOM = 3'd3;
  localparam [2:0] MODE_SCRIPT = 3'd4;

  wire clk;
  reg rst;

  reg s_smp_valid;
  wire s_smp_ready;
  reg [3:0] s_smp_channel;
  reg [SMP_W-1:0] s_smp_data;

  // Configuration store stand-in (behaviour of the specification, Configuration)
  reg [CHANNELS-1:0] channel_enable_reg;
  reg [CHANNELS-1:0] restart_flags_reg;
  reg cfg_hold_reg;
  reg [3:0] cfg_hold_channel_reg;
  reg cfg_hold_enable_reg;
  reg cfg_ready_reg;
  reg cfg_request;
  reg [3:0] cfg_request_channel;
  reg cfg_request_enable;
  wire cfg_accepted = cfg_request && cfg_ready_reg;
  reg preset_request;
  reg [CHANNELS-1:0] preset_mask;

  wire cfg_apply_allowed;
  wire issue_valid;
  wire [3:0] issue_channel;
  wire [SMP_W-1:0] issue_data;
  wire issue_restart;
  wire bad_channel;
  wire [8:0] stage_valid;
  wire [9*4-1:0] stage_channel;

  tb_clock #(.WATCHDOG_CYCLES(WATCHDOG_CYCLES)) u_clock (.clk(clk));

  usher_issue #(
      .CHANNELS(CHANNELS),
      .SMP_W   (SMP_W)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .s_smp_valid      (s_smp_valid),
      .s_smp_ready      (s_smp_ready),
      .s_smp_channel    (s_smp_channel),
      .s_smp_data       (s_smp_data),
      .channel_enable   (channel_enable_reg),
      .restart_flags    (restart_flags_reg),
      .cfg_hold         (cfg_hold_reg),
      .cfg_hold_channel (cfg_hold_channel_reg),
      .cfg_hold_enable  (cfg_hold_enable_reg),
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

  // ---------------------------------------------------------------------------------
  // Bench state
  // ---------------------------------------------------------------------------------
  integer error_count;
  integer cycle_count;
  reg [2:0] mode;
  integer mux_slot;
  integer round_robin_size;
  integer round_robin_next;
  integer burst_left;
  integer idle_left;
  reg [3:0] burst_channel;
  reg [SMP_W-1:0] data_counter;
  integer cfg_per_mille;
  integer bad_per_mille;
  integer idle_per_mille;
  integer burst_per_mille;
  reg smp_fired;
  reg cfg_fired;

  // Script of directed samples: idle cycles before, channel, cfg request with it
  localparam integer SCRIPT_MAX = 32;
  integer script_length;
  integer script_index;
  integer script_wait;
  integer script_idle[0:SCRIPT_MAX-1];
  reg [3:0] script_channel[0:SCRIPT_MAX-1];
  reg script_with_sample[0:SCRIPT_MAX-1];
  reg script_with_cfg[0:SCRIPT_MAX-1];
  reg script_cfg_enable[0:SCRIPT_MAX-1];

  // Reference model: skid entries (0 = head), occupancy of P1..P9, expectations
  reg model_live;
  reg first_after_reset;
  reg strict_reset_ready;
  integer reset_ready_errors;
  integer skid_count;
  reg [3:0] skid_channel[0:2];
  reg [SMP_W-1:0] skid_data[0:2];
  reg skid_after_cfg[0:2];
  reg occ_valid[1:PIPE_DEPTH];
  reg [3:0] occ_channel[1:PIPE_DEPTH];
  reg exp_ready;
  reg exp_issue_valid;
  reg [3:0] exp_issue_channel;
  reg [SMP_W-1:0] exp_issue_data;
  reg exp_issue_restart;
  integer bad_pending_count;
  integer bad_pending_cycle[0:7];

  // Counters for coverage of the rules and for figures
  integer stall_cycles;
  integer hazard_waits;
  integer cfg_waits;
  integer bad_drops;
  integer disabled_drops;
  integer restart_issues;
  integer issued_samples;
  integer accepted_samples;
  integer applies;
  integer apply_blocked_cycles;
  integer same_cycle_orders;
  integer apply_cycle_passes;
  integer resets_in_operation;

  `include "tb_report.svh"
  `include "tb_random.svh"
  `include "tb_cycles.svh"

  task automatic report_error(input string what);
    report_failure($sformatf(
                   "ERROR tb_issue CHANNELS=%0d cycle %0d: %0s", CHANNELS, cycle_count, what));
  endtask

  // ---------------------------------------------------------------------------------
  // Configuration store stand-in: one-entry hold, apply when allowed, restart flags
  // ---------------------------------------------------------------------------------
  always @(posedge clk) begin : cfg_stand_in
    integer channel_index;
    reg hold_next;
    if (rst) begin
      cfg_hold_reg <= 1'b0;
      cfg_ready_reg <= 1'b1;
      channel_enable_reg <= {CHANNELS{1'b0}};
      restart_flags_reg <= {CHANNELS{1'b0}};
      cfg_hold_channel_reg <= 4'd0;
      cfg_hold_enable_reg <= 1'b0;
    end else begin
      hold_next = cfg_hold_reg;
      if (issue_valid && issue_channel < CHANNELS) begin
        restart_flags_reg[issue_channel] <= 1'b0;
      end
      if (cfg_hold_reg && cfg_apply_allowed) begin
        channel_enable_reg[cfg_hold_channel_reg] <= cfg_hold_enable_reg;
        restart_flags_reg[cfg_hold_channel_reg]  <= 1'b1;
        hold_next = 1'b0;
      end
      if (cfg_accepted && cfg_request_channel < CHANNELS) begin
        hold_next = 1'b1;
        cfg_hold_channel_reg <= cfg_request_channel;
        cfg_hold_enable_reg  <= cfg_request_enable;
      end
      if (preset_request) begin
        for (channel_index = 0; channel_index < CHANNELS; channel_index = channel_index + 1) begin
          channel_enable_reg[channel_index] <= preset_mask[channel_index];
          restart_flags_reg[channel_index]  <= preset_mask[channel_index];
        end
      end
      cfg_hold_reg  <= hold_next;
      cfg_ready_reg <= !hold_next;
    end
  end

  // ---------------------------------------------------------------------------------
  // Sample and cfg sources, driven on the falling edge
  // ---------------------------------------------------------------------------------
  task automatic present_sample(input [3:0] channel);
    begin
      s_smp_valid = 1'b1;
      s_smp_channel = channel;
      data_counter = data_counter + 1'b1;
      s_smp_data = data_counter;
    end
  endtask

  always @(negedge clk) begin : source
    integer draw;
    if (rst) begin
      s_smp_valid = 1'b0;
      cfg_request = 1'b0;
      burst_left  = 0;
      idle_left   = 0;
    end else begin
      if (cfg_fired) begin
        cfg_request = 1'b0;
      end
      if (!s_smp_valid || smp_fired) begin
        s_smp_valid = 1'b0;
        case (mode)
          MODE_MUX: begin
            if (mux_slot < CHANNELS) begin
              present_sample(mux_slot[3:0]);
            end
            mux_slot = (mux_slot + 1) % MUX_SLOTS;
          end
          MODE_ROUND_ROBIN: begin
            present_sample(round_robin_next[3:0]);
            round_robin_next = (round_robin_next + 1) % round_robin_size;
          end
          MODE_RANDOM: begin
            if (idle_left > 0) begin
              idle_left = idle_left - 1;
            end else if (burst_left > 0) begin
              burst_left = burst_left - 1;
              present_sample(burst_channel);
            end else begin
              draw = rand_below(1000);
              if (draw < idle_per_mille) begin
                idle_left = rand_below(4);
              end else if (draw < idle_per_mille + burst_per_mille) begin
                burst_channel = rand_below(CHANNELS);
                burst_left = 1 + rand_below(6);
                present_sample(burst_channel);
              end else if (CHANNELS < 16 && draw < idle_per_mille + burst_per_mille + bad_per_mille) begin
                present_sample(CHANNELS + rand_below(16 - CHANNELS));
              end else begin
                present_sample(rand_below(CHANNELS));
              end
            end
            if (!cfg_request && rand_below(1000) < cfg_per_mille) begin
              cfg_request = 1'b1;
              cfg_request_enable = (rand_below(10) < 8);
              if (CHANNELS < 16 && rand_below(10) == 0) begin
                cfg_request_channel = CHANNELS + rand_below(16 - CHANNELS);
              end else begin
                cfg_request_channel = rand_below(CHANNELS);
              end
            end
          end
          MODE_SCRIPT: begin
            if (script_index < script_length) begin
              if (script_wait < script_idle[script_index]) begin
                script_wait = script_wait + 1;
              end else begin
                if (script_with_sample[script_index]) begin
                  present_sample(script_channel[script_index]);
                end
                if (script_with_cfg[script_index]) begin
                  cfg_request = 1'b1;
                  cfg_request_channel = script_channel[script_index];
                  cfg_request_enable = script_cfg_enable[script_index];
                end
                script_index = script_index + 1;
                script_wait  = 0;
              end
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------------
  // Reference model of the issue stage; checks the unit every cycle
  // ---------------------------------------------------------------------------------
  function automatic occupied(input [3:0] channel, input integer last_stage);
    integer stage;
    begin
      occupied = 1'b0;
      for (stage = 1; stage <= last_stage; stage = stage + 1) begin
        if (occ_valid[stage] && occ_channel[stage] == channel) begin
          occupied = 1'b1;
        end
      end
    end
  endfunction

  task automatic skid_pop;
    begin
      skid_channel[0] = skid_channel[1];
      skid_data[0] = skid_data[1];
      skid_after_cfg[0] = skid_after_cfg[1];
      skid_channel[1] = skid_channel[2];
      skid_data[1] = skid_data[2];
      skid_after_cfg[1] = skid_after_cfg[2];
      skid_count = skid_count - 1;
    end
  endtask

  always @(posedge clk) begin : reference
    integer stage;
    integer entry;
    integer before_count;
    reg exp_allowed;
    reg next_valid;
    reg [3:0] next_channel;
    reg [SMP_W-1:0] next_data;
    reg next_restart;
    reg [3:0] head_channel;
    reg head_behind_cfg;
    reg head_with_apply;
    reg head_enabled;
    cycle_count = cycle_count + 1;
    smp_fired   = s_smp_valid && s_smp_ready;
    cfg_fired   = cfg_accepted;
    if (rst) begin
      model_live = 1'b1;
      skid_count = 0;
      for (stage = 1; stage <= PIPE_DEPTH; stage = stage + 1) begin
        occ_valid[stage] = 1'b0;
      end
      exp_ready = 1'b1;
      exp_issue_valid = 1'b0;
      first_after_reset = 1'b1;
      bad_pending_count = 0;
      smp_fired = 1'b0;
      cfg_fired = 1'b0;
    end else if (model_live) begin
      // Outputs of this cycle against the expectations of the last edge
      // The first cycle after a reset edge is compared only by the reset_ready case, which
      // isolates the known departure of the reset value of s_smp_ready
      if (first_after_reset) begin
        if (s_smp_ready !== exp_ready) begin
          reset_ready_errors = reset_ready_errors + 1;
          if (strict_reset_ready) begin
            report_error("s_smp_ready low in the first cycle after reset, with the skid empty");
          end
        end
      end else if (s_smp_ready !== exp_ready) begin
        report_error("s_smp_ready differs from the reference");
      end
      first_after_reset = 1'b0;
      if (issue_valid !== exp_issue_valid) begin
        report_error("issue_valid differs from the reference");
      end else if (exp_issue_valid) begin
        if (issue_channel !== exp_issue_channel || issue_data !== exp_issue_data) begin
          report_error("issued channel or data out of order");
        end
        if (issue_restart !== exp_issue_restart) begin
          report_error("issue_restart differs from the channel's restart flag");
        end
      end
      if (s_smp_valid && !s_smp_ready) begin
        stall_cycles = stall_cycles + 1;
      end
      // P1 is the unit's issue register; P2..P9 follow from its past outputs
      occ_valid[1]   = issue_valid;
      occ_channel[1] = issue_channel;
      if (issue_valid) begin
        issued_samples = issued_samples + 1;
        if (issue_restart) begin
          restart_issues = restart_issues + 1;
        end
      end
      // cfg apply condition (Configuration): channel empty in P1..P9, before-count zero
      exp_allowed = 1'b0;
      if (cfg_hold_reg) begin
        before_count = 0;
        for (entry = 0; entry < skid_count; entry = entry + 1) begin
          if (!skid_after_cfg[entry]) begin
            before_count = before_count + 1;
          end
        end
        exp_allowed = !occupied(cfg_hold_channel_reg, PIPE_DEPTH) && before_count == 0;
        if (cfg_apply_allowed !== exp_allowed) begin
          report_error("cfg_apply_allowed differs from the reference");
        end
        if (exp_allowed) begin
          applies = applies + 1;
        end else begin
          apply_blocked_cycles = apply_blocked_cycles + 1;
        end
      end
      // Head of the skid, examined in the order of the Issue stage rules (a bad channel
      // never reaches it: it is dropped at the input)
      next_valid = 1'b0;
      next_channel = 4'd0;
      next_data = {SMP_W{1'b0}};
      next_restart = 1'b0;
      if (skid_count > 0) begin
        head_channel = skid_channel[0];
        if (head_channel >= CHANNELS) begin
          report_error("sample of a bad channel reached the skid head");
          skid_pop;
        end else begin
          // Rule 1: behind the held write of its channel the head waits, unless the write
          // applies now; then it goes on with the written enable and restart set
          head_behind_cfg = cfg_hold_reg && cfg_hold_channel_reg == head_channel &&
              skid_after_cfg[0];
          head_with_apply = head_behind_cfg && exp_allowed;
          head_enabled = head_with_apply ? cfg_hold_enable_reg : channel_enable_reg[head_channel];
          if (head_with_apply) begin
            apply_cycle_passes = apply_cycle_passes + 1;
          end
          if (head_behind_cfg && !head_with_apply) begin
            cfg_waits = cfg_waits + 1;
          end else if (!head_enabled) begin
            disabled_drops = disabled_drops + 1;
            skid_pop;
          end else if (occupied(head_channel, HAZARD_DEPTH)) begin
            hazard_waits = hazard_waits + 1;
          end else begin
            next_valid = 1'b1;
            next_channel = head_channel;
            next_data = skid_data[0];
            next_restart = head_with_apply || restart_flags_reg[head_channel];
            skid_pop;
          end
        end
      end
      // Entries present at a cfg handshake are before it; the one taken now is after it
      if (cfg_accepted) begin
        for (entry = 0; entry < skid_count; entry = entry + 1) begin
          skid_after_cfg[entry] = 1'b0;
        end
      end
      // Input filter (Issue stage): a bad channel is dropped and flagged; a disabled
      // channel is dropped silently unless a cfg write is held or being taken now
      if (s_smp_valid && s_smp_ready) begin
        accepted_samples = accepted_samples + 1;
        if (cfg_accepted && cfg_request_channel == s_smp_channel) begin
          same_cycle_orders = same_cycle_orders + 1;
        end
        if (s_smp_channel >= CHANNELS) begin
          bad_drops = bad_drops + 1;
          bad_pending_cycle[bad_pending_count] = cycle_count;
          bad_pending_count = bad_pending_count + 1;
        end else if (!channel_enable_reg[s_smp_channel] && !cfg_hold_reg && !cfg_accepted) begin
          disabled_drops = disabled_drops + 1;
        end else begin
          skid_channel[skid_count] = s_smp_channel;
          skid_data[skid_count] = s_smp_data;
          skid_after_cfg[skid_count] = cfg_accepted || cfg_hold_reg;
          skid_count = skid_count + 1;
        end
      end
      // bad_channel: one pulse per dropped sample, in its handshake cycle or the next
      if (bad_channel === 1'b1) begin
        if (bad_pending_count == 0) begin
          report_error("bad_channel pulse without a sample of a bad channel");
        end else begin
          if (cycle_count - bad_pending_cycle[0] > 1) begin
            report_error("bad_channel pulse late");
          end
          for (entry = 0; entry < 7; entry = entry + 1) begin
            bad_pending_cycle[entry] = bad_pending_cycle[entry+1];
          end
          bad_pending_count = bad_pending_count - 1;
        end
      end else if (bad_channel !== 1'b0) begin
        report_error("bad_channel unknown");
      end
      if (bad_pending_count > 0 && cycle_count - bad_pending_cycle[0] >= 1) begin
        report_error("bad channel sample dropped without a bad_channel pulse");
        bad_pending_count = 0;
      end
      if (skid_count > 2) begin
        report_error("more than two samples in the skid");
        skid_count = 2;
      end
      exp_ready = (skid_count < 2);
      exp_issue_valid = next_valid;
      exp_issue_channel = next_channel;
      exp_issue_data = next_data;
      exp_issue_restart = next_restart;
      for (stage = PIPE_DEPTH; stage >= 2; stage = stage - 1) begin
        occ_valid[stage]   = occ_valid[stage-1];
        occ_channel[stage] = occ_channel[stage-1];
      end
    end
  end

  // ---------------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------------
  task automatic preset_enables(input [CHANNELS-1:0] mask);
    begin
      @(negedge clk);
      preset_request = 1'b1;
      preset_mask = mask;
      @(negedge clk);
      preset_request = 1'b0;
    end
  endtask

  // Waits until the source is idle and the unit has drained its skid and pipeline
  task automatic drain;
    integer guard;
    begin
      mode  = MODE_IDLE;
      guard = 0;
      while ((s_smp_valid || skid_count != 0 || cfg_request || cfg_hold_reg) && guard < 1000) begin
        @(negedge clk);
        guard = guard + 1;
      end
      wait_cycles(PIPE_DEPTH + 2);
    end
  endtask

  task automatic script_add(input integer idle, input [3:0] channel, input with_sample,
                            input with_cfg, input cfg_enable);
    begin
      script_idle[script_length] = idle;
      script_channel[script_length] = channel;
      script_with_sample[script_length] = with_sample;
      script_with_cfg[script_length] = with_cfg;
      script_cfg_enable[script_length] = cfg_enable;
      script_length = script_length + 1;
    end
  endtask

  task automatic run_script;
    integer guard;
    begin
      script_index = 0;
      script_wait = 0;
      mode = MODE_SCRIPT;
      guard = 0;
      while (script_index < script_length && guard < 2000) begin
        @(negedge clk);
        guard = guard + 1;
      end
      drain;
      script_length = 0;
    end
  endtask

  integer seed;
  reg [8*16-1:0] case_name;
  integer stalls_before;
  integer count_before;
  integer passes_before;
  integer reset_index;
  reg [3:0] other_channel;

  // The verdict line's summary of the run
  function automatic string run_summary();
    run_summary = $sformatf("CHANNELS=%0d seed=%0d case=%0s", CHANNELS, seed, case_name);
  endfunction

  initial begin
    read_seed(seed);
    if (!$value$plusargs("case=%s", case_name)) begin
      case_name = "main";
    end
    strict_reset_ready = (case_name == "reset_ready");
    reset_ready_errors = 0;
    first_after_reset  = 1'b0;
    seed_random(seed ^ 32'h5bd1e995);
    error_count = 0;
    cycle_count = 0;
    model_live = 1'b0;
    mode = MODE_IDLE;
    rst = 1'b0;
    s_smp_valid = 1'b0;
    s_smp_channel = 4'd0;
    s_smp_data = {SMP_W{1'b0}};
    data_counter = {SMP_W{1'b0}};
    cfg_request = 1'b0;
    cfg_request_channel = 4'd0;
    cfg_request_enable = 1'b0;
    preset_request = 1'b0;
    preset_mask = {CHANNELS{1'b0}};
    smp_fired = 1'b0;
    cfg_fired = 1'b0;
    mux_slot = 0;
    round_robin_size = 1;
    round_robin_next = 0;
    burst_left = 0;
    idle_left = 0;
    burst_channel = 4'd0;
    script_length = 0;
    script_index = 0;
    script_wait = 0;
    cfg_per_mille = 0;
    bad_per_mille = 0;
    idle_per_mille = 0;
    burst_per_mille = 0;
    stall_cycles = 0;
    hazard_waits = 0;
    cfg_waits = 0;
    bad_drops = 0;
    disabled_drops = 0;
    restart_issues = 0;
    issued_samples = 0;
    accepted_samples = 0;
    applies = 0;
    apply_blocked_cycles = 0;
    same_cycle_orders = 0;
    apply_cycle_passes = 0;
    resets_in_operation = 0;

    // Leave the random initial state through reset
    wait_cycles(3);
    apply_reset(2 + rand_below(3));
    if (issue_valid !== 1'b0) begin
      report_error("after reset: issue_valid high");
    end
    wait_cycles(2);
    if (s_smp_ready !== 1'b1 || issue_valid !== 1'b0 || bad_channel !== 1'b0) begin
      report_error("after reset: s_smp_ready low, issue_valid or bad_channel high");
    end

    if (strict_reset_ready) begin
      // Case reset_ready: the skid is empty after every reset edge, so s_smp_ready is high
      // in the first cycle after reset (Issue stage), also after a reset in operation
      preset_enables({CHANNELS{1'b1}});
      idle_per_mille  = 100;
      burst_per_mille = 300;
      bad_per_mille   = 0;
      cfg_per_mille   = 0;
      for (reset_index = 0; reset_index < 4; reset_index = reset_index + 1) begin
        mode = MODE_RANDOM;
        wait_cycles(50 + rand_below(50));
        apply_reset(1 + rand_below(3));
        preset_enables({CHANNELS{1'b1}});
      end
      drain;
      $display("FIGURE issue_reset_ready channels=%0d resets=5 first_cycle_ready_low=%0d",
               CHANNELS, reset_ready_errors);
      finish_test(run_summary());
    end

    // Steady 16-slot multiplexer, one sample per clock: never a stall
    preset_enables({CHANNELS{1'b1}});
    stalls_before = stall_cycles;
    mux_slot = 0;
    mode = MODE_MUX;
    wait_cycles(MUX_FRAMES * MUX_SLOTS);
    drain;
    $display("FIGURE issue_mux_stalls channels=%0d slots=%0d samples=%0d stall_cycles=%0d",
             CHANNELS, MUX_SLOTS, MUX_FRAMES * (CHANNELS < MUX_SLOTS ? CHANNELS : MUX_SLOTS),
             stall_cycles - stalls_before);
    if (stall_cycles != stalls_before) begin
      report_error("steady multiplexer saw s_smp_ready low");
    end

    // Back-to-back round robin over seven channels: a repeat every seven cycles is the
    // closest one that never waits; six channels must wait
    if (CHANNELS >= 7) begin
      stalls_before = stall_cycles;
      round_robin_size = HAZARD_DEPTH + 1;
      round_robin_next = 0;
      mode = MODE_ROUND_ROBIN;
      wait_cycles(2000);
      drain;
      $display("FIGURE issue_round_robin_stalls channels_used=%0d stall_cycles=%0d",
               round_robin_size, stall_cycles - stalls_before);
      if (stall_cycles != stalls_before) begin
        report_error("round robin of seven channels saw s_smp_ready low");
      end
    end
    if (CHANNELS >= HAZARD_DEPTH) begin
      stalls_before = stall_cycles;
      round_robin_size = HAZARD_DEPTH;
    end else begin
      round_robin_size = CHANNELS;
    end
    stalls_before = stall_cycles;
    round_robin_next = 0;
    mode = MODE_ROUND_ROBIN;
    wait_cycles(1000);
    drain;
    $display("FIGURE issue_round_robin_stalls channels_used=%0d stall_cycles=%0d",
             round_robin_size, stall_cycles - stalls_before);
    if (stall_cycles == stalls_before) begin
      report_error("a repeat inside the hazard window never stalled");
    end

    // Directed cfg ordering on channel 0, with another channel flowing past when possible
    other_channel = (CHANNELS > 1) ? 4'd1 : 4'd0;
    count_before  = cfg_waits;
    passes_before = apply_cycle_passes;
    script_add(0, 4'd0, 1'b1, 1'b0, 1'b0);  // before the cfg
    script_add(0, 4'd0, 1'b1, 1'b1, 1'b1);  // same cycle as the handshake: after it
    script_add(0, other_channel, 1'b1, 1'b0, 1'b0);
    script_add(0, 4'd0, 1'b1, 1'b0, 1'b0);  // later: after it
    script_add(30, 4'd0, 1'b0, 1'b1, 1'b0);  // disable channel 0
    script_add(20, 4'd0, 1'b1, 1'b0, 1'b0);  // dropped silently
    // Enable with a sample in the same cycle, channel 0 idle: the write applies in the next
    // cycle and that sample goes on in it, enabled and with restart (Issue stage, rule 1)
    script_add(3, 4'd0, 1'b1, 1'b1, 1'b1);
    script_add(0, 4'd0, 1'b1, 1'b0, 1'b0);
    script_add(0, other_channel, 1'b1, 1'b0, 1'b0);
    // The same with a disable: the sample goes on with enable 0 and is dropped
    script_add(30, 4'd0, 1'b1, 1'b1, 1'b0);
    script_add(0, other_channel, 1'b1, 1'b0, 1'b0);
    run_script;
    if (cfg_waits == count_before) begin
      report_error("directed cfg ordering never held a sample");
    end
    // Three heads go on in an apply cycle: the one that waited behind the first write (it
    // goes on when that write applies), and one each behind the enable and the disable
    if (apply_cycle_passes - passes_before != 3) begin
      report_error($sformatf(
                   "directed cfg ordering: %0d heads went on in an apply cycle, not 3",
                   apply_cycle_passes - passes_before
                   ));
    end

    // Random traffic: idle gaps, bursts of one channel, bad channels, cfg writes
    preset_enables(rand32(0));
    idle_per_mille = 150;
    burst_per_mille = 120;
    bad_per_mille = 60;
    cfg_per_mille = 15;
    mode = MODE_RANDOM;
    wait_cycles(RANDOM_CYCLES);
    drain;

    // Reset in operation
    mode = MODE_RANDOM;
    for (reset_index = 0; reset_index < 8; reset_index = reset_index + 1) begin
      wait_cycles(RESET_TRAFFIC_CYCLES / 8 + rand_below(50));
      apply_reset(1 + rand_below(3));
      resets_in_operation = resets_in_operation + 1;
      if (issue_valid !== 1'b0) begin
        report_error("after reset in operation: issue_valid high");
      end
      preset_enables(rand32(0) | 1);
      mode = MODE_RANDOM;
    end
    drain;

    $display(
        "FIGURE issue_coverage channels=%0d accepted=%0d issued=%0d hazard_waits=%0d cfg_waits=%0d bad_drops=%0d disabled_drops=%0d restart_issues=%0d applies=%0d apply_blocked_cycles=%0d same_cycle_orders=%0d apply_cycle_passes=%0d resets=%0d",
        CHANNELS, accepted_samples, issued_samples, hazard_waits, cfg_waits, bad_drops,
        disabled_drops, restart_issues, applies, apply_blocked_cycles, same_cycle_orders,
        apply_cycle_passes, resets_in_operation);
    if (hazard_waits == 0 || cfg_waits == 0 || disabled_drops == 0 || restart_issues == 0
        || applies == 0 || apply_blocked_cycles == 0 || same_cycle_orders == 0
        || apply_cycle_passes == 0) begin
      report_error("a rule of the issue stage was never exercised");
    end
    if (CHANNELS < 16 && bad_drops == 0) begin
      report_error("no sample of a bad channel was exercised");
    end

    finish_test(run_summary());
  end

endmodule
