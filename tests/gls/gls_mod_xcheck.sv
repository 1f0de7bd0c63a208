// Second top level beside a gate-level testbench of usher_mod: at every rising edge with rst
// low after the first reset, every control output must be 0 or 1, and m_smp_data must be known
// while m_smp_valid is high. Stops the run at the first unknown value. GLS_MOD_DUT is the
// block's hierarchical path (default tb_mod.dut).
`timescale 1ns / 1ps
`ifndef GLS_MOD_DUT
`define GLS_MOD_DUT tb_mod.dut
`endif
module gls_mod_xcheck;

  reg reset_seen;
  reg [63:0] checked_edges;
  reg [63:0] checked_samples;
  wire [6:0] control_outputs = {
    `GLS_MOD_DUT.s_cfg_ready,
    `GLS_MOD_DUT.s_dat_ready,
    `GLS_MOD_DUT.m_smp_valid,
    `GLS_MOD_DUT.active,
    `GLS_MOD_DUT.err_cfg,
    `GLS_MOD_DUT.err_underrun,
    `GLS_MOD_DUT.err_late
  };

  initial begin
    reset_seen = 1'b0;
    checked_edges = 64'd0;
    checked_samples = 64'd0;
  end

  always @(posedge `GLS_MOD_DUT.clk) begin
    if (`GLS_MOD_DUT.rst === 1'b1) reset_seen <= 1'b1;
    if (reset_seen && `GLS_MOD_DUT.rst === 1'b0) begin
      checked_edges <= checked_edges + 64'd1;
      if (^control_outputs === 1'bx) begin
        $display("ERROR gls_mod_xcheck: unknown control output at %0t: %b (s_cfg_ready", $time,
                 control_outputs);
        $display("  s_dat_ready m_smp_valid active err_cfg err_underrun err_late)");
        $display("FAIL gls_mod_xcheck: a control output is unknown after reset");
        $fatal(1, "gls_mod_xcheck failed");
      end
      if (`GLS_MOD_DUT.m_smp_valid === 1'b1) begin
        checked_samples <= checked_samples + 64'd1;
        if (^`GLS_MOD_DUT.m_smp_data === 1'bx) begin
          $display("ERROR gls_mod_xcheck: m_smp_data %b unknown with m_smp_valid high at %0t",
                   `GLS_MOD_DUT.m_smp_data, $time);
          $display("FAIL gls_mod_xcheck: a sample is unknown after reset");
          $fatal(1, "gls_mod_xcheck failed");
        end
      end
    end
  end

  // Reports how long the check ran, once the testbench calls $finish; a run that never left
  // reset checked nothing and fails.
  final begin
    $display("FIGURE gls_mod_xcheck known_edges=%0d valid_sample_edges=%0d", checked_edges,
             checked_samples);
    if (checked_edges == 64'd0) begin
      $display("FAIL gls_mod_xcheck: no clock edge after reset was checked");
    end
  end

endmodule
