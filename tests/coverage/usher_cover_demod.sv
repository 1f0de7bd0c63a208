// Cover points of the test plan at the top level (make coverage only; bound into
// usher_demod by usher_bind_cover.sv): AGC steps, the frequency aid's hand-over to the
// Costas loop, errors, overrun drop, cfg apply deferred by a sample in flight, status
// records dropped, back-to-back frames, sink stall mid-frame, the bit timing step at mid
// that retards below the half turn or meets the floor of its clamp, and the second half of
// a retarded bit.
module usher_cover_demod #(
    parameter integer CHANNELS = 8,
    parameter integer PHASE_W  = 24
) (
    input wire               clk,
    input wire               rst,
    input wire               agc_valid,
    input wire               agc_strobe,
    input wire [        7:0] agc_code,
    input wire [        7:0] agc_code_next,
    input wire               carrier_lock,
    input wire               carrier_lock_next,
    input wire               bad_channel,
    input wire               overrun,
    input wire               cfg_hold,
    input wire [        3:0] cfg_hold_channel,
    input wire               cfg_apply_allowed,
    input wire [        8:0] stage_valid,
    input wire [       35:0] stage_channel,
    input wire               m_frm_valid,
    input wire               m_frm_ready,
    input wire               m_frm_first,
    input wire               m_frm_last,
    input wire               m_sts_valid,
    input wire               m_sts_ready,
    input wire [        7:0] m_sts_dropped,
    // Bit NCO at P1 (current phase and second-half flag), timing filter at P7
    input wire               nco_valid,
    input wire [PHASE_W-1:0] nco_bit_phase,
    input wire               nco_bit_second_half,
    input wire               timing_valid,
    input wire               timing_mid,
    input wire [       12:0] timing_error,
    input wire [        4:0] timing_bit_kp,
    input wire [PHASE_W-1:0] timing_bit_phase_advanced,
    input wire [PHASE_W-1:0] timing_bit_phase_next
);

  // AGC code up is one step less gain, code down one step more
  cp_agc_gain_down :
  cover property (@(posedge clk) disable iff (rst)
      agc_valid && agc_strobe && agc_code_next > agc_code);
  cp_agc_gain_up :
  cover property (@(posedge clk) disable iff (rst)
      agc_valid && agc_strobe && agc_code_next < agc_code);
  cp_fll_to_costas :
  cover property (@(posedge clk) disable iff (rst)
      agc_valid && agc_strobe && !carrier_lock && carrier_lock_next);

  cp_err_sample_channel :
  cover property (@(posedge clk) disable iff (rst) bad_channel);
  cp_overrun_drop :
  cover property (@(posedge clk) disable iff (rst) overrun);

  reg hold_in_flight;
  integer stage_index;
  always @* begin
    hold_in_flight = 1'b0;
    for (stage_index = 0; stage_index < 9; stage_index = stage_index + 1) begin
      if (stage_valid[stage_index] && stage_channel[stage_index*4+:4] == cfg_hold_channel) begin
        hold_in_flight = 1'b1;
      end
    end
  end

  cp_cfg_apply_deferred_in_flight :
  cover property (@(posedge clk) disable iff (rst) cfg_hold && !cfg_apply_allowed && hold_in_flight);

  cp_status_record_dropped :
  cover property (@(posedge clk) disable iff (rst) m_sts_valid && m_sts_ready && m_sts_dropped != 0);

  // Frames on m_frm: a first word right after a last word, and a stall inside a frame
  reg in_frame;
  reg last_taken;
  always @(posedge clk) begin
    if (rst) begin
      in_frame   <= 1'b0;
      last_taken <= 1'b0;
    end else begin
      last_taken <= m_frm_valid && m_frm_ready && m_frm_last;
      if (m_frm_valid && m_frm_ready) in_frame <= !m_frm_last;
    end
  end

  cp_back_to_back_frames :
  cover property (@(posedge clk) disable iff (rst)
      last_taken && m_frm_valid && m_frm_ready && m_frm_first);
  cp_sink_stall_mid_frame :
  cover property (@(posedge clk) disable iff (rst) in_frame && m_frm_valid && !m_frm_ready);

  // Bit timing (specification, Bit NCO and Bit synchronizer). A retarding step at mid puts
  // the phase from at or past the half turn back below it; the floor of the clamp is met
  // when the step is larger than the phase (at mid the pipeline's phase is at least the
  // half turn, which no step takes below 2^(PHASE_W-12), so only the bit synchronizer's
  // unit bench drives it, where usher_bind_cover.sv binds this module too); with the flag
  // set and the phase below the half turn the next crossing is suppressed as a mid.
  wire signed [12:0] timing_error_signed = timing_error;
  wire signed [PHASE_W:0] timing_scaled = timing_error_signed <<< (PHASE_W - 12);
  wire signed [PHASE_W:0] timing_step = timing_scaled >>> timing_bit_kp;
  wire signed [PHASE_W+1:0] timing_phase_base = {2'b00, timing_bit_phase_advanced};
  wire signed [PHASE_W+1:0] timing_phase_sum = timing_phase_base + timing_step;

  cp_bit_retard_below_half :
  cover property (@(posedge clk) disable iff (rst)
      timing_valid && timing_mid && timing_bit_phase_advanced[PHASE_W-1] &&
      !timing_bit_phase_next[PHASE_W-1]);
  cp_bit_phase_clamp_zero :
  cover property (@(posedge clk) disable iff (rst) timing_valid && timing_mid && timing_phase_sum < 0);
  cp_bit_second_half_below_half :
  cover property (@(posedge clk) disable iff (rst)
      nco_valid && nco_bit_second_half && !nco_bit_phase[PHASE_W-1]);

endmodule
