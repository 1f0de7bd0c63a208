// Block-level run of the bound control checkers (Verilator only: Icarus has no bind):
// usher_demod under random sample traffic with gaps, repeats and bad channels, cfg writes
// valid and rejected, err_clear, a stalling sink and resets in operation. The checkers do
// the checking; the bench adds port-level checks of err_input and counts the events seen.
`timescale 1ns / 1ps
module tb_ctrl_bind;

  parameter integer CHANNELS = 8;
  localparam BENCH_NAME = "tb_ctrl_bind";
  localparam integer SMP_W = 12;
  localparam integer PHASE_W = 24;
  localparam integer RUN_CYCLES = 60000;
  localparam integer WATCHDOG_CYCLES = 200000;
  localparam integer MAX_REPORTS = 20;
  localparam integer ERR_LATENCY = 24;  // a bad sample may wait behind a held or stalled head
  localparam integer BIT_RATE_64K = 214748;
  localparam integer BIT_RATE_1K = 3355;

  wire clk;
  reg rst;
  reg s_smp_valid;
  wire s_smp_ready;
  reg [3:0] s_smp_channel;
  reg [SMP_W-1:0] s_smp_data;
  `include "tb_cfg_port.svh"
  wire m_frm_valid;
  reg m_frm_ready;
  wire [3:0] m_frm_channel;
  wire [15:0] m_frm_data;
  wire m_frm_first;
  wire m_frm_last;
  wire m_frm_sum_ok;
  wire err_input;
  wire err_overrun;
  reg err_clear;
  wire [CHANNELS-1:0] lock;
  wire m_sts_valid;
  wire [3:0] m_sts_channel;
  wire [1:0] m_sts_state;
  wire [5:0] m_sts_sync_errs;
  wire m_sts_polarity;
  wire [3:0] m_sts_miss_count;
  wire [7:0] m_sts_agc_gain;
  wire m_sts_carrier_lock;
  wire [7:0] m_sts_dropped;

  tb_clock #(.WATCHDOG_CYCLES(WATCHDOG_CYCLES)) u_clock (.clk(clk));

  usher_demod #(
      .CHANNELS(CHANNELS),
      .SMP_W   (SMP_W),
      .PHASE_W (PHASE_W)
  ) dut (
      .clk               (clk),
      .rst               (rst),
      .s_smp_valid       (s_smp_valid),
      .s_smp_ready       (s_smp_ready),
      .s_smp_channel     (s_smp_channel),
      .s_smp_data        (s_smp_data),
      .s_cfg_valid       (s_cfg_valid),
      .s_cfg_ready       (s_cfg_ready),
      .s_cfg_channel     (s_cfg_channel),
      .s_cfg_enable      (s_cfg_enable),
      .s_cfg_bit_rate    (s_cfg_bit_rate),
      .s_cfg_carrier_kp  (s_cfg_carrier_kp),
      .s_cfg_carrier_ki  (s_cfg_carrier_ki),
      .s_cfg_bit_kp      (s_cfg_bit_kp),
      .s_cfg_bit_ki      (s_cfg_bit_ki),
      .s_cfg_carrier_kf  (s_cfg_carrier_kf),
      .s_cfg_sync_word   (s_cfg_sync_word),
      .s_cfg_frame_len   (s_cfg_frame_len),
      .m_frm_valid       (m_frm_valid),
      .m_frm_ready       (m_frm_ready),
      .m_frm_channel     (m_frm_channel),
      .m_frm_data        (m_frm_data),
      .m_frm_first       (m_frm_first),
      .m_frm_last        (m_frm_last),
      .m_frm_sum_ok      (m_frm_sum_ok),
      .err_input         (err_input),
      .err_overrun       (err_overrun),
      .err_clear         (err_clear),
      .lock              (lock),
      .m_sts_valid       (m_sts_valid),
      .m_sts_ready       (m_frm_ready),
      .m_sts_channel     (m_sts_channel),
      .m_sts_state       (m_sts_state),
      .m_sts_sync_errs   (m_sts_sync_errs),
      .m_sts_polarity    (m_sts_polarity),
      .m_sts_miss_count  (m_sts_miss_count),
      .m_sts_agc_gain    (m_sts_agc_gain),
      .m_sts_carrier_lock(m_sts_carrier_lock),
      .m_sts_dropped     (m_sts_dropped)
  );

  integer error_count;
  integer cycle_count;
  integer seed;
  reg running;
  integer burst_left;
  reg [3:0] burst_channel;
  integer err_due;
  integer clear_quiet;
  reg smp_fired;
  reg cfg_fired;
  integer bad_samples;
  integer bad_cfgs;
  integer cfg_writes;
  integer err_clears;
  integer stall_cycles;
  integer resets_in_operation;

  `include "tb_report.svh"
  `include "tb_random.svh"

  task automatic report_error(input string what);
    report_failure($sformatf("ERROR tb_ctrl_bind cycle %0d: %0s", cycle_count, what));
  endtask

  // Handshakes and the port-level err_input check: a bad sample or rejected cfg write
  // raises err_input within ERR_LATENCY cycles when no err_clear intervenes
  always @(posedge clk) begin
    cycle_count = cycle_count + 1;
    smp_fired   = s_smp_valid && s_smp_ready;
    cfg_fired   = s_cfg_valid && s_cfg_ready;
    if (rst) begin
      err_due = 0;
    end else if (running) begin
      if (s_smp_valid && !s_smp_ready) stall_cycles = stall_cycles + 1;
      if (err_due > 0) begin
        if (err_input === 1'b1) begin
          err_due = 0;
        end else if (err_due == 1) begin
          report_error("err_input did not rise after a bad sample or rejected cfg");
          err_due = 0;
        end else begin
          err_due = err_due - 1;
        end
      end
      if ((smp_fired && s_smp_channel >= CHANNELS)
          || (cfg_fired && (s_cfg_channel >= CHANNELS
                            || (s_cfg_enable && (s_cfg_frame_len == 0 || s_cfg_frame_len > 256))))) begin
        if (err_due == 0) err_due = ERR_LATENCY + 1;
      end
    end
  end

  // Sources on the falling edge
  always @(negedge clk) begin
    if (rst || !running) begin
      s_smp_valid = 1'b0;
      s_cfg_valid = 1'b0;
      err_clear   = 1'b0;
      burst_left  = 0;
    end else begin
      if (!s_smp_valid || smp_fired) begin
        s_smp_valid = 1'b0;
        if (burst_left > 0) begin
          burst_left = burst_left - 1;
          s_smp_valid = 1'b1;
          s_smp_channel = burst_channel;
        end else if (rand_below(100) < 85) begin
          s_smp_valid = 1'b1;
          if (rand_below(100) < 3) begin
            s_smp_channel = CHANNELS + rand_below(16 - CHANNELS);
            bad_samples   = bad_samples + 1;
          end else begin
            s_smp_channel = rand_below(CHANNELS);
          end
          if (rand_below(100) < 4) begin
            burst_channel = s_smp_channel < CHANNELS ? s_smp_channel : 4'd0;
            burst_left = 1 + rand_below(5);
          end
        end
        s_smp_data = rand32(0);
      end
      if (cfg_fired) s_cfg_valid = 1'b0;
      if (!s_cfg_valid && rand_below(1000) < 8) begin
        s_cfg_valid = 1'b1;
        cfg_writes = cfg_writes + 1;
        s_cfg_channel = (rand_below(10) == 0) ? CHANNELS + rand_below(16 - CHANNELS) :
            rand_below(CHANNELS);
        s_cfg_enable = rand_below(10) < 8;
        s_cfg_bit_rate = rand_below(2) ? BIT_RATE_64K : BIT_RATE_1K;
        s_cfg_carrier_kp = 5'd4;
        s_cfg_carrier_ki = 5'd3;
        s_cfg_carrier_kf = 5'd0;
        s_cfg_bit_kp = 5'd3;
        s_cfg_bit_ki = 5'd5;
        s_cfg_sync_word = 32'h1ACFFC1D;
        case (rand_below(
            6
        ))
          0: s_cfg_frame_len = 16'd0;
          1: s_cfg_frame_len = 16'd257;
          default: s_cfg_frame_len = 1 + rand_below(8);
        endcase
        if (s_cfg_channel >= CHANNELS || (s_cfg_enable && (s_cfg_frame_len == 0 || s_cfg_frame_len > 256))) begin
          bad_cfgs = bad_cfgs + 1;
        end
      end
      // err_clear only in quiet stretches, so that the port check above stays exact
      err_clear = 1'b0;
      if (clear_quiet > 0) clear_quiet = clear_quiet - 1;
      if (err_due == 0 && clear_quiet == 0 && rand_below(1000) < 5) begin
        err_clear   = 1'b1;
        err_clears  = err_clears + 1;
        clear_quiet = 2 * ERR_LATENCY;
      end
      m_frm_ready = rand_below(100) < 80;
    end
  end

  integer reset_index;

  initial begin
    read_seed(seed);
    seed_random(seed ^ 32'h68e31da4);
    error_count = 0;
    cycle_count = 0;
    running = 1'b0;
    rst = 1'b0;
    s_smp_valid = 1'b0;
    s_smp_channel = 4'd0;
    s_smp_data = {SMP_W{1'b0}};
    cfg_port_idle();
    m_frm_ready = 1'b1;
    err_clear = 1'b0;
    err_due = 0;
    clear_quiet = 0;
    burst_left = 0;
    burst_channel = 4'd0;
    smp_fired = 1'b0;
    cfg_fired = 1'b0;
    bad_samples = 0;
    bad_cfgs = 0;
    cfg_writes = 0;
    err_clears = 0;
    stall_cycles = 0;
    resets_in_operation = 0;
    repeat (3) @(negedge clk);
    rst = 1'b1;
    repeat (3) @(negedge clk);
    rst = 1'b0;
    running = 1'b1;
    for (reset_index = 0; reset_index < 4; reset_index = reset_index + 1) begin
      repeat (RUN_CYCLES / 4) @(negedge clk);
      rst = 1'b1;
      repeat (1 + rand_below(3)) @(negedge clk);
      rst = 1'b0;
      resets_in_operation = resets_in_operation + 1;
    end
    running = 1'b0;
    repeat (50) @(negedge clk);
    $display(
        "FIGURE ctrl_bind_coverage cycles=%0d cfg_writes=%0d bad_cfgs=%0d bad_samples=%0d err_clears=%0d stall_cycles=%0d resets=%0d",
        cycle_count, cfg_writes, bad_cfgs, bad_samples, err_clears, stall_cycles,
        resets_in_operation);
    if (bad_samples == 0 || bad_cfgs == 0 || err_clears == 0 || stall_cycles == 0) begin
      report_error("an event class was never exercised");
    end
    finish_test($sformatf("seed=%0d", seed));
  end

endmodule
