// Issue stage of the context pipeline: two-entry skid buffer on s_smp, the head rules
// (range, cfg order, enable, hazard), the in-flight scoreboard of P1..P9 (the one copy of
// every stage's valid bit and channel number) and the P1 register that starts the pipeline.
module usher_issue #(
    parameter CHANNELS = 8,
    parameter SMP_W    = 12
) (
    clk,
    rst,
    s_smp_valid,
    s_smp_ready,
    s_smp_channel,
    s_smp_data,
    channel_enable,
    restart_flags,
    cfg_hold,
    cfg_hold_channel,
    cfg_hold_enable,
    cfg_accepted,
    cfg_apply_allowed,
    issue_valid,
    issue_channel,
    issue_data,
    issue_restart,
    bad_channel,
    stage_valid,
    stage_channel
);

  `include "usher_defs.vh"

  input clk;
  input rst;
  input s_smp_valid;
  output s_smp_ready;
  input [CHANNEL_W-1:0] s_smp_channel;
  input [SMP_W-1:0] s_smp_data;
  input [CHANNELS-1:0] channel_enable;
  input [CHANNELS-1:0] restart_flags;
  input cfg_hold;
  input [CHANNEL_W-1:0] cfg_hold_channel;
  input cfg_hold_enable;
  input cfg_accepted;
  output cfg_apply_allowed;
  output issue_valid;
  output [CHANNEL_W-1:0] issue_channel;
  output [SMP_W-1:0] issue_data;
  output issue_restart;
  output bad_channel;
  output [PIPE_STAGES-1:0] stage_valid;
  output [PIPE_STAGES*CHANNEL_W-1:0] stage_channel;

  localparam SKID_W = CHANNEL_W + SMP_W;
  localparam [1:0] SKID_EMPTY = 2'd0;
  localparam [1:0] SKID_FULL = 2'd2;
  localparam [1:0] BEFORE_NONE = 2'd0;
  localparam [1:0] BEFORE_ONE = 2'd1;
  localparam [CHANNEL_W:0] CHANNEL_LIMIT = CHANNELS[CHANNEL_W:0];

  // One channel's bit of a per-channel vector; 0 for a channel at or above CHANNELS, so
  // a 4-bit channel field never indexes past the vector.
  function channel_flag;
    input [CHANNELS-1:0] flags;
    input [CHANNEL_W-1:0] channel;
    integer flag_index;
    begin
      channel_flag = 1'b0;
      for (flag_index = 0; flag_index < CHANNELS; flag_index = flag_index + 1) begin
        if (channel == flag_index[CHANNEL_W-1:0]) begin
          channel_flag = flags[flag_index];
        end
      end
    end
  endfunction

  // Skid buffer: two slots used as a FIFO; count, pointers and the before-count of
  // entries accepted ahead of the held cfg write.
  reg skid_write_ptr_reg;
  reg skid_read_ptr_reg;
  reg [1:0] skid_count_reg;
  reg [1:0] before_count_reg;
  reg s_smp_ready_reg;

  // Scoreboard: valid and channel of P1..P9; stage s at bit s-1 and at channel field
  // [(s-1)*CHANNEL_W +: CHANNEL_W]. Stage 1 is the P1 register itself.
  reg [PIPE_STAGES-1:0] stage_valid_reg;
  reg [PIPE_STAGES*CHANNEL_W-1:0] stage_channel_reg;
  reg issue_restart_reg;
  reg [SMP_W-1:0] issue_data_reg;

  wire smp_push = s_smp_valid && s_smp_ready_reg;

  // Input filter: a sample of a channel at or above CHANNELS is dropped and flagged, and
  // a sample of a disabled channel is dropped, unless a cfg write is held or being taken
  // (it may enable that channel before the sample reaches the head). Either way the skid
  // loads nothing, so idle channels cost no register power here. The result equals
  // dropping such samples at the head: a cfg write accepted after a sample never
  // applies before it.
  wire input_in_range = ({1'b0, s_smp_channel} < CHANNEL_LIMIT);
  wire input_enabled = channel_flag(channel_enable, s_smp_channel);

  wire input_keep = input_in_range && (input_enabled || cfg_hold || cfg_accepted);
  wire smp_store = smp_push && input_keep;
  wire input_drop_bad = smp_push && !input_in_range;

  wire [SKID_W-1:0] head_entry;

  usher_ctx_rf #(
      .ENTRIES(2),
      .WIDTH  (SKID_W)
  ) u_skid (
      .clk          (clk),
      .write_enable (smp_store),
      .write_address(skid_write_ptr_reg),
      .write_data   ({s_smp_channel, s_smp_data}),
      .read_address (skid_read_ptr_reg),
      .read_data    (head_entry)
  );

  wire [CHANNEL_W-1:0] head_channel = head_entry[SKID_W-1-:CHANNEL_W];
  wire [SMP_W-1:0] head_data = head_entry[SMP_W-1:0];
  wire head_present = (skid_count_reg != SKID_EMPTY);

  // With entries in FIFO order, the head was accepted before the held cfg write
  // exactly while the before-count is nonzero.
  wire head_after_cfg = cfg_hold && (cfg_hold_channel == head_channel) &&
      (before_count_reg == BEFORE_NONE);

  // Hazard: the channel's previous sample still sits between its partition A read (P1)
  // and write (P7). Apply check: no sample of the held channel anywhere in P1..P9.
  reg head_hazard;
  reg hold_channel_in_flight;
  integer hazard_stage_index;

  always @* begin
    head_hazard = 1'b0;
    hold_channel_in_flight = 1'b0;
    for (
        hazard_stage_index = 0;
        hazard_stage_index < PIPE_STAGES;
        hazard_stage_index = hazard_stage_index + 1
    ) begin
      if (stage_valid_reg[hazard_stage_index] &&
          (stage_channel_reg[hazard_stage_index*CHANNEL_W+:CHANNEL_W] == head_channel) &&
          (hazard_stage_index < HAZARD_STAGES)) begin
        head_hazard = 1'b1;
      end
      if (stage_valid_reg[hazard_stage_index] &&
          (stage_channel_reg[hazard_stage_index*CHANNEL_W+:CHANNEL_W] == cfg_hold_channel)) begin
        hold_channel_in_flight = 1'b1;
      end
    end
  end

  // The held write applies in this cycle: the store takes the new enable and sets the
  // restart flag at its end.
  wire cfg_apply_now = cfg_hold && (before_count_reg == BEFORE_NONE) && !hold_channel_in_flight;

  // A head behind the held write goes on in the cycle the write applies, as if it had
  // applied already, so a write costs the sample stream no cycle. The apply excludes
  // every sample of the channel from P1..P9, so such a head never meets a hazard.
  wire head_with_cfg = head_after_cfg && cfg_apply_now;
  wire head_waits_cfg = head_after_cfg && !cfg_apply_now;

  wire head_enabled = head_with_cfg ? cfg_hold_enable : channel_flag(channel_enable, head_channel);
  wire head_restart = head_with_cfg || channel_flag(restart_flags, head_channel);

  // Head rules in order: behind a held cfg write, disabled, hazard, issue.
  wire head_ruled = head_present && !head_waits_cfg;
  wire head_drop_disabled = head_ruled && !head_enabled;
  wire head_issue = head_ruled && head_enabled && !head_hazard;
  wire smp_pop = head_drop_disabled || head_issue;

  // Skid next state
  wire skid_write_ptr_next = smp_store ? !skid_write_ptr_reg : skid_write_ptr_reg;
  wire skid_read_ptr_next = smp_pop ? !skid_read_ptr_reg : skid_read_ptr_reg;
  wire [1:0] skid_count_next = skid_count_reg + {1'b0, smp_store} - {1'b0, smp_pop};
  wire s_smp_ready_next = (skid_count_next != SKID_FULL);

  // A sample accepted in the cycle of the cfg handshake is ordered after the cfg, so
  // only the entries already present and not leaving now count as before it.
  reg [1:0] before_count_next;

  always @* begin
    before_count_next = before_count_reg;
    if (cfg_accepted) begin
      before_count_next = skid_count_reg - {1'b0, smp_pop};
    end else if (smp_pop && (before_count_reg != BEFORE_NONE)) begin
      before_count_next = before_count_reg - BEFORE_ONE;
    end
  end

  // Scoreboard shift: a stage's channel field loads only behind a valid sample.
  wire [PIPE_STAGES-1:0] stage_valid_next = {stage_valid_reg[PIPE_STAGES-2:0], head_issue};
  reg [PIPE_STAGES*CHANNEL_W-1:0] stage_channel_next;

  integer shift_stage_index;

  always @* begin
    stage_channel_next = stage_channel_reg;
    if (head_issue) begin
      stage_channel_next[CHANNEL_W-1:0] = head_channel;
    end
    for (
        shift_stage_index = 1;
        shift_stage_index < PIPE_STAGES;
        shift_stage_index = shift_stage_index + 1
    ) begin
      if (stage_valid_reg[shift_stage_index-1]) begin
        stage_channel_next[shift_stage_index*CHANNEL_W+:CHANNEL_W] =
            stage_channel_reg[(shift_stage_index-1)*CHANNEL_W+:CHANNEL_W];
      end
    end
  end

  wire issue_restart_next = head_issue ? head_restart : issue_restart_reg;

  always @(posedge clk) begin
    if (rst) begin
      skid_write_ptr_reg <= 1'b0;
      skid_read_ptr_reg  <= 1'b0;
      skid_count_reg     <= SKID_EMPTY;
      before_count_reg   <= BEFORE_NONE;
      // Low after each edge with rst high; a sample taken as rst rises is lost with the reset
      s_smp_ready_reg    <= 1'b0;
      stage_valid_reg    <= {PIPE_STAGES{1'b0}};
      stage_channel_reg  <= {PIPE_STAGES * CHANNEL_W{1'b0}};
      issue_restart_reg  <= 1'b0;
    end else begin
      skid_write_ptr_reg <= skid_write_ptr_next;
      skid_read_ptr_reg  <= skid_read_ptr_next;
      skid_count_reg     <= skid_count_next;
      before_count_reg   <= before_count_next;
      s_smp_ready_reg    <= s_smp_ready_next;
      stage_valid_reg    <= stage_valid_next;
      stage_channel_reg  <= stage_channel_next;
      issue_restart_reg  <= issue_restart_next;
    end
  end

  // P1 sample register: clocked only in cycles that issue a sample.
  wire issue_clk;

  usher_clock_gate u_issue_gate (
      .clk        (clk),
      .enable     (head_issue),
      .test_enable(GATE_TEST_OFF),
      .gated_clk  (issue_clk)
  );

  always @(posedge issue_clk) begin
    issue_data_reg <= head_data;
  end

  assign s_smp_ready = s_smp_ready_reg;
  assign cfg_apply_allowed = cfg_apply_now;
  assign issue_valid = stage_valid_reg[0];
  assign issue_channel = stage_channel_reg[CHANNEL_W-1:0];
  assign issue_data = issue_data_reg;
  assign issue_restart = issue_restart_reg;
  assign bad_channel = input_drop_bad;
  assign stage_valid = stage_valid_reg;
  assign stage_channel = stage_channel_reg;

endmodule
