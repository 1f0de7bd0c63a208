// Reset from an unknown state on usher_mod's gate-level netlist: every register and the SRAM
// start at X (Icarus's initial value) and every input but clk and rst is X through reset. After
// reset the control outputs must be known and at their reset values, both ready outputs must
// rise, and a PRBS-15 start must give known samples; gls_mod_xcheck (second top level) stops
// the run on any unknown control output or valid sample after reset.
`timescale 1ns / 1ps
module tb_gls_mod_xprop;

  localparam integer RESET_CYCLES = 8;
  localparam integer IDLE_CYCLES = 256;
  // s_cfg_ready and s_dat_ready stay low in the first cycle after reset (specification,
  // Errors and reset) and must be high soon after.
  localparam integer READY_CYCLES = 4;
  // Samples taken after the start: four bits at 64 kbit/s, 78.125 samples a bit.
  localparam integer START_SAMPLES = 320;
  localparam integer START_TIMEOUT_CYCLES = 16 * START_SAMPLES + 1000;
  localparam [23:0] BIT_RATE_64K = 24'd214748;
  localparam [23:0] CARRIER_1MHZ = 24'd3355443;
  localparam [31:0] SYNC_WORD = 32'h1ACFFC1D;
  localparam [1:0] SRC_PRBS15 = 2'd1;

  reg clk;
  reg rst;
  reg s_cfg_valid;
  reg s_cfg_enable;
  reg [23:0] s_cfg_bit_rate;
  reg [23:0] s_cfg_carrier_inc;
  reg [31:0] s_cfg_sync_word;
  reg [15:0] s_cfg_frame_len;
  reg [3:0] s_cfg_amp_shift;
  reg [2:0] s_cfg_amp_mant;
  reg s_cfg_invert;
  reg [1:0] s_cfg_source;
  reg s_dat_valid;
  reg [15:0] s_dat_data;
  reg m_smp_ready;
  reg err_clear;
  wire s_cfg_ready;
  wire s_dat_ready;
  wire m_smp_valid;
  wire [11:0] m_smp_data;
  wire active;
  wire err_cfg;
  wire err_underrun;
  wire err_late;

  integer edge_count;
  integer known_edge;
  integer errors;
  integer samples;
  integer unknown_samples;
  integer wait_cycles;

  wire [6:0] control_outputs = {
    s_cfg_ready, s_dat_ready, m_smp_valid, active, err_cfg, err_underrun, err_late
  };

  usher_mod u_dut (
      .clk(clk),
      .rst(rst),
      .s_cfg_valid(s_cfg_valid),
      .s_cfg_ready(s_cfg_ready),
      .s_cfg_enable(s_cfg_enable),
      .s_cfg_bit_rate(s_cfg_bit_rate),
      .s_cfg_carrier_inc(s_cfg_carrier_inc),
      .s_cfg_sync_word(s_cfg_sync_word),
      .s_cfg_frame_len(s_cfg_frame_len),
      .s_cfg_amp_shift(s_cfg_amp_shift),
      .s_cfg_amp_mant(s_cfg_amp_mant),
      .s_cfg_invert(s_cfg_invert),
      .s_cfg_source(s_cfg_source),
      .s_dat_valid(s_dat_valid),
      .s_dat_ready(s_dat_ready),
      .s_dat_data(s_dat_data),
      .m_smp_valid(m_smp_valid),
      .m_smp_ready(m_smp_ready),
      .m_smp_data(m_smp_data),
      .active(active),
      .err_cfg(err_cfg),
      .err_underrun(err_underrun),
      .err_late(err_late),
      .err_clear(err_clear)
  );

  initial begin
    clk = 1'b0;
    forever #6.25 clk = ~clk;
  end

  // Every input but clk and rst unknown, as from an integrator's undriven bus in reset.
  task automatic drive_unknown;
    begin
      s_cfg_valid = 1'bx;
      s_cfg_enable = 1'bx;
      s_cfg_bit_rate = {24{1'bx}};
      s_cfg_carrier_inc = {24{1'bx}};
      s_cfg_sync_word = {32{1'bx}};
      s_cfg_frame_len = {16{1'bx}};
      s_cfg_amp_shift = {4{1'bx}};
      s_cfg_amp_mant = {3{1'bx}};
      s_cfg_invert = 1'bx;
      s_cfg_source = {2{1'bx}};
      s_dat_valid = 1'bx;
      s_dat_data = {16{1'bx}};
      m_smp_ready = 1'bx;
      err_clear = 1'bx;
    end
  endtask

  task automatic drive_idle;
    begin
      s_cfg_valid = 1'b0;
      s_cfg_enable = 1'b0;
      s_cfg_bit_rate = 24'd0;
      s_cfg_carrier_inc = 24'd0;
      s_cfg_sync_word = 32'd0;
      s_cfg_frame_len = 16'd0;
      s_cfg_amp_shift = 4'd0;
      s_cfg_amp_mant = 3'd0;
      s_cfg_invert = 1'b0;
      s_cfg_source = 2'd0;
      s_dat_valid = 1'b0;
      s_dat_data = 16'd0;
      m_smp_ready = 1'b1;
      err_clear = 1'b0;
    end
  endtask

  // Reset values of the specification's Errors and reset section, ready outputs aside.
  task automatic check_reset_values;
    begin
      if (m_smp_valid !== 1'b0 || active !== 1'b0 || err_cfg !== 1'b0 || err_underrun !== 1'b0 ||
          err_late !== 1'b0) begin
        $display("ERROR tb_gls_mod_xprop: after reset m_smp_valid %b active %b err_cfg %b",
                 m_smp_valid, active, err_cfg, " err_underrun %b err_late %b, all must be 0",
                 err_underrun, err_late);
        errors = errors + 1;
      end
    end
  endtask

  // A PRBS-15 start at 64 kbit/s; the write is taken at the first edge with s_cfg_ready high.
  task automatic start_prbs15;
    begin
      @(negedge clk);
      s_cfg_valid = 1'b1;
      s_cfg_enable = 1'b1;
      s_cfg_bit_rate = BIT_RATE_64K;
      s_cfg_carrier_inc = CARRIER_1MHZ;
      s_cfg_sync_word = SYNC_WORD;
      s_cfg_frame_len = 16'd1;
      s_cfg_amp_shift = 4'd0;
      s_cfg_amp_mant = 3'd0;
      s_cfg_invert = 1'b0;
      s_cfg_source = SRC_PRBS15;
      @(posedge clk);
      while (s_cfg_ready !== 1'b1) @(posedge clk);
      @(negedge clk);
      s_cfg_valid = 1'b0;
    end
  endtask

  // Counts the samples the always-ready sink takes, each of which must be known.
  task automatic take_samples(input integer count);
    begin
      wait_cycles = 0;
      while (samples < count && wait_cycles < START_TIMEOUT_CYCLES) begin
        @(negedge clk);
        if (m_smp_valid === 1'b1) begin
          samples = samples + 1;
          if (^m_smp_data === 1'bx) unknown_samples = unknown_samples + 1;
        end
        wait_cycles = wait_cycles + 1;
      end
      if (samples < count) begin
        $display("ERROR tb_gls_mod_xprop: %0d of %0d samples in %0d cycles after the start",
                 samples, count, wait_cycles);
        errors = errors + 1;
      end
      if (unknown_samples != 0) begin
        $display("ERROR tb_gls_mod_xprop: %0d unknown samples after the start", unknown_samples);
        errors = errors + 1;
      end
    end
  endtask

  initial begin
    rst = 1'b1;
    drive_unknown();
    errors = 0;
    samples = 0;
    unknown_samples = 0;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst = 1'b0;
    drive_idle();
    repeat (READY_CYCLES) @(negedge clk);
    if (s_cfg_ready !== 1'b1 || s_dat_ready !== 1'b1) begin
      $display("ERROR tb_gls_mod_xprop: s_cfg_ready %b, s_dat_ready %b %0d cycles after reset",
               s_cfg_ready, s_dat_ready, READY_CYCLES);
      errors = errors + 1;
    end
    check_reset_values();
    repeat (IDLE_CYCLES) @(negedge clk);
    check_reset_values();
    // gls_mod_xcheck already stops the run on an unknown output after reset; this bench does
    // not rely on it being elaborated.
    if (known_edge < 0 || known_edge > RESET_CYCLES - 1) begin
      $display("ERROR tb_gls_mod_xprop: control outputs not known from the last reset edge",
               " on (known from edge %0d, reset edges 0 to %0d)", known_edge, RESET_CYCLES - 1);
      errors = errors + 1;
    end
    $display("FIGURE gls_mod_xprop outputs_known_from_edge=%0d reset_edges=%0d", known_edge,
             RESET_CYCLES);
    start_prbs15();
    take_samples(START_SAMPLES);
    if (active !== 1'b1 || err_cfg !== 1'b0 || err_underrun !== 1'b0 || err_late !== 1'b0) begin
      $display("ERROR tb_gls_mod_xprop: after the start active %b err_cfg %b err_underrun %b",
               active, err_cfg, err_underrun, " err_late %b (1, 0, 0, 0 expected)", err_late);
      errors = errors + 1;
    end
    if (^control_outputs === 1'bx || known_edge < 0) begin
      $display("ERROR tb_gls_mod_xprop: a control output went unknown after the start");
      errors = errors + 1;
    end
    $display("FIGURE gls_mod_xprop start_samples=%0d unknown_samples=%0d", samples,
             unknown_samples);
    if (errors == 0) begin
      $display("PASS tb_gls_mod_xprop: control outputs known from reset edge %0d of %0d on,",
               known_edge, RESET_CYCLES);
      $display("  both ready outputs high %0d cycles after reset, %0d known samples after",
               READY_CYCLES, samples, " a PRBS-15 start");
    end else begin
      $display("FAIL tb_gls_mod_xprop: %0d errors", errors);
    end
    $finish;
  end

  // The first edge (counted from the first reset edge, 0) after which the control outputs
  // stay known, sampled at the falling edge between rising edges.
  initial begin
    edge_count = 0;
    known_edge = -1;
    forever begin
      @(negedge clk);
      if (^control_outputs === 1'bx) known_edge = -1;
      else if (known_edge < 0) known_edge = edge_count;
      edge_count = edge_count + 1;
    end
  end

endmodule
