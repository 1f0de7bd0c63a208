// Gate-level stand-in for usher_mod: the RTL's parameters and ports around a synthesized or
// routed netlist (module usher_mod_netlist), so that testbenches built for the RTL run on it.
// The netlist is built at the default parameters; any other value stops elaboration.
module usher_mod #(
    parameter SMP_W       = 12,
    parameter PHASE_W     = 24,
    parameter DCO_TABLE_W = 10,
    parameter MAXLEN      = 256,
    parameter CLK_DIV     = 16
) (
    input clk,
    input rst,
    input s_cfg_valid,
    output s_cfg_ready,
    input s_cfg_enable,
    input [PHASE_W-1:0] s_cfg_bit_rate,
    input [PHASE_W-1:0] s_cfg_carrier_inc,
    input [31:0] s_cfg_sync_word,
    input [15:0] s_cfg_frame_len,
    input [3:0] s_cfg_amp_shift,
    input [2:0] s_cfg_amp_mant,
    input s_cfg_invert,
    input [1:0] s_cfg_source,
    input s_dat_valid,
    output s_dat_ready,
    input [15:0] s_dat_data,
    output m_smp_valid,
    input m_smp_ready,
    output [SMP_W-1:0] m_smp_data,
    output active,
    output err_cfg,
    output err_underrun,
    output err_late,
    input err_clear
);

  localparam NETLIST_PARAMETERS = SMP_W == 12 && PHASE_W == 24 && DCO_TABLE_W == 10 &&
      MAXLEN == 256 && CLK_DIV == 16;

  generate
    if (!NETLIST_PARAMETERS) begin : g_parameters
      usher_mod_gls_needs_default_parameters u_stop ();
    end
  endgenerate

  usher_mod_netlist u_netlist (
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

endmodule
