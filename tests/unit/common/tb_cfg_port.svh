// The s_cfg port of usher_cfg_store and usher_demod as a testbench drives it, included
// inside the bench module after PHASE_W and before the unit: the port's signals and the
// idle values it takes at the start.
reg s_cfg_valid;
wire s_cfg_ready;
reg [3:0] s_cfg_channel;
reg s_cfg_enable;
reg [PHASE_W-1:0] s_cfg_bit_rate;
reg [4:0] s_cfg_carrier_kp;
reg [4:0] s_cfg_carrier_ki;
reg [4:0] s_cfg_carrier_kf;
reg [4:0] s_cfg_bit_kp;
reg [4:0] s_cfg_bit_ki;
reg [31:0] s_cfg_sync_word;
reg [15:0] s_cfg_frame_len;

// No write offered, every field zero
task automatic cfg_port_idle;
  begin
    s_cfg_valid = 1'b0;
    s_cfg_channel = 4'd0;
    s_cfg_enable = 1'b0;
    s_cfg_bit_rate = {PHASE_W{1'b0}};
    s_cfg_carrier_kp = 5'd0;
    s_cfg_carrier_ki = 5'd0;
    s_cfg_carrier_kf = 5'd0;
    s_cfg_bit_kp = 5'd0;
    s_cfg_bit_ki = 5'd0;
    s_cfg_sync_word = 32'd0;
    s_cfg_frame_len = 16'd0;
  end
endtask
