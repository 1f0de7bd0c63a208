// Loop probe, bound into usher_demod: writes one trace line per strobe sample from the
// partition A and C write ports (P7), the normalized sums (P6) and the dumped sums (P4),
// for the loop tests' comparison with the receiver model and their settling figures.
module usher_loop_probe #(
    parameter integer CH_W = 3,
    parameter integer PHASE_W = 24,
    parameter integer ACC_W = 25,
    parameter integer A_W = 88,
    parameter integer C_W = 89,
    parameter integer TL_AVG_W = 10
) (
    input wire                      clk,
    input wire                      rst,
    // P4: running and dumped integrator sums
    input wire                      p4_valid,
    input wire        [   CH_W-1:0] p4_channel,
    input wire                      p4_mid,
    input wire                      p4_boundary,
    input wire signed [  ACC_W-1:0] p4_dump_i,
    input wire signed [  ACC_W-1:0] p4_dump_q,
    input wire signed [    ACC_W:0] p4_bit_sum,
    // P6: normalized sums of the strobe sample
    input wire                      p6_valid,
    input wire                      p6_mid,
    input wire                      p6_boundary,
    input wire signed [       11:0] p6_norm_i,
    input wire signed [       11:0] p6_norm_q,
    // P7: partition A and C write ports and the loop errors
    input wire                      a_write_enable,
    input wire        [   CH_W-1:0] p7_channel,
    input wire        [    A_W-1:0] a_write_data,
    input wire        [PHASE_W-1:0] p7_carrier_phase_advanced,
    input wire                      c_write_enable,
    input wire        [    C_W-1:0] c_write_data,
    input wire                      p7_mid,
    input wire                      p7_boundary,
    input wire                      p7_restart,
    input wire signed [       22:0] p7_phase_error,
    input wire signed [       23:0] p7_fll_error,
    input wire signed [       12:0] p7_timing_error,
    input wire                      p7_bit_decision
);

  localparam integer FREQ_W = PHASE_W - 4;
  localparam integer RATE_W = PHASE_W - 5;
  localparam integer CHANNEL_SLOTS = 1 << CH_W;
  localparam [PHASE_W-1:0] PHASE_MASK = {PHASE_W{1'b1}};

  reg [8*1024-1:0] trace_path;
  integer trace_file;
  reg [63:0] cycle_count;
  reg [63:0] sample_index[0:CHANNEL_SLOTS-1];
  reg [ACC_W-1:0] window_peak_i[0:CHANNEL_SLOTS-1];
  reg [ACC_W-1:0] window_peak_q[0:CHANNEL_SLOTS-1];
  reg signed [11:0] held_norm_i;
  reg signed [11:0] held_norm_q;
  integer slot;

  wire [PHASE_W-1:0] carrier_phase_next = a_write_data[A_W-1-:PHASE_W];
  wire signed [FREQ_W-1:0] carrier_freq_next = a_write_data[A_W-PHASE_W-1-:FREQ_W];
  // Partition A ends with the 1-bit bit_second_half, below bit_rate_adjust.
  wire [PHASE_W-1:0] bit_phase_next = a_write_data[RATE_W+PHASE_W-:PHASE_W];
  wire signed [RATE_W-1:0] bit_rate_adjust_next = a_write_data[RATE_W:1];
  // Partition C in the order of the specification's context table: agc_code (8),
  // agc_average (18), prev_abs_i (11), prev_norm_i and prev_norm_q (12 each),
  // lock_average (16), carrier_lock (1), timing_average (TL_AVG_W), timing_lock (1).
  wire [7:0] agc_code_write = c_write_data[C_W-1-:8];
  wire [17:0] agc_average_write = c_write_data[C_W-9-:18];
  wire signed [15:0] lock_average_write = c_write_data[TL_AVG_W+17-:16];
  wire carrier_lock_write = c_write_data[TL_AVG_W+1];
  wire [TL_AVG_W-1:0] timing_average_write = c_write_data[TL_AVG_W:1];
  wire timing_lock_write = c_write_data[0];
  // Proportional phase step of the carrier loop, as a signed PHASE_W value.
  wire [PHASE_W-1:0] carrier_step_raw = (carrier_phase_next - p7_carrier_phase_advanced) & PHASE_MASK;
  wire signed [PHASE_W-1:0] carrier_step = carrier_step_raw;
  wire [ACC_W-1:0] abs_dump_i = p4_dump_i[ACC_W-1] ? -p4_dump_i : p4_dump_i;
  wire [ACC_W-1:0] abs_dump_q = p4_dump_q[ACC_W-1] ? -p4_dump_q : p4_dump_q;
  wire [ACC_W-1:0] peak_i = (abs_dump_i > window_peak_i[p4_channel]) ? abs_dump_i : window_peak_i[p4_channel];
  wire [ACC_W-1:0] peak_q = (abs_dump_q > window_peak_q[p4_channel]) ? abs_dump_q : window_peak_q[p4_channel];

  initial begin
    // The field slices below follow the specification's partition C table
    if (C_W != 79 + TL_AVG_W)
      $fatal(
          1, "usher_loop_probe: partition C is %0d bits, its table gives %0d", C_W, 79 + TL_AVG_W
      );
    trace_file  = 0;
    cycle_count = 64'd0;
    held_norm_i = 12'sd0;
    held_norm_q = 12'sd0;
    for (slot = 0; slot < CHANNEL_SLOTS; slot = slot + 1) begin
      sample_index[slot]  = 64'd0;
      window_peak_i[slot] = {ACC_W{1'b0}};
      window_peak_q[slot] = {ACC_W{1'b0}};
    end
    if ($value$plusargs("loop_trace=%s", trace_path)) begin
      trace_file = $fopen(trace_path, "w");
      if (trace_file == 0) $display("ERROR usher_loop_probe: cannot open the loop trace file");
      else
        $fwrite(
            trace_file,
            "H cycle channel index mid restart carrier_freq carrier_phase carrier_step agc_code agc_average bit_phase bit_rate_adjust phase_error timing_error bit_decision norm_i norm_q fll_error lock_average carrier_lock timing_average timing_lock\n"
        );
    end
  end

  // Every probe value is sampled before the edge, as the context write ports see it.
  always @(posedge clk) begin
    cycle_count <= cycle_count + 64'd1;
    if (rst) begin
      for (slot = 0; slot < CHANNEL_SLOTS; slot = slot + 1) begin
        sample_index[slot]  <= 64'd0;
        window_peak_i[slot] <= {ACC_W{1'b0}};
        window_peak_q[slot] <= {ACC_W{1'b0}};
      end
    end else if (trace_file != 0) begin
      if (p4_valid) begin
        if (p4_mid || p4_boundary) begin
          $fwrite(trace_file, "D %0d %0d %0d %0d %0d %0d %0d %0d\n", cycle_count, p4_channel,
                  p4_mid, p4_dump_i, p4_dump_q, p4_bit_sum, peak_i, peak_q);
          window_peak_i[p4_channel] <= {ACC_W{1'b0}};
          window_peak_q[p4_channel] <= {ACC_W{1'b0}};
        end else begin
          window_peak_i[p4_channel] <= peak_i;
          window_peak_q[p4_channel] <= peak_q;
        end
      end
      if (a_write_enable) begin
        sample_index[p7_channel] <= p7_restart ? 64'd1 : sample_index[p7_channel] + 64'd1;
        if ((p7_mid || p7_boundary) && !c_write_enable) begin
          $display("ERROR usher_loop_probe: strobe sample without a partition C write at cycle %0d",
                   cycle_count);
        end
        if (p7_mid || p7_boundary) begin
          $fwrite(
              trace_file,
              "T %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n",
              cycle_count, p7_channel, p7_restart ? 64'd0 : sample_index[p7_channel], p7_mid,
              p7_restart, carrier_freq_next, carrier_phase_next, carrier_step, agc_code_write,
              agc_average_write, bit_phase_next, bit_rate_adjust_next, p7_phase_error,
              p7_mid ? p7_timing_error : 13'sd0, p7_boundary ? p7_bit_decision : 1'b0, held_norm_i,
              held_norm_q, p7_fll_error, lock_average_write, carrier_lock_write,
              timing_average_write, timing_lock_write);
        end
      end
      if (p6_valid && (p6_mid || p6_boundary)) begin
        held_norm_i <= p6_norm_i;
        held_norm_q <= p6_norm_q;
      end
    end
  end

endmodule
