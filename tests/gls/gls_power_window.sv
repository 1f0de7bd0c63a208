// Second top level beside tb_top for the power runs: with +vcd_file, dumps the netlist's
// activity from clock edge +vcd_start for +vcd_cycles edges, then ends the run before
// tb_top's own end. Reports the lock outputs at both ends of the window and the sample load
// inside it, so that two runs can be shown to carry the same samples in the same cycles.
// Without +vcd_file it does nothing.
`timescale 1ns / 1ps
module gls_power_window;

  // Channel field width of s_smp_channel: the slot sum weighs each window cycle by it.
  localparam integer CHANNEL_SLOTS = 16;

  reg [8*256-1:0] vcd_file;
  reg [63:0] vcd_start;
  reg [63:0] vcd_cycles;
  reg enabled;
  reg [63:0] edges;
  reg [63:0] window_samples;
  reg [63:0] window_slot_sum;

  wire in_window = edges >= vcd_start && edges < vcd_start + vcd_cycles;
  wire sample_taken = tb_top.u_dut.s_smp_valid === 1'b1 && tb_top.u_dut.s_smp_ready === 1'b1;

  initial begin
    enabled = $value$plusargs("vcd_file=%s", vcd_file);
    edges = 64'd0;
    window_samples = 64'd0;
    window_slot_sum = 64'd0;
    if (!$value$plusargs("vcd_start=%d", vcd_start)) vcd_start = 64'd0;
    if (!$value$plusargs("vcd_cycles=%d", vcd_cycles)) vcd_cycles = 64'd0;
    if (enabled && vcd_cycles == 64'd0) begin
      $display("FAIL gls_power_window: +vcd_file without +vcd_cycles");
      $fatal(1, "gls_power_window failed");
    end
  end

  always @(posedge tb_top.clk) begin
    if (enabled) begin
      edges <= edges + 64'd1;
      // Samples handed over in the window, and the sum of their (cycle in window, channel)
      // slots: equal figures in two runs mean the same multiplexer load in the same cycles.
      if (in_window && sample_taken) begin
        window_samples <= window_samples + 64'd1;
        window_slot_sum <= window_slot_sum + (edges - vcd_start) * CHANNEL_SLOTS +
            tb_top.u_dut.s_smp_channel;
      end
      if (edges == vcd_start) begin
        $display("FIGURE gls_power_window_start edge=%0d lock=%b", edges, tb_top.u_dut.lock);
        $dumpfile(vcd_file);
        $dumpvars(0, tb_top.u_dut.u_netlist);
      end else if (edges == vcd_start + vcd_cycles) begin
        $dumpflush;
        $display("FIGURE gls_power_window_end edge=%0d lock=%b", edges, tb_top.u_dut.lock);
        $display("FIGURE gls_power_window_load cycles=%0d samples=%0d slot_sum=%0d", vcd_cycles,
                 window_samples, window_slot_sum);
        if (window_samples == 64'd0) begin
          $display("FAIL gls_power_window: no sample was taken in the window");
          $fatal(1, "gls_power_window failed");
        end
        $display("PASS gls_power_window: %0d cycles dumped to %0s", vcd_cycles, vcd_file);
        $finish;
      end
    end
  end

endmodule
