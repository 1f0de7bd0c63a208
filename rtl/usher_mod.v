// usher_mod: trackside frame formatter and BPSK modulator. Frames of a sync word, N data
// words (s_dat or an O.150 test sequence) and Fletcher-32 go out as NRZ-L BPSK samples,
// one per sample strobe of CLK_DIV clocks, on a valid/ready bus for a DAC.
module usher_mod #(
    parameter SMP_W = 12,
    parameter PHASE_W = 24,
    parameter DCO_TABLE_W = 10,
    parameter MAXLEN = 256,
    parameter CLK_DIV = 16
) (
    clk,
    rst,
    s_cfg_valid,
    s_cfg_ready,
    s_cfg_enable,
    s_cfg_bit_rate,
    s_cfg_carrier_inc,
    s_cfg_sync_word,
    s_cfg_frame_len,
    s_cfg_amp_shift,
    s_cfg_amp_mant,
    s_cfg_invert,
    s_cfg_source,
    s_dat_valid,
    s_dat_ready,
    s_dat_data,
    m_smp_valid,
    m_smp_ready,
    m_smp_data,
    active,
    err_cfg,
    err_underrun,
    err_late,
    err_clear
);

  // Each unit uses only some of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "usher_defs.vh"
  `include "usher_mod_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Derived from the parameters by the formulas of the specification
  localparam WORD_IDX_W = (MAXLEN > 1) ? $clog2(MAXLEN) : 1;
  localparam LEN_W = WORD_IDX_W + 1;
  localparam DIV_W = (CLK_DIV > 1) ? $clog2(CLK_DIV) : 1;

  input clk;
  input rst;
  input s_cfg_valid;
  output s_cfg_ready;
  input s_cfg_enable;
  input [PHASE_W-1:0] s_cfg_bit_rate;
  input [PHASE_W-1:0] s_cfg_carrier_inc;
  input [SYNC_W-1:0] s_cfg_sync_word;
  input [FRAME_LEN_W-1:0] s_cfg_frame_len;
  input [AMP_SHIFT_W-1:0] s_cfg_amp_shift;
  input [AMP_MANT_W-1:0] s_cfg_amp_mant;
  input s_cfg_invert;
  input [SOURCE_W-1:0] s_cfg_source;
  input s_dat_valid;
  output s_dat_ready;
  input [WORD_W-1:0] s_dat_data;
  output m_smp_valid;
  input m_smp_ready;
  output [SMP_W-1:0] m_smp_data;
  output active;
  output err_cfg;
  output err_underrun;
  output err_late;
  input err_clear;

  // ---------------------------------------------------------------------------------
  // Parameter ranges (specification, Parameters): an illegal value stops elaboration
  // on a module that does not exist, named for the parameter.
  // ---------------------------------------------------------------------------------
  generate
    if (SMP_W < 8 || SMP_W > 16) begin : g_illegal_smp_w
      usher_mod_illegal_SMP_W u_illegal ();
    end
    if (PHASE_W < 20 || PHASE_W > 28) begin : g_illegal_phase_w
      usher_mod_illegal_PHASE_W u_illegal ();
    end
    if (DCO_TABLE_W < 6 || DCO_TABLE_W > 12) begin : g_illegal_dco_table_w
      usher_mod_illegal_DCO_TABLE_W u_illegal ();
    end
    if (MAXLEN < 1 || MAXLEN > 1024) begin : g_illegal_maxlen
      usher_mod_illegal_MAXLEN u_illegal ();
    end
    if (CLK_DIV < 2 || CLK_DIV > 64) begin : g_illegal_clk_div
      usher_mod_illegal_CLK_DIV u_illegal ();
    end
  endgenerate

  // ---------------------------------------------------------------------------------
  // Configuration: checked and applied at the handshake (specification, Configuration)
  // ---------------------------------------------------------------------------------
  // Accepted bit-rate words: usher_demod's 1 kbit/s and 64 kbit/s words. 64-bit
  // arithmetic for PHASE_W up to 28.
  localparam [63:0] PHASE_SCALE = 64'd1 << PHASE_W;
  localparam [63:0] BIT_RATE_MIN_WIDE = (PHASE_SCALE + 64'd2500) / 64'd5000;
  localparam [63:0] BIT_RATE_MAX_WIDE = (PHASE_SCALE * 64'd8 + 64'd312) / 64'd625;
  localparam [PHASE_W-1:0] BIT_RATE_MIN = BIT_RATE_MIN_WIDE[PHASE_W-1:0];
  localparam [PHASE_W-1:0] BIT_RATE_MAX = BIT_RATE_MAX_WIDE[PHASE_W-1:0];
  localparam [FRAME_LEN_W-1:0] FRAME_LEN_MIN = 1;
  localparam [FRAME_LEN_W-1:0] FRAME_LEN_MAX = MAXLEN[FRAME_LEN_W-1:0];

  reg  s_cfg_ready_reg;
  reg  active_reg;

  wire cfg_handshake = s_cfg_valid && s_cfg_ready_reg;
  wire cfg_frame_len_ok = (s_cfg_frame_len >= FRAME_LEN_MIN) && (s_cfg_frame_len <= FRAME_LEN_MAX);
  wire cfg_bit_rate_ok = (s_cfg_bit_rate >= BIT_RATE_MIN) && (s_cfg_bit_rate <= BIT_RATE_MAX);
  wire cfg_source_ok = (s_cfg_source != SRC_RESERVED);
  wire cfg_settings_ok = cfg_frame_len_ok && cfg_bit_rate_ok && cfg_source_ok;
  wire cfg_start = cfg_handshake && s_cfg_enable && cfg_settings_ok;
  wire cfg_stop = cfg_handshake && !cfg_start;
  wire cfg_reject = cfg_handshake && s_cfg_enable && !cfg_settings_ok;
  // The buffer keeps its words only when a start follows a disabled state (a preload).
  wire buffer_flush = cfg_stop || (cfg_start && active_reg);

  wire active_next = cfg_start || (active_reg && !cfg_stop);

  always @(posedge clk) begin
    if (rst) begin
      // Low after each edge with rst high; a write taken as rst rises is lost with the reset
      s_cfg_ready_reg <= 1'b0;
      active_reg <= 1'b0;
    end else begin
      s_cfg_ready_reg <= 1'b1;
      active_reg <= active_next;
    end
  end

  // Settings: datapath values, clocked only by an accepted enable write. Only lengths
  // 1 .. MAXLEN are ever stored, so the truncated length is exact.
  reg [PHASE_W-1:0] bit_rate_reg;
  reg [PHASE_W-1:0] carrier_inc_reg;
  reg [SYNC_W-1:0] sync_word_reg;
  reg [LEN_W-1:0] frame_len_reg;
  reg [AMP_SHIFT_W-1:0] amp_shift_reg;
  reg [AMP_MANT_W-1:0] amp_mant_reg;
  reg invert_reg;
  reg [SOURCE_W-1:0] source_reg;

  wire [LEN_W-1:0] cfg_frame_len_stored = s_cfg_frame_len[LEN_W-1:0];
  wire settings_clk;

  usher_clock_gate u_settings_gate (
      .clk        (clk),
      .enable     (cfg_start),
      .test_enable(GATE_TEST_OFF),
      .gated_clk  (settings_clk)
  );

  always @(posedge settings_clk) begin
    bit_rate_reg <= s_cfg_bit_rate;
    carrier_inc_reg <= s_cfg_carrier_inc;
    sync_word_reg <= s_cfg_sync_word;
    frame_len_reg <= cfg_frame_len_stored;
    amp_shift_reg <= s_cfg_amp_shift;
    amp_mant_reg <= s_cfg_amp_mant;
    invert_reg <= s_cfg_invert;
    source_reg <= s_cfg_source;
  end

  // The formatter starts a frame at the write's own edge, from the write's settings. A
  // write that does not start is a stop, for which the formatter ignores these values, so
  // the bare handshake steers the multiplexers and the range checks stay off this path.
  wire [SYNC_W-1:0] sync_word_now = cfg_handshake ? s_cfg_sync_word : sync_word_reg;
  wire [LEN_W-1:0] frame_len_now = cfg_handshake ? cfg_frame_len_stored : frame_len_reg;
  wire [SOURCE_W-1:0] source_now = cfg_handshake ? s_cfg_source : source_reg;

  // ---------------------------------------------------------------------------------
  // Sample strobes and steps (specification, Sample timing)
  // ---------------------------------------------------------------------------------
  localparam [31:0] DIV_LAST_WIDE = CLK_DIV - 1;
  localparam [DIV_W-1:0] DIV_LAST = DIV_LAST_WIDE[DIV_W-1:0];
  localparam [DIV_W-1:0] DIV_ONE = 1;

  reg [DIV_W-1:0] div_count_reg;
  reg pending_reg;
  reg m_smp_valid_reg;

  wire strobe = active_reg && (div_count_reg == {DIV_W{1'b0}});
  wire sample_free = !m_smp_valid_reg || m_smp_ready;
  wire demand = strobe || pending_reg;
  wire running_step = active_reg && !cfg_handshake;
  wire step = running_step && demand && sample_free;
  wire late = running_step && strobe && (pending_reg || !sample_free);
  wire pending_next = running_step && ((strobe && pending_reg) || (demand && !step));

  wire [DIV_W-1:0] div_count_next = cfg_start ? {DIV_W{1'b0}} :
      (div_count_reg == DIV_LAST) ? {DIV_W{1'b0}} : div_count_reg + DIV_ONE;

  // The divider runs only while active; disabled, its clock stops.
  wire divider_load = rst || active_reg || cfg_handshake;
  wire divider_clk;

  usher_clock_gate u_divider_gate (
      .clk        (clk),
      .enable     (divider_load),
      .test_enable(GATE_TEST_OFF),
      .gated_clk  (divider_clk)
  );

  always @(posedge divider_clk) begin
    if (rst) begin
      div_count_reg <= {DIV_W{1'b0}};
      pending_reg   <= 1'b0;
    end else begin
      div_count_reg <= div_count_next;
      pending_reg   <= pending_next;
    end
  end

  // ---------------------------------------------------------------------------------
  // NCOs, formatter and modulator
  // ---------------------------------------------------------------------------------
  reg [PHASE_W-1:0] carrier_phase_reg;
  reg [PHASE_W-1:0] bit_phase_reg;
  reg signed [DCO_W-1:0] carrier_cos_reg;
  reg [SMP_W-1:0] m_smp_data_reg;

  wire [PHASE_W-1:0] carrier_phase_advanced;
  wire [PHASE_W-1:0] bit_phase_advanced;
  wire bit_end;

  usher_mod_nco #(
      .PHASE_W(PHASE_W)
  ) u_nco (
      .carrier_phase         (carrier_phase_reg),
      .carrier_inc           (carrier_inc_reg),
      .bit_phase             (bit_phase_reg),
      .bit_rate              (bit_rate_reg),
      .carrier_phase_advanced(carrier_phase_advanced),
      .bit_phase_advanced    (bit_phase_advanced),
      .bit_end               (bit_end)
  );

  wire [LEN_W-1:0] buffer_level;
  wire [WORD_W-1:0] buffer_data;
  wire read_request;
  wire line_bit;
  wire underrun;
  // Observed by the bound checkers only
  /* verilator lint_off UNUSEDSIGNAL */
  wire formatter_running;
  wire frame_start;
  /* verilator lint_on UNUSEDSIGNAL */

  usher_mod_buffer #(
      .MAXLEN(MAXLEN)
  ) u_buffer (
      .clk         (clk),
      .rst         (rst),
      .s_dat_valid (s_dat_valid),
      .s_dat_ready (s_dat_ready),
      .s_dat_data  (s_dat_data),
      .flush       (buffer_flush),
      .read_request(read_request),
      .read_data   (buffer_data),
      .level       (buffer_level)
  );

  // A flushed buffer counts as empty for a frame start in the same cycle.
  wire [LEN_W-1:0] buffer_level_seen = buffer_flush ? {LEN_W{1'b0}} : buffer_level;

  usher_mod_formatter #(
      .MAXLEN(MAXLEN)
  ) u_formatter (
      .clk         (clk),
      .rst         (rst),
      .start       (cfg_start),
      .stop        (cfg_stop),
      .bit_step    (step && bit_end),
      .sync_word   (sync_word_now),
      .frame_len   (frame_len_now),
      .source      (source_now),
      .buffer_level(buffer_level_seen),
      .buffer_data (buffer_data),
      .line_bit    (line_bit),
      .read_request(read_request),
      .underrun    (underrun),
      .running     (formatter_running),
      .frame_start (frame_start)
  );

  // The cosine of the current carrier phase is registered with the phase, so the
  // table lookup and the gain arithmetic fall in different clock cycles.
  wire [PHASE_W-1:0] carrier_phase_next = cfg_start ? {PHASE_W{1'b0}} : carrier_phase_advanced;
  wire [PHASE_W-1:0] bit_phase_next = cfg_start ? {PHASE_W{1'b0}} : bit_phase_advanced;
  wire signed [DCO_W-1:0] carrier_cos_next;
  wire signed [SMP_W-1:0] sample;

  usher_mod_modulator #(
      .SMP_W(SMP_W),
      .DCO_TABLE_W(DCO_TABLE_W)
  ) u_modulator (
      .table_phase(carrier_phase_next[PHASE_W-1:PHASE_W-DCO_TABLE_W]),
      .carrier_cos(carrier_cos_next),
      .sample_cos (carrier_cos_reg),
      .line_bit   (line_bit),
      .invert     (invert_reg),
      .amp_shift  (amp_shift_reg),
      .amp_mant   (amp_mant_reg),
      .sample     (sample)
  );

  wire nco_load = step || cfg_start;
  wire nco_clk;

  usher_clock_gate u_nco_gate (
      .clk        (clk),
      .enable     (nco_load),
      .test_enable(GATE_TEST_OFF),
      .gated_clk  (nco_clk)
  );

  always @(posedge nco_clk) begin
    carrier_phase_reg <= carrier_phase_next;
    bit_phase_reg <= bit_phase_next;
    carrier_cos_reg <= carrier_cos_next;
  end

  wire sample_clk;

  usher_clock_gate u_sample_gate (
      .clk        (clk),
      .enable     (step),
      .test_enable(GATE_TEST_OFF),
      .gated_clk  (sample_clk)
  );

  always @(posedge sample_clk) begin
    m_smp_data_reg <= sample;
  end

  // ---------------------------------------------------------------------------------
  // Output valid and sticky flags
  // ---------------------------------------------------------------------------------
  reg  err_cfg_reg;
  reg  err_underrun_reg;
  reg  err_late_reg;

  wire m_smp_valid_next = step || (m_smp_valid_reg && !m_smp_ready);

  always @(posedge clk) begin
    if (rst) begin
      m_smp_valid_reg <= 1'b0;
      err_cfg_reg <= 1'b0;
      err_underrun_reg <= 1'b0;
      err_late_reg <= 1'b0;
    end else begin
      m_smp_valid_reg <= m_smp_valid_next;
      err_cfg_reg <= cfg_reject || (err_cfg_reg && !err_clear);
      err_underrun_reg <= underrun || (err_underrun_reg && !err_clear);
      err_late_reg <= late || (err_late_reg && !err_clear);
    end
  end

  assign s_cfg_ready = s_cfg_ready_reg;
  assign m_smp_valid = m_smp_valid_reg;
  assign m_smp_data = m_smp_data_reg;
  assign active = active_reg;
  assign err_cfg = err_cfg_reg;
  assign err_underrun = err_underrun_reg;
  assign err_late = err_late_reg;

endmodule
