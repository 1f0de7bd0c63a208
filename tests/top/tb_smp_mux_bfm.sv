// ADC-multiplexer BFM: replays the stimulus records (samples, idle runs, cfg, reset, err_clear,
// wait, end) in file order on s_smp, from the binary record stream (+stim_bin) or the text
// records (+stim). Cfg records go to the config BFM and no sample moves until its handshake,
// so cfg writes sit exactly between samples; a cfg record marked "beside the stream" lets the
// samples go on, and an err_clear record so marked drives its pin while they go on. A clocked
// process, so replay costs little.
module tb_smp_mux_bfm #(
    parameter integer SMP_W = 12,
    parameter integer PHASE_W = 24,
    parameter integer STALL_LIMIT = 200000,
    parameter integer BUFFER_WORDS = 8192
) (
    input  wire               clk,
    input  wire               rst,
    output reg                s_smp_valid,
    input  wire               s_smp_ready,
    output reg  [        3:0] s_smp_channel,
    output reg  [  SMP_W-1:0] s_smp_data,
    output reg                cfg_request,
    input  wire               cfg_done,
    output reg  [        3:0] cfg_channel,
    output reg                cfg_enable,
    output reg  [PHASE_W-1:0] cfg_bit_rate,
    output reg  [        4:0] cfg_carrier_kp,
    output reg  [        4:0] cfg_carrier_ki,
    output reg  [        4:0] cfg_bit_kp,
    output reg  [        4:0] cfg_bit_ki,
    output reg  [        4:0] cfg_carrier_kf,
    output reg  [       31:0] cfg_sync_word,
    output reg  [       15:0] cfg_frame_len,
    output reg                rst_request,
    output reg                err_clear,
    output reg                done,
    output reg  [       31:0] error_count
);

  // Record kinds of the binary stream (header word bits 15:12).
  localparam [3:0] KIND_SAMPLES = 4'd0;
  localparam [3:0] KIND_IDLE = 4'd1;
  localparam [3:0] KIND_WAIT = 4'd2;
  localparam [3:0] KIND_CFG = 4'd3;
  localparam [3:0] KIND_RESET = 4'd4;
  localparam [3:0] KIND_ERR_CLEAR = 4'd5;
  localparam [3:0] KIND_ERR_CLEAR_BESIDE = 4'd6;
  localparam [3:0] KIND_END = 4'd15;
  localparam integer CFG_WORDS = 12;
  // A cfg record with this count goes beside the stream. The config BFM drives s_cfg_valid
  // after the next edge and takes the handshake at the one after, so the stimulus writes such
  // a record one stream cycle before its place: exactly that cycle's sample is ordered before
  // the write, and the sample taken in the handshake cycle after it.
  localparam [11:0] CFG_BESIDE = 12'd1;
  localparam integer BESIDE_LEAD = 1;
  localparam integer ERROR_ODD_BYTES = 1;
  localparam integer ERROR_NO_END_RECORD = 2;
  localparam integer ERROR_BAD_FIELDS = 3;
  localparam integer ERROR_NO_E_RECORD = 4;
  localparam integer ERROR_UNKNOWN_TEXT_RECORD = 5;
  localparam integer ERROR_EMPTY_RUN = 6;
  localparam integer ERROR_UNKNOWN_KIND = 7;
  localparam integer ERROR_NO_PLUSARG = 8;
  localparam integer ERROR_OPEN = 9;
  localparam integer ERROR_SMP_STALL = 10;
  localparam integer ERROR_CFG_STALL = 11;
  localparam integer ERROR_BESIDE_ORDER = 12;
  localparam integer ERROR_BESIDE_BUSY = 13;

  // Replay states. The run starts at the first clock edge that sees rst low after rst high.
  localparam [2:0] STATE_WAIT_RESET = 3'd0;
  localparam [2:0] STATE_WAIT_RELEASE = 3'd1;
  localparam [2:0] STATE_RUN = 3'd2;
  localparam [2:0] STATE_CFG = 3'd3;
  localparam [2:0] STATE_DONE = 3'd4;

  // What ends a hold of the pins: nothing, or the release of rst_request or err_clear.
  localparam [1:0] RELEASE_NONE = 2'd0;
  localparam [1:0] RELEASE_RESET = 2'd1;
  localparam [1:0] RELEASE_CLEAR = 2'd2;

  reg [8*1024-1:0] stim_path;
  integer stim_file;
  reg binary_mode;
  reg [15:0] buffer[0:BUFFER_WORDS-1];
  integer buffer_fill;
  integer buffer_index;
  reg stream_ended;

  reg [2:0] state;
  integer hold_left;
  reg [1:0] hold_release;
  integer samples_left;
  integer stall_cycles;
  reg pending_valid;
  reg [3:0] pending_channel;
  reg [11:0] pending_data;
  reg cycle_used;
  // Beside-the-stream records: a cfg write in progress, the edges and sample transfers since
  // its record, whether the last edge had a transfer; the edges err_clear stays high.
  reg beside_pending;
  integer beside_edges;
  integer beside_transfers;
  reg beside_last_transfer;
  integer beside_samples_before;
  integer clear_beside_left;

  integer gap_seed;
  integer gap_per_mille;
  integer gap_max;

  // Counters, read by the top level for its end-of-run checks and figures.
  integer records;
  integer cfg_records;
  integer samples_sent;

  integer status;
  reg [7:0] text_kind;
  reg [31:0] field_channel;
  reg [31:0] field_data;
  reg [31:0] field_count;
  reg [31:0] field_enable;
  reg [31:0] field_bit_rate;
  reg [31:0] field_carrier_kp;
  reg [31:0] field_carrier_ki;
  reg [31:0] field_bit_kp;
  reg [31:0] field_bit_ki;
  reg [31:0] field_carrier_kf;
  reg [31:0] field_sync_word;
  reg [31:0] field_frame_len;
  reg [15:0] word;
  reg [15:0] word_low;
  integer word_index;
  reg [15:0] cfg_buffer[0:CFG_WORDS-1];

  // Error codes rather than message strings: a string argument would be cleared on every
  // clock edge in the compiled model.
  task report_error(input integer code);
    begin
      case (code)
        ERROR_ODD_BYTES:
        $display(
            "ERROR tb_smp_mux_bfm at record %0d: binary stimulus has an odd number of bytes",
            records
        );
        ERROR_NO_END_RECORD:
        $display(
            "ERROR tb_smp_mux_bfm at record %0d: stimulus ends without an END record", records
        );
        ERROR_BAD_FIELDS:
        $display(
            "ERROR tb_smp_mux_bfm at record %0d: stimulus record with missing or unparsed fields",
            records
        );
        ERROR_NO_E_RECORD:
        $display("ERROR tb_smp_mux_bfm at record %0d: stimulus ends without an E record", records);
        ERROR_UNKNOWN_TEXT_RECORD:
        $display("ERROR tb_smp_mux_bfm at record %0d: unknown stimulus record", records);
        ERROR_EMPTY_RUN:
        $display(
            "ERROR tb_smp_mux_bfm at record %0d: empty sample run in the binary stimulus", records
        );
        ERROR_UNKNOWN_KIND:
        $display(
            "ERROR tb_smp_mux_bfm at record %0d: unknown record kind in the binary stimulus",
            records
        );
        ERROR_NO_PLUSARG:
        $display("ERROR tb_smp_mux_bfm at record %0d: no +stim_bin= or +stim= file given", records);
        ERROR_OPEN:
        $display("ERROR tb_smp_mux_bfm at record %0d: cannot open the stimulus file", records);
        ERROR_SMP_STALL:
        $display(
            "ERROR tb_smp_mux_bfm at record %0d: s_smp_ready held low past the stall limit", records
        );
        ERROR_CFG_STALL:
        $display(
            "ERROR tb_smp_mux_bfm at record %0d: s_cfg handshake did not complete within the stall limit",
            records
        );
        ERROR_BESIDE_ORDER:
        $display(
            "ERROR tb_smp_mux_bfm at record %0d: a cfg write beside the stream followed %0d samples, not %0d",
            records,
            beside_samples_before,
            BESIDE_LEAD
        );
        ERROR_BESIDE_BUSY:
        $display(
            "ERROR tb_smp_mux_bfm at record %0d: a cfg or reset record while a cfg write beside the stream is in progress, or an err_clear beside the stream while one is high",
            records
        );
        default: $display("ERROR tb_smp_mux_bfm at record %0d: error %0d", records, code);
      endcase
      error_count = error_count + 1;
      state = STATE_DONE;
    end
  endtask

  // Next 16-bit word of the binary stream (big-endian), refilling the buffer in blocks.
  task next_word(output [15:0] value);
    begin
      value = 16'd0;
      if (buffer_index >= buffer_fill && !stream_ended) begin
        status = $fread(buffer, stim_file, 0, BUFFER_WORDS);
        if (status <= 0) begin
          stream_ended = 1'b1;
          buffer_fill  = 0;
        end else begin
          if (status % 2 != 0) begin
            report_error(ERROR_ODD_BYTES);
          end
          buffer_fill = status / 2;
        end
        buffer_index = 0;
      end
      if (buffer_index < buffer_fill) begin
        value = buffer[buffer_index];
        buffer_index = buffer_index + 1;
      end else begin
        report_error(ERROR_NO_END_RECORD);
      end
    end
  endtask

  task start_hold(input integer cycles, input [1:0] release_kind);
    begin
      hold_left = cycles;
      hold_release = release_kind;
    end
  endtask

  // A sample takes this cycle, or a random idle gap goes before it.
  task start_sample(input [3:0] channel, input [11:0] data);
    begin
      if (gap_per_mille > 0 && ($unsigned($random(gap_seed)) % 1000) < gap_per_mille) begin
        pending_valid = 1'b1;
        pending_channel = channel;
        pending_data = data;
        start_hold(($unsigned($random(gap_seed)) % gap_max), RELEASE_NONE);
      end else begin
        s_smp_valid <= 1'b1;
        s_smp_channel <= channel;
        s_smp_data <= $signed(data);
      end
      cycle_used = 1'b1;
    end
  endtask

  task start_cfg(input beside);
    begin
      if (beside_pending) report_error(ERROR_BESIDE_BUSY);
      cfg_channel <= field_channel[3:0];
      cfg_enable <= field_enable[0];
      cfg_bit_rate <= field_bit_rate[PHASE_W-1:0];
      cfg_carrier_kp <= field_carrier_kp[4:0];
      cfg_carrier_ki <= field_carrier_ki[4:0];
      cfg_bit_kp <= field_bit_kp[4:0];
      cfg_bit_ki <= field_bit_ki[4:0];
      cfg_carrier_kf <= field_carrier_kf[4:0];
      cfg_sync_word <= field_sync_word;
      cfg_frame_len <= field_frame_len[15:0];
      cfg_request <= ~cfg_request;
      cfg_records = cfg_records + 1;
      if (beside) begin
        // The samples go on in this cycle; the handshake is checked when it completes.
        beside_pending = 1'b1;
        beside_edges = 0;
        beside_transfers = 0;
        beside_last_transfer = 1'b0;
      end else if (state != STATE_DONE) begin
        state = STATE_CFG;
        stall_cycles = 0;
        cycle_used = 1'b1;
      end
    end
  endtask

  // An idle run of count cycles: this cycle and count - 1 more.
  task start_idle(input integer count);
    begin
      if (count > 0) begin
        start_hold(count - 1, RELEASE_NONE);
        cycle_used = 1'b1;
      end
    end
  endtask

  // The pin is high for count clock edges; the edge after them sees it low and no sample.
  task start_reset(input integer count);
    begin
      if (beside_pending) report_error(ERROR_BESIDE_BUSY);
      rst_request <= 1'b1;
      start_hold((count > 0) ? count : 1, RELEASE_RESET);
      cycle_used = 1'b1;
    end
  endtask

  task start_err_clear(input integer count);
    begin
      err_clear <= 1'b1;
      start_hold((count > 0) ? count : 1, RELEASE_CLEAR);
      cycle_used = 1'b1;
    end
  endtask

  // err_clear high for count edges while the samples go on.
  task start_err_clear_beside(input integer count);
    begin
      if (clear_beside_left > 0) report_error(ERROR_BESIDE_BUSY);
      err_clear <= 1'b1;
      clear_beside_left = (count > 0) ? count : 1;
    end
  endtask

  task fields_check(input integer expected, input integer got);
    begin
      if (got != expected) report_error(ERROR_BAD_FIELDS);
    end
  endtask

  task decode_text_record;
    begin
      status = $fscanf(stim_file, " %c", text_kind);
      if (status != 1) begin
        report_error(ERROR_NO_E_RECORD);
      end else begin
        records = records + 1;
        case (text_kind)
          "S": begin
            fields_check(2, $fscanf(stim_file, "%h %h", field_channel, field_data));
            if (state != STATE_DONE) start_sample(field_channel[3:0], field_data[11:0]);
          end
          "I", "W": begin
            fields_check(1, $fscanf(stim_file, "%d", field_count));
            if (state != STATE_DONE) start_idle(field_count);
          end
          "C", "O": begin
            fields_check(10, $fscanf(
                         stim_file,
                         "%h %d %h %d %d %d %d %d %h %d",
                         field_channel,
                         field_enable,
                         field_bit_rate,
                         field_carrier_kp,
                         field_carrier_ki,
                         field_bit_kp,
                         field_bit_ki,
                         field_carrier_kf,
                         field_sync_word,
                         field_frame_len
                         ));
            if (state != STATE_DONE) start_cfg(text_kind == "O");
          end
          "R": begin
            fields_check(1, $fscanf(stim_file, "%d", field_count));
            if (state != STATE_DONE) start_reset(field_count);
          end
          "X": begin
            fields_check(1, $fscanf(stim_file, "%d", field_count));
            if (state != STATE_DONE) start_err_clear(field_count);
          end
          "Y": begin
            fields_check(1, $fscanf(stim_file, "%d", field_count));
            if (state != STATE_DONE) start_err_clear_beside(field_count);
          end
          "E": state = STATE_DONE;
          default: report_error(ERROR_UNKNOWN_TEXT_RECORD);
        endcase
      end
    end
  endtask

  task decode_binary_record;
    begin
      if (samples_left > 0) begin
        next_word(word);
        samples_left = samples_left - 1;
        if (state != STATE_DONE) start_sample(word[15:12], word[11:0]);
      end else begin
        next_word(word);
        records = records + 1;
        if (state != STATE_DONE) begin
          case (word[15:12])
            KIND_SAMPLES: begin
              if (word[11:0] == 12'd0) report_error(ERROR_EMPTY_RUN);
              samples_left = word[11:0];
            end
            KIND_IDLE: start_idle(word[11:0]);
            KIND_WAIT: begin
              next_word(word);
              next_word(word_low);
              start_idle({word, word_low});
            end
            KIND_CFG: begin
              for (word_index = 0; word_index < CFG_WORDS; word_index = word_index + 1) begin
                next_word(cfg_buffer[word_index]);
              end
              field_channel = cfg_buffer[0];
              field_enable = cfg_buffer[1];
              field_bit_rate = {cfg_buffer[2], cfg_buffer[3]};
              field_carrier_kp = cfg_buffer[4];
              field_carrier_ki = cfg_buffer[5];
              field_bit_kp = cfg_buffer[6];
              field_bit_ki = cfg_buffer[7];
              field_carrier_kf = cfg_buffer[8];
              field_sync_word = {cfg_buffer[9], cfg_buffer[10]};
              field_frame_len = cfg_buffer[11];
              if (state != STATE_DONE) start_cfg(word[11:0] == CFG_BESIDE);
            end
            KIND_RESET: start_reset(word[11:0]);
            KIND_ERR_CLEAR: start_err_clear(word[11:0]);
            KIND_ERR_CLEAR_BESIDE: start_err_clear_beside(word[11:0]);
            KIND_END: state = STATE_DONE;
            default: report_error(ERROR_UNKNOWN_KIND);
          endcase
        end
      end
    end
  endtask

  // Decides what this cycle drives: a hold in progress, a sample held back by a gap, or
  // the next records of the stream until one takes the cycle.
  task step;
    begin
      cycle_used = 1'b0;
      if (hold_left > 0) begin
        hold_left = hold_left - 1;
        if (hold_left == 0) begin
          if (hold_release == RELEASE_RESET) rst_request <= 1'b0;
          if (hold_release == RELEASE_CLEAR) err_clear <= 1'b0;
          hold_release = RELEASE_NONE;
        end
        cycle_used = 1'b1;
      end else if (pending_valid) begin
        pending_valid = 1'b0;
        s_smp_valid <= 1'b1;
        s_smp_channel <= pending_channel;
        s_smp_data <= $signed(pending_data);
        cycle_used = 1'b1;
      end
      while (!cycle_used && state == STATE_RUN) begin
        if (binary_mode) decode_binary_record;
        else decode_text_record;
      end
    end
  endtask

  initial begin
    s_smp_valid = 1'b0;
    s_smp_channel = 4'd0;
    s_smp_data = {SMP_W{1'b0}};
    cfg_request = 1'b0;
    cfg_channel = 4'd0;
    cfg_enable = 1'b0;
    cfg_bit_rate = {PHASE_W{1'b0}};
    cfg_carrier_kp = 5'd0;
    cfg_carrier_ki = 5'd0;
    cfg_bit_kp = 5'd0;
    cfg_bit_ki = 5'd0;
    cfg_carrier_kf = 5'd0;
    cfg_sync_word = 32'd0;
    cfg_frame_len = 16'd0;
    rst_request = 1'b0;
    err_clear = 1'b0;
    done = 1'b0;
    error_count = 0;
    records = 0;
    cfg_records = 0;
    samples_sent = 0;
    buffer_fill = 0;
    buffer_index = 0;
    stream_ended = 1'b0;
    hold_left = 0;
    hold_release = RELEASE_NONE;
    samples_left = 0;
    stall_cycles = 0;
    pending_valid = 1'b0;
    pending_channel = 4'd0;
    pending_data = 12'd0;
    cycle_used = 1'b0;
    beside_pending = 1'b0;
    beside_edges = 0;
    beside_transfers = 0;
    beside_last_transfer = 1'b0;
    beside_samples_before = 0;
    clear_beside_left = 0;
    state = STATE_WAIT_RESET;
    if (!$value$plusargs("gap_seed=%d", gap_seed)) gap_seed = 1;
    if (!$value$plusargs("gap_per_mille=%d", gap_per_mille)) gap_per_mille = 0;
    if (!$value$plusargs("gap_max=%d", gap_max)) gap_max = 8;
    if (gap_max < 1) gap_max = 1;
    stim_file   = 0;
    binary_mode = 1'b0;
    if ($value$plusargs("stim_bin=%s", stim_path)) begin
      binary_mode = 1'b1;
      stim_file   = $fopen(stim_path, "rb");
    end else if ($value$plusargs("stim=%s", stim_path)) begin
      stim_file = $fopen(stim_path, "r");
    end else begin
      report_error(ERROR_NO_PLUSARG);
    end
    if (stim_file == 0 && error_count == 0) report_error(ERROR_OPEN);
  end

  always @(posedge clk) begin
    if (clear_beside_left > 0) begin
      clear_beside_left = clear_beside_left - 1;
      if (clear_beside_left == 0) err_clear <= 1'b0;
    end
    if (beside_pending) begin
      if (cfg_done === cfg_request) begin
        // The handshake was at the previous edge: the samples taken at the edges before it
        // are ordered before the write.
        beside_pending = 1'b0;
        beside_samples_before = beside_transfers - beside_last_transfer;
        if (beside_samples_before != BESIDE_LEAD) report_error(ERROR_BESIDE_ORDER);
      end else begin
        beside_edges = beside_edges + 1;
        beside_last_transfer = s_smp_valid === 1'b1 && s_smp_ready === 1'b1;
        beside_transfers = beside_transfers + beside_last_transfer;
        if (beside_edges >= STALL_LIMIT) report_error(ERROR_CFG_STALL);
      end
    end
    case (state)
      STATE_WAIT_RESET: if (rst === 1'b1) state = STATE_WAIT_RELEASE;
      STATE_WAIT_RELEASE: begin
        if (rst === 1'b0) begin
          state = STATE_RUN;
          step;
        end
      end
      STATE_RUN: begin
        if (s_smp_valid === 1'b1 && s_smp_ready !== 1'b1) begin
          stall_cycles = stall_cycles + 1;
          if (stall_cycles >= STALL_LIMIT) report_error(ERROR_SMP_STALL);
        end else begin
          if (s_smp_valid === 1'b1) samples_sent = samples_sent + 1;
          stall_cycles = 0;
          s_smp_valid <= 1'b0;
          step;
        end
      end
      STATE_CFG: begin
        if (cfg_done === cfg_request) begin
          state = STATE_RUN;
          step;
        end else begin
          stall_cycles = stall_cycles + 1;
          if (stall_cycles >= STALL_LIMIT) report_error(ERROR_CFG_STALL);
        end
      end
      default: begin
        if (!done && beside_pending) begin
          // The stream ended before the write beside it was taken.
          report_error(ERROR_CFG_STALL);
          beside_pending = 1'b0;
        end
        if (!done) begin
          s_smp_valid <= 1'b0;
          rst_request <= 1'b0;
          err_clear   <= 1'b0;
          if (stim_file != 0) $fclose(stim_file);
          stim_file = 0;
          done <= 1'b1;
        end
      end
    endcase
  end

endmodule
