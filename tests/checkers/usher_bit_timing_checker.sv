// Bound checker of the bit timing in usher_demod (Verilator only): the bit NCO and its
// second-half flag at P1, the timing filter's phase at P7 (specification, Bit NCO and Bit
// synchronizer), and per channel, in the checker's own state from each restart sample on,
// strobes that alternate mid, boundary, mid, ... and the context read back as written.
module usher_bit_timing_checker #(
    parameter integer PHASE_W = 24
) (
    input wire               clk,
    input wire               rst,
    // P1: the sample's channel and restart flag, the current bit phase and second-half
    // flag (initial values on restart) and the NCO outputs
    input wire               p1_valid,
    input wire [        3:0] p1_channel,
    input wire               p1_restart,
    input wire [PHASE_W-1:0] p1_bit_phase,
    input wire               p1_bit_second_half,
    input wire               p1_mid,
    input wire               p1_boundary,
    input wire               p1_bit_second_half_advanced,
    // P7: the timing filter's inputs and the bit phase written to partition A
    input wire               p7_valid,
    input wire [        3:0] p7_channel,
    input wire               p7_mid,
    input wire [       12:0] p7_timing_error,
    input wire [        4:0] p7_bit_kp,
    input wire [PHASE_W-1:0] p7_bit_phase_advanced,
    input wire [PHASE_W-1:0] p7_bit_phase_next
);

  `include "usher_defs.vh"

  localparam integer TED_SHIFT = PHASE_W - 12;
  localparam integer SCALED_W = TED_W + TED_SHIFT;
  localparam integer SUM_W = PHASE_W + 2;
  localparam [SUM_W-1:0] PHASE_MAX = {2'b00, {PHASE_W{1'b1}}};

  // Filter at mid: bit_step = (timing_error <<< TED_SHIFT) >>> bit_kp, and the phase is
  // clamp(bit_phase_advanced + bit_step, 0, 2^PHASE_W - 1), in a width that holds the sum
  wire signed [TED_W-1:0] timing_error = p7_timing_error;
  wire signed [SCALED_W-1:0] scaled = timing_error <<< TED_SHIFT;
  wire signed [SCALED_W-1:0] bit_step = scaled >>> p7_bit_kp;
  wire signed [SUM_W-1:0] phase_sum = $signed({2'b00, p7_bit_phase_advanced}) + bit_step;
  wire phase_below_range = phase_sum < 0;
  wire phase_above_range = phase_sum > $signed(PHASE_MAX);
  wire [PHASE_W-1:0] phase_clamped = phase_below_range ? {PHASE_W{1'b0}} :
      phase_above_range ? {PHASE_W{1'b1}} : phase_sum[PHASE_W-1:0];

  // Per channel, from the channel's restart sample on: the second-half flag as the strobes
  // seen at P1 make it (set by mid, cleared by the boundary) and the bit phase last written
  // at P7. A channel's next sample reaches P1 only after its previous one has left P6, so
  // the phase written at P7 is the one its next sample reads.
  reg tracked_reg[0:15];
  reg second_half_reg[0:15];
  reg [PHASE_W-1:0] phase_written_reg[0:15];
  reg seen_reset;
  integer channel_index;
  wire p1_tracked = p1_restart || tracked_reg[p1_channel];
  wire expected_second_half = p1_restart ? 1'b0 : second_half_reg[p1_channel];
  initial seen_reset = 1'b0;
  always @(posedge clk) begin
    if (rst) begin
      seen_reset <= 1'b1;
      for (channel_index = 0; channel_index < 16; channel_index = channel_index + 1)
      tracked_reg[channel_index] <= 1'b0;
    end else begin
      if (p1_valid) begin
        tracked_reg[p1_channel] <= 1'b1;
        second_half_reg[p1_channel] <= p1_mid ? 1'b1 : p1_boundary ? 1'b0 : expected_second_half;
      end
      if (p7_valid) phase_written_reg[p7_channel] <= p7_bit_phase_next;
    end
  end
  wire active = seen_reset && !rst;
  wire half_turn = p1_bit_phase[PHASE_W-1];

  a_bt_mid_in_first_half :
  assert property (@(posedge clk) disable iff (!active) p1_valid && p1_mid |-> !p1_bit_second_half)
  else
    $error(
        "usher_bit_timing_checker: mid strobe with bit_second_half set, channel %0d", p1_channel
    );
  a_bt_one_strobe :
  assert property (@(posedge clk) disable iff (!active) p1_valid |-> !(p1_mid && p1_boundary))
  else
    $error(
        "usher_bit_timing_checker: mid and boundary strobes in one sample, channel %0d", p1_channel
    );
  a_bt_second_half_advanced :
  assert property (@(posedge clk) disable iff (!active)
      p1_valid |-> p1_bit_second_half_advanced == (p1_mid ? 1'b1 : p1_boundary ? 1'b0 : p1_bit_second_half))
  else
    $error(
        "usher_bit_timing_checker: bit_second_half_advanced %0d from flag %0d, mid %0d, boundary %0d",
        p1_bit_second_half_advanced,
        p1_bit_second_half,
        p1_mid,
        p1_boundary
    );
  // Without the flag the bit is in its first half: the phase is below the half turn, since
  // only a mid takes it across
  a_bt_first_half_below_half :
  assert property (@(posedge clk) disable iff (!active)
      p1_valid && p1_tracked && !p1_bit_second_half |-> !half_turn)
  else
    $error(
        "usher_bit_timing_checker: phase %0d at or past the half turn without the flag",
        p1_bit_phase
    );
  a_bt_restart_initial :
  assert property (@(posedge clk) disable iff (!active)
      p1_valid && p1_restart |-> p1_bit_phase == {PHASE_W{1'b0}} && !p1_bit_second_half)
  else
    $error(
        "usher_bit_timing_checker: restart sample reads phase %0d, flag %0d (initial 0, 0)",
        p1_bit_phase,
        p1_bit_second_half
    );
  a_bt_mid_after_boundary :
  assert property (@(posedge clk) disable iff (!active)
      p1_valid && p1_tracked && p1_mid |-> !expected_second_half)
  else $error("usher_bit_timing_checker: second mid without a boundary, channel %0d", p1_channel);
  a_bt_boundary_after_mid :
  assert property (@(posedge clk) disable iff (!active)
      p1_valid && p1_tracked && p1_boundary |-> expected_second_half)
  else
    $error(
        "usher_bit_timing_checker: boundary without a mid since the last, channel %0d", p1_channel
    );
  a_bt_second_half_read_back :
  assert property (@(posedge clk) disable iff (!active)
      p1_valid && p1_tracked |-> p1_bit_second_half == expected_second_half)
  else
    $error(
        "usher_bit_timing_checker: channel %0d reads bit_second_half %0d, its strobes give %0d",
        p1_channel,
        p1_bit_second_half,
        expected_second_half
    );
  a_bt_phase_read_back :
  assert property (@(posedge clk) disable iff (!active)
      p1_valid && !p1_restart && tracked_reg[p1_channel] |-> p1_bit_phase == phase_written_reg[p1_channel])
  else
    $error(
        "usher_bit_timing_checker: channel %0d reads bit phase %0d, P7 wrote %0d",
        p1_channel,
        p1_bit_phase,
        phase_written_reg[p1_channel]
    );

  a_bt_phase_next_known :
  assert property (@(posedge clk) disable iff (!active) p7_valid |-> !$isunknown(p7_bit_phase_next))
  else $error("usher_bit_timing_checker: unknown bit phase written, channel %0d", p7_channel);
  a_bt_phase_next_at_mid :
  assert property (@(posedge clk) disable iff (!active) p7_valid && p7_mid |-> p7_bit_phase_next == phase_clamped)
  else
    $error(
        "usher_bit_timing_checker: phase at mid %0d, expected %0d (advanced %0d, error %0d, kp %0d)",
        p7_bit_phase_next,
        phase_clamped,
        p7_bit_phase_advanced,
        timing_error,
        p7_bit_kp
    );
  a_bt_phase_next_pass :
  assert property (@(posedge clk) disable iff (!active)
      p7_valid && !p7_mid |-> p7_bit_phase_next == p7_bit_phase_advanced)
  else
    $error(
        "usher_bit_timing_checker: phase %0d written without a mid, advanced %0d",
        p7_bit_phase_next,
        p7_bit_phase_advanced
    );

endmodule
