// Protocol monitor on s_smp, s_cfg, m_frm and m_sts: valid held and payload stable until
// ready, m_frm framing (first, last, sum_ok only on last, one channel per frame, no
// interleaving) and gap cycles inside frames while the sink is ready, every control output
// known once reset has been released, and the reset values of the Errors and reset section:
// after a clock edge with rst high, both ready outputs, m_frm_valid, m_sts_valid, the error
// flags and lock are low (no transfer is taken in reset). Counts s_smp_ready low cycles and,
// with +hazard_check=1, checks s_smp_ready against the issue stage's hazard rule (and, with
// +ready_check_through_cfg=1, s_smp_ready and s_cfg_ready through cfg writes in operation).
module tb_protocol_monitor #(
    parameter integer CHANNELS = 8,
    parameter integer SMP_W = 12,
    parameter integer PHASE_W = 24,
    parameter integer MAXLEN = 256,
    parameter integer SYNC_ERRS = 2,
    // channel, state, sync_errs, polarity, miss_count, agc_gain, carrier_lock, dropped
    parameter integer STS_PAYLOAD_W = 4 + 2 + 6 + 1 + 4 + 8 + 1 + 8
) (
    input  wire                     clk,
    input  wire                     rst,
    input  wire                     s_smp_valid,
    input  wire                     s_smp_ready,
    input  wire [              3:0] s_smp_channel,
    input  wire [        SMP_W-1:0] s_smp_data,
    input  wire                     s_cfg_valid,
    input  wire                     s_cfg_ready,
    input  wire [     PHASE_W+77:0] s_cfg_payload,
    input  wire                     m_frm_valid,
    input  wire                     m_frm_ready,
    input  wire [              3:0] m_frm_channel,
    input  wire [             15:0] m_frm_data,
    input  wire                     m_frm_first,
    input  wire                     m_frm_last,
    input  wire                     m_frm_sum_ok,
    input  wire                     err_input,
    input  wire                     err_overrun,
    input  wire [     CHANNELS-1:0] lock,
    input  wire                     m_sts_valid,
    input  wire                     m_sts_ready,
    input  wire [STS_PAYLOAD_W-1:0] m_sts_payload,
    input  wire                     test_end,
    output reg  [             31:0] error_count
);

  localparam FRM_PAYLOAD_W = 4 + 16 + 3;

  reg running;
  reg smp_waiting;
  reg cfg_waiting;
  reg frm_waiting;
  reg [4+SMP_W-1:0] smp_held;
  reg [PHASE_W+77:0] cfg_held;
  reg sts_waiting;
  reg [STS_PAYLOAD_W-1:0] sts_held;
  // Gapless output (specification, Frame output): inside a frame, m_frm_valid low in a
  // cycle after one with m_frm_ready high is a gap.
  reg frm_ready_prev;
  integer gap_cycles;
  integer frames_seen;
  // s_smp_ready figures, and a reference of the issue stage (specification, Issue stage and
  // Configuration): a two-entry skid in acceptance order whose head enters P1 unless a sample
  // of its channel entered P1 within the last HAZARD_STAGES edges; ready is high after an edge
  // that leaves an entry free. The reference holds cfg writes as the block does: a one-entry
  // holding register, checked at the handshake, that applies in the first cycle in which its
  // channel has no sample in P1..P9 and no skid entry accepted before it is left; a head of
  // that channel accepted with or after the write waits for the apply and goes on in the apply
  // cycle with the written enable; a disabled channel's head leaves the skid silently, and its
  // sample is not taken in at all unless a write is held or being taken. A cfg handshake after
  // the first sample ends the check unless +ready_check_through_cfg=1; with it the check goes
  // on and s_cfg_ready is checked as well (high after an edge that leaves the register empty).
  localparam integer HAZARD_STAGES = 6;
  localparam integer PIPE_STAGES = 9;
  localparam integer SKID_ENTRIES = 2;
  localparam integer SYNC_W = 32;
  // Bit-rate words the block accepts: the specification's 1 and 64 kbit/s limits.
  localparam [63:0] BIT_RATE_MIN = ((64'd1 << PHASE_W) + 64'd2500) / 64'd5000;
  localparam [63:0] BIT_RATE_MAX = ((64'd1 << PHASE_W) * 64'd8 + 64'd312) / 64'd625;
  // An edge count far enough back that no hazard or in-flight sample follows from it.
  localparam [63:0] LONG_AGO = 64'd64;
  // Fields of s_cfg_payload: {channel, enable, bit_rate, four loop shifts, kf, sync, length}
  localparam integer CFG_LEN_LSB = 0;
  localparam integer CFG_SYNC_LSB = 16;
  localparam integer CFG_RATE_LSB = 73;
  localparam integer CFG_ENABLE_BIT = PHASE_W + 73;
  localparam integer CFG_CHANNEL_LSB = PHASE_W + 74;
  integer smp_ready_low;
  integer smp_stalled;
  integer hazard_check;
  reg hazard_armed;
  reg hazard_predicted_ready;
  integer hazard_checked;
  integer hazard_mismatch;
  integer skid_count;
  reg [3:0] skid_channel[0:SKID_ENTRIES-1];
  reg [63:0] last_issue[0:15];
  integer through_cfg;
  integer cfg_head_apply_min;
  reg ref_enabled[0:15];
  reg ref_held;
  reg [3:0] ref_held_channel;
  reg ref_held_enable;
  integer ref_before;
  integer ref_before_next;
  integer skid_before_edge;
  reg ref_pop;
  reg ref_apply_now;
  reg ref_head_after_cfg;
  reg ref_head_with_cfg;
  reg ref_head_waits_cfg;
  reg ref_head_enabled;
  reg ref_cfg_take;
  reg [3:0] ref_cfg_channel;
  reg hazard_predicted_cfg_ready;
  integer cfg_ready_mismatch;
  integer cfg_writes_checked;
  integer cfg_head_in_apply_cycle;
  reg [63:0] edge_count;
  integer slot_index;
  reg [8*64-1:0] scenario;
  reg [FRM_PAYLOAD_W-1:0] frm_held;
  reg in_frame;
  reg [3:0] frame_channel;
  integer frame_words;
  reg end_checked;
  reg rst_prev;

  wire [FRM_PAYLOAD_W-1:0] frm_payload = {
    m_frm_channel, m_frm_data, m_frm_first, m_frm_last, m_frm_sum_ok
  };

  task automatic report_error(input [8*96-1:0] text);
    begin
      $display("ERROR tb_protocol_monitor at %0t: %0s", $time, text);
      error_count = error_count + 1;
    end
  endtask

  // Sync-word check (Configuration): with d_k the number of bits i = 0 .. SYNC_W - 1 - k
  // where bit i differs from bit i + k, a word is accepted only if SYNC_ERRS < d_k and
  // d_k + k < SYNC_W - SYNC_ERRS for every k = 1 .. 8.
  function automatic sync_word_accepted(input [SYNC_W-1:0] word);
    integer offset;
    integer bit_index;
    integer distance;
    begin
      sync_word_accepted = 1'b1;
      for (offset = 1; offset <= 8; offset = offset + 1) begin
        distance = 0;
        for (bit_index = 0; bit_index < SYNC_W - offset; bit_index = bit_index + 1) begin
          if (word[bit_index] != word[bit_index+offset]) distance = distance + 1;
        end
        if (distance <= SYNC_ERRS || distance + offset >= SYNC_W - SYNC_ERRS) begin
          sync_word_accepted = 1'b0;
        end
      end
    end
  endfunction

  // The enable a held write applies with: a write with enable = 1 and bad settings (frame
  // length, bit-rate word or sync word) is rejected and applies as a disable.
  function automatic cfg_applied_enable(input [PHASE_W+77:0] payload);
    reg [63:0] rate_word;
    reg [15:0] frame_len;
    begin
      rate_word = {{(64 - PHASE_W) {1'b0}}, payload[CFG_RATE_LSB+:PHASE_W]};
      frame_len = payload[CFG_LEN_LSB+:16];
      cfg_applied_enable = payload[CFG_ENABLE_BIT] && frame_len >= 1 && frame_len <= MAXLEN &&
          rate_word >= BIT_RATE_MIN && rate_word <= BIT_RATE_MAX &&
          sync_word_accepted(payload[CFG_SYNC_LSB+:SYNC_W]);
    end
  endfunction

  // Reference state after reset: every channel disabled, holding register and skid empty,
  // no sample in the pipeline.
  task automatic reference_reset;
    begin
      skid_count = 0;
      ref_held = 1'b0;
      ref_held_channel = 4'd0;
      ref_held_enable = 1'b0;
      ref_before = 0;
      for (slot_index = 0; slot_index < 16; slot_index = slot_index + 1) begin
        ref_enabled[slot_index] = 1'b0;
        last_issue[slot_index]  = edge_count - LONG_AGO;
      end
    end
  endtask

  initial begin
    error_count = 0;
    running = 1'b0;
    smp_waiting = 1'b0;
    cfg_waiting = 1'b0;
    frm_waiting = 1'b0;
    in_frame = 1'b0;
    frame_channel = 4'd0;
    frame_words = 0;
    end_checked = 1'b0;
    rst_prev = 1'b0;
    sts_waiting = 1'b0;
    frm_ready_prev = 1'b0;
    gap_cycles = 0;
    frames_seen = 0;
    smp_ready_low = 0;
    smp_stalled = 0;
    hazard_armed = 1'b0;
    hazard_predicted_ready = 1'b1;
    hazard_checked = 0;
    hazard_mismatch = 0;
    edge_count = 64'd0;
    reference_reset;
    hazard_predicted_cfg_ready = 1'b1;
    cfg_ready_mismatch = 0;
    cfg_writes_checked = 0;
    cfg_head_in_apply_cycle = 0;
    if (!$value$plusargs("hazard_check=%d", hazard_check)) hazard_check = 0;
    if (!$value$plusargs("ready_check_through_cfg=%d", through_cfg)) through_cfg = 0;
    if (!$value$plusargs("cfg_head_apply_min=%d", cfg_head_apply_min)) cfg_head_apply_min = 0;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "unnamed";
  end

  always @(posedge clk) begin
    if (rst_prev === 1'b1 &&
        {s_smp_ready, s_cfg_ready, m_frm_valid, m_sts_valid, err_input, err_overrun, lock} !==
        {(6 + CHANNELS) {1'b0}}) begin
      report_error("ready, m_frm_valid, m_sts_valid, an error flag or lock is not low after reset");
    end
    edge_count <= edge_count + 64'd1;
    if (rst === 1'b0 && rst_prev === 1'b0 && running) begin
      if (s_smp_ready !== 1'b1) smp_ready_low = smp_ready_low + 1;
      if (s_smp_valid === 1'b1 && s_smp_ready !== 1'b1) smp_stalled = smp_stalled + 1;
    end
    if (hazard_check != 0 && rst === 1'b0) begin
      // Ready as it shows after the previous edge, against the reference's prediction.
      if (hazard_armed) begin
        hazard_checked = hazard_checked + 1;
        if (s_smp_ready !== hazard_predicted_ready) begin
          hazard_mismatch = hazard_mismatch + 1;
          if (hazard_mismatch <= 10)
            $display(
                "ERROR tb_protocol_monitor at %0t: s_smp_ready %0d, the hazard rule gives %0d (skid %0d)",
                $time,
                s_smp_ready,
                hazard_predicted_ready,
                skid_count
            );
        end
      end
      if (hazard_armed && through_cfg != 0) begin
        if (s_cfg_ready !== hazard_predicted_cfg_ready) begin
          cfg_ready_mismatch = cfg_ready_mismatch + 1;
          if (cfg_ready_mismatch <= 10)
            $display(
                "ERROR tb_protocol_monitor at %0t: s_cfg_ready %0d, the holding register gives %0d",
                $time,
                s_cfg_ready,
                hazard_predicted_cfg_ready
            );
        end
      end
      ref_cfg_take = s_cfg_valid === 1'b1 && s_cfg_ready === 1'b1;
      ref_cfg_channel = s_cfg_payload[CFG_CHANNEL_LSB+:4];
      if (hazard_armed && ref_cfg_take) begin
        if (through_cfg != 0) begin
          cfg_writes_checked = cfg_writes_checked + 1;
        end else begin
          $display("NOTE tb_protocol_monitor: cfg write in operation ends the hazard-rule check");
          hazard_armed = 1'b0;
          hazard_check = 0;
        end
      end
      // Head rules in the specification's order, on the state before this edge: behind a held
      // write (wait, unless it applies now), disabled (removed), hazard (wait), issue.
      ref_apply_now = ref_held && ref_before == 0 &&
          edge_count - last_issue[ref_held_channel] > PIPE_STAGES;
      ref_head_after_cfg = skid_count > 0 && ref_held && ref_held_channel == skid_channel[0] &&
          ref_before == 0;
      ref_head_with_cfg = ref_head_after_cfg && ref_apply_now;
      ref_head_waits_cfg = ref_head_after_cfg && !ref_apply_now;
      ref_head_enabled = ref_head_with_cfg ? ref_held_enable : ref_enabled[skid_channel[0]];
      ref_pop = 1'b0;
      if (skid_count > 0 && !ref_head_waits_cfg) begin
        if (!ref_head_enabled) begin
          ref_pop = 1'b1;
        end else if (edge_count - last_issue[skid_channel[0]] > HAZARD_STAGES) begin
          ref_pop = 1'b1;
          last_issue[skid_channel[0]] = edge_count;
        end
        if (ref_head_with_cfg && hazard_armed)
          cfg_head_in_apply_cycle = cfg_head_in_apply_cycle + 1;
      end
      skid_before_edge = skid_count;
      if (ref_pop) begin
        skid_channel[0] = skid_channel[1];
        skid_count = skid_count - 1;
      end
      if (s_smp_valid === 1'b1 && s_smp_ready === 1'b1 && s_smp_channel < CHANNELS) begin
        if (ref_enabled[s_smp_channel] || ref_held || ref_cfg_take) begin
          if (skid_count < SKID_ENTRIES) skid_channel[skid_count] = s_smp_channel;
          skid_count = skid_count + 1;
        end
        hazard_armed = hazard_check != 0;
      end
      // Before-count: a sample taken in the cycle of the handshake is ordered after the write.
      ref_before_next = ref_before;
      if (ref_cfg_take) ref_before_next = skid_before_edge - ref_pop;
      else if (ref_pop && ref_before > 0) ref_before_next = ref_before - 1;
      ref_before = ref_before_next;
      if (ref_apply_now) begin
        ref_enabled[ref_held_channel] = ref_held_enable;
        ref_held = 1'b0;
      end
      if (ref_cfg_take && ref_cfg_channel < CHANNELS) begin
        ref_held = 1'b1;
        ref_held_channel = ref_cfg_channel;
        ref_held_enable = cfg_applied_enable(s_cfg_payload);
      end
      hazard_predicted_ready = skid_count < SKID_ENTRIES;
      hazard_predicted_cfg_ready = !ref_held;
    end
    rst_prev <= rst;
    if (rst === 1'b1) begin
      // A frame cut by reset in operation is discarded with the reset.
      running <= 1'b1;
      smp_waiting <= 1'b0;
      cfg_waiting <= 1'b0;
      frm_waiting <= 1'b0;
      sts_waiting <= 1'b0;
      in_frame <= 1'b0;
      frame_words <= 0;
      frm_ready_prev <= 1'b0;
      reference_reset;
      hazard_armed = 1'b0;
    end else if (running) begin
      if (^{s_smp_ready, s_cfg_ready, m_frm_valid, m_sts_valid, err_input, err_overrun, lock} ===
          1'bx) begin
        report_error("a control output is unknown after reset");
      end
      if (m_sts_valid === 1'b1 && ^m_sts_payload === 1'bx) begin
        report_error("m_sts payload unknown while valid");
      end
      if (sts_waiting && (m_sts_valid !== 1'b1 || m_sts_payload !== sts_held)) begin
        report_error("m_sts valid dropped or payload changed before ready");
      end
      sts_waiting <= m_sts_valid === 1'b1 && m_sts_ready !== 1'b1;
      sts_held <= m_sts_payload;
      if (in_frame && frm_ready_prev && m_frm_valid !== 1'b1) gap_cycles = gap_cycles + 1;
      frm_ready_prev <= m_frm_ready === 1'b1;
      if (m_frm_valid === 1'b1 && ^frm_payload === 1'bx) begin
        report_error("m_frm payload unknown while valid");
      end
      if (smp_waiting && (s_smp_valid !== 1'b1 || {s_smp_channel, s_smp_data} !== smp_held)) begin
        report_error("s_smp valid dropped or payload changed before ready");
      end
      if (cfg_waiting && (s_cfg_valid !== 1'b1 || s_cfg_payload !== cfg_held)) begin
        report_error("s_cfg valid dropped or payload changed before ready");
      end
      if (frm_waiting && (m_frm_valid !== 1'b1 || frm_payload !== frm_held)) begin
        report_error("m_frm valid dropped or payload changed before ready");
      end
      smp_waiting <= s_smp_valid === 1'b1 && s_smp_ready !== 1'b1;
      smp_held <= {s_smp_channel, s_smp_data};
      cfg_waiting <= s_cfg_valid === 1'b1 && s_cfg_ready !== 1'b1;
      cfg_held <= s_cfg_payload;
      frm_waiting <= m_frm_valid === 1'b1 && m_frm_ready !== 1'b1;
      frm_held <= frm_payload;
      if (m_frm_valid === 1'b1 && m_frm_ready === 1'b1) begin
        if (!in_frame && m_frm_first !== 1'b1)
          report_error("m_frm word outside a frame without first");
        if (in_frame && m_frm_first === 1'b1) report_error("m_frm first inside an open frame");
        if (in_frame && m_frm_channel !== frame_channel)
          report_error("m_frm channel changed inside a frame");
        if (m_frm_last !== 1'b1 && m_frm_sum_ok === 1'b1)
          report_error("m_frm sum_ok high on a word that is not last");
        if (m_frm_channel >= CHANNELS) report_error("m_frm channel at or above CHANNELS");
        if (m_frm_last === 1'b1) begin
          if (frame_words + 1 > MAXLEN) report_error("m_frm frame longer than MAXLEN");
          in_frame <= 1'b0;
          frame_words <= 0;
          frames_seen = frames_seen + 1;
        end else begin
          in_frame <= 1'b1;
          frame_words <= frame_words + 1;
        end
        if (!in_frame) frame_channel <= m_frm_channel;
      end
    end
    if (test_end === 1'b1 && !end_checked) begin
      end_checked <= 1'b1;
      if (in_frame) report_error("test ended inside an m_frm frame (truncated or stuck frame)");
      $display("FIGURE frm_gaps scenario=%0s gap_cycles=%0d frames=%0d target=0", scenario,
               gap_cycles, frames_seen);
      if (gap_cycles != 0) begin
        report_error("m_frm_valid fell inside a frame after a cycle with m_frm_ready high");
      end
      $display(
          "FIGURE smp_ready scenario=%0s ready_low_cycles=%0d stalled_cycles=%0d hazard_checked_cycles=%0d hazard_mismatches=%0d",
          scenario, smp_ready_low, smp_stalled, hazard_checked, hazard_mismatch);
      if (hazard_mismatch != 0) begin
        error_count = error_count + hazard_mismatch;
      end
      if (through_cfg != 0) begin
        $display(
            "FIGURE ready_through_cfg scenario=%0s cfg_writes_checked=%0d head_in_apply_cycle=%0d cfg_ready_mismatches=%0d",
            scenario, cfg_writes_checked, cfg_head_in_apply_cycle, cfg_ready_mismatch);
        error_count = error_count + cfg_ready_mismatch;
        if (hazard_checked == 0)
          report_error("the ready check through cfg writes checked no cycle");
        if (cfg_head_in_apply_cycle < cfg_head_apply_min) begin
          $display(
              "ERROR tb_protocol_monitor: %0d heads went on in their write's apply cycle, the scenario expects at least %0d",
              cfg_head_in_apply_cycle, cfg_head_apply_min);
          error_count = error_count + 1;
        end
      end
    end
  end

endmodule
