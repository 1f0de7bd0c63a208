// usher-demod: time-multiplexed BPSK telemetry demodulator for up to 16 channels.
// Issue stage, configuration store, the context pipeline P1..P9 with its context
// partitions A..D, frame buffer and frame output, link status bus, error flags and lock.
module usher_demod #(
    parameter CHANNELS    = 8,
    parameter SMP_W       = 12,
    parameter PHASE_W     = 24,
    parameter DCO_TABLE_W = 10,
    parameter MAXLEN      = 256,
    parameter SYNC_ERRS   = 2,
    parameter MISS_LIMIT  = 3,
    parameter CARRIER_INC = 3355443
) (
    clk,
    rst,
    s_smp_valid,
    s_smp_ready,
    s_smp_channel,
    s_smp_data,
    s_cfg_valid,
    s_cfg_ready,
    s_cfg_channel,
    s_cfg_enable,
    s_cfg_bit_rate,
    s_cfg_carrier_kp,
    s_cfg_carrier_ki,
    s_cfg_bit_kp,
    s_cfg_bit_ki,
    s_cfg_carrier_kf,
    s_cfg_sync_word,
    s_cfg_frame_len,
    m_frm_valid,
    m_frm_ready,
    m_frm_channel,
    m_frm_data,
    m_frm_first,
    m_frm_last,
    m_frm_sum_ok,
    err_input,
    err_overrun,
    err_clear,
    lock,
    m_sts_valid,
    m_sts_ready,
    m_sts_channel,
    m_sts_state,
    m_sts_sync_errs,
    m_sts_polarity,
    m_sts_miss_count,
    m_sts_agc_gain,
    m_sts_carrier_lock,
    m_sts_dropped
);

  `include "usher_defs.vh"

  // Derived values (specification, Parameters)
  localparam CH_W = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;
  localparam ACC_W = SMP_W + ACC_GUARD_W;
  localparam FREQ_W = PHASE_W - 4;
  localparam RATE_W = PHASE_W - 5;
  localparam WORD_IDX_W = (MAXLEN > 1) ? $clog2(MAXLEN) : 1;
  localparam LEN_W = WORD_IDX_W + 1;
  localparam FRAME_CNT_W = $clog2(WORD_W * (MAXLEN + FRAME_EXTRA_WORDS) + 1);
  localparam BIT_SUM_W = ACC_W + 1;
  localparam RAM_ADDR_W = $clog2(CHANNELS * 2 * (1 << WORD_IDX_W));

  // Position of each stage in the issue stage's scoreboard: stage Pn at bit n-1 and at
  // channel field [(n-1)*CHANNEL_W +: CHANNEL_W].
  localparam P1_POS = 0;
  localparam P2_POS = 1;
  localparam P3_POS = 2;
  localparam P4_POS = 3;
  localparam P5_POS = 4;
  localparam P6_POS = 5;
  localparam P7_POS = 6;
  localparam P8_POS = 7;
  localparam P9_POS = 8;

  // Context partitions (specification, Context partitions), most significant field first.
  // A: carrier_phase, carrier_freq, bit_phase, bit_rate_adjust, bit_second_half
  localparam A_W = PHASE_W + FREQ_W + PHASE_W + RATE_W + 1;
  // B: acc_i, acc_q, first_half_i
  localparam B_W = 3 * ACC_W;
  // C: agc_code, agc_average, prev_abs_i, prev_norm_i, prev_norm_q, lock_average,
  // carrier_lock, timing_average, timing_lock
  localparam C_W = AGC_CODE_W + AGC_AVG_W + ABS_W + NORM_W + NORM_W + CL_AVG_W + 1 + TL_AVG_W + 1;
  // D: fs_state, shift_reg, polarity, bit_count, miss_count, sum1, sum2, check_match,
  // sync_seen, suspect_count
  localparam D_W = FS_STATE_W + SYNC_W + 1 + FRAME_CNT_W + MISS_W + WORD_W + WORD_W + 1 + 1 +
      SUSPECT_W;

  localparam [A_W-1:0] A_INITIAL = {A_W{1'b0}};
  localparam [B_W-1:0] B_INITIAL = {B_W{1'b0}};
  localparam [AGC_AVG_W-1:0] AGC_AVERAGE_INITIAL = AGC_AVG_INIT << AGC_AVG_FRAC;
  localparam [ABS_W-1:0] PREV_ABS_INITIAL = {ABS_W{1'b0}};
  localparam [NORM_W-1:0] PREV_NORM_INITIAL = {NORM_W{1'b0}};
  localparam [CL_AVG_W-1:0] LOCK_AVERAGE_INITIAL = {CL_AVG_W{1'b0}};
  localparam CARRIER_LOCK_INITIAL = 1'b0;
  localparam [TL_AVG_W-1:0] TIMING_AVERAGE_INITIAL = TL_INIT;
  localparam TIMING_LOCK_INITIAL = 1'b0;
  localparam [D_W-1:0] D_INITIAL = {
    FS_SCAN,
    {SYNC_W{1'b0}},
    1'b0,
    {FRAME_CNT_W{1'b0}},
    {MISS_W{1'b0}},
    {WORD_W{1'b0}},
    {WORD_W{1'b0}},
    1'b0,
    1'b0,
    {SUSPECT_W{1'b0}}
  };

  input clk;
  input rst;
  input s_smp_valid;
  output s_smp_ready;
  input [CHANNEL_W-1:0] s_smp_channel;
  input [SMP_W-1:0] s_smp_data;
  input s_cfg_valid;
  output s_cfg_ready;
  input [CHANNEL_W-1:0] s_cfg_channel;
  input s_cfg_enable;
  input [PHASE_W-1:0] s_cfg_bit_rate;
  input [LOOP_SHIFT_W-1:0] s_cfg_carrier_kp;
  input [LOOP_SHIFT_W-1:0] s_cfg_carrier_ki;
  input [LOOP_SHIFT_W-1:0] s_cfg_bit_kp;
  input [LOOP_SHIFT_W-1:0] s_cfg_bit_ki;
  input [LOOP_SHIFT_W-1:0] s_cfg_carrier_kf;
  input [SYNC_W-1:0] s_cfg_sync_word;
  input [FRAME_LEN_W-1:0] s_cfg_frame_len;
  output m_frm_valid;
  input m_frm_ready;
  output [CHANNEL_W-1:0] m_frm_channel;
  output [WORD_W-1:0] m_frm_data;
  output m_frm_first;
  output m_frm_last;
  output m_frm_sum_ok;
  output err_input;
  output err_overrun;
  input err_clear;
  output [CHANNELS-1:0] lock;
  output m_sts_valid;
  input m_sts_ready;
  output [CHANNEL_W-1:0] m_sts_channel;
  output [FS_STATE_W-1:0] m_sts_state;
  output [SYNC_ERR_W-1:0] m_sts_sync_errs;
  output m_sts_polarity;
  output [MISS_W-1:0] m_sts_miss_count;
  output [AGC_CODE_W-1:0] m_sts_agc_gain;
  output m_sts_carrier_lock;
  output [STS_DROP_W-1:0] m_sts_dropped;

  // ---------------------------------------------------------------------------------
  // Parameter ranges (specification, Parameters): an illegal value stops elaboration
  // on a module that does not exist, named for the parameter.
  // ---------------------------------------------------------------------------------
  generate
    if (CHANNELS < 1 || CHANNELS > 16) begin : g_illegal_channels
      usher_illegal_CHANNELS u_illegal ();
    end
    if (SMP_W < 8 || SMP_W > 16) begin : g_illegal_smp_w
      usher_illegal_SMP_W u_illegal ();
    end
    if (PHASE_W < 20 || PHASE_W > 28) begin : g_illegal_phase_w
      usher_illegal_PHASE_W u_illegal ();
    end
    if (DCO_TABLE_W < 6 || DCO_TABLE_W > 12) begin : g_illegal_dco_table_w
      usher_illegal_DCO_TABLE_W u_illegal ();
    end
    if (MAXLEN < 1 || MAXLEN > 1024) begin : g_illegal_maxlen
      usher_illegal_MAXLEN u_illegal ();
    end
    if (SYNC_ERRS < 0 || SYNC_ERRS > 7) begin : g_illegal_sync_errs
      usher_illegal_SYNC_ERRS u_illegal ();
    end
    if (MISS_LIMIT < 1 || MISS_LIMIT > 15) begin : g_illegal_miss_limit
      usher_illegal_MISS_LIMIT u_illegal ();
    end
    if (CARRIER_INC < 1) begin : g_illegal_carrier_inc
      usher_illegal_CARRIER_INC u_illegal ();
    end
  endgenerate

  // ---------------------------------------------------------------------------------
  // Configuration store and issue stage
  // ---------------------------------------------------------------------------------
  wire cfg_apply_allowed;
  wire issue_valid;
  wire [CHANNEL_W-1:0] issue_channel;
  wire [SMP_W-1:0] issue_data;
  wire issue_restart;
  wire bad_channel;
  wire [PIPE_STAGES-1:0] stage_valid;
  wire [PIPE_STAGES*CHANNEL_W-1:0] stage_channel;
  wire cfg_hold;
  wire [CHANNEL_W-1:0] cfg_hold_channel;
  wire cfg_hold_enable;
  wire cfg_accepted;
  wire apply_valid;
  wire [CHANNEL_W-1:0] apply_channel;
  wire [CHANNELS-1:0] channel_enable;
  wire [CHANNELS-1:0] restart_flags;
  wire cfg_error;
  wire [CHANNELS*PHASE_W-1:0] bit_rate_all;
  wire [CHANNELS*LOOP_SHIFT_W-1:0] carrier_kp_all;
  wire [CHANNELS*LOOP_SHIFT_W-1:0] carrier_ki_all;
  wire [CHANNELS*LOOP_SHIFT_W-1:0] carrier_kf_all;
  wire [CHANNELS*LOOP_SHIFT_W-1:0] bit_kp_all;
  wire [CHANNELS*LOOP_SHIFT_W-1:0] bit_ki_all;
  wire [CHANNELS*SYNC_W-1:0] sync_word_all;
  wire [CHANNELS*LEN_W-1:0] frame_len_all;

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

  // ---------------------------------------------------------------------------------
  // Valid bit and channel number of every stage: the issue stage's scoreboard is the one
  // copy (stage s at bit s-1), reset control state on the free-running clock. The stage
  // tags in the gated banks below (restart, mid, boundary) are not reset; every use of a
  // tag is ANDed with its stage's valid bit.
  // ---------------------------------------------------------------------------------
  wire p1_valid = stage_valid[P1_POS];
  wire p2_valid = stage_valid[P2_POS];
  wire p3_valid = stage_valid[P3_POS];
  wire p4_valid = stage_valid[P4_POS];
  wire p5_valid = stage_valid[P5_POS];
  wire p6_valid = stage_valid[P6_POS];
  wire p7_valid = stage_valid[P7_POS];
  wire p8_valid = stage_valid[P8_POS];
  wire [CHANNEL_W-1:0] p8_channel = stage_channel[P8_POS*CHANNEL_W+:CHANNEL_W];
  wire [CHANNEL_W-1:0] p9_channel = stage_channel[P9_POS*CHANNEL_W+:CHANNEL_W];

  // Context and settings index of each stage that reads or writes them: the low CH_W bits
  // of the stage's channel (an issued channel is always below CHANNELS). A channel's
  // settings do not change while it has a sample in P1..P9 (cfg apply waits for that), so
  // a setting selected one stage early and carried in a bank equals the later stage's.
  wire [CH_W-1:0] p1_index = issue_channel[CH_W-1:0];
  wire [CH_W-1:0] p4_index = stage_channel[P4_POS*CHANNEL_W+:CH_W];
  wire [CH_W-1:0] p5_index = stage_channel[P5_POS*CHANNEL_W+:CH_W];
  wire [CH_W-1:0] p6_index = stage_channel[P6_POS*CHANNEL_W+:CH_W];
  wire [CH_W-1:0] p7_index = stage_channel[P7_POS*CHANNEL_W+:CH_W];
  wire [CH_W-1:0] p8_index = p8_channel[CH_W-1:0];

  // ---------------------------------------------------------------------------------
  // P1: read partition A, advance the carrier phase and the bit NCO, detect strobes.
  // ---------------------------------------------------------------------------------
  wire [A_W-1:0] a_read_data;
  wire a_write_enable;
  wire [A_W-1:0] a_write_data;

  usher_ctx_rf #(
      .ENTRIES(CHANNELS),
      .WIDTH  (A_W)
  ) u_ctx_a (
      .clk          (clk),
      .write_enable (a_write_enable),
      .write_address(p7_index),
      .write_data   (a_write_data),
      .read_address (p1_index),
      .read_data    (a_read_data)
  );

  wire [A_W-1:0] p1_a_current = issue_restart ? A_INITIAL : a_read_data;
  wire [PHASE_W-1:0] p1_carrier_phase;
  wire [FREQ_W-1:0] p1_carrier_freq;
  wire [PHASE_W-1:0] p1_bit_phase;
  wire [RATE_W-1:0] p1_bit_rate_adjust;
  wire p1_bit_second_half;

  assign {
    p1_carrier_phase, p1_carrier_freq, p1_bit_phase, p1_bit_rate_adjust, p1_bit_second_half
  } = p1_a_current;

  wire [PHASE_W-1:0] p1_bit_rate = bit_rate_all[p1_index*PHASE_W+:PHASE_W];
  wire [PHASE_W-1:0] p1_carrier_phase_advanced;
  wire [PHASE_W-1:0] p1_bit_phase_advanced;
  wire p1_bit_second_half_advanced;
  wire p1_mid;
  wire p1_boundary;
  // This sample's DCO address is the phase before the advance.
  wire [DCO_TABLE_W-1:0] p1_table_phase = p1_carrier_phase[PHASE_W-1-:DCO_TABLE_W];

  // The table lookup half of the DCO belongs to P2.
  reg [DCO_TABLE_W-1:0] p2_table_phase_reg;
  wire [DCO_W-1:0] p2_dco_sin;
  wire [DCO_W-1:0] p2_dco_cos;

  usher_dco #(
      .PHASE_W    (PHASE_W),
      .DCO_TABLE_W(DCO_TABLE_W),
      .CARRIER_INC(CARRIER_INC)
  ) u_dco (
      .carrier_phase         (p1_carrier_phase),
      .carrier_freq          (p1_carrier_freq),
      .carrier_phase_advanced(p1_carrier_phase_advanced),
      .table_phase           (p2_table_phase_reg),
      .dco_sin               (p2_dco_sin),
      .dco_cos               (p2_dco_cos)
  );

  usher_bit_nco #(
      .PHASE_W(PHASE_W)
  ) u_bit_nco (
      .bit_phase               (p1_bit_phase),
      .bit_rate_word           (p1_bit_rate),
      .bit_rate_adjust         (p1_bit_rate_adjust),
      .bit_second_half         (p1_bit_second_half),
      .bit_phase_advanced      (p1_bit_phase_advanced),
      .bit_second_half_advanced(p1_bit_second_half_advanced),
      .mid_strobe              (p1_mid),
      .boundary_strobe         (p1_boundary)
  );

  // Loop values that travel from the A read at P1 to the A write at P7, packed as A:
  // advanced carrier phase, carrier_freq, advanced bit phase, bit_rate_adjust, advanced
  // second-half flag.
  wire [A_W-1:0] p1_a_carry = {
    p1_carrier_phase_advanced,
    p1_carrier_freq,
    p1_bit_phase_advanced,
    p1_bit_rate_adjust,
    p1_bit_second_half_advanced
  };

  // ---------------------------------------------------------------------------------
  // P2: quarter-wave table and quadrant folding of sin and cos.
  // ---------------------------------------------------------------------------------
  reg [SMP_W-1:0] p2_sample_reg;
  reg p2_restart_reg;
  reg p2_mid_reg;
  reg p2_boundary_reg;
  reg [A_W-1:0] p2_a_carry_reg;

  wire p2_bank_enable = p1_valid;
  wire p2_clk;

  usher_clock_gate u_p2_gate (
      .clk        (clk),
      .enable     (p2_bank_enable),
      .test_enable(GATE_TEST_OFF),
      .gated_clk  (p2_clk)
  );

  always @(posedge p2_clk) begin
    p2_sample_reg      <= issue_data;
    p2_restart_reg     <= issue_restart;
    p2_mid_reg         <= p1_mid;
    p2_boundary_reg    <= p1_boundary;
    p2_table_phase_reg <= p1_table_phase;
    p2_a_carry_reg     <= p1_a_carry;
  end

  // ---------------------------------------------------------------------------------
  // P3: mixer, two SMP_W x 12 products, rounded.
  // ---------------------------------------------------------------------------------
  reg [SMP_W-1:0] p3_sample_reg;
  reg [DCO_W-1:0] p3_dco_sin_reg;
  reg [DCO_W-1:0] p3_dco_cos_reg;
  reg p3_restart_reg;
  reg p3_mid_reg;
  reg p3_boundary_reg;
  reg [A_W-1:0] p3_a_carry_reg;

  wire p3_bank_enable = p2_valid;
  wire p3_clk;

  usher_clock_gate u_p3_gate (
      .clk        (clk),
      .enable     (p3_bank_enable),
      .test_enable(GATE_TEST_OFF),
      .gated_clk  (p3_clk)
  );

  always @(posedge p3_clk) begin
    p3_sample_reg   <= p2_sample_reg;
    p3_dco_sin_reg  <= p2_dco_sin;
    p3_dco_cos_reg  <= p2_dco_cos;
    p3_restart_reg  <= p2_restart_reg;
    p3_mid_reg      <= p2_mid_reg;
    p3_boundary_reg <= p2_boundary_reg;
    p3_a_carry_reg  <= p2_a_carry_reg;
  end

  wire [SMP_W-1:0] p3_mix_i;
  wire [SMP_W-1:0] p3_mix_q;

  usher_mixer #(
      .SMP_W(SMP_W)
  ) u_mixer (
      .sample (p3_sample_reg),
      .dco_sin(p3_dco_sin_reg),
      .dco_cos(p3_dco_cos_reg),
      .mix_i  (p3_mix_i),
      .mix_q  (p3_mix_q)
  );

  // ---------------------------------------------------------------------------------
  // P4: read and write partition B; integrate and dump I and Q, bit sum.
  // ---------------------------------------------------------------------------------
  reg [SMP_W-1:0] p4_mix_i_reg;
  reg [SMP_W-1:0] p4_mix_q_reg;
  reg p4_restart_reg;
  reg p4_mid_reg;
  reg p4_boundary_reg;
  reg [A_W-1:0] p4_a_carry_reg;

  wire p4_bank_enable = p3_valid;
  wire p4_clk;

  usher_clock_gate u_p4_gate (
      .clk        (clk),
      .enable     (p4_bank_enable),
      .test_enable(GATE_TEST_OFF),
      .gated_clk  (p4_clk)
  );

  always @(posedge p4_clk) begin
    p4_mix_i_reg    <= p3_mix_i;
    p4_mix_q_reg    <= p3_mix_q;
    p4_restart_reg  <= p3_restart_reg;
    p4_mid_reg      <= p3_mid_reg;
    p4_boundary_reg <= p3_boundary_reg;
    p4_a_carry_reg  <= p3_a_carry_reg;
  end

  wire [B_W-1:0] b_read_data;
  wire [ACC_W-1:0] p4_acc_i;
  wire [ACC_W-1:0] p4_acc_q;
  wire [ACC_W-1:0] p4_first_half_i;
  wire [ACC_W-1:0] p4_acc_i_next;
  wire [ACC_W-1:0] p4_acc_q_next;
  wire [ACC_W-1:0] p4_first_half_i_next;
  wire [ACC_W-1:0] p4_dump_i;
  wire [ACC_W-1:0] p4_dump_q;
  wire [BIT_SUM_W-1:0] p4_bit_sum;

  assign {p4_acc_i, p4_acc_q, p4_first_half_i} = p4_restart_reg ? B_INITIAL : b_read_data;

  usher_integrator #(
      .SMP_W(SMP_W)
  ) u_integrator (
      .mix_i            (p4_mix_i_reg),
      .mix_q            (p4_mix_q_reg),
      .acc_i            (p4_acc_i),
      .acc_q            (p4_acc_q),
      .first_half_i     (p4_first_half_i),
      .mid_strobe       (p4_mid_reg),
      .boundary_strobe  (p4_boundary_reg),
      .acc_i_next       (p4_acc_i_next),
      .acc_q_next       (p4_acc_q_next),
      .first_half_i_next(p4_first_half_i_next),
      .dump_i           (p4_dump_i),
      .dump_q           (p4_dump_q),
      .bit_sum          (p4_bit_sum)
  );

  // Partition B is read and written in the same stage, every valid sample.
  wire b_write_enable = p4_valid;

  usher_ctx_rf #(
      .ENTRIES(CHANNELS),
      .WIDTH  (B_W)
  ) u_ctx_b (
      .clk          (clk),
      .write_enable (b_write_enable),
      .write_address(p4_index),
      .write_data   ({p4_acc_i_next, p4_acc_q_next, p4_first_half_i_next}),
      .read_address (p4_index),
      .read_data    (b_read_data)
  );

  wire p4_strobe = p4_mid_reg || p4_boundary_reg;

  // Initial AGC code of a restart (section AGC), from the P4 channel's rate word: computed
  // a stage before its use at P5, off the normalization path.
  wire [PHASE_W-1:0] p4_bit_rate = bit_rate_all[p4_index*PHASE_W+:PHASE_W];
  wire [AGC_CODE_W-1:0] p4_agc_code_initial;

  // ---------------------------------------------------------------------------------
  // P5: read partition C; AGC normalization of the dumped sums.
  // ---------------------------------------------------------------------------------
  reg p5_restart_reg;
  reg p5_mid_reg;
  reg p5_boundary_reg;
  reg [A_W-1:0] p5_a_carry_reg;
  reg [AGC_CODE_W-1:0] p5_agc_code_initial_reg;
  reg [ACC_W-1:0] p5_dump_i_reg;
  reg [ACC_W-1:0] p5_dump_q_reg;
  reg [BIT_SUM_W-1:0] p5_bit_sum_reg;

  wire p5_bank_enable = p4_valid;
  // The dumped sums are read only on a strobe, so they load only then; the bit sum is
  // read only on a bit boundary (the decision at P7), so its banks load only then.
  wire p5_strobe_enable = p4_valid && p4_strobe;
  wire p5_bit_enable = p4_valid && p4_boundary_reg;
  wire p5_clk;
  wire p5_strobe_clk;
  wire p5_bit_clk;

  usher_clock_gate u_p5_gate (
      .clk        (clk),
      .enable     (p5_bank_enable),
      .test_enable(GATE_TEST_OFF),
      .gated_clk  (p5_clk)
  );

  usher_clock_gate u_p5_strobe_gate (
      .clk        (clk),
      .enable     (p5_strobe_enable),
      .test_enable(GATE_TEST_OFF),
      .gated_clk  (p5_strobe_clk)
  );

  usher_clock_gate u_p5_bit_gate (
      .clk        (clk),
      .enable     (p5_bit_enable),
      .test_enable(GATE_TEST_OFF),
      .gated_clk  (p5_bit_clk)
  );

  always @(posedge p5_clk) begin
    p5_restart_reg          <= p4_restart_reg;
    p5_mid_reg              <= p4_mid_reg;
    p5_boundary_reg         <= p4_boundary_reg;
    p5_a_carry_reg          <= p4_a_carry_reg;
    p5_agc_code_initial_reg <= p4_agc_code_initial;
  end

  always @(posedge p5_strobe_clk) begin
    p5_dump_i_reg <= p4_dump_i;
    p5_dump_q_reg <= p4_dump_q;
  end

  always @(posedge p5_bit_clk) begin
    p5_bit_sum_reg <= p4_bit_sum;
  end

  wire [C_W-1:0] c_read_data;
  wire c_write_enable;
  wire [C_W-1:0] c_write_data;

  usher_ctx_rf #(
      .ENTRIES(CHANNELS),
      .WIDTH  (C_W)
  ) u_ctx_c (
      .clk          (clk),
      .write_enable (c_write_enable),
      .write_address(p7_index),
      .write_data   (c_write_data),
      .read_address (p5_index),
      .read_data    (c_read_data)
  );

  wire [C_W-1:0] p5_c_initial = {
    p5_agc_code_initial_reg,
    AGC_AVERAGE_INITIAL,
    PREV_ABS_INITIAL,
    PREV_NORM_INITIAL,
    PREV_NORM_INITIAL,
    LOCK_AVERAGE_INITIAL,
    CARRIER_LOCK_INITIAL,
    TIMING_AVERAGE_INITIAL,
    TIMING_LOCK_INITIAL
  };
  wire [C_W-1:0] p5_c_current = p5_restart_reg ? p5_c_initial : c_read_data;
  wire [AGC_CODE_W-1:0] p5_agc_code = p5_c_current[C_W-1-:AGC_CODE_W];

  wire [NORM_W-1:0] p5_norm_i;
  wire [NORM_W-1:0] p5_norm_q;
  wire p5_strobe = p5_mid_reg || p5_boundary_reg;

  // The level half of the AGC belongs to P6.
  reg [NORM_W-1:0] p6_norm_i_reg;
  reg [NORM_W-1:0] p6_norm_q_reg;
  reg [C_W-1:0] p6_c_current_reg;
  wire [AGC_CODE_W-1:0] p6_agc_code;
  wire [AGC_AVG_W-1:0] p6_agc_average;
  wire [ABS_W-1:0] p6_prev_abs_i;
  wire [NORM_W-1:0] p6_prev_norm_i;
  wire [NORM_W-1:0] p6_prev_norm_q;
  wire [CL_AVG_W-1:0] p6_lock_average;
  wire p6_carrier_lock;
  wire [TL_AVG_W-1:0] p6_timing_average;
  wire p6_timing_lock;
  wire [AGC_CODE_W-1:0] p6_agc_code_next;
  wire [AGC_AVG_W-1:0] p6_agc_average_next;

  assign {
    p6_agc_code,
    p6_agc_average,
    p6_prev_abs_i,
    p6_prev_norm_i,
    p6_prev_norm_q,
    p6_lock_average,
    p6_carrier_lock,
    p6_timing_average,
    p6_timing_lock
  } = p6_c_current_reg;

  usher_agc #(
      .SMP_W  (SMP_W),
      .PHASE_W(PHASE_W)
  ) u_agc (
      .dump_i            (p5_dump_i_reg),
      .dump_q            (p5_dump_q_reg),
      .agc_code          (p5_agc_code),
      .norm_i            (p5_norm_i),
      .norm_q            (p5_norm_q),
      .level_norm_i      (p6_norm_i_reg),
      .level_norm_q      (p6_norm_q_reg),
      .level_agc_code    (p6_agc_code),
      .agc_average       (p6_agc_average),
      .level_carrier_lock(p6_carrier_lock),
      .agc_code_next     (p6_agc_code_next),
      .agc_average_next  (p6_agc_average_next),
      .bit_rate_word     (p4_bit_rate),
      .agc_code_initial  (p4_agc_code_initial)
  );

  // ---------------------------------------------------------------------------------
  // P6: phase and frequency detectors, timing error, AGC level, carrier and timing lock
  // detectors, timing gear.
  // ---------------------------------------------------------------------------------
  reg p6_restart_reg;
  reg p6_mid_reg;
  reg p6_boundary_reg;
  reg [A_W-1:0] p6_a_carry_reg;
  reg [BIT_SUM_W-1:0] p6_bit_sum_reg;

  wire p6_bank_enable = p5_valid;
  wire p6_strobe_enable = p5_valid && p5_strobe;
  wire p6_bit_enable = p5_valid && p5_boundary_reg;
  // Partition C values travel to the C write at P7, needed on a strobe and also on a
  // restart sample, which writes the initial values.
  wire p6_c_enable = p5_valid && (p5_strobe || p5_restart_reg);
  wire p6_clk;
  wire p6_strobe_clk;
  wire p6_bit_clk;
  wire p6_c_clk;

  usher_clock_gate u_p6_gate (
      .clk        (clk),
      .enable     (p6_bank_enable),
      .test_enable(GATE_TEST_OFF),
      .gated_clk  (p6_clk)
  );

  usher_clock_gate u_p6_strobe_gate (
      .clk        (clk),
      .enable     (p6_strobe_enable),
      .test_enable(GATE_TEST_OFF),
      .gated_clk  (p6_strobe_clk)
  );

  usher_clock_gate u_p6_bit_gate (
      .clk        (clk),
      .enable     (p6_bit_enable),
      .test_enable(GATE_TEST_OFF),
      .gated_clk  (p6_bit_clk)
  );

  usher_clock_gate u_p6_c_gate (
      .clk        (clk),
      .enable     (p6_c_enable),
      .test_enable(GATE_TEST_OFF),
      .gated_clk  (p6_c_clk)
  );

  always @(posedge p6_clk) begin
    p6_restart_reg  <= p5_restart_reg;
    p6_mid_reg      <= p5_mid_reg;
    p6_boundary_reg <= p5_boundary_reg;
    p6_a_carry_reg  <= p5_a_carry_reg;
  end

  always @(posedge p6_strobe_clk) begin
    p6_norm_i_reg <= p5_norm_i;
    p6_norm_q_reg <= p5_norm_q;
  end

  always @(posedge p6_bit_clk) begin
    p6_bit_sum_reg <= p5_bit_sum_reg;
  end

  always @(posedge p6_c_clk) begin
    p6_c_current_reg <= p5_c_current;
  end

  wire p6_strobe = p6_mid_reg || p6_boundary_reg;

  wire [FLL_W-1:0] p6_fll_error;

  usher_fll u_fll (
      .norm_i     (p6_norm_i_reg),
      .norm_q     (p6_norm_q_reg),
      .prev_norm_i(p6_prev_norm_i),
      .prev_norm_q(p6_prev_norm_q),
      .fll_error  (p6_fll_error)
  );

  wire [CL_AVG_W-1:0] p6_lock_average_next;
  wire p6_carrier_lock_next;

  usher_carrier_lock u_carrier_lock (
      .norm_i           (p6_norm_i_reg),
      .norm_q           (p6_norm_q_reg),
      .lock_average     (p6_lock_average),
      .carrier_lock     (p6_carrier_lock),
      .lock_average_next(p6_lock_average_next),
      .carrier_lock_next(p6_carrier_lock_next)
  );

  wire [TL_AVG_W-1:0] p6_timing_average_next;
  wire p6_timing_lock_next;
  wire [LOOP_SHIFT_W-1:0] p6_bit_kp;
  wire [LOOP_SHIFT_W-1:0] p6_bit_kp_gear;

  usher_timing_lock u_timing_lock (
      .norm_i             (p6_norm_i_reg),
      .prev_norm_i        (p6_prev_norm_i),
      .timing_average     (p6_timing_average),
      .timing_lock        (p6_timing_lock),
      .timing_average_next(p6_timing_average_next),
      .timing_lock_next   (p6_timing_lock_next),
      .gear_bit_kp        (p6_bit_kp),
      .gear_timing_lock   (p6_timing_lock),
      .bit_kp_gear        (p6_bit_kp_gear)
  );

  // Partition C values to write back: the updates on a strobe, the current (on a
  // restart, the initial) values otherwise. prev_abs_i is updated by the timing filter.
  // The timing lock detector compares the two halves of one bit, which it has only at a
  // boundary (at mid the two gates straddle the estimated boundary instead), so its values
  // change only there.
  wire [AGC_CODE_W-1:0] p6_agc_code_write = p6_strobe ? p6_agc_code_next : p6_agc_code;
  wire [AGC_AVG_W-1:0] p6_agc_average_write = p6_strobe ? p6_agc_average_next : p6_agc_average;
  wire [NORM_W-1:0] p6_prev_norm_i_write = p6_strobe ? p6_norm_i_reg : p6_prev_norm_i;
  wire [NORM_W-1:0] p6_prev_norm_q_write = p6_strobe ? p6_norm_q_reg : p6_prev_norm_q;
  wire [CL_AVG_W-1:0] p6_lock_average_write = p6_strobe ? p6_lock_average_next : p6_lock_average;
  wire p6_carrier_lock_write = p6_strobe ? p6_carrier_lock_next : p6_carrier_lock;
  wire [TL_AVG_W-1:0] p6_timing_average_write = p6_boundary_reg ? p6_timing_average_next :
      p6_timing_average;
  wire p6_timing_lock_write = p6_boundary_reg ? p6_timing_lock_next : p6_timing_lock;
  // The frequency aid steers the loop only while the carrier is unlocked; the lock value
  // is the one read with partition C, before this sample's update.
  wire p6_fll_enable = !p6_carrier_lock;

  wire [PD_W-1:0] p6_phase_error;
  wire [ABS_W-1:0] p6_abs_i;
  wire [TED_W-1:0] p6_timing_error;

  // Loop shifts of the P6 channel, used by the P7 filters only on a strobe: selected here
  // so that the settings multiplexer is not in front of the P7 shifters. The timing gear
  // is applied here too, with the timing lock read with partition C: a boundary's update
  // acts from the next mid on, and the P7 shifter sees one registered shift.
  wire [LOOP_SHIFT_W-1:0] p6_carrier_kp = carrier_kp_all[p6_index*LOOP_SHIFT_W+:LOOP_SHIFT_W];
  wire [LOOP_SHIFT_W-1:0] p6_carrier_ki = carrier_ki_all[p6_index*LOOP_SHIFT_W+:LOOP_SHIFT_W];
  wire [LOOP_SHIFT_W-1:0] p6_carrier_kf = carrier_kf_all[p6_index*LOOP_SHIFT_W+:LOOP_SHIFT_W];
  assign p6_bit_kp = bit_kp_all[p6_index*LOOP_SHIFT_W+:LOOP_SHIFT_W];
  wire [LOOP_SHIFT_W-1:0] p6_bit_ki = bit_ki_all[p6_index*LOOP_SHIFT_W+:LOOP_SHIFT_W];

  // The filter half of each loop belongs to P7.
  reg [PD_W-1:0] p7_phase_error_reg;
  reg [FLL_W-1:0] p7_fll_error_reg;
  reg p7_fll_enable_reg;
  reg [TED_W-1:0] p7_timing_error_reg;
  reg [ABS_W-1:0] p7_abs_i_reg;
  reg [ABS_W-1:0] p7_prev_abs_i_reg;
  reg [BIT_SUM_W-1:0] p7_bit_sum_reg;
  reg [LOOP_SHIFT_W-1:0] p7_carrier_kp_reg;
  reg [LOOP_SHIFT_W-1:0] p7_carrier_ki_reg;
  reg [LOOP_SHIFT_W-1:0] p7_carrier_kf_reg;
  // The proportional timing shift after the gear (bit_kp_gear)
  reg [LOOP_SHIFT_W-1:0] p7_bit_kp_reg;
  reg [LOOP_SHIFT_W-1:0] p7_bit_ki_reg;
  reg p7_mid_reg;
  reg p7_boundary_reg;
  reg [A_W-1:0] p7_a_carry_reg;

  wire p7_strobe = p7_mid_reg || p7_boundary_reg;
  wire [PHASE_W-1:0] p7_carrier_phase_advanced;
  wire [FREQ_W-1:0] p7_carrier_freq;
  wire [PHASE_W-1:0] p7_bit_phase_advanced;
  wire [RATE_W-1:0] p7_bit_rate_adjust;
  wire p7_bit_second_half_advanced;

  assign {
    p7_carrier_phase_advanced,
    p7_carrier_freq,
    p7_bit_phase_advanced,
    p7_bit_rate_adjust,
    p7_bit_second_half_advanced
  } = p7_a_carry_reg;

  wire [PHASE_W-1:0] p7_carrier_phase_next;
  wire [FREQ_W-1:0] p7_carrier_freq_next;
  wire [PHASE_W-1:0] p7_bit_phase_next;
  wire [RATE_W-1:0] p7_bit_rate_adjust_next;
  // The filters do not touch the flag: a step at mid that retards the phase leaves it set.
  wire p7_bit_second_half_next = p7_bit_second_half_advanced;
  wire [ABS_W-1:0] p7_prev_abs_i_next;
  wire p7_bit_decision;

  usher_costas_loop #(
      .PHASE_W(PHASE_W)
  ) u_costas_loop (
      .norm_i                (p6_norm_i_reg),
      .norm_q                (p6_norm_q_reg),
      .phase_error           (p6_phase_error),
      .filter_phase_error    (p7_phase_error_reg),
      .filter_fll_error      (p7_fll_error_reg),
      .fll_enable            (p7_fll_enable_reg),
      .strobe                (p7_strobe),
      .carrier_kp            (p7_carrier_kp_reg),
      .carrier_ki            (p7_carrier_ki_reg),
      .carrier_kf            (p7_carrier_kf_reg),
      .carrier_phase_advanced(p7_carrier_phase_advanced),
      .carrier_freq          (p7_carrier_freq),
      .carrier_phase_next    (p7_carrier_phase_next),
      .carrier_freq_next     (p7_carrier_freq_next)
  );

  usher_bit_sync #(
      .PHASE_W(PHASE_W),
      .SMP_W  (SMP_W)
  ) u_bit_sync (
      .norm_i              (p6_norm_i_reg),
      .prev_abs_i          (p6_prev_abs_i),
      .abs_i               (p6_abs_i),
      .timing_error        (p6_timing_error),
      .filter_timing_error (p7_timing_error_reg),
      .filter_abs_i        (p7_abs_i_reg),
      .filter_prev_abs_i   (p7_prev_abs_i_reg),
      .mid_strobe          (p7_mid_reg),
      .boundary_strobe     (p7_boundary_reg),
      .bit_kp              (p7_bit_kp_reg),
      .bit_ki              (p7_bit_ki_reg),
      .bit_phase_advanced  (p7_bit_phase_advanced),
      .bit_rate_adjust     (p7_bit_rate_adjust),
      .bit_phase_next      (p7_bit_phase_next),
      .bit_rate_adjust_next(p7_bit_rate_adjust_next),
      .prev_abs_i_next     (p7_prev_abs_i_next),
      .bit_sum             (p7_bit_sum_reg),
      .bit_decision        (p7_bit_decision)
  );

  // ---------------------------------------------------------------------------------
  // P7: carrier and timing PI filters, bit decision; write partitions A and C.
  // ---------------------------------------------------------------------------------
  reg p7_restart_reg;
  reg [AGC_CODE_W-1:0] p7_agc_code_reg;
  reg [AGC_AVG_W-1:0] p7_agc_average_reg;
  reg [NORM_W-1:0] p7_prev_norm_i_reg;
  reg [NORM_W-1:0] p7_prev_norm_q_reg;
  reg [CL_AVG_W-1:0] p7_lock_average_reg;
  reg p7_carrier_lock_reg;
  reg [TL_AVG_W-1:0] p7_timing_average_reg;
  reg p7_timing_lock_reg;

  wire p7_bank_enable = p6_valid;
  wire p7_strobe_enable = p6_valid && p6_strobe;
  wire p7_bit_enable = p6_valid && p6_boundary_reg;
  wire p7_c_enable = p6_valid && (p6_strobe || p6_restart_reg);
  wire p7_clk;
  wire p7_strobe_clk;
  wire p7_bit_clk;
  wire p7_c_clk;

  usher_clock_gate u_p7_gate (
      .clk        (clk),
      .enable     (p7_bank_enable),
      .test_enable(GATE_TEST_OFF),
      .gated_clk  (p7_clk)
  );

  usher_clock_gate u_p7_strobe_gate (
      .clk        (clk),
      .enable     (p7_strobe_enable),
      .test_enable(GATE_TEST_OFF),
      .gated_clk  (p7_strobe_clk)
  );

  usher_clock_gate u_p7_bit_gate (
      .clk        (clk),
      .enable     (p7_bit_enable),
      .test_enable(GATE_TEST_OFF),
      .gated_clk  (p7_bit_clk)
  );

  usher_clock_gate u_p7_c_gate (
      .clk        (clk),
      .enable     (p7_c_enable),
      .test_enable(GATE_TEST_OFF),
      .gated_clk  (p7_c_clk)
  );

  always @(posedge p7_clk) begin
    p7_restart_reg  <= p6_restart_reg;
    p7_mid_reg      <= p6_mid_reg;
    p7_boundary_reg <= p6_boundary_reg;
    p7_a_carry_reg  <= p6_a_carry_reg;
  end

  always @(posedge p7_strobe_clk) begin
    p7_phase_error_reg  <= p6_phase_error;
    p7_fll_error_reg    <= p6_fll_error;
    p7_fll_enable_reg   <= p6_fll_enable;
    p7_timing_error_reg <= p6_timing_error;
    p7_abs_i_reg        <= p6_abs_i;
    p7_carrier_kp_reg   <= p6_carrier_kp;
    p7_carrier_ki_reg   <= p6_carrier_ki;
    p7_carrier_kf_reg   <= p6_carrier_kf;
    p7_bit_kp_reg       <= p6_bit_kp_gear;
    p7_bit_ki_reg       <= p6_bit_ki;
  end

  always @(posedge p7_bit_clk) begin
    p7_bit_sum_reg <= p6_bit_sum_reg;
  end

  always @(posedge p7_c_clk) begin
    p7_agc_code_reg       <= p6_agc_code_write;
    p7_agc_average_reg    <= p6_agc_average_write;
    p7_prev_abs_i_reg     <= p6_prev_abs_i;
    p7_prev_norm_i_reg    <= p6_prev_norm_i_write;
    p7_prev_norm_q_reg    <= p6_prev_norm_q_write;
    p7_lock_average_reg   <= p6_lock_average_write;
    p7_carrier_lock_reg   <= p6_carrier_lock_write;
    p7_timing_average_reg <= p6_timing_average_write;
    p7_timing_lock_reg    <= p6_timing_lock_write;
  end

  assign a_write_enable = p7_valid;
  assign a_write_data = {
    p7_carrier_phase_next,
    p7_carrier_freq_next,
    p7_bit_phase_next,
    p7_bit_rate_adjust_next,
    p7_bit_second_half_next
  };
  assign c_write_enable = p7_valid && (p7_strobe || p7_restart_reg);
  assign c_write_data = {
    p7_agc_code_reg,
    p7_agc_average_reg,
    p7_prev_abs_i_next,
    p7_prev_norm_i_reg,
    p7_prev_norm_q_reg,
    p7_lock_average_reg,
    p7_carrier_lock_reg,
    p7_timing_average_reg,
    p7_timing_lock_reg
  };

  // ---------------------------------------------------------------------------------
  // P8: read and write partition D; frame sync, word assembly, Fletcher-32, status
  // record at a frame boundary.
  // ---------------------------------------------------------------------------------
  reg p8_restart_reg;
  reg p8_boundary_reg;
  reg p8_bit_decision_reg;
  reg [AGC_CODE_W-1:0] p8_agc_code_reg;
  reg p8_carrier_lock_reg;
  reg [SYNC_W-1:0] p8_sync_word_reg;
  reg [LEN_W-1:0] p8_frame_len_reg;

  wire p8_bank_enable = p7_valid;
  wire p8_clk;

  usher_clock_gate u_p8_gate (
      .clk        (clk),
      .enable     (p8_bank_enable),
      .test_enable(GATE_TEST_OFF),
      .gated_clk  (p8_clk)
  );

  always @(posedge p8_clk) begin
    p8_restart_reg  <= p7_restart_reg;
    p8_boundary_reg <= p7_boundary_reg;
  end

  // The decision, the status record's AGC code and carrier lock (as written to partition
  // C by this boundary sample, a strobe) and the channel's sync word and frame length are
  // read only on a bit boundary, so they load only then. Selecting the two settings here
  // keeps the settings multiplexer out of the P8 sync-word compare.
  wire [SYNC_W-1:0] p7_sync_word = sync_word_all[p7_index*SYNC_W+:SYNC_W];
  wire [LEN_W-1:0] p7_frame_len = frame_len_all[p7_index*LEN_W+:LEN_W];
  wire p8_bit_enable = p7_valid && p7_boundary_reg;
  wire p8_bit_clk;

  usher_clock_gate u_p8_bit_gate (
      .clk        (clk),
      .enable     (p8_bit_enable),
      .test_enable(GATE_TEST_OFF),
      .gated_clk  (p8_bit_clk)
  );

  always @(posedge p8_bit_clk) begin
    p8_bit_decision_reg <= p7_bit_decision;
    p8_agc_code_reg     <= p7_agc_code_reg;
    p8_carrier_lock_reg <= p7_carrier_lock_reg;
    p8_sync_word_reg    <= p7_sync_word;
    p8_frame_len_reg    <= p7_frame_len;
  end

  wire [D_W-1:0] d_read_data;
  wire d_write_enable = p8_valid && (p8_boundary_reg || p8_restart_reg);
  wire [D_W-1:0] d_write_data;

  usher_ctx_rf #(
      .ENTRIES(CHANNELS),
      .WIDTH  (D_W)
  ) u_ctx_d (
      .clk          (clk),
      .write_enable (d_write_enable),
      .write_address(p8_index),
      .write_data   (d_write_data),
      .read_address (p8_index),
      .read_data    (d_read_data)
  );

  wire [FS_STATE_W-1:0] p8_fs_state;
  wire [SYNC_W-1:0] p8_shift_reg;
  wire p8_polarity;
  wire [FRAME_CNT_W-1:0] p8_bit_count;
  wire [MISS_W-1:0] p8_miss_count;
  wire [WORD_W-1:0] p8_sum1;
  wire [WORD_W-1:0] p8_sum2;
  wire p8_check_match;
  wire p8_sync_seen;
  wire [SUSPECT_W-1:0] p8_suspect_count;

  assign {
    p8_fs_state,
    p8_shift_reg,
    p8_polarity,
    p8_bit_count,
    p8_miss_count,
    p8_sum1,
    p8_sum2,
    p8_check_match,
    p8_sync_seen,
    p8_suspect_count
  } = p8_restart_reg ? D_INITIAL : d_read_data;

  wire [SYNC_W-1:0] p8_sync_word = p8_sync_word_reg;
  wire [LEN_W-1:0] p8_frame_len = p8_frame_len_reg;
  wire p8_bit_valid = p8_valid && p8_boundary_reg;
  wire [FS_STATE_W-1:0] p8_fs_state_next;
  wire [SYNC_W-1:0] p8_shift_reg_next;
  wire p8_polarity_next;
  wire [FRAME_CNT_W-1:0] p8_bit_count_next;
  wire [MISS_W-1:0] p8_miss_count_next;
  wire p8_sync_seen_next;
  wire [SUSPECT_W-1:0] p8_suspect_count_next;
  wire p8_word_valid;
  wire [LEN_W-1:0] p8_word_index;
  wire [WORD_W-1:0] p8_word_data;
  wire p8_word_first;
  wire p8_word_is_data;
  wire p8_word_is_sum2;
  wire p8_word_is_sum1;
  wire p8_lock_next;
  wire p8_frame_boundary;
  wire [SYNC_ERR_W-1:0] p8_sync_errors;
  wire p8_frame_close;
  wire p8_frame_confirmed;

  usher_frame_sync #(
      .MAXLEN    (MAXLEN),
      .SYNC_ERRS (SYNC_ERRS),
      .MISS_LIMIT(MISS_LIMIT)
  ) u_frame_sync (
      .bit_valid         (p8_bit_valid),
      .bit_decision      (p8_bit_decision_reg),
      .sync_word         (p8_sync_word),
      .frame_len         (p8_frame_len),
      .fs_state          (p8_fs_state),
      .shift_reg         (p8_shift_reg),
      .polarity          (p8_polarity),
      .bit_count         (p8_bit_count),
      .miss_count        (p8_miss_count),
      .sync_seen         (p8_sync_seen),
      .suspect_count     (p8_suspect_count),
      .check_match       (p8_check_match),
      .fs_state_next     (p8_fs_state_next),
      .shift_reg_next    (p8_shift_reg_next),
      .polarity_next     (p8_polarity_next),
      .bit_count_next    (p8_bit_count_next),
      .miss_count_next   (p8_miss_count_next),
      .sync_seen_next    (p8_sync_seen_next),
      .suspect_count_next(p8_suspect_count_next),
      .word_valid        (p8_word_valid),
      .word_index        (p8_word_index),
      .word_data         (p8_word_data),
      .word_first        (p8_word_first),
      .word_is_data      (p8_word_is_data),
      .word_is_sum2      (p8_word_is_sum2),
      .word_is_sum1      (p8_word_is_sum1),
      .lock_next         (p8_lock_next),
      .frame_boundary    (p8_frame_boundary),
      .sync_errors       (p8_sync_errors),
      .frame_close       (p8_frame_close),
      .frame_confirmed   (p8_frame_confirmed)
  );

  wire [WORD_W-1:0] p8_sum1_next;
  wire [WORD_W-1:0] p8_sum2_next;
  wire p8_check_match_next;
  wire p8_sum_ok;

  usher_fletcher u_fletcher (
      .word_valid      (p8_word_valid),
      .word_first      (p8_word_first),
      .word_is_data    (p8_word_is_data),
      .word_is_sum2    (p8_word_is_sum2),
      .word_is_sum1    (p8_word_is_sum1),
      .word_data       (p8_word_data),
      .sum1            (p8_sum1),
      .sum2            (p8_sum2),
      .check_match     (p8_check_match),
      .frame_close     (p8_frame_close),
      .frame_confirmed (p8_frame_confirmed),
      .sum1_next       (p8_sum1_next),
      .sum2_next       (p8_sum2_next),
      .check_match_next(p8_check_match_next),
      .sum_ok          (p8_sum_ok)
  );

  assign d_write_data = {
    p8_fs_state_next,
    p8_shift_reg_next,
    p8_polarity_next,
    p8_bit_count_next,
    p8_miss_count_next,
    p8_sum1_next,
    p8_sum2_next,
    p8_check_match_next,
    p8_sync_seen_next,
    p8_suspect_count_next
  };

  // lock[c] follows the frame state written with partition D; a cfg apply clears it.
  reg [CHANNELS-1:0] lock_reg;
  reg [CHANNELS-1:0] lock_next;
  integer lock_index;

  always @* begin
    lock_next = lock_reg;
    for (lock_index = 0; lock_index < CHANNELS; lock_index = lock_index + 1) begin
      if (apply_valid && (apply_channel == lock_index[CHANNEL_W-1:0])) begin
        lock_next[lock_index] = 1'b0;
      end else if (d_write_enable && (p8_channel == lock_index[CHANNEL_W-1:0])) begin
        lock_next[lock_index] = p8_lock_next;
      end
    end
  end

  // ---------------------------------------------------------------------------------
  // P9: frame buffer page control and write queue; status record into the status FIFO.
  // ---------------------------------------------------------------------------------
  reg p9_word_valid_reg;
  reg p9_record_valid_reg;
  reg [LEN_W-1:0] p9_word_index_reg;
  reg [WORD_W-1:0] p9_word_data_reg;
  reg p9_word_is_data_reg;
  reg p9_word_is_end_reg;
  reg p9_word_sum_ok_reg;
  reg [LEN_W-1:0] p9_frame_len_reg;
  reg [FS_STATE_W-1:0] p9_record_state_reg;
  reg [SYNC_ERR_W-1:0] p9_record_sync_errs_reg;
  reg p9_record_polarity_reg;
  reg [MISS_W-1:0] p9_record_miss_count_reg;
  reg [AGC_CODE_W-1:0] p9_record_agc_gain_reg;
  reg p9_record_carrier_lock_reg;

  // Only the frame word events and frame closes reach the frame buffer (at most one in 16
  // bits: a close falls on a frame boundary, never on a word), with the frame length that
  // P8 used, and only frame boundaries the status FIFO (at most one per frame); the
  // scoreboard's P9 channel names the channel of both. A close is the frame buffer's end
  // event: a word event without data that commits the frame with its good mark.
  wire p9_word_enable = p8_valid && (p8_word_valid || p8_frame_close);
  wire p9_record_enable = p8_valid && p8_frame_boundary;
  wire p9_word_clk;
  wire p9_record_clk;

  usher_clock_gate u_p9_word_gate (
      .clk        (clk),
      .enable     (p9_word_enable),
      .test_enable(GATE_TEST_OFF),
      .gated_clk  (p9_word_clk)
  );

  usher_clock_gate u_p9_record_gate (
      .clk        (clk),
      .enable     (p9_record_enable),
      .test_enable(GATE_TEST_OFF),
      .gated_clk  (p9_record_clk)
  );

  always @(posedge p9_word_clk) begin
    p9_word_index_reg   <= p8_word_index;
    p9_word_data_reg    <= p8_word_data;
    p9_word_is_data_reg <= p8_word_is_data;
    p9_word_is_end_reg  <= p8_frame_close;
    p9_word_sum_ok_reg  <= p8_sum_ok;
    p9_frame_len_reg    <= p8_frame_len_reg;
  end

  always @(posedge p9_record_clk) begin
    p9_record_state_reg        <= p8_fs_state_next;
    p9_record_sync_errs_reg    <= p8_sync_errors;
    p9_record_polarity_reg     <= p8_polarity_next;
    p9_record_miss_count_reg   <= p8_miss_count_next;
    p9_record_agc_gain_reg     <= p8_agc_code_reg;
    p9_record_carrier_lock_reg <= p8_carrier_lock_reg;
  end

  wire overrun;
  wire desc_valid;
  wire desc_ready;
  wire [CHANNEL_W-1:0] desc_channel;
  wire desc_page;
  wire [LEN_W-1:0] desc_length;
  wire desc_sum_ok;
  wire rd_valid;
  wire [RAM_ADDR_W-1:0] rd_address;
  wire [WORD_W-1:0] rd_data;
  wire write_queue_empty;
  wire free_valid;
  wire [CHANNEL_W-1:0] free_channel;
  wire free_page;

  usher_frame_buffer #(
      .CHANNELS(CHANNELS),
      .MAXLEN  (MAXLEN)
  ) u_frame_buffer (
      .clk              (clk),
      .rst              (rst),
      .word_valid       (p9_word_valid_reg),
      .word_channel     (p9_channel),
      .word_index       (p9_word_index_reg),
      .word_data        (p9_word_data_reg),
      .word_is_data     (p9_word_is_data_reg),
      .word_is_end      (p9_word_is_end_reg),
      .word_sum_ok      (p9_word_sum_ok_reg),
      .frame_len        (p9_frame_len_reg),
      .release_valid    (apply_valid),
      .release_channel  (apply_channel),
      .overrun          (overrun),
      .m_desc_valid     (desc_valid),
      .m_desc_ready     (desc_ready),
      .m_desc_channel   (desc_channel),
      .m_desc_page      (desc_page),
      .m_desc_length    (desc_length),
      .m_desc_sum_ok    (desc_sum_ok),
      .s_rd_valid       (rd_valid),
      .s_rd_address     (rd_address),
      .rd_data          (rd_data),
      .write_queue_empty(write_queue_empty),
      .free_valid       (free_valid),
      .free_channel     (free_channel),
      .free_page        (free_page)
  );

  usher_frame_out #(
      .CHANNELS(CHANNELS),
      .MAXLEN  (MAXLEN)
  ) u_frame_out (
      .clk              (clk),
      .rst              (rst),
      .s_desc_valid     (desc_valid),
      .s_desc_ready     (desc_ready),
      .s_desc_channel   (desc_channel),
      .s_desc_page      (desc_page),
      .s_desc_length    (desc_length),
      .s_desc_sum_ok    (desc_sum_ok),
      .m_rd_valid       (rd_valid),
      .m_rd_address     (rd_address),
      .rd_data          (rd_data),
      .write_queue_empty(write_queue_empty),
      .free_valid       (free_valid),
      .free_channel     (free_channel),
      .free_page        (free_page),
      .m_frm_valid      (m_frm_valid),
      .m_frm_ready      (m_frm_ready),
      .m_frm_channel    (m_frm_channel),
      .m_frm_data       (m_frm_data),
      .m_frm_first      (m_frm_first),
      .m_frm_last       (m_frm_last),
      .m_frm_sum_ok     (m_frm_sum_ok)
  );

  usher_status u_status (
      .clk                (clk),
      .rst                (rst),
      .record_valid       (p9_record_valid_reg),
      .record_channel     (p9_channel),
      .record_state       (p9_record_state_reg),
      .record_sync_errs   (p9_record_sync_errs_reg),
      .record_polarity    (p9_record_polarity_reg),
      .record_miss_count  (p9_record_miss_count_reg),
      .record_agc_gain    (p9_record_agc_gain_reg),
      .record_carrier_lock(p9_record_carrier_lock_reg),
      .m_sts_valid        (m_sts_valid),
      .m_sts_ready        (m_sts_ready),
      .m_sts_channel      (m_sts_channel),
      .m_sts_state        (m_sts_state),
      .m_sts_sync_errs    (m_sts_sync_errs),
      .m_sts_polarity     (m_sts_polarity),
      .m_sts_miss_count   (m_sts_miss_count),
      .m_sts_agc_gain     (m_sts_agc_gain),
      .m_sts_carrier_lock (m_sts_carrier_lock),
      .m_sts_dropped      (m_sts_dropped)
  );

  // ---------------------------------------------------------------------------------
  // Control state on the free-running clock: P9 event valid bits, sticky error flags (a
  // set in the same cycle as err_clear wins) and lock.
  // ---------------------------------------------------------------------------------
  reg  err_input_reg;
  reg  err_overrun_reg;

  wire err_input_next = bad_channel || cfg_error || (err_input_reg && !err_clear);
  wire err_overrun_next = overrun || (err_overrun_reg && !err_clear);

  always @(posedge clk) begin
    if (rst) begin
      p9_word_valid_reg   <= 1'b0;
      p9_record_valid_reg <= 1'b0;
      err_input_reg       <= 1'b0;
      err_overrun_reg     <= 1'b0;
      lock_reg            <= {CHANNELS{1'b0}};
    end else begin
      p9_word_valid_reg   <= p9_word_enable;
      p9_record_valid_reg <= p9_record_enable;
      err_input_reg       <= err_input_next;
      err_overrun_reg     <= err_overrun_next;
      lock_reg            <= lock_next;
    end
  end

  assign err_input = err_input_reg;
  assign err_overrun = err_overrun_reg;
  assign lock = lock_reg;

endmodule
