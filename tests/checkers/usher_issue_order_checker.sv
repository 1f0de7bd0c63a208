// Bound checker of usher_issue against the issue-stage reference model (Verilator only):
// the concurrent twins of the formal properties of the control path (tests/formal): samples
// leave in acceptance order, none lost or duplicated, s_smp_ready low only after an edge with rst
// high and for a full skid, no push into a full skid, err_input cause and the cfg apply condition.
module usher_issue_order_checker #(
    parameter integer CHANNELS = 8,
    parameter integer SMP_W = 12
) (
    input wire                clk,
    input wire                rst,
    input wire                s_smp_valid,
    input wire                s_smp_ready,
    input wire [         3:0] s_smp_channel,
    input wire [   SMP_W-1:0] s_smp_data,
    input wire [CHANNELS-1:0] channel_enable,
    input wire [CHANNELS-1:0] restart_flags,
    input wire                cfg_hold,
    input wire [         3:0] cfg_hold_channel,
    input wire                cfg_hold_enable,
    input wire                cfg_accepted,
    input wire                cfg_apply_allowed,
    input wire                issue_valid,
    input wire [         3:0] issue_channel,
    input wire [   SMP_W-1:0] issue_data,
    input wire                issue_restart,
    input wire                bad_channel
);

  wire model_ready;
  wire model_bad_channel;
  wire model_issue_valid;
  wire [3:0] model_issue_channel;
  wire [SMP_W-1:0] model_issue_data;
  wire model_issue_restart;
  wire model_apply_allowed;
  wire [1:0] model_skid_count;
  wire model_skid_push;
  wire model_waits_cfg;
  wire model_waits_hazard;
  wire model_dropped;

  usher_issue_model #(
      .CHANNELS(CHANNELS),
      .SMP_W   (SMP_W)
  ) u_model (
      .clk              (clk),
      .rst              (rst),
      .s_smp_valid      (s_smp_valid),
      .s_smp_channel    (s_smp_channel),
      .s_smp_data       (s_smp_data),
      .channel_enable   (channel_enable),
      .restart_flags    (restart_flags),
      .cfg_hold         (cfg_hold),
      .cfg_hold_channel (cfg_hold_channel),
      .cfg_hold_enable  (cfg_hold_enable),
      .cfg_accepted     (cfg_accepted),
      .ready            (model_ready),
      .bad_channel      (model_bad_channel),
      .issue_valid      (model_issue_valid),
      .issue_channel    (model_issue_channel),
      .issue_data       (model_issue_data),
      .issue_restart    (model_issue_restart),
      .apply_allowed    (model_apply_allowed),
      .skid_count       (model_skid_count),
      .skid_push        (model_skid_push),
      .head_waits_cfg   (model_waits_cfg),
      .head_waits_hazard(model_waits_hazard),
      .head_dropped     (model_dropped)
  );

  reg seen_reset;
  reg first_cycle;
  initial seen_reset = 1'b0;
  always @(posedge clk) begin
    if (rst) seen_reset <= 1'b1;
    first_cycle <= rst;
  end
  wire active = seen_reset && !rst;

  a_iss_order_and_content :
  assert property (@(posedge clk) disable iff (!active)
      issue_valid == model_issue_valid && (!issue_valid || issue_channel == model_issue_channel &&
      issue_data == model_issue_data && issue_restart == model_issue_restart))
  else
    $error(
        "usher_issue_order_checker: issued sample differs from the in-order reference (channel %0d)",
        issue_channel
    );

  a_iss_ready_as_specified :
  assert property (@(posedge clk) disable iff (!active) s_smp_ready == model_ready)
  else
    $error("usher_issue_order_checker: s_smp_ready %0d, reference %0d", s_smp_ready, model_ready);

  a_iss_ready_low_only_full :
  assert property (@(posedge clk) disable iff (!active)
      !s_smp_ready |-> first_cycle || model_skid_count == 2'd2)
  else $error("usher_issue_order_checker: s_smp_ready low with a free skid entry");

  a_iss_skid_no_overflow :
  assert property (@(posedge clk) disable iff (!active)
      s_smp_valid && s_smp_ready |-> model_skid_count != 2'd2)
  else $error("usher_issue_order_checker: sample taken into a full skid");

  a_iss_bad_channel_flag :
  assert property (@(posedge clk) disable iff (!active) bad_channel == model_bad_channel)
  else
    $error(
        "usher_issue_order_checker: bad_channel %0d, reference %0d", bad_channel, model_bad_channel
    );

  a_iss_apply_allowed :
  assert property (@(posedge clk) disable iff (!active) cfg_apply_allowed == model_apply_allowed)
  else $error("usher_issue_order_checker: cfg_apply_allowed differs from the reference");

endmodule
