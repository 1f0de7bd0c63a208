// Reference model of the issue stage, written from the specification (Issue stage): input
// filter, two-entry skid in acceptance order, the head rules in their order (a head behind
// a held cfg write goes on in the cycle the write applies, with its enable and restart), the
// in-flight scoreboard of P1..P9 and the apply condition of a held cfg write. Used by a bound
// checker, a unit test and the formal harness of the control path; never part of the design.
module usher_issue_model #(
    parameter integer CHANNELS = 8,
    parameter integer SMP_W = 12
) (
    input  wire                clk,
    input  wire                rst,
    input  wire                s_smp_valid,
    input  wire [         3:0] s_smp_channel,
    input  wire [   SMP_W-1:0] s_smp_data,
    input  wire [CHANNELS-1:0] channel_enable,
    input  wire [CHANNELS-1:0] restart_flags,
    input  wire                cfg_hold,
    input  wire [         3:0] cfg_hold_channel,
    input  wire                cfg_hold_enable,
    input  wire                cfg_accepted,
    output reg                 ready,
    output wire                bad_channel,
    output wire                issue_valid,
    output wire [         3:0] issue_channel,
    output reg  [   SMP_W-1:0] issue_data,
    output reg                 issue_restart,
    output wire                apply_allowed,
    output wire [         1:0] skid_count,
    output wire                skid_push,
    output wire                head_waits_cfg,
    output wire                head_waits_hazard,
    output wire                head_dropped
);

  localparam integer STAGES = 9;
  localparam integer HAZARD = 6;

  function automatic enabled_flag(input [CHANNELS-1:0] flags, input [3:0] channel);
    enabled_flag = (channel < CHANNELS) ? flags[channel] : 1'b0;
  endfunction

  // Skid entries in acceptance order: entry 0 is the head. before marks an entry accepted
  // before the handshake of the cfg write now held.
  reg [1:0] count_reg;
  reg [3:0] entry_channel_reg[0:1];
  reg [SMP_W-1:0] entry_data_reg[0:1];
  reg entry_before_reg[0:1];
  reg [STAGES-1:0] stage_valid_reg;
  reg [3:0] stage_channel_reg[0:STAGES-1];

  wire handshake = s_smp_valid && ready;
  wire input_in_range = s_smp_channel < CHANNELS;
  assign bad_channel = handshake && !input_in_range;
  assign skid_push = handshake && input_in_range && (enabled_flag(
      channel_enable, s_smp_channel
  ) || cfg_hold || cfg_accepted);

  wire head_present = count_reg != 2'd0;
  wire [3:0] head_channel = entry_channel_reg[0];
  reg head_in_hazard;
  reg hold_in_flight;
  integer stage_index;

  always @* begin
    head_in_hazard = 1'b0;
    hold_in_flight = 1'b0;
    for (stage_index = 0; stage_index < STAGES; stage_index = stage_index + 1) begin
      if (stage_valid_reg[stage_index] && stage_channel_reg[stage_index] == head_channel &&
          stage_index < HAZARD) begin
        head_in_hazard = 1'b1;
      end
      if (stage_valid_reg[stage_index] && stage_channel_reg[stage_index] == cfg_hold_channel) begin
        hold_in_flight = 1'b1;
      end
    end
  end

  wire any_before = (count_reg > 2'd0 && entry_before_reg[0]) ||
      (count_reg > 2'd1 && entry_before_reg[1]);
  assign apply_allowed = cfg_hold && !any_before && !hold_in_flight;

  // Head rules, in the specification's order. Rule 1: a head accepted with or after the held
  // write of its channel waits, unless the write applies in this cycle; then it goes on as
  // if the write had applied: the written enable at rule 2, restart set at rule 4.
  wire head_behind_cfg = head_present && cfg_hold && cfg_hold_channel == head_channel &&
      !entry_before_reg[0];
  wire head_with_apply = head_behind_cfg && apply_allowed;
  wire head_enabled = head_with_apply ? cfg_hold_enable : enabled_flag(
      channel_enable, head_channel
  );
  wire head_restart = head_with_apply || enabled_flag(restart_flags, head_channel);
  assign head_waits_cfg = head_behind_cfg && !apply_allowed;
  assign head_dropped = head_present && !head_waits_cfg && !head_enabled;
  assign head_waits_hazard = head_present && !head_waits_cfg && !head_dropped && head_in_hazard;
  wire head_issue = head_present && !head_waits_cfg && !head_dropped && !head_in_hazard;
  wire head_pop = head_dropped || head_issue;

  // Entries after this cycle's pop, then the push behind them
  reg [1:0] count_next;
  reg [3:0] channel_next[0:1];
  reg [SMP_W-1:0] data_next[0:1];
  reg before_next[0:1];

  always @* begin
    count_next = count_reg;
    channel_next[0] = entry_channel_reg[0];
    channel_next[1] = entry_channel_reg[1];
    data_next[0] = entry_data_reg[0];
    data_next[1] = entry_data_reg[1];
    before_next[0] = entry_before_reg[0];
    before_next[1] = entry_before_reg[1];
    if (head_pop) begin
      count_next = count_reg - 2'd1;
      channel_next[0] = entry_channel_reg[1];
      data_next[0] = entry_data_reg[1];
      before_next[0] = entry_before_reg[1];
    end
    // Entries still present at a cfg handshake were accepted before that cfg
    if (cfg_accepted) begin
      before_next[0] = 1'b1;
      before_next[1] = 1'b1;
    end
    if (skid_push) begin
      channel_next[count_next[0]] = s_smp_channel;
      data_next[count_next[0]] = s_smp_data;
      before_next[count_next[0]] = 1'b0;
      count_next = count_next + 2'd1;
    end
  end

  integer shift_index;

  always @(posedge clk) begin
    if (rst) begin
      count_reg <= 2'd0;
      ready <= 1'b0;
      stage_valid_reg <= {STAGES{1'b0}};
    end else begin
      count_reg <= count_next;
      ready <= count_next != 2'd2;
      stage_valid_reg <= {stage_valid_reg[STAGES-2:0], head_issue};
    end
    entry_channel_reg[0] <= channel_next[0];
    entry_channel_reg[1] <= channel_next[1];
    entry_data_reg[0] <= data_next[0];
    entry_data_reg[1] <= data_next[1];
    entry_before_reg[0] <= before_next[0];
    entry_before_reg[1] <= before_next[1];
    stage_channel_reg[0] <= head_channel;
    for (shift_index = 1; shift_index < STAGES; shift_index = shift_index + 1) begin
      stage_channel_reg[shift_index] <= stage_channel_reg[shift_index-1];
    end
    if (head_issue) begin
      issue_data <= entry_data_reg[0];
      issue_restart <= head_restart;
    end
  end

  assign issue_valid = stage_valid_reg[0];
  assign issue_channel = stage_channel_reg[0];
  assign skid_count = count_reg;

endmodule
