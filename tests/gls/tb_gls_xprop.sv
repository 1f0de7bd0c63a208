// Reset from an unknown state on a gate-level netlist: every register and the SRAM start at X
// (Icarus's initial value), every input but clk and rst is X through reset and idle after it.
// gls_xcheck (second top level) stops the run on any unknown control output after reset; this
// bench checks that the outputs are known from the first edge after reset and that both ready
// outputs rise, and reports the edge from which the outputs stay known.
`timescale 1ns / 1ps
module tb_gls_xprop;

  localparam integer RESET_CYCLES = 8;
  localparam integer IDLE_CYCLES = 256;
  // s_smp_ready and s_cfg_ready stay low in the first cycle after reset (specification,
  // Errors and reset) and must be high soon after.
  localparam integer READY_CYCLES = 4;

  reg clk;
  reg rst;
  reg inputs_idle;
  integer cycle;
  integer known_cycle;
  integer errors;

  wire s_smp_ready;
  wire s_cfg_ready;
  wire m_frm_valid;
  wire [3:0] m_frm_channel;
  wire [15:0] m_frm_data;
  wire m_frm_first;
  wire m_frm_last;
  wire m_frm_sum_ok;
  wire err_input;
  wire err_overrun;
  wire [7:0] lock;
  wire m_sts_valid;
  wire [3:0] m_sts_channel;
  wire [1:0] m_sts_state;
  wire [5:0] m_sts_sync_errs;
  wire m_sts_polarity;
  wire [3:0] m_sts_miss_count;
  wire [7:0] m_sts_agc_gain;
  wire m_sts_carrier_lock;
  wire [7:0] m_sts_dropped;

  wire idle_bit = inputs_idle ? 1'b0 : 1'bx;
  wire ready_bit = inputs_idle ? 1'b1 : 1'bx;
  wire [9:0] control_outputs = {
    s_smp_ready,
    s_cfg_ready,
    m_frm_valid,
    m_frm_first,
    m_frm_last,
    m_frm_sum_ok,
    err_input,
    err_overrun,
    ^lock,
    m_sts_valid
  };

  initial begin
    clk = 1'b0;
    forever #6.25 clk = ~clk;
  end

  initial begin
    rst = 1'b1;
    inputs_idle = 1'b0;
    cycle = 0;
    known_cycle = -1;
    errors = 0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst <= 1'b0;
    inputs_idle <= 1'b1;
    repeat (READY_CYCLES) @(posedge clk);
    if (s_smp_ready !== 1'b1 || s_cfg_ready !== 1'b1) begin
      $display("ERROR tb_gls_xprop: s_smp_ready %b, s_cfg_ready %b %0d cycles after reset",
               s_smp_ready, s_cfg_ready, READY_CYCLES);
      errors = errors + 1;
    end
    repeat (IDLE_CYCLES) @(posedge clk);
    // gls_xcheck already stops the run on an unknown output after reset; this bench does not
    // rely on it being elaborated.
    if (known_cycle < 0 || known_cycle > RESET_CYCLES) begin
      $display("ERROR tb_gls_xprop: control outputs not known from the first edge after reset",
               " on (known from edge %0d, reset edges %0d)", known_cycle, RESET_CYCLES);
      errors = errors + 1;
    end
    $display("FIGURE gls_xprop outputs_known_at_edge=%0d reset_edges=%0d", known_cycle,
             RESET_CYCLES);
    if (errors == 0) begin
      $display("PASS tb_gls_xprop: control outputs known from reset edge %0d of %0d on,",
               known_cycle, RESET_CYCLES);
      $display("  both ready outputs high %0d cycles after reset", READY_CYCLES);
    end else begin
      $display("FAIL tb_gls_xprop: %0d errors", errors);
    end
    $finish;
  end

  // The first edge from which the outputs stay known (counted from the first reset edge).
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (^control_outputs === 1'bx) known_cycle <= -1;
    else if (known_cycle < 0) known_cycle <= cycle;
  end

  usher_demod u_dut (
      .clk(clk),
      .rst(rst),
      .s_smp_valid(idle_bit),
      .s_smp_ready(s_smp_ready),
      .s_smp_channel({4{idle_bit}}),
      .s_smp_data({12{idle_bit}}),
      .s_cfg_valid(idle_bit),
      .s_cfg_ready(s_cfg_ready),
      .s_cfg_channel({4{idle_bit}}),
      .s_cfg_enable(idle_bit),
      .s_cfg_bit_rate({24{idle_bit}}),
      .s_cfg_carrier_kp({5{idle_bit}}),
      .s_cfg_carrier_ki({5{idle_bit}}),
      .s_cfg_bit_kp({5{idle_bit}}),
      .s_cfg_bit_ki({5{idle_bit}}),
      .s_cfg_carrier_kf({5{idle_bit}}),
      .s_cfg_sync_word({32{idle_bit}}),
      .s_cfg_frame_len({16{idle_bit}}),
      .m_frm_valid(m_frm_valid),
      .m_frm_ready(ready_bit),
      .m_frm_channel(m_frm_channel),
      .m_frm_data(m_frm_data),
      .m_frm_first(m_frm_first),
      .m_frm_last(m_frm_last),
      .m_frm_sum_ok(m_frm_sum_ok),
      .err_input(err_input),
      .err_overrun(err_overrun),
      .err_clear(idle_bit),
      .lock(lock),
      .m_sts_valid(m_sts_valid),
      .m_sts_ready(ready_bit),
      .m_sts_channel(m_sts_channel),
      .m_sts_state(m_sts_state),
      .m_sts_sync_errs(m_sts_sync_errs),
      .m_sts_polarity(m_sts_polarity),
      .m_sts_miss_count(m_sts_miss_count),
      .m_sts_agc_gain(m_sts_agc_gain),
      .m_sts_carrier_lock(m_sts_carrier_lock),
      .m_sts_dropped(m_sts_dropped)
  );

endmodule
