// Top-level testbench of usher_demod: 80 MHz clock and reset, ADC-multiplexer and config
// BFMs replaying a scenario's stimulus, frame sink with stalls, protocol monitor, and the
// scoreboard against the receiver model and the transmitted truth, status sink, cycle
// watchdog. Ends with PASS or FAIL. Checkers bound into the design: Verilator build only.
`timescale 1ns / 1ps
module tb_top;

  parameter integer CHANNELS = 8;
  parameter integer SMP_W = 12;
  parameter integer PHASE_W = 24;
  parameter integer MAXLEN = 256;
  parameter integer POWER_ON_RESET_CYCLES = 8;

  reg clk;
  reg power_on_reset;
  reg [63:0] cycle;
  reg test_end;
  reg [8*64-1:0] scenario;
  reg [63:0] watchdog_cycles;
  integer errors;

  wire rst_request;
  wire rst = power_on_reset | rst_request;

  wire s_smp_valid;
  wire s_smp_ready;
  wire [3:0] s_smp_channel;
  wire [SMP_W-1:0] s_smp_data;
  wire s_cfg_valid;
  wire s_cfg_ready;
  wire [3:0] s_cfg_channel;
  wire s_cfg_enable;
  wire [PHASE_W-1:0] s_cfg_bit_rate;
  wire [4:0] s_cfg_carrier_kp;
  wire [4:0] s_cfg_carrier_ki;
  wire [4:0] s_cfg_bit_kp;
  wire [4:0] s_cfg_bit_ki;
  wire [4:0] s_cfg_carrier_kf;
  wire [31:0] s_cfg_sync_word;
  wire [15:0] s_cfg_frame_len;
  wire m_frm_valid;
  wire m_frm_ready;
  wire [3:0] m_frm_channel;
  wire [15:0] m_frm_data;
  wire m_frm_first;
  wire m_frm_last;
  wire m_frm_sum_ok;
  wire err_input;
  wire err_overrun;
  wire err_clear;
  wire [CHANNELS-1:0] lock;
  wire m_sts_valid;
  wire m_sts_ready;
  wire [3:0] m_sts_channel;
  wire [1:0] m_sts_state;
  wire [5:0] m_sts_sync_errs;
  wire m_sts_polarity;
  wire [3:0] m_sts_miss_count;
  wire [7:0] m_sts_agc_gain;
  wire m_sts_carrier_lock;
  wire [7:0] m_sts_dropped;
  wire sts_stalls;

  wire cfg_request;
  wire cfg_done;
  wire [3:0] cfg_channel;
  wire cfg_enable;
  wire [PHASE_W-1:0] cfg_bit_rate;
  wire [4:0] cfg_carrier_kp;
  wire [4:0] cfg_carrier_ki;
  wire [4:0] cfg_bit_kp;
  wire [4:0] cfg_bit_ki;
  wire [4:0] cfg_carrier_kf;
  wire [31:0] cfg_sync_word;
  wire [15:0] cfg_frame_len;
  wire stimulus_done;
  wire checks_done;
  wire [31:0] mux_errors;
  wire [31:0] monitor_errors;
  wire [31:0] scoreboard_errors;
  wire [31:0] frames_matched;

  // 80 MHz: 12.5 ns period.
  initial begin
    clk = 1'b0;
    forever #6.25 clk = ~clk;
  end

  initial begin
    power_on_reset = 1'b1;
    cycle = 64'd0;
    test_end = 1'b0;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "unnamed";
    if (!$value$plusargs("watchdog_cycles=%d", watchdog_cycles)) watchdog_cycles = 64'd400000000;
    repeat (POWER_ON_RESET_CYCLES) @(posedge clk);
    power_on_reset <= 1'b0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 64'd1;
    if (cycle >= watchdog_cycles) begin
      $display("ERROR tb_top: watchdog fired at cycle %0d", cycle);
      $display("FAIL tb_top scenario=%0s: watchdog fired before the stimulus ended", scenario);
      $fatal(1, "tb_top failed");
    end
  end

  initial begin
    wait (stimulus_done === 1'b1);
    @(posedge clk);
    test_end <= 1'b1;
    wait (checks_done === 1'b1);
    @(posedge clk);
    errors = mux_errors + monitor_errors + scoreboard_errors + u_cfg.error_count;
    // Every cfg record of the stimulus became exactly one s_cfg handshake.
    if (u_cfg.writes != u_mux.cfg_records) begin
      $display("ERROR tb_top: %0d cfg records in the stimulus but %0d s_cfg handshakes",
               u_mux.cfg_records, u_cfg.writes);
      errors = errors + 1;
    end
    $display(
        "FIGURE top_run scenario=%0s cycles=%0d samples=%0d cfg_writes=%0d frames_matched=%0d errors=%0d",
        scenario, cycle, u_mux.samples_sent, u_cfg.writes, frames_matched, errors);
    if (errors == 0 && frames_matched > 0) begin
      $display("PASS tb_top scenario=%0s: %0d frames matched the model in %0d cycles", scenario,
               frames_matched, cycle);
      $finish;
    end else begin
      if (frames_matched == 0) $display("ERROR tb_top: no frame was matched against the model");
      $display("FAIL tb_top scenario=%0s: %0d errors, %0d frames matched", scenario, errors,
               frames_matched);
      $fatal(1, "tb_top failed");
    end
  end

  usher_demod #(
      .CHANNELS(CHANNELS),
      .SMP_W(SMP_W),
      .PHASE_W(PHASE_W),
      .MAXLEN(MAXLEN)
  ) u_dut (
      .clk(clk),
      .rst(rst),
      .s_smp_valid(s_smp_valid),
      .s_smp_ready(s_smp_ready),
      .s_smp_channel(s_smp_channel),
      .s_smp_data(s_smp_data),
      .s_cfg_valid(s_cfg_valid),
      .s_cfg_ready(s_cfg_ready),
      .s_cfg_channel(s_cfg_channel),
      .s_cfg_enable(s_cfg_enable),
      .s_cfg_bit_rate(s_cfg_bit_rate),
      .s_cfg_carrier_kp(s_cfg_carrier_kp),
      .s_cfg_carrier_ki(s_cfg_carrier_ki),
      .s_cfg_bit_kp(s_cfg_bit_kp),
      .s_cfg_bit_ki(s_cfg_bit_ki),
      .s_cfg_carrier_kf(s_cfg_carrier_kf),
      .s_cfg_sync_word(s_cfg_sync_word),
      .s_cfg_frame_len(s_cfg_frame_len),
      .m_frm_valid(m_frm_valid),
      .m_frm_ready(m_frm_ready),
      .m_frm_channel(m_frm_channel),
      .m_frm_data(m_frm_data),
      .m_frm_first(m_frm_first),
      .m_frm_last(m_frm_last),
      .m_frm_sum_ok(m_frm_sum_ok),
      .err_input(err_input),
      .err_overrun(err_overrun),
      .err_clear(err_clear),
      .lock(lock),
      .m_sts_valid(m_sts_valid),
      .m_sts_ready(m_sts_ready),
      .m_sts_channel(m_sts_channel),
      .m_sts_state(m_sts_state),
      .m_sts_sync_errs(m_sts_sync_errs),
      .m_sts_polarity(m_sts_polarity),
      .m_sts_miss_count(m_sts_miss_count),
      .m_sts_agc_gain(m_sts_agc_gain),
      .m_sts_carrier_lock(m_sts_carrier_lock),
      .m_sts_dropped(m_sts_dropped)
  );

  tb_smp_mux_bfm #(
      .SMP_W  (SMP_W),
      .PHASE_W(PHASE_W)
  ) u_mux (
      .clk(clk),
      .rst(rst),
      .s_smp_valid(s_smp_valid),
      .s_smp_ready(s_smp_ready),
      .s_smp_channel(s_smp_channel),
      .s_smp_data(s_smp_data),
      .cfg_request(cfg_request),
      .cfg_done(cfg_done),
      .cfg_channel(cfg_channel),
      .cfg_enable(cfg_enable),
      .cfg_bit_rate(cfg_bit_rate),
      .cfg_carrier_kp(cfg_carrier_kp),
      .cfg_carrier_ki(cfg_carrier_ki),
      .cfg_bit_kp(cfg_bit_kp),
      .cfg_bit_ki(cfg_bit_ki),
      .cfg_carrier_kf(cfg_carrier_kf),
      .cfg_sync_word(cfg_sync_word),
      .cfg_frame_len(cfg_frame_len),
      .rst_request(rst_request),
      .err_clear(err_clear),
      .done(stimulus_done),
      .error_count(mux_errors)
  );

  tb_cfg_bfm #(
      .PHASE_W(PHASE_W)
  ) u_cfg (
      .clk(clk),
      .rst(rst),
      .cfg_request(cfg_request),
      .cfg_done(cfg_done),
      .cfg_channel(cfg_channel),
      .cfg_enable(cfg_enable),
      .cfg_bit_rate(cfg_bit_rate),
      .cfg_carrier_kp(cfg_carrier_kp),
      .cfg_carrier_ki(cfg_carrier_ki),
      .cfg_bit_kp(cfg_bit_kp),
      .cfg_bit_ki(cfg_bit_ki),
      .cfg_carrier_kf(cfg_carrier_kf),
      .cfg_sync_word(cfg_sync_word),
      .cfg_frame_len(cfg_frame_len),
      .s_cfg_valid(s_cfg_valid),
      .s_cfg_ready(s_cfg_ready),
      .s_cfg_channel(s_cfg_channel),
      .s_cfg_enable(s_cfg_enable),
      .s_cfg_bit_rate(s_cfg_bit_rate),
      .s_cfg_carrier_kp(s_cfg_carrier_kp),
      .s_cfg_carrier_ki(s_cfg_carrier_ki),
      .s_cfg_bit_kp(s_cfg_bit_kp),
      .s_cfg_bit_ki(s_cfg_bit_ki),
      .s_cfg_carrier_kf(s_cfg_carrier_kf),
      .s_cfg_sync_word(s_cfg_sync_word),
      .s_cfg_frame_len(s_cfg_frame_len)
  );

  tb_frm_sink u_sink (
      .clk(clk),
      .rst(rst),
      .m_frm_ready(m_frm_ready)
  );

  tb_sts_sink u_sts_sink (
      .clk(clk),
      .rst(rst),
      .m_sts_ready(m_sts_ready),
      .stalls_enabled(sts_stalls)
  );

  tb_protocol_monitor #(
      .CHANNELS(CHANNELS),
      .SMP_W(SMP_W),
      .PHASE_W(PHASE_W),
      .MAXLEN(MAXLEN)
  ) u_monitor (
      .clk(clk),
      .rst(rst),
      .s_smp_valid(s_smp_valid),
      .s_smp_ready(s_smp_ready),
      .s_smp_channel(s_smp_channel),
      .s_smp_data(s_smp_data),
      .s_cfg_valid(s_cfg_valid),
      .s_cfg_ready(s_cfg_ready),
      .s_cfg_payload({
        s_cfg_channel,
        s_cfg_enable,
        s_cfg_bit_rate,
        s_cfg_carrier_kp,
        s_cfg_carrier_ki,
        s_cfg_bit_kp,
        s_cfg_bit_ki,
        s_cfg_carrier_kf,
        s_cfg_sync_word,
        s_cfg_frame_len
      }),
      .m_frm_valid(m_frm_valid),
      .m_frm_ready(m_frm_ready),
      .m_frm_channel(m_frm_channel),
      .m_frm_data(m_frm_data),
      .m_frm_first(m_frm_first),
      .m_frm_last(m_frm_last),
      .m_frm_sum_ok(m_frm_sum_ok),
      .err_input(err_input),
      .err_overrun(err_overrun),
      .lock(lock),
      .m_sts_valid(m_sts_valid),
      .m_sts_ready(m_sts_ready),
      .m_sts_payload({
        m_sts_channel,
        m_sts_state,
        m_sts_sync_errs,
        m_sts_polarity,
        m_sts_miss_count,
        m_sts_agc_gain,
        m_sts_carrier_lock,
        m_sts_dropped
      }),
      .test_end(test_end),
      .error_count(monitor_errors)
  );

  tb_scoreboard #(
      .CHANNELS(CHANNELS),
      .PHASE_W (PHASE_W),
      .MAXLEN  (MAXLEN)
  ) u_scoreboard (
      .clk(clk),
      .rst(rst),
      .cycle(cycle),
      .s_smp_valid(s_smp_valid),
      .s_smp_ready(s_smp_ready),
      .s_smp_channel(s_smp_channel),
      .s_cfg_valid(s_cfg_valid),
      .s_cfg_ready(s_cfg_ready),
      .s_cfg_channel(s_cfg_channel),
      .s_cfg_enable(s_cfg_enable),
      .s_cfg_bit_rate(s_cfg_bit_rate),
      .s_cfg_sync_word(s_cfg_sync_word),
      .s_cfg_frame_len(s_cfg_frame_len),
      .m_frm_valid(m_frm_valid),
      .m_frm_ready(m_frm_ready),
      .m_frm_channel(m_frm_channel),
      .m_frm_data(m_frm_data),
      .m_frm_first(m_frm_first),
      .m_frm_last(m_frm_last),
      .m_frm_sum_ok(m_frm_sum_ok),
      .err_input(err_input),
      .err_overrun(err_overrun),
      .lock(lock),
      .m_sts_valid(m_sts_valid),
      .m_sts_ready(m_sts_ready),
      .m_sts_channel(m_sts_channel),
      .m_sts_state(m_sts_state),
      .m_sts_sync_errs(m_sts_sync_errs),
      .m_sts_polarity(m_sts_polarity),
      .m_sts_miss_count(m_sts_miss_count),
      .m_sts_agc_gain(m_sts_agc_gain),
      .m_sts_carrier_lock(m_sts_carrier_lock),
      .m_sts_dropped(m_sts_dropped),
      .sts_stalls(sts_stalls),
      .test_end(test_end),
      .checks_done(checks_done),
      .error_count(scoreboard_errors),
      .frames_matched(frames_matched)
  );

endmodule
