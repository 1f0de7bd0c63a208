// Scoreboard: delivered frames against the receiver model's expected frames (in order per
// channel, resynchronized after reset and after overrun drops), frames marked good against
// the transmitted truth, lock times against the model and the requirement, BER, and m_sts
// status records against the model's (exact with an always-ready status sink; with stalls an
// in-order subsequence per channel whose missing records the dropped counts account for), and
// on request err_input against the model's verdict on each cfg write, lock kept through
// other channels' cfg writes and the recovery from a false LOCK against the line.
module tb_scoreboard #(
    parameter integer CHANNELS = 8,
    parameter integer PHASE_W = 24,
    parameter integer MAXLEN = 256,
    parameter integer SYNC_ERRS = 2,
    parameter integer MAX_FRAMES = 32768,
    parameter integer MAX_WORDS = 262144,
    parameter integer MAX_LOCKS = 4096,
    parameter integer MAX_EPOCHS = 16,
    parameter integer MAX_STS = 65536,
    parameter integer MAX_CFG = 1024,
    parameter integer MAX_REC_FRAMES = 256
) (
    input  wire                clk,
    input  wire                rst,
    input  wire [        63:0] cycle,
    input  wire                s_smp_valid,
    input  wire                s_smp_ready,
    input  wire [         3:0] s_smp_channel,
    input  wire                s_cfg_valid,
    input  wire                s_cfg_ready,
    input  wire [         3:0] s_cfg_channel,
    input  wire                s_cfg_enable,
    input  wire [ PHASE_W-1:0] s_cfg_bit_rate,
    input  wire [        31:0] s_cfg_sync_word,
    input  wire [        15:0] s_cfg_frame_len,
    input  wire                m_frm_valid,
    input  wire                m_frm_ready,
    input  wire [         3:0] m_frm_channel,
    input  wire [        15:0] m_frm_data,
    input  wire                m_frm_first,
    input  wire                m_frm_last,
    input  wire                m_frm_sum_ok,
    input  wire                err_input,
    input  wire                err_overrun,
    input  wire [CHANNELS-1:0] lock,
    input  wire                m_sts_valid,
    input  wire                m_sts_ready,
    input  wire [         3:0] m_sts_channel,
    input  wire [         1:0] m_sts_state,
    input  wire [         5:0] m_sts_sync_errs,
    input  wire                m_sts_polarity,
    input  wire [         3:0] m_sts_miss_count,
    input  wire [         7:0] m_sts_agc_gain,
    input  wire                m_sts_carrier_lock,
    input  wire [         7:0] m_sts_dropped,
    input  wire                sts_stalls,
    input  wire                test_end,
    output reg                 checks_done,
    output reg  [        31:0] error_count,
    output reg  [        31:0] frames_matched
);

  localparam integer SLOTS = 16;
  // Bit-rate words accepted by the block: the specification's 1 and 64 kbit/s limits.
  localparam [63:0] BIT_RATE_MIN = ((64'd1 << PHASE_W) + 64'd2500) / 64'd5000;
  localparam [63:0] BIT_RATE_MAX = ((64'd1 << PHASE_W) * 64'd8 + 64'd312) / 64'd625;
  // Acquisition budget of the lock requirement: 256 bit periods plus three frames.
  localparam integer ACQUIRE_BITS = 256;
  localparam integer LOCK_FRAMES = 3;
  // Frame-sync states of a status record (specification, Frame synchronization)
  localparam [1:0] STS_SCAN = 2'd0;
  localparam [1:0] STS_VERIFY = 2'd2;
  localparam [1:0] STS_LOCK = 2'd3;
  localparam integer STS_DROP_MAX = 255;
  // Status record packed as {state, sync_errs, polarity, miss_count, agc_gain, carrier_lock}
  localparam integer STS_W = 2 + 6 + 1 + 4 + 8 + 1;

  // Expected status records (model), per epoch and channel as linked lists.
  reg [STS_W-1:0] sts_exp_record[0:MAX_STS-1];
  integer sts_exp_index[0:MAX_STS-1];
  integer sts_exp_next[0:MAX_STS-1];
  integer sts_first[0:MAX_EPOCHS*SLOTS-1];
  integer sts_last[0:MAX_EPOCHS*SLOTS-1];
  integer sts_exp_count;
  // Status run state: per channel the next expected record and counts; in all, the sum of
  // the m_sts_dropped fields and the records skipped, for the drop accounting.
  integer sts_head[0:SLOTS-1];
  integer sts_received[0:SLOTS-1];
  integer sts_matched[0:SLOTS-1];
  integer sts_skipped[0:SLOTS-1];
  integer sts_lost_at_reset[0:SLOTS-1];
  integer sts_check_falls[0:SLOTS-1];
  reg [1:0] sts_prev_state[0:SLOTS-1];
  integer sts_dropped_sum;
  integer sts_skipped_sum;
  integer sts_tail_sum;
  integer sts_total_received;
  reg sts_saturated;
  integer sts_check_falls_min;
  // The status sink is ready at the end of the run (+sts_stall_until), so every dropped
  // record is counted by a record that entered after it: the counts must sum exactly.
  integer sts_drops_exact;
  // Frames delivered with sum_ok low that the scenario allows (-1: any number)
  integer bad_frames_max;
  reg sts_reported_drop;
  // Lock falls (+lock_falls=1, scenarios without cfg writes or resets in operation): each
  // fall of lock[c] pairs with the channel's LOCK-to-SCAN status record of the model, at its
  // boundary sample up to lock_tolerance samples later; -1: nothing waiting for its pair.
  integer lock_falls_check;
  integer fall_index[0:SLOTS-1];
  integer scan_index[0:SLOTS-1];
  integer falls_matched[0:SLOTS-1];
  // Relock: channel samples at the last fall of lock (-1: none since the last cfg write);
  // +relock_limit=1 holds the relock to the acquisition budget.
  integer fall_samples[0:SLOTS-1];
  integer relock_limit_check;
  // Frames delivered with sum_ok low that are the complement of a transmitted frame (read
  // with the polarity before a cycle slip); +complemented_min=n asks for at least n.
  integer complemented[0:SLOTS-1];
  integer complemented_min;
  // Recovery from a false LOCK (+recovery=file, written from the transmitter): per channel the
  // line position of every transmitted frame, as channel samples: where its sync word ends,
  // where the sync-word copy in its payload ends (-1: none) and where it closes (the end of
  // the next sync word). A rise of lock[c] within half a bit of a sync word's end is a LOCK on
  // the true boundary, within half a bit of a copy's end a false LOCK. The bound
  // (specification, Frame synchronization, Recovery) counts, in mode 0 (a clean line), from
  // the enable: the acquisition budget plus REC_LOCK_FRAMES frames; in mode 1 (sync words
  // with errors up to frame clean_frame - 1, clean after) from the start of the slot in
  // which the first clean sync word passes, the end of the copy before it: REC_LOCK_FRAMES
  // frames if lock[c] was high as it passed (a false LOCK), else REC_CHECK_FRAMES (a
  // candidate in CHECK or VERIFY). On a clean line a false LOCK at the copy of frame k was
  // taken in SCAN at the copy of frame k - 2 (or at one whole in the lead, before frame 0),
  // and the true word of frame k - 1 passed in CHECK: REC_CHECK_FRAMES from the end of that
  // copy hold as well. From the LOCK on the true boundary on, every delivered
  // frame must be the next transmitted frame marked good, lock[c] may not fall, and every
  // frame that closed on the line by the end must have been delivered.
  localparam integer REC_LOCK_FRAMES = 7;
  localparam integer REC_CHECK_FRAMES = 9;
  integer rec_check;
  integer rec_mode[0:SLOTS-1];
  integer rec_clean_frame[0:SLOTS-1];
  integer rec_frame_bits[0:SLOTS-1];
  integer rec_count[0:SLOTS-1];
  integer rec_sync_end[0:SLOTS*MAX_REC_FRAMES-1];
  integer rec_copy_end[0:SLOTS*MAX_REC_FRAMES-1];
  integer rec_close[0:SLOTS*MAX_REC_FRAMES-1];
  integer rec_true_sample[0:SLOTS-1];
  integer rec_true_frame[0:SLOTS-1];
  integer rec_next_frame[0:SLOTS-1];
  integer rec_good[0:SLOTS-1];
  integer rec_false_locks[0:SLOTS-1];
  integer rec_false_rise[0:SLOTS-1];
  integer rec_lock_at_clean[0:SLOTS-1];
  integer rec_lead_copy_end[0:SLOTS-1];
  integer rec_candidate[0:SLOTS-1];
  // Exact number of false LOCKs in all channels (-1: not checked)
  integer false_locks_expected;
  // err_input against the model (+cfg_expect=file): per cfg write in stimulus order its channel
  // and whether the model drops or rejects it. A write it rejects must raise err_input within
  // CFG_FLAG_EDGES edges of its handshake, and every rise must follow such a write.
  localparam integer CFG_FLAG_EDGES = 2;
  integer cfg_expect_check;
  reg [3:0] cfg_exp_channel[0:MAX_CFG-1];
  reg cfg_exp_error[0:MAX_CFG-1];
  reg [8*8-1:0] cfg_exp_action[0:MAX_CFG-1];
  integer cfg_exp_count;
  integer cfg_seen;
  integer cfg_rejected_seen;
  integer cfg_flagged;
  reg flag_pending;
  reg [63:0] flag_deadline;
  reg prev_err_input;
  // Lock kept (+lock_kept=1): lock[c] may fall only after a cfg write of channel c, and each
  // delivered frame is the transmitted frame after the channel's previous one, except the
  // first frame after a relock that follows a cfg write of the channel (the write may drop a
  // frame in progress, and the line may have moved on).
  integer lock_kept_check;
  reg cfg_since_rise[0:SLOTS-1];
  reg skip_allowed[0:SLOTS-1];
  integer prev_aligned[0:SLOTS-1];
  integer in_sequence[0:SLOTS-1];

  // Expected frames and lock events (model), per epoch and channel as linked lists.
  reg [3:0] exp_channel[0:MAX_FRAMES-1];
  reg exp_sum_ok[0:MAX_FRAMES-1];
  integer exp_length[0:MAX_FRAMES-1];
  integer exp_offset[0:MAX_FRAMES-1];
  integer exp_next[0:MAX_FRAMES-1];
  reg [15:0] exp_words[0:MAX_WORDS-1];
  integer exp_first[0:MAX_EPOCHS*SLOTS-1];
  integer exp_last[0:MAX_EPOCHS*SLOTS-1];
  integer lock_index[0:MAX_LOCKS-1];
  integer lock_next[0:MAX_LOCKS-1];
  integer lock_first[0:MAX_EPOCHS*SLOTS-1];
  integer lock_last[0:MAX_EPOCHS*SLOTS-1];
  integer exp_epochs;
  integer exp_lock_events;

  // Transmitted frames (truth), per channel as linked lists; words include the checksums.
  integer truth_length[0:MAX_FRAMES-1];
  integer truth_index[0:MAX_FRAMES-1];
  integer truth_offset[0:MAX_FRAMES-1];
  integer truth_next[0:MAX_FRAMES-1];
  reg [15:0] truth_words[0:MAX_WORDS-1];
  integer truth_first[0:SLOTS-1];
  integer truth_last[0:SLOTS-1];
  integer truth_search[0:SLOTS-1];
  integer truth_aligned[0:SLOTS-1];

  // Run state per channel.
  integer epoch;
  integer head_frame[0:SLOTS-1];
  integer head_lock[0:SLOTS-1];
  integer sample_count[0:SLOTS-1];
  reg [63:0] enable_cycle[0:SLOTS-1];
  integer enable_samples[0:SLOTS-1];
  reg [63:0] enable_rate[0:SLOTS-1];
  integer enable_length[0:SLOTS-1];
  reg lock_pending[0:SLOTS-1];
  reg [SLOTS-1:0] lock_seen;
  integer delivered[0:SLOTS-1];
  integer delivered_good[0:SLOTS-1];
  integer matched[0:SLOTS-1];
  integer dropped[0:SLOTS-1];
  integer lost_at_reset[0:SLOTS-1];
  integer unaligned[0:SLOTS-1];
  integer ber_bits[0:SLOTS-1];
  integer ber_errors[0:SLOTS-1];
  integer lock_count[0:SLOTS-1];
  reg [15:0] rx_words[0:MAXLEN-1];
  integer rx_count;
  reg [3:0] rx_channel;
  reg running;
  reg in_reset;
  reg overrun_seen;
  reg overrun_reported;
  reg input_reported;
  reg [SLOTS-1:0] prev_lock;
  wire [SLOTS-1:0] lock_all = lock;

  integer lock_limit_check;
  integer lock_events_check;
  integer lock_tolerance;
  integer overrun_expected;
  integer input_error_expected;
  reg [8*1024-1:0] path;
  reg [8*64-1:0] scenario;

  task automatic report_error(input [8*120-1:0] text);
    begin
      $display("ERROR tb_scoreboard at cycle %0d: %0s", cycle, text);
      error_count = error_count + 1;
    end
  endtask

  function automatic integer popcount16(input [15:0] value);
    integer bit_index;
    begin
      popcount16 = 0;
      for (bit_index = 0; bit_index < 16; bit_index = bit_index + 1) begin
        popcount16 = popcount16 + value[bit_index];
      end
    end
  endfunction

  // ------------------------------------------------------------------ file readers

  task automatic read_expected;
    integer file;
    integer status;
    integer ended;
    integer frames;
    integer words;
    integer field_channel;
    integer field_ok;
    integer field_length;
    integer field_index;
    integer field_state;
    integer field_errs;
    integer field_polarity;
    integer field_miss;
    integer field_agc;
    integer field_carrier_lock;
    reg [31:0] field_word;
    integer slot;
    integer word_index;
    reg [7:0] kind;
    begin
      exp_epochs = 1;
      exp_lock_events = 0;
      sts_exp_count = 0;
      frames = 0;
      words = 0;
      for (slot = 0; slot < MAX_EPOCHS * SLOTS; slot = slot + 1) begin
        exp_first[slot]  = -1;
        exp_last[slot]   = -1;
        lock_first[slot] = -1;
        lock_last[slot]  = -1;
        sts_first[slot]  = -1;
        sts_last[slot]   = -1;
      end
      file = 0;
      if (!$value$plusargs("expected=%s", path)) report_error("no +expected= file given");
      else file = $fopen(path, "r");
      if (file == 0) report_error("cannot open the expected-frames file");
      ended = (file == 0);
      while (!ended) begin
        status = $fscanf(file, " %c", kind);
        if (status != 1) begin
          report_error("expected-frames file ends without an E record");
          ended = 1;
        end else if (kind == "F") begin
          status = $fscanf(file, "%h %d %d", field_channel, field_ok, field_length);
          if (status != 3 || field_length < 1 || field_length > MAXLEN || field_channel >= SLOTS) begin
            report_error("unparsed F record in the expected-frames file");
            ended = 1;
          end else if (frames >= MAX_FRAMES || words + field_length > MAX_WORDS) begin
            report_error("expected frames exceed the scoreboard's MAX_FRAMES or MAX_WORDS");
            ended = 1;
          end else begin
            for (word_index = 0; word_index < field_length; word_index = word_index + 1) begin
              status = $fscanf(file, "%h", field_word);
              if (status != 1) begin
                report_error("short F record in the expected-frames file");
                ended = 1;
              end
              exp_words[words+word_index] = field_word[15:0];
            end
            slot = (exp_epochs - 1) * SLOTS + field_channel;
            exp_channel[frames] = field_channel[3:0];
            exp_sum_ok[frames] = field_ok[0];
            exp_length[frames] = field_length;
            exp_offset[frames] = words;
            exp_next[frames] = -1;
            if (exp_last[slot] < 0) exp_first[slot] = frames;
            else exp_next[exp_last[slot]] = frames;
            exp_last[slot] = frames;
            frames = frames + 1;
            words = words + field_length;
          end
        end else if (kind == "L") begin
          status = $fscanf(file, "%h %d", field_channel, field_index);
          if (status != 2 || field_channel >= SLOTS) begin
            report_error("unparsed L record in the expected-frames file");
            ended = 1;
          end else if (exp_lock_events >= MAX_LOCKS) begin
            report_error("lock events exceed the scoreboard's MAX_LOCKS");
            ended = 1;
          end else begin
            slot = (exp_epochs - 1) * SLOTS + field_channel;
            lock_index[exp_lock_events] = field_index;
            lock_next[exp_lock_events] = -1;
            if (lock_last[slot] < 0) lock_first[slot] = exp_lock_events;
            else lock_next[lock_last[slot]] = exp_lock_events;
            lock_last[slot] = exp_lock_events;
            exp_lock_events = exp_lock_events + 1;
          end
        end else if (kind == "S") begin
          status = $fscanf(
              file,
              "%h %d %d %d %d %d %d %d",
              field_channel,
              field_state,
              field_errs,
              field_polarity,
              field_miss,
              field_agc,
              field_carrier_lock,
              field_index
          );
          if (status != 8 || field_channel >= SLOTS) begin
            report_error("unparsed S record in the expected-frames file");
            ended = 1;
          end else if (sts_exp_count >= MAX_STS) begin
            report_error("status records exceed the scoreboard's MAX_STS");
            ended = 1;
          end else begin
            slot = (exp_epochs - 1) * SLOTS + field_channel;
            sts_exp_record[sts_exp_count] = {
              field_state[1:0],
              field_errs[5:0],
              field_polarity[0],
              field_miss[3:0],
              field_agc[7:0],
              field_carrier_lock[0]
            };
            sts_exp_index[sts_exp_count] = field_index;
            sts_exp_next[sts_exp_count] = -1;
            if (sts_last[slot] < 0) sts_first[slot] = sts_exp_count;
            else sts_exp_next[sts_last[slot]] = sts_exp_count;
            sts_last[slot] = sts_exp_count;
            sts_exp_count  = sts_exp_count + 1;
          end
        end else if (kind == "R") begin
          status = $fscanf(file, "%d", field_index);
          if (status != 1 || field_index != exp_epochs || exp_epochs >= MAX_EPOCHS) begin
            report_error("unparsed or out-of-order R record in the expected-frames file");
            ended = 1;
          end else begin
            exp_epochs = exp_epochs + 1;
          end
        end else if (kind == "E") begin
          ended = 1;
        end else begin
          report_error("unknown record in the expected-frames file");
          ended = 1;
        end
      end
      if (file != 0) $fclose(file);
      $display(
          "NOTE tb_scoreboard: %0d expected frames, %0d lock events, %0d status records, %0d epochs",
          frames, exp_lock_events, sts_exp_count, exp_epochs);
    end
  endtask

  task automatic read_truth;
    integer file;
    integer status;
    integer ended;
    integer frames;
    integer words;
    integer field_channel;
    integer field_frame;
    integer field_length;
    reg [31:0] field_word;
    integer word_index;
    reg [7:0] kind;
    begin
      frames = 0;
      words  = 0;
      for (field_channel = 0; field_channel < SLOTS; field_channel = field_channel + 1) begin
        truth_first[field_channel] = -1;
        truth_last[field_channel]  = -1;
      end
      file = 0;
      if (!$value$plusargs("truth=%s", path)) report_error("no +truth= file given");
      else file = $fopen(path, "r");
      if (file == 0) report_error("cannot open the truth file");
      ended = (file == 0);
      while (!ended) begin
        status = $fscanf(file, " %c", kind);
        if (status != 1) begin
          ended = 1;
        end else if (kind != "T") begin
          report_error("unknown record in the truth file");
          ended = 1;
        end else begin
          status = $fscanf(file, "%h %d %d", field_channel, field_frame, field_length);
          if (status != 3 || field_length < 1 || field_length > MAXLEN || field_channel >= SLOTS) begin
            report_error("unparsed T record in the truth file");
            ended = 1;
          end else if (frames >= MAX_FRAMES || words + field_length + 2 > MAX_WORDS) begin
            report_error("transmitted frames exceed the scoreboard's MAX_FRAMES or MAX_WORDS");
            ended = 1;
          end else begin
            for (word_index = 0; word_index < field_length + 2; word_index = word_index + 1) begin
              status = $fscanf(file, "%h", field_word);
              if (status != 1) begin
                report_error("short T record in the truth file");
                ended = 1;
              end
              truth_words[words+word_index] = field_word[15:0];
            end
            truth_length[frames] = field_length;
            truth_index[frames]  = field_frame;
            truth_offset[frames] = words;
            truth_next[frames]   = -1;
            if (truth_last[field_channel] < 0) truth_first[field_channel] = frames;
            else truth_next[truth_last[field_channel]] = frames;
            truth_last[field_channel] = frames;
            frames = frames + 1;
            words = words + field_length + 2;
          end
        end
      end
      if (file != 0) $fclose(file);
      $display("NOTE tb_scoreboard: %0d transmitted frames", frames);
    end
  endtask

  // The model's verdict on every cfg write: "C channel error action" lines, then "E".
  task automatic read_cfg_expect;
    integer file;
    integer status;
    integer ended;
    integer field_channel;
    integer field_error;
    reg [8*8-1:0] field_action;
    reg [7:0] kind;
    begin
      cfg_exp_count = 0;
      file = 0;
      if (!$value$plusargs("cfg_expect=%s", path)) report_error("no +cfg_expect= file given");
      else file = $fopen(path, "r");
      if (file == 0) report_error("cannot open the cfg expectation file");
      ended = (file == 0);
      while (!ended) begin
        status = $fscanf(file, " %c", kind);
        if (status != 1) begin
          report_error("cfg expectation file ends without an E record");
          ended = 1;
        end else if (kind == "E") begin
          ended = 1;
        end else begin
          status = $fscanf(file, "%h %d %s", field_channel, field_error, field_action);
          if (kind != "C" || status != 3 || field_channel >= SLOTS || cfg_exp_count >= MAX_CFG) begin
            report_error("unparsed record in the cfg expectation file");
            ended = 1;
          end else begin
            cfg_exp_channel[cfg_exp_count] = field_channel[3:0];
            cfg_exp_error[cfg_exp_count] = field_error[0];
            cfg_exp_action[cfg_exp_count] = field_action;
            cfg_exp_count = cfg_exp_count + 1;
          end
        end
      end
      if (file != 0) $fclose(file);
      $display("NOTE tb_scoreboard: %0d cfg writes in the model's expectation", cfg_exp_count);
    end
  endtask

  // A cfg handshake against the model's verdict, after note_cfg has classified it.
  task automatic check_cfg_verdict(input integer channel);
    begin
      if (cfg_seen >= cfg_exp_count) begin
        report_error("a cfg handshake beyond the cfg expectation file");
      end else begin
        if (cfg_exp_channel[cfg_seen] != channel)
          report_error("a cfg handshake for another channel than the expectation file's");
        // The scoreboard's own check (note_cfg, from the specification) and the model's agree.
        if (channel < CHANNELS && (lock_pending[channel] != (cfg_exp_action[cfg_seen] == "enable")))
          report_error("the scoreboard's cfg check and the receiver model's differ");
        if (cfg_exp_error[cfg_seen]) begin
          cfg_rejected_seen = cfg_rejected_seen + 1;
          if (err_input === 1'b1)
            report_error(
                "err_input already set at a write the model rejects: its flag cannot be seen");
          flag_pending  = 1'b1;
          flag_deadline = cycle + CFG_FLAG_EDGES;
        end
      end
      cfg_seen = cfg_seen + 1;
    end
  endtask

  // ------------------------------------------------------------------ frame checks

  function automatic integer expected_equal(input integer frame, input integer length,
                                            input sum_ok);
    integer word_index;
    begin
      expected_equal = (exp_length[frame] == length) && (exp_sum_ok[frame] == sum_ok);
      for (word_index = 0; word_index < length && expected_equal; word_index = word_index + 1) begin
        if (exp_words[exp_offset[frame]+word_index] != rx_words[word_index]) expected_equal = 0;
      end
    end
  endfunction

  // Payload bit errors of the received frame against one transmitted frame (-1: other length).
  function automatic integer truth_distance(input integer frame, input integer length);
    integer word_index;
    begin
      if (truth_length[frame] != length) begin
        truth_distance = -1;
      end else begin
        truth_distance = 0;
        for (word_index = 0; word_index < length; word_index = word_index + 1) begin
          truth_distance = truth_distance +
              popcount16(truth_words[truth_offset[frame]+word_index] ^ rx_words[word_index]);
        end
      end
    end
  endfunction

  // A frame marked good must be one of the channel's transmitted frames.
  task automatic check_against_truth(input integer channel, input integer length);
    integer frame;
    integer found;
    integer passes;
    begin
      found  = -1;
      frame  = (truth_search[channel] >= 0) ? truth_search[channel] : truth_first[channel];
      passes = 0;
      while (found < 0 && passes < 2) begin
        if (frame < 0) begin
          passes = passes + 1;
          frame  = truth_first[channel];
          if (frame < 0) passes = 2;
        end else begin
          if (truth_distance(frame, length) == 0) found = frame;
          else frame = truth_next[frame];
        end
      end
      if (found < 0) begin
        $display(
            "ERROR tb_scoreboard: channel %0d frame %0d (first word %h) is marked good but differs from every transmitted frame",
            channel, delivered[channel], rx_words[0]);
        error_count = error_count + 1;
      end else begin
        truth_search[channel] = found;
      end
    end
  endtask

  // 1 if the received frame is the complement of one of the channel's transmitted frames.
  function automatic integer truth_complemented(input integer channel, input integer length);
    integer frame;
    integer word_index;
    integer equal;
    begin
      truth_complemented = 0;
      frame = truth_first[channel];
      while (frame >= 0 && truth_complemented == 0) begin
        if (truth_length[frame] == length) begin
          equal = 1;
          for (word_index = 0; word_index < length && equal; word_index = word_index + 1) begin
            if ((truth_words[truth_offset[frame]+word_index] ^ rx_words[word_index]) != 16'hFFFF)
              equal = 0;
          end
          truth_complemented = equal;
        end
        frame = truth_next[frame];
      end
    end
  endfunction

  // BER: align the frame to the nearest transmitted frame (a quarter of its bits at most).
  task automatic count_bit_errors(input integer channel, input integer length);
    integer frame;
    integer best;
    integer best_distance;
    integer distance;
    integer steps;
    begin
      best = -1;
      best_distance = 16 * length / 4 + 1;
      frame = (truth_aligned[channel] >= 0) ? truth_next[truth_aligned[channel]] : truth_first[channel];
      steps = 0;
      while (frame >= 0 && (truth_aligned[channel] < 0 || steps < 32)) begin
        distance = truth_distance(frame, length);
        if (distance >= 0 && distance < best_distance) begin
          best = frame;
          best_distance = distance;
        end
        frame = truth_next[frame];
        steps = steps + 1;
      end
      if (best < 0 && truth_aligned[channel] >= 0) begin
        truth_aligned[channel] = -1;
        count_bit_errors(channel, length);
      end else if (best < 0) begin
        unaligned[channel] = unaligned[channel] + 1;
      end else begin
        truth_aligned[channel] = best;
        ber_bits[channel] = ber_bits[channel] + 16 * length;
        ber_errors[channel] = ber_errors[channel] + best_distance;
      end
    end
  endtask

  task automatic show_mismatch(input integer channel, input integer frame, input integer length,
                               input sum_ok);
    begin
      $display(
          "ERROR tb_scoreboard: channel %0d delivered frame %0d differs from the model: got length %0d sum_ok %0d first word %h, expected length %0d sum_ok %0d first word %h",
          channel, delivered[channel], length, sum_ok, rx_words[0], exp_length[frame],
          exp_sum_ok[frame], exp_words[exp_offset[frame]]);
      error_count = error_count + 1;
    end
  endtask

  task automatic check_frame(input integer channel, input integer length, input sum_ok);
    integer frame;
    integer found;
    integer skipped;
    begin
      delivered[channel] = delivered[channel] + 1;
      if (rec_check != 0) recovery_frame(channel, length, sum_ok);
      if (sum_ok) begin
        delivered_good[channel] = delivered_good[channel] + 1;
        check_against_truth(channel, length);
      end else if (truth_complemented(channel, length) != 0) begin
        complemented[channel] = complemented[channel] + 1;
      end
      count_bit_errors(channel, length);
      if (lock_kept_check != 0) begin
        if (truth_aligned[channel] < 0) begin
          report_error("lock kept: a delivered frame aligns with no transmitted frame");
        end else if (prev_aligned[channel] >= 0 && !skip_allowed[channel] &&
                     truth_aligned[channel] != truth_next[prev_aligned[channel]]) begin
          $display(
              "ERROR tb_scoreboard: channel %0d lost a frame: delivered frame %0d is not the transmitted frame after the one before it",
              channel, delivered[channel]);
          error_count = error_count + 1;
        end else if (prev_aligned[channel] >= 0 && !skip_allowed[channel]) begin
          in_sequence[channel] = in_sequence[channel] + 1;
        end
        prev_aligned[channel] = truth_aligned[channel];
        skip_allowed[channel] = 1'b0;
      end
      frame = head_frame[channel];
      if (frame < 0) begin
        $display(
            "ERROR tb_scoreboard: channel %0d delivered frame %0d (length %0d, first word %h) where the model has none",
            channel, delivered[channel], length, rx_words[0]);
        error_count = error_count + 1;
      end else if (expected_equal(frame, length, sum_ok)) begin
        matched[channel] = matched[channel] + 1;
        frames_matched = frames_matched + 1;
        head_frame[channel] = exp_next[frame];
      end else begin
        // Whole frames may be missing only after err_overrun has risen.
        found   = -1;
        skipped = 0;
        if (overrun_seen) begin
          while (frame >= 0 && found < 0) begin
            if (expected_equal(frame, length, sum_ok)) found = frame;
            else begin
              frame   = exp_next[frame];
              skipped = skipped + 1;
            end
          end
        end
        if (found >= 0) begin
          $display("NOTE tb_scoreboard: channel %0d: %0d frames dropped on overrun", channel,
                   skipped);
          dropped[channel] = dropped[channel] + skipped;
          matched[channel] = matched[channel] + 1;
          frames_matched = frames_matched + 1;
          head_frame[channel] = exp_next[found];
        end else begin
          show_mismatch(channel, head_frame[channel], length, sum_ok);
          head_frame[channel] = exp_next[head_frame[channel]];
        end
      end
    end
  endtask

  // ------------------------------------------------------------------ status records

  task automatic show_sts_mismatch(input integer channel, input [STS_W-1:0] record,
                                   input integer expected);
    begin
      if (expected < 0) begin
        $display(
            "ERROR tb_scoreboard: channel %0d status record %0d (state %0d errs %0d polarity %0d misses %0d agc %0d carrier_lock %0d) where the model has none",
            channel, sts_received[channel], record[21:20], record[19:14], record[13], record[12:9],
            record[8:1], record[0]);
      end else begin
        $display(
            "ERROR tb_scoreboard: channel %0d status record %0d differs from the model's (boundary sample %0d): got state %0d errs %0d polarity %0d misses %0d agc %0d carrier_lock %0d, expected %0d %0d %0d %0d %0d %0d",
            channel, sts_received[channel], sts_exp_index[expected], record[21:20], record[19:14],
            record[13], record[12:9], record[8:1], record[0], sts_exp_record[expected][21:20],
            sts_exp_record[expected][19:14], sts_exp_record[expected][13],
            sts_exp_record[expected][12:9], sts_exp_record[expected][8:1],
            sts_exp_record[expected][0]);
      end
      error_count = error_count + 1;
    end
  endtask

  // One m_sts transfer. Always-ready sink: the record must be the channel's next expected
  // one and carry no drops. With stalls: the earliest equal record from the head on (the
  // earliest match leaves the fewest records skipped at every point), and the records
  // skipped in all channels so far may not exceed the dropped counts received so far.
  task automatic check_status(input integer channel, input [STS_W-1:0] record,
                              input [7:0] dropped_field);
    integer expected;
    integer skipped;
    reg leaves_lock;
    begin
      sts_received[channel] = sts_received[channel] + 1;
      sts_total_received = sts_total_received + 1;
      sts_dropped_sum = sts_dropped_sum + dropped_field;
      if (dropped_field == STS_DROP_MAX) sts_saturated = 1'b1;
      if (record[21:20] == STS_SCAN && sts_prev_state[channel] != STS_VERIFY &&
          sts_prev_state[channel] != STS_LOCK) begin
        sts_check_falls[channel] = sts_check_falls[channel] + 1;
      end
      leaves_lock = (record[21:20] == STS_SCAN && sts_prev_state[channel] == STS_LOCK);
      sts_prev_state[channel] = record[21:20];
      if (!sts_stalls && dropped_field != 0 && !sts_reported_drop) begin
        $display(
            "ERROR tb_scoreboard: m_sts_dropped = %0d on channel %0d while the status sink is always ready",
            dropped_field, channel);
        error_count = error_count + 1;
        sts_reported_drop = 1'b1;
      end
      expected = sts_head[channel];
      skipped  = 0;
      if (sts_stalls) begin
        while (expected >= 0 && sts_exp_record[expected] != record) begin
          expected = sts_exp_next[expected];
          skipped  = skipped + 1;
        end
      end
      if (expected >= 0 && sts_exp_record[expected] == record) begin
        sts_matched[channel] = sts_matched[channel] + 1;
        sts_skipped[channel] = sts_skipped[channel] + skipped;
        sts_skipped_sum = sts_skipped_sum + skipped;
        sts_head[channel] = sts_exp_next[expected];
        if (leaves_lock && lock_falls_check != 0) scan_record(channel, sts_exp_index[expected]);
        if (!sts_saturated && sts_skipped_sum > sts_dropped_sum) begin
          $display(
              "ERROR tb_scoreboard: %0d status records missing in all channels at channel %0d record %0d, but the dropped counts sum to %0d",
              sts_skipped_sum, channel, sts_received[channel], sts_dropped_sum);
          error_count = error_count + 1;
          sts_skipped_sum = sts_dropped_sum;
        end
      end else begin
        show_sts_mismatch(channel, record, sts_head[channel]);
        if (sts_head[channel] >= 0) sts_head[channel] = sts_exp_next[sts_head[channel]];
      end
    end
  endtask

  // Records left at the end of an epoch: with an always-ready sink an error at the end of
  // the run (a reset discards what is in flight); with stalls they may have been dropped.
  task automatic sts_epoch_end(input reset_cut);
    integer channel;
    integer expected;
    integer left;
    begin
      for (channel = 0; channel < SLOTS; channel = channel + 1) begin
        left = 0;
        expected = sts_head[channel];
        while (expected >= 0) begin
          left = left + 1;
          expected = sts_exp_next[expected];
        end
        sts_tail_sum = sts_tail_sum + left;
        if (reset_cut) begin
          sts_lost_at_reset[channel] = sts_lost_at_reset[channel] + left;
        end else if (left > 0 && !sts_stalls) begin
          $display(
              "ERROR tb_scoreboard: channel %0d: %0d expected status records were not received (status sink always ready)",
              channel, left);
          error_count = error_count + 1;
        end else if (left > 0) begin
          sts_skipped[channel] = sts_skipped[channel] + left;
        end
      end
      // Every dropped count names records that were skipped or are still missing; when the
      // run ends with the sink ready, every missing record is counted.
      if (sts_stalls && !sts_saturated && !reset_cut && sts_drops_exact != 0 &&
          sts_dropped_sum != sts_skipped_sum + sts_tail_sum) begin
        $display(
            "ERROR tb_scoreboard: the dropped counts sum to %0d but %0d status records are missing (sink ready at the end)",
            sts_dropped_sum, sts_skipped_sum + sts_tail_sum);
        error_count = error_count + 1;
      end else if (sts_stalls && !sts_saturated && sts_dropped_sum > sts_skipped_sum + sts_tail_sum) begin
        $display(
            "ERROR tb_scoreboard: the dropped counts sum to %0d but only %0d status records are missing",
            sts_dropped_sum, sts_skipped_sum + sts_tail_sum);
        error_count = error_count + 1;
      end
      $display(
          "FIGURE sts_drops scenario=%0s epoch=%0d stalls=%0d received=%0d dropped_sum=%0d skipped=%0d missing_at_end=%0d saturated=%0d",
          scenario, epoch, sts_stalls, sts_total_received, sts_dropped_sum, sts_skipped_sum,
          sts_tail_sum, sts_saturated);
      sts_dropped_sum = 0;
      sts_skipped_sum = 0;
      sts_tail_sum = 0;
      sts_total_received = 0;
      sts_saturated = 1'b0;
    end
  endtask

  // ------------------------------------------------------------------ lock and cfg

  // Sync-word check (Configuration): with d_k the number of bits i = 0 .. 31 - k where bit i
  // differs from bit i + k, a word is accepted only if SYNC_ERRS < d_k and
  // d_k + k < 32 - SYNC_ERRS for every k = 1 .. 8
  function automatic sync_word_accepted(input [31:0] word);
    integer offset;
    integer bit_index;
    integer distance;
    begin
      sync_word_accepted = 1'b1;
      for (offset = 1; offset <= 8; offset = offset + 1) begin
        distance = 0;
        for (bit_index = 0; bit_index < 32 - offset; bit_index = bit_index + 1) begin
          if (word[bit_index] != word[bit_index+offset]) distance = distance + 1;
        end
        if (distance <= SYNC_ERRS || distance + offset >= 32 - SYNC_ERRS) begin
          sync_word_accepted = 1'b0;
        end
      end
    end
  endfunction

  // A write the block accepts as an enable starts the lock budget; a rejected one (frame
  // length, bit rate or a sync word that fails the sync-word check) applies as a disable
  task automatic note_cfg(input integer channel, input enable, input [PHASE_W-1:0] bit_rate,
                          input [31:0] sync_word, input [15:0] frame_len);
    reg sync_ok;
    begin
      sync_ok = sync_word_accepted(sync_word);
      lock_pending[channel] = 1'b0;
      if (channel < SLOTS) sts_prev_state[channel] = STS_SCAN;
      if (channel < SLOTS) fall_samples[channel] = -1;
      if (channel < CHANNELS && enable && frame_len >= 1 && frame_len <= MAXLEN &&
          bit_rate >= BIT_RATE_MIN && bit_rate <= BIT_RATE_MAX && sync_ok) begin
        lock_pending[channel] = 1'b1;
        enable_cycle[channel] = cycle;
        enable_samples[channel] = sample_count[channel];
        enable_rate[channel] = bit_rate;
        enable_length[channel] = frame_len;
      end
    end
  endtask

  // Bit rate in bit/s of a bit-rate word at 5 MS/s, rounded.
  function automatic integer rate_bps(input [63:0] rate_word);
    begin
      rate_bps = (rate_word * 64'd5000000 + (64'd1 << (PHASE_W - 1))) >> PHASE_W;
    end
  endfunction

  task automatic lock_rose(input integer channel);
    integer samples;
    integer event_index;
    integer dut_index;
    real bit_periods;
    real limit;
    begin
      lock_count[channel] = lock_count[channel] + 1;
      if (cfg_since_rise[channel]) skip_allowed[channel] = 1'b1;
      cfg_since_rise[channel] = 1'b0;
      dut_index = sample_count[channel] - 1;
      if (rec_check != 0) recovery_lock_rose(channel, dut_index);
      if (lock_pending[channel]) begin
        samples = sample_count[channel] - enable_samples[channel];
        bit_periods = samples * $itor(enable_rate[channel]) / $itor(64'd1 << PHASE_W);
        limit = ACQUIRE_BITS + LOCK_FRAMES * 16.0 * (enable_length[channel] + 4);
        $display(
            "FIGURE lock_time channel=%0d rate=%0d bit_periods=%0.1f limit_bit_periods=%0.1f rate_word=%0d frame_len=%0d cycles=%0d samples=%0d scenario=%0s epoch=%0d",
            channel, rate_bps(enable_rate[channel]), bit_periods, limit, enable_rate[channel],
            enable_length[channel], cycle - enable_cycle[channel], samples, scenario, epoch);
        if (lock_limit_check != 0 && bit_periods > limit) begin
          $display(
              "ERROR tb_scoreboard: channel %0d reached LOCK after %0.1f bit periods, above the requirement's %0.1f",
              channel, bit_periods, limit);
          error_count = error_count + 1;
        end
        lock_pending[channel] = 1'b0;
      end else if (fall_samples[channel] >= 0) begin
        // Relock after a fall to SCAN, from the boundary that ended LOCK (the end of the last
        // missed sync word), against the same budget as an acquisition.
        samples = sample_count[channel] - fall_samples[channel];
        bit_periods = samples * $itor(enable_rate[channel]) / $itor(64'd1 << PHASE_W);
        limit = ACQUIRE_BITS + LOCK_FRAMES * 16.0 * (enable_length[channel] + 4);
        $display(
            "FIGURE relock_time channel=%0d rate=%0d bit_periods=%0.1f limit_bit_periods=%0.1f frame_len=%0d samples=%0d scenario=%0s epoch=%0d",
            channel, rate_bps(enable_rate[channel]), bit_periods, limit, enable_length[channel],
            samples, scenario, epoch);
        if (relock_limit_check != 0 && bit_periods > limit) begin
          $display(
              "ERROR tb_scoreboard: channel %0d relocked %0.1f bit periods after lock fell, above the budget of %0.1f",
              channel, bit_periods, limit);
          error_count = error_count + 1;
        end
      end
      fall_samples[channel] = -1;
      if (lock_events_check != 0) begin
        event_index = head_lock[channel];
        if (event_index < 0) begin
          $display(
              "ERROR tb_scoreboard: lock[%0d] rose at channel sample %0d with no lock event left in the model",
              channel, dut_index);
          error_count = error_count + 1;
        end else begin
          if (dut_index < lock_index[event_index] || dut_index > lock_index[event_index] + lock_tolerance) begin
            $display(
                "ERROR tb_scoreboard: lock[%0d] rose at channel sample %0d, the model locks at sample %0d",
                channel, dut_index, lock_index[event_index]);
            error_count = error_count + 1;
          end
          head_lock[channel] = lock_next[event_index];
        end
      end
    end
  endtask

  // A fall of lock[c] and the model's LOCK-to-SCAN record of channel c, whichever comes
  // second, are checked against each other.
  task automatic pair_fall(input integer channel);
    begin
      if (fall_index[channel] >= 0 && scan_index[channel] >= 0) begin
        if (fall_index[channel] < scan_index[channel] ||
            fall_index[channel] > scan_index[channel] + lock_tolerance) begin
          $display(
              "ERROR tb_scoreboard: lock[%0d] fell at channel sample %0d, the model leaves LOCK at sample %0d",
              channel, fall_index[channel], scan_index[channel]);
          error_count = error_count + 1;
        end else begin
          falls_matched[channel] = falls_matched[channel] + 1;
        end
        fall_index[channel] = -1;
        scan_index[channel] = -1;
      end
    end
  endtask

  task automatic lock_fell(input integer channel);
    begin
      if (lock_kept_check != 0 && !cfg_since_rise[channel]) begin
        $display("ERROR tb_scoreboard: lock[%0d] fell with no cfg write of channel %0d before it",
                 channel, channel);
        error_count = error_count + 1;
      end
      fall_samples[channel] = sample_count[channel];
      if (rec_check != 0) recovery_lock_fell(channel);
      if (lock_falls_check != 0) begin
        if (fall_index[channel] >= 0) begin
          $display(
              "ERROR tb_scoreboard: lock[%0d] fell at channel samples %0d and %0d with no LOCK-to-SCAN record of the model between",
              channel, fall_index[channel], sample_count[channel] - 1);
          error_count = error_count + 1;
        end
        fall_index[channel] = sample_count[channel] - 1;
        pair_fall(channel);
      end
    end
  endtask

  task automatic scan_record(input integer channel, input integer boundary_index);
    begin
      if (scan_index[channel] >= 0) begin
        $display(
            "ERROR tb_scoreboard: channel %0d: LOCK-to-SCAN records at samples %0d and %0d with no fall of lock[%0d] between",
            channel, scan_index[channel], boundary_index, channel);
        error_count = error_count + 1;
      end
      scan_index[channel] = boundary_index;
      pair_fall(channel);
    end
  endtask

  // ------------------------------------------------------------------ false LOCK recovery

  task automatic read_recovery;
    integer file;
    integer status;
    integer ended;
    integer field_channel;
    integer field_mode;
    integer field_frame;
    integer field_bits;
    integer field_sync_end;
    integer field_copy_end;
    integer field_close;
    integer field_lead;
    integer channel;
    integer entries;
    reg [7:0] kind;
    begin
      entries = 0;
      for (channel = 0; channel < SLOTS; channel = channel + 1) begin
        rec_mode[channel] = -1;
        rec_count[channel] = 0;
        rec_true_sample[channel] = -1;
        rec_true_frame[channel] = -1;
        rec_next_frame[channel] = -1;
        rec_good[channel] = 0;
        rec_false_locks[channel] = 0;
        rec_false_rise[channel] = -1;
        rec_lock_at_clean[channel] = -1;
        rec_candidate[channel] = -1;
      end
      file = 0;
      if (!$value$plusargs("recovery=%s", path)) report_error("no +recovery= file given");
      else file = $fopen(path, "r");
      if (file == 0) report_error("cannot open the recovery file");
      ended = (file == 0);
      while (!ended) begin
        status = $fscanf(file, " %c", kind);
        if (status != 1) begin
          report_error("recovery file ends without an E record");
          ended = 1;
        end else if (kind == "E") begin
          ended = 1;
        end else if (kind == "P") begin
          status = $fscanf(file, "%h %d %d %d %d", field_channel, field_mode, field_frame,
                           field_bits, field_lead);
          if (status != 5 || field_channel >= SLOTS || field_mode < 0 || field_mode > 1) begin
            report_error("unparsed P record in the recovery file");
            ended = 1;
          end else begin
            rec_mode[field_channel] = field_mode;
            rec_clean_frame[field_channel] = field_frame;
            rec_frame_bits[field_channel] = field_bits;
            rec_lead_copy_end[field_channel] = field_lead;
          end
        end else if (kind == "B") begin
          status = $fscanf(
              file,
              "%h %d %d %d %d",
              field_channel,
              field_frame,
              field_sync_end,
              field_copy_end,
              field_close
          );
          if (status != 5 || field_channel >= SLOTS || rec_mode[field_channel] < 0 ||
              field_frame != rec_count[field_channel]) begin
            report_error("unparsed or out-of-order B record in the recovery file");
            ended = 1;
          end else if (field_frame >= MAX_REC_FRAMES) begin
            report_error("recovery frames exceed the scoreboard's MAX_REC_FRAMES");
            ended = 1;
          end else begin
            rec_sync_end[field_channel*MAX_REC_FRAMES+field_frame] = field_sync_end;
            rec_copy_end[field_channel*MAX_REC_FRAMES+field_frame] = field_copy_end;
            rec_close[field_channel*MAX_REC_FRAMES+field_frame] = field_close;
            rec_count[field_channel] = field_frame + 1;
            entries = entries + 1;
          end
        end else begin
          report_error("unknown record in the recovery file");
          ended = 1;
        end
      end
      if (file != 0) $fclose(file);
      for (channel = 0; channel < SLOTS; channel = channel + 1) begin
        if (rec_mode[channel] == 1 && (rec_clean_frame[channel] < 1 ||
            rec_clean_frame[channel] >= rec_count[channel] ||
            rec_copy_end[channel*MAX_REC_FRAMES+rec_clean_frame[channel]-1] < 0))
          report_error("recovery file: no sync-word copy before a channel's first clean frame");
      end
      $display("NOTE tb_scoreboard: %0d transmitted frame positions for the recovery check",
               entries);
    end
  endtask

  // Half a bit period of the channel's enabled bit rate, in channel samples.
  function automatic real half_bit_samples(input integer channel);
    begin
      half_bit_samples = $itor(64'd1 << (PHASE_W - 1)) / $itor(enable_rate[channel]);
    end
  endfunction

  // One frame of the channel (16 (N + 4) bit periods), in channel samples.
  function automatic real frame_samples(input integer channel);
    begin
      frame_samples = 2.0 * half_bit_samples(channel) * rec_frame_bits[channel];
    end
  endfunction

  // 1 if a channel sample lies within tolerance samples of a line position.
  function automatic integer near(input integer sample, input integer position,
                                  input real tolerance);
    begin
      near = ($itor(sample - position) <= tolerance) && ($itor(position - sample) <= tolerance);
    end
  endfunction

  // The transmitted frame (truth list entry) of a channel with transmitter index frame_index.
  function automatic integer truth_frame(input integer channel, input integer frame_index);
    integer frame;
    begin
      truth_frame = -1;
      frame = truth_first[channel];
      while (frame >= 0 && truth_frame < 0) begin
        if (truth_index[frame] == frame_index) truth_frame = frame;
        frame = truth_next[frame];
      end
    end
  endfunction

  // The lock pin as the first clean sync word passes: high is a false LOCK.
  task automatic recovery_sample(input integer channel);
    begin
      if (rec_mode[channel] == 1 && rec_lock_at_clean[channel] < 0 &&
          sample_count[channel] - 1 >= rec_sync_end[channel*MAX_REC_FRAMES+rec_clean_frame[channel]])
        rec_lock_at_clean[channel] = (lock_all[channel] === 1'b1);
    end
  endtask

  task automatic recovery_lock_rose(input integer channel, input integer dut_index);
    integer frame;
    integer true_frame;
    integer copy_frame;
    real tolerance;
    begin
      if (rec_mode[channel] >= 0) begin
        tolerance  = half_bit_samples(channel);
        true_frame = -1;
        copy_frame = -1;
        for (frame = 0; frame < rec_count[channel]; frame = frame + 1) begin
          if (near(dut_index, rec_sync_end[channel*MAX_REC_FRAMES+frame], tolerance))
            true_frame = frame;
          if (rec_copy_end[channel*MAX_REC_FRAMES+frame] >= 0 && near(
                  dut_index, rec_copy_end[channel*MAX_REC_FRAMES+frame], tolerance
              ))
            copy_frame = frame;
        end
        if (true_frame >= 0) begin
          if (rec_true_sample[channel] < 0) begin
            rec_true_sample[channel] = dut_index;
            rec_true_frame[channel]  = true_frame;
            rec_next_frame[channel]  = true_frame;
          end
        end else if (copy_frame >= 0) begin
          rec_false_locks[channel] = rec_false_locks[channel] + 1;
          rec_false_rise[channel]  = dut_index;
          if (rec_mode[channel] == 0 && rec_false_locks[channel] == 1) begin
            if (copy_frame >= 2)
              rec_candidate[channel] = rec_copy_end[channel*MAX_REC_FRAMES+copy_frame-2];
            else if (copy_frame == 1) rec_candidate[channel] = rec_lead_copy_end[channel];
            if (rec_candidate[channel] < 0) begin
              $display(
                  "ERROR tb_scoreboard: lock[%0d] rose at the copy of frame %0d with no copy two frames before",
                  channel, copy_frame);
              error_count = error_count + 1;
            end
          end
          if (rec_true_sample[channel] >= 0) begin
            $display(
                "ERROR tb_scoreboard: lock[%0d] rose at the sync-word copy of frame %0d after the LOCK on the true boundary",
                channel, copy_frame);
            error_count = error_count + 1;
          end
        end else begin
          $display(
              "ERROR tb_scoreboard: lock[%0d] rose at channel sample %0d, at neither a sync word's end nor its copy's",
              channel, dut_index);
          error_count = error_count + 1;
        end
      end
    end
  endtask

  task automatic recovery_lock_fell(input integer channel);
    begin
      if (rec_mode[channel] >= 0 && rec_true_sample[channel] >= 0) begin
        $display(
            "ERROR tb_scoreboard: lock[%0d] fell at channel sample %0d after the LOCK on the true boundary",
            channel, sample_count[channel] - 1);
        error_count = error_count + 1;
      end else if (rec_mode[channel] >= 0 && rec_false_rise[channel] >= 0) begin
        $display(
            "FIGURE false_lock_held channel=%0d rise_sample=%0d fall_sample=%0d frames=%0.2f scenario=%0s",
            channel, rec_false_rise[channel], sample_count[channel] - 1,
            (sample_count[channel] - 1 - rec_false_rise[channel]) / frame_samples(channel),
            scenario);
        rec_false_rise[channel] = -1;
      end
    end
  endtask

  // A frame delivered after the LOCK on the true boundary: the next transmitted frame, good.
  task automatic recovery_frame(input integer channel, input integer length, input sum_ok);
    integer frame;
    begin
      if (rec_mode[channel] >= 0 && rec_true_sample[channel] >= 0) begin
        frame = truth_frame(channel, rec_next_frame[channel]);
        if (frame < 0 || !sum_ok || truth_distance(frame, length) != 0) begin
          $display(
              "ERROR tb_scoreboard: channel %0d frame %0d after the LOCK on the true boundary is not transmitted frame %0d marked good (sum_ok %0d)",
              channel, delivered[channel], rec_next_frame[channel], sum_ok);
          error_count = error_count + 1;
        end else begin
          rec_good[channel] = rec_good[channel] + 1;
        end
        rec_next_frame[channel] = rec_next_frame[channel] + 1;
      end
    end
  endtask

  task automatic recovery_end;
    integer channel;
    integer frame;
    integer closed_last;
    integer links;
    integer recovered;
    integer total_false;
    real bit_samples;
    real start;
    real bound;
    real recovery;
    real frame_periods;
    real candidate_frames;
    begin
      links = 0;
      recovered = 0;
      total_false = 0;
      for (channel = 0; channel < SLOTS; channel = channel + 1) begin
        if (rec_mode[channel] >= 0) begin
          links = links + 1;
          total_false = total_false + rec_false_locks[channel];
          bit_samples = 2.0 * half_bit_samples(channel);
          if (rec_mode[channel] == 0) begin
            start = enable_samples[channel];
            bound = (ACQUIRE_BITS + (LOCK_FRAMES + REC_LOCK_FRAMES) * rec_frame_bits[channel]) *
                bit_samples;
          end else begin
            start = rec_copy_end[channel*MAX_REC_FRAMES+rec_clean_frame[channel]-1];
            bound = ((rec_lock_at_clean[channel] == 1) ? REC_LOCK_FRAMES : REC_CHECK_FRAMES) *
                rec_frame_bits[channel] * bit_samples;
            if (rec_lock_at_clean[channel] < 0) begin
              $display(
                  "ERROR tb_scoreboard: channel %0d: the run ended before its first clean sync word",
                  channel);
              error_count = error_count + 1;
            end
          end
          // The last transmitted frame that closed on the line a bit before the run ended.
          closed_last = -1;
          for (frame = 0; frame < rec_count[channel]; frame = frame + 1) begin
            if (rec_close[channel*MAX_REC_FRAMES+frame] >= 0 &&
                rec_close[channel*MAX_REC_FRAMES+frame] + bit_samples <= sample_count[channel])
              closed_last = frame;
          end
          recovery = rec_true_sample[channel] - start;
          // After a false LOCK on a clean line, from the candidate's slot as well.
          candidate_frames = -1.0;
          if (rec_candidate[channel] >= 0 && rec_true_sample[channel] >= 0)
            candidate_frames = (rec_true_sample[channel] - rec_candidate[channel]) /
                (bit_samples * rec_frame_bits[channel]);
          if (rec_true_sample[channel] < 0) begin
            $display("ERROR tb_scoreboard: channel %0d never locked on the true boundary", channel);
            error_count = error_count + 1;
          end else if (recovery > bound) begin
            $display(
                "ERROR tb_scoreboard: channel %0d locked on the true boundary %0.1f bit periods after the %0s, above the recovery bound of %0.1f",
                channel, recovery / bit_samples,
                (rec_mode[channel] == 0) ? "enable" : "slot start", bound / bit_samples);
            error_count = error_count + 1;
          end else if (candidate_frames > REC_CHECK_FRAMES) begin
            $display(
                "ERROR tb_scoreboard: channel %0d locked on the true boundary %0.2f frames after the false candidate's slot began, above the recovery bound of %0d",
                channel, candidate_frames, REC_CHECK_FRAMES);
            error_count = error_count + 1;
          end else begin
            recovered = recovered + 1;
          end
          if (rec_true_sample[channel] >= 0 && rec_next_frame[channel] - 1 < closed_last) begin
            $display(
                "ERROR tb_scoreboard: channel %0d: good frames stopped after transmitted frame %0d, frames up to %0d closed on the line",
                channel, rec_next_frame[channel] - 1, closed_last);
            error_count = error_count + 1;
          end
          // Recovery and bound in bit periods and in frames (-1: no LOCK on the true boundary).
          if (rec_true_sample[channel] < 0) recovery = -bit_samples;
          frame_periods = rec_frame_bits[channel];
          $display(
              "FIGURE false_lock channel=%0d false_locks=%0d true_lock_frame=%0d recovery_bit_periods=%0.1f recovery_frames=%0.2f bound_bit_periods=%0.1f bound_frames=%0.2f from=%0s candidate_frames=%0.2f good_frames=%0d closed_last=%0d scenario=%0s",
              channel, rec_false_locks[channel], rec_true_frame[channel], recovery / bit_samples,
              (rec_true_sample[channel] < 0) ? -1.0 : recovery / bit_samples / frame_periods,
              bound / bit_samples, bound / bit_samples / frame_periods,
              (rec_mode[channel] == 0) ? "enable" : "slot", candidate_frames, rec_good[channel],
              closed_last, scenario);
        end
      end
      $display(
          "FIGURE false_lock all links=%0d false_locks=%0d recovered=%0d expected_false_locks=%0d scenario=%0s",
          links, total_false, recovered, false_locks_expected, scenario);
      if (false_locks_expected >= 0 && total_false != false_locks_expected) begin
        $display(
            "ERROR tb_scoreboard: %0d false LOCKs on the sync-word copy, the scenario expects %0d",
            total_false, false_locks_expected);
        error_count = error_count + 1;
      end
    end
  endtask

  // ------------------------------------------------------------------ epochs and end

  task automatic start_epoch(input integer new_epoch);
    integer channel;
    integer frame;
    integer left;
    begin
      if (new_epoch > 0) sts_epoch_end(1'b1);
      for (channel = 0; channel < SLOTS; channel = channel + 1) begin
        if (new_epoch > 0) begin
          left  = 0;
          frame = head_frame[channel];
          while (frame >= 0) begin
            left  = left + 1;
            frame = exp_next[frame];
          end
          lost_at_reset[channel] = lost_at_reset[channel] + left;
          if (left > 0)
            $display(
                "NOTE tb_scoreboard: channel %0d: %0d expected frames not delivered before reset",
                channel,
                left
            );
        end
        // A channel still waiting for LOCK at the reset must not have overrun its budget.
        if (new_epoch > 0 && lock_limit_check != 0 && lock_pending[channel] &&
            (sample_count[channel] - enable_samples[channel]) * $itor(
                enable_rate[channel]
            ) / $itor(
                64'd1 << PHASE_W
            ) > ACQUIRE_BITS + LOCK_FRAMES * 16.0 * (enable_length[channel] + 4)) begin
          $display(
              "ERROR tb_scoreboard: channel %0d had not reached LOCK within the requirement's budget when rst rose",
              channel);
          error_count = error_count + 1;
        end
        head_frame[channel] = (new_epoch < exp_epochs) ? exp_first[new_epoch*SLOTS+channel] : -1;
        head_lock[channel] = (new_epoch < exp_epochs) ? lock_first[new_epoch*SLOTS+channel] : -1;
        sts_head[channel] = (new_epoch < exp_epochs) ? sts_first[new_epoch*SLOTS+channel] : -1;
        sts_prev_state[channel] = STS_SCAN;
        lock_pending[channel] = 1'b0;
        truth_aligned[channel] = -1;
        fall_samples[channel] = -1;
        fall_index[channel] = -1;
        scan_index[channel] = -1;
        prev_aligned[channel] = -1;
      end
      if (new_epoch >= exp_epochs)
        report_error("reset in operation beyond the epochs of the expected-frames file");
      epoch = new_epoch;
      overrun_seen = 1'b0;
      rx_count = 0;
    end
  endtask

  task automatic end_of_test;
    integer channel;
    integer frame;
    integer left;
    integer total_bits;
    integer total_errors;
    integer total_check_falls;
    integer total_bad;
    integer total_complemented;
    begin
      total_bad = 0;
      total_complemented = 0;
      total_bits = 0;
      total_errors = 0;
      total_check_falls = 0;
      if (epoch + 1 < exp_epochs)
        report_error("the run ended before all epochs of the expected-frames file");
      sts_epoch_end(1'b0);
      for (channel = 0; channel < SLOTS; channel = channel + 1) begin
        left  = 0;
        frame = head_frame[channel];
        while (frame >= 0) begin
          left  = left + 1;
          frame = exp_next[frame];
        end
        if (left > 0 && overrun_seen) begin
          dropped[channel] = dropped[channel] + left;
          $display(
              "NOTE tb_scoreboard: channel %0d: %0d expected frames missing at the end after err_overrun",
              channel, left);
        end else if (left > 0) begin
          $display("ERROR tb_scoreboard: channel %0d: %0d expected frames were not delivered",
                   channel, left);
          error_count = error_count + 1;
        end
        if (lock_events_check != 0 && head_lock[channel] >= 0) begin
          $display(
              "ERROR tb_scoreboard: channel %0d: model lock event at sample %0d not seen on lock[%0d]",
              channel, lock_index[head_lock[channel]], channel);
          error_count = error_count + 1;
        end
        if (lock_limit_check != 0 && lock_pending[channel]) begin
          $display(
              "ERROR tb_scoreboard: channel %0d never reached LOCK (%0.1f bit periods since enable)",
              channel, (sample_count[channel] - enable_samples[channel]) * $itor
              (enable_rate[channel]) / $itor(64'd1 << PHASE_W));
          error_count = error_count + 1;
        end
        if (relock_limit_check != 0 && fall_samples[channel] >= 0) begin
          $display("ERROR tb_scoreboard: lock[%0d] fell and never rose again", channel);
          error_count = error_count + 1;
        end
        if (lock_falls_check != 0 && fall_index[channel] >= 0) begin
          $display(
              "ERROR tb_scoreboard: lock[%0d] fell at channel sample %0d where the model stays in LOCK",
              channel, fall_index[channel]);
          error_count = error_count + 1;
        end
        if (lock_falls_check != 0 && scan_index[channel] >= 0) begin
          $display(
              "ERROR tb_scoreboard: the model leaves LOCK at channel %0d sample %0d but lock[%0d] did not fall",
              channel, scan_index[channel], channel);
          error_count = error_count + 1;
        end
        if (lock_falls_check != 0 && falls_matched[channel] > 0) begin
          $display("FIGURE lock_falls channel=%0d matched=%0d scenario=%0s", channel,
                   falls_matched[channel], scenario);
        end
        if (complemented[channel] > 0) begin
          $display("FIGURE complemented_low channel=%0d frames=%0d scenario=%0s", channel,
                   complemented[channel], scenario);
        end
        total_complemented = total_complemented + complemented[channel];
        if (delivered[channel] > 0 || sample_count[channel] > 0) begin
          $display(
              "FIGURE frames channel=%0d samples=%0d delivered=%0d good=%0d matched=%0d dropped=%0d lost_at_reset=%0d locks=%0d",
              channel, sample_count[channel], delivered[channel], delivered_good[channel],
              matched[channel], dropped[channel], lost_at_reset[channel], lock_count[channel]);
        end
        if (sts_received[channel] > 0 || sts_skipped[channel] > 0) begin
          $display(
              "FIGURE sts channel=%0d received=%0d matched=%0d missing=%0d lost_at_reset=%0d check_falls=%0d scenario=%0s",
              channel, sts_received[channel], sts_matched[channel], sts_skipped[channel],
              sts_lost_at_reset[channel], sts_check_falls[channel], scenario);
        end
        total_check_falls = total_check_falls + sts_check_falls[channel];
        total_bad = total_bad + delivered[channel] - delivered_good[channel];
        if (ber_bits[channel] > 0 || unaligned[channel] > 0) begin
          $display("FIGURE ber channel=%0d bits=%0d errors=%0d ber=%e unaligned_frames=%0d",
                   channel, ber_bits[channel], ber_errors[channel], ber_errors[channel] / $itor
                   (ber_bits[channel] > 0 ? ber_bits[channel] : 1), unaligned[channel]);
        end
        total_bits   = total_bits + ber_bits[channel];
        total_errors = total_errors + ber_errors[channel];
      end
      $display("FIGURE ber all bits=%0d errors=%0d ber=%e", total_bits, total_errors,
               total_errors / $itor(total_bits > 0 ? total_bits : 1));
      if (bad_frames_max >= 0 && total_bad > bad_frames_max) begin
        $display(
            "ERROR tb_scoreboard: %0d frames delivered with sum_ok low, the scenario allows %0d",
            total_bad, bad_frames_max);
        error_count = error_count + 1;
      end
      if (total_check_falls < sts_check_falls_min) begin
        $display(
            "ERROR tb_scoreboard: %0d status records show a fall back to SCAN from CHECK, the scenario expects at least %0d",
            total_check_falls, sts_check_falls_min);
        error_count = error_count + 1;
      end
      $display("FIGURE complemented_low all frames=%0d scenario=%0s", total_complemented, scenario);
      if (cfg_expect_check != 0) begin
        $display(
            "FIGURE cfg_input_errors scenario=%0s writes=%0d expected_writes=%0d rejected_by_model=%0d flagged=%0d",
            scenario, cfg_seen, cfg_exp_count, cfg_rejected_seen, cfg_flagged);
        if (cfg_seen != cfg_exp_count)
          report_error("cfg handshakes and the cfg expectation file differ in number");
        if (flag_pending)
          report_error("the run ended before a write the model rejects raised err_input");
      end
      if (lock_kept_check != 0) begin
        for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
          $display(
              "FIGURE lock_kept channel=%0d locks=%0d frames_in_sequence=%0d lock_at_end=%0d scenario=%0s",
              channel, lock_count[channel], in_sequence[channel], lock_all[channel] === 1'b1,
              scenario);
        end
      end
      if (rec_check != 0) recovery_end;
      if (total_complemented < complemented_min) begin
        $display(
            "ERROR tb_scoreboard: %0d frames came out complemented with sum_ok low, the scenario expects at least %0d",
            total_complemented, complemented_min);
        error_count = error_count + 1;
      end
    end
  endtask

  // ------------------------------------------------------------------ per cycle

  integer channel_index;

  initial begin
    error_count = 0;
    frames_matched = 0;
    checks_done = 1'b0;
    running = 1'b0;
    in_reset = 1'b0;
    overrun_reported = 1'b0;
    input_reported = 1'b0;
    prev_lock = {SLOTS{1'b0}};
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "unnamed";
    if (!$value$plusargs("lock_limit=%d", lock_limit_check)) lock_limit_check = 0;
    if (!$value$plusargs("lock_events=%d", lock_events_check)) lock_events_check = 1;
    if (!$value$plusargs("lock_tolerance=%d", lock_tolerance)) lock_tolerance = 2;
    if (!$value$plusargs("overrun_expected=%d", overrun_expected)) overrun_expected = 0;
    if (!$value$plusargs("input_error_expected=%d", input_error_expected)) input_error_expected = 0;
    if (!$value$plusargs("sts_check_falls_min=%d", sts_check_falls_min)) sts_check_falls_min = 0;
    if (!$value$plusargs("sts_drops_exact=%d", sts_drops_exact)) sts_drops_exact = 0;
    if (!$value$plusargs("bad_frames_max=%d", bad_frames_max)) bad_frames_max = -1;
    if (!$value$plusargs("lock_falls=%d", lock_falls_check)) lock_falls_check = 0;
    if (!$value$plusargs("relock_limit=%d", relock_limit_check)) relock_limit_check = 0;
    if (!$value$plusargs("complemented_min=%d", complemented_min)) complemented_min = 0;
    if (!$value$plusargs("lock_kept=%d", lock_kept_check)) lock_kept_check = 0;
    if (!$value$plusargs("false_locks_expected=%d", false_locks_expected))
      false_locks_expected = -1;
    rec_check = $test$plusargs("recovery=");
    cfg_expect_check = $test$plusargs("cfg_expect=");
    cfg_seen = 0;
    cfg_rejected_seen = 0;
    cfg_flagged = 0;
    flag_pending = 1'b0;
    flag_deadline = 64'd0;
    prev_err_input = 1'b0;
    cfg_exp_count = 0;
    sts_dropped_sum = 0;
    sts_skipped_sum = 0;
    sts_tail_sum = 0;
    sts_total_received = 0;
    sts_saturated = 1'b0;
    sts_reported_drop = 1'b0;
    for (channel_index = 0; channel_index < SLOTS; channel_index = channel_index + 1) begin
      sample_count[channel_index] = 0;
      enable_samples[channel_index] = 0;
      enable_rate[channel_index] = 0;
      enable_cycle[channel_index] = 0;
      enable_length[channel_index] = 0;
      delivered[channel_index] = 0;
      delivered_good[channel_index] = 0;
      matched[channel_index] = 0;
      dropped[channel_index] = 0;
      lost_at_reset[channel_index] = 0;
      unaligned[channel_index] = 0;
      ber_bits[channel_index] = 0;
      ber_errors[channel_index] = 0;
      lock_count[channel_index] = 0;
      truth_search[channel_index] = -1;
      sts_received[channel_index] = 0;
      sts_matched[channel_index] = 0;
      sts_skipped[channel_index] = 0;
      sts_lost_at_reset[channel_index] = 0;
      sts_check_falls[channel_index] = 0;
      sts_prev_state[channel_index] = STS_SCAN;
      fall_index[channel_index] = -1;
      scan_index[channel_index] = -1;
      falls_matched[channel_index] = 0;
      fall_samples[channel_index] = -1;
      complemented[channel_index] = 0;
      cfg_since_rise[channel_index] = 1'b0;
      skip_allowed[channel_index] = 1'b0;
      prev_aligned[channel_index] = -1;
      in_sequence[channel_index] = 0;
    end
    read_expected;
    read_truth;
    if (cfg_expect_check != 0) read_cfg_expect;
    if (rec_check != 0) read_recovery;
    start_epoch(0);
  end

  always @(posedge clk) begin
    if (rst === 1'b1) begin
      if (running && !in_reset) start_epoch(epoch + 1);
      if (running && !in_reset && rec_check != 0)
        report_error("the recovery check takes no reset in operation");
      in_reset  = 1'b1;
      prev_lock = {SLOTS{1'b0}};
    end else begin
      in_reset = 1'b0;
      running  = 1'b1;
      if (s_smp_valid === 1'b1 && s_smp_ready === 1'b1) begin
        sample_count[s_smp_channel] = sample_count[s_smp_channel] + 1;
        if (rec_check != 0) recovery_sample(s_smp_channel);
      end
      if (s_cfg_valid === 1'b1 && s_cfg_ready === 1'b1) begin
        note_cfg(s_cfg_channel, s_cfg_enable, s_cfg_bit_rate, s_cfg_sync_word, s_cfg_frame_len);
        if (s_cfg_channel < SLOTS) cfg_since_rise[s_cfg_channel] = 1'b1;
        if (rec_check != 0 && s_cfg_channel < SLOTS && sample_count[s_cfg_channel] > 0)
          report_error("the recovery check takes no cfg write after a channel's first sample");
        if (cfg_expect_check != 0) check_cfg_verdict(s_cfg_channel);
      end
      if (cfg_expect_check != 0) begin
        if (err_input === 1'b1 && prev_err_input !== 1'b1) begin
          if (flag_pending) begin
            cfg_flagged  = cfg_flagged + 1;
            flag_pending = 1'b0;
          end else begin
            report_error("err_input rose with no cfg write that the model rejects before it");
          end
        end else if (flag_pending && cycle >= flag_deadline) begin
          report_error("a cfg write the model rejects did not raise err_input");
          flag_pending = 1'b0;
        end
        prev_err_input = err_input === 1'b1;
      end
      for (channel_index = 0; channel_index < CHANNELS; channel_index = channel_index + 1) begin
        if (lock_all[channel_index] === 1'b1 && prev_lock[channel_index] !== 1'b1)
          lock_rose(channel_index);
        else if (lock_all[channel_index] !== 1'b1 && prev_lock[channel_index] === 1'b1)
          lock_fell(channel_index);
      end
      prev_lock = lock_all;
      if (err_overrun === 1'b1) begin
        overrun_seen = 1'b1;
        if (overrun_expected == 0 && !overrun_reported) begin
          report_error("err_overrun set in a scenario that expects no overrun");
          overrun_reported = 1'b1;
        end
      end
      if (err_input === 1'b1 && input_error_expected == 0 && cfg_expect_check == 0 &&
          !input_reported) begin
        report_error("err_input set in a scenario that expects no input error");
        input_reported = 1'b1;
      end
      if (m_sts_valid === 1'b1 && m_sts_ready === 1'b1) begin
        if (m_sts_channel >= CHANNELS) begin
          report_error("m_sts record for a channel at or above CHANNELS");
        end else begin
          check_status(m_sts_channel, {
                       m_sts_state,
                       m_sts_sync_errs,
                       m_sts_polarity,
                       m_sts_miss_count,
                       m_sts_agc_gain,
                       m_sts_carrier_lock
                       }, m_sts_dropped);
        end
      end
      if (m_frm_valid === 1'b1 && m_frm_ready === 1'b1) begin
        if (m_frm_first === 1'b1) begin
          rx_count   = 0;
          rx_channel = m_frm_channel;
        end
        if (rx_count < MAXLEN) rx_words[rx_count] = m_frm_data;
        rx_count = rx_count + 1;
        if (m_frm_last === 1'b1) begin
          if (rx_count <= MAXLEN) check_frame(rx_channel, rx_count, m_frm_sum_ok);
          rx_count = 0;
        end
      end
    end
    if (test_end === 1'b1 && !checks_done) begin
      end_of_test;
      checks_done <= 1'b1;
    end
  end

endmodule
