// Unit test of the frame buffer's write queue and the gapless frame output
// (usher_frame_buffer with usher_frame_out): word events at the densest spacing the
// specification allows (Write queue and the SRAM port), frames of MAXLEN, several
// readouts in a row, sink always ready; then random word timing, lengths and sink stalls.
// Every frame is checked word by word against a reference of the page rules; gap cycles
// inside frames (target 0) and the write-queue occupancy bound are printed as FIGURE lines.
`timescale 1ns / 1ps

module tb_frame_queue;

  parameter CHANNELS = 16;
  parameter MAXLEN = 256;

  localparam BENCH_NAME = "tb_frame_queue";

  // A channel's word events are at least 7 x 1,247 = 8,729 cycles apart (specification,
  // Write queue and the SRAM port): samples 7 cycles apart, 16 bits of 77.9 samples.
  localparam WORD_PERIOD = 8729;
  // Time offset of channel c's word events inside each period: every other channel's word
  // lands inside a readout of MAXLEN words that starts with channel 0's frame.
  localparam PHASE_STEP = (MAXLEN / CHANNELS > 0) ? MAXLEN / CHANNELS : 1;
  localparam WATCHDOG_CYCLES = 16000000;

  wire clk;

  tb_clock #(.WATCHDOG_CYCLES(WATCHDOG_CYCLES)) u_clock (.clk(clk));

  `include "tb_frame_side.svh"
  `include "tb_random.svh"

  // The units under test, connected by name to the signals of tb_frame_side.svh
  tb_frame_side #(
      .CHANNELS(CHANNELS),
      .MAXLEN  (MAXLEN)
  ) u_frame_side (
      .*
  );

  // The random source of draw() and of the word data
  function automatic [31:0] random_bits(input integer unused);
    begin
      random_bits = rand32(0);
    end
  endfunction

  // Figures
  integer gap_cycles, low_in_frame_cycles, stall_cycles, max_length_frames;
  integer queue_bound, queue_bound_max, queue_bound_all, queue_pushes;
  integer phase_gap_cycles;

  // ---------------------------------------------------------------- reference (7.1 pages)
  // A word at P9 (table of 7.1); kept tells whether it enters the write queue.
  task automatic reference_word(output reg kept, input integer channel, input integer index,
                                input integer length, input [WORD_W-1:0] data, input is_data,
                                input is_end, input sum_ok);
    integer page;
    begin
      kept = 1'b0;
      if (is_data && index == 0) begin
        page = free_page_of(channel);
        if (page < 0) begin
          expect_drop(channel);
        end else begin
          expect_page_taken(channel, page, data);
          kept = 1'b1;
        end
      end else if (is_data) begin
        if (!ref_drop[channel] && ref_fill_page[channel] >= 0) begin
          ref_page_data[word_slot(channel, ref_fill_page[channel], index)] = data;
          kept = 1'b1;
        end
      end else if (is_end) begin
        if (!ref_drop[channel] && ref_fill_page[channel] >= 0) begin
          expect_frame(channel, ref_fill_page[channel], length, sum_ok);
          if (length == MAXLEN) max_length_frames = max_length_frames + 1;
        end
        ref_drop[channel] = 1'b0;
      end
    end
  endtask

  // ---------------------------------------------------------------- monitor (rising edge)
  reg in_frame;  // a non-last word of a frame was taken; the frame's last not yet
  reg previous_ready;
  reg previous_stalled;  // valid and not ready in the previous cycle
  reg [CHANNEL_W+WORD_W+2:0] previous_payload;
  reg queue_push;  // the word driven this cycle enters the write queue
  reg monitor_last;
  integer monitor_page;

  initial cycle_count = 0;

  always @(posedge clk) begin
    cycle_count = cycle_count + 1;
    if (!rst) begin
      if ((^{m_frm_valid, desc_valid, overrun, free_valid, rd_valid, write_queue_empty}) === 1'bx)
        fail("control output unknown", 0, 0);
      // Gapless output (7.3): inside a frame, valid is high after every cycle with ready.
      if (in_frame && !m_frm_valid) begin
        low_in_frame_cycles = low_in_frame_cycles + 1;
        if (previous_ready) begin
          gap_cycles = gap_cycles + 1;
          phase_gap_cycles = phase_gap_cycles + 1;
          if (phase_gap_cycles <= 3) fail("gap in m_frm_valid inside a frame", gap_cycles, 0);
        end
      end
      if (previous_stalled && (m_frm_valid !== 1'b1 ||
          {m_frm_channel, m_frm_data, m_frm_first, m_frm_last, m_frm_sum_ok} !== previous_payload))
        fail("m_frm valid or payload changed without ready", 0, 0);
      if (m_frm_valid && m_frm_ready) begin
        take_frm_word(monitor_last, monitor_page);
        in_frame = !m_frm_last;
      end
      if (m_frm_valid && !m_frm_ready) stall_cycles = stall_cycles + 1;
      // Frame out frees a page after its last word was taken (7.1).
      if (free_valid === 1'b1) begin
        if (free_channel >= CHANNELS || ref_page_state[page_slot(
                free_channel, free_page
            )] != PAGE_FULL)
          fail("free of a page that is not FULL", free_channel, free_page);
        else ref_page_state[page_slot(free_channel, free_page)] = PAGE_FREE;
      end
      // Write-queue occupancy bound: words queued since the queue was last seen empty.
      if (write_queue_empty === 1'b1) queue_bound = 0;
      if (queue_push) begin
        queue_bound  = queue_bound + 1;
        queue_pushes = queue_pushes + 1;
      end
      if (queue_bound > queue_bound_max) queue_bound_max = queue_bound;
      if (queue_bound > queue_bound_all) queue_bound_all = queue_bound;
      check_overrun_pulses();
    end
    previous_ready   = m_frm_ready;
    previous_stalled = m_frm_valid && !m_frm_ready && !rst;
    previous_payload = {m_frm_channel, m_frm_data, m_frm_first, m_frm_last, m_frm_sum_ok};
  end

  // ---------------------------------------------------------------- word source and sink
  integer gen_index[0:CHANNELS-1];  // next word index of the current frame
  integer gen_length[0:CHANNELS-1];
  integer gen_next_cycle[0:CHANNELS-1];  // earliest cycle of the channel's next word
  integer gen_frames[0:CHANNELS-1];  // frames the channel may still start
  integer gen_fixed_length;  // 0: random lengths
  integer gen_spacing_extra;  // random extra spacing above WORD_PERIOD
  integer gen_length_limit;  // longest random length
  reg source_enable;
  reg randomize_idle;  // idle word-port values drawn at random (else held)
  integer next_due;  // no channel's word is due before this cycle

  function automatic integer random_length(input integer unused);
    integer pick;
    begin
      pick = draw(10);
      if (pick < 7) random_length = 1 + draw((gen_length_limit < 8) ? gen_length_limit : 8);
      else random_length = 1 + draw(gen_length_limit);
    end
  endfunction

  function automatic source_busy(input integer unused);
    integer channel;
    begin
      source_busy = 1'b0;
      for (channel = 0; channel < CHANNELS; channel = channel + 1)
      if (gen_index[channel] > 0 || gen_frames[channel] > 0) source_busy = 1'b1;
    end
  endfunction

  // One clock cycle, driven at the falling edge: the sink's ready, then at most one word
  // (P9 handles one sample per cycle), from the lowest due channel; a channel whose word
  // is due waits a cycle if another one takes this cycle, which only widens its spacing.
  task automatic cycle;
    integer channel;
    integer chosen;
    integer length;
    reg [WORD_W-1:0] data;
    reg sum_ok;
    begin
      @(negedge clk);
      // An always-ready sink takes no draw
      if (ready_permille >= 1000 && stall_run == 0) m_frm_ready = 1'b1;
      else drive_sink_ready();
      word_valid = 1'b0;
      word_is_data = 1'b0;
      word_is_end = 1'b0;
      queue_push = 1'b0;
      chosen = -1;
      if (source_enable && cycle_count >= next_due) begin
        next_due = cycle_count + WORD_PERIOD;
        for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
          // A frame never starts in the cycle frame out frees a page of its channel (the
          // order of that take and that free is not the subject here).
          if (chosen < 0 && cycle_count >= gen_next_cycle[channel] &&
              (gen_index[channel] > 0 || gen_frames[channel] > 0) &&
              !(gen_index[channel] == 0 && free_valid && free_channel == channel))
            chosen = channel;
          else if ((gen_index[channel] > 0 || gen_frames[channel] > 0) &&
                   gen_next_cycle[channel] < next_due)
            next_due = (gen_next_cycle[channel] > cycle_count) ? gen_next_cycle[channel] :
                cycle_count + 1;
        end
      end
      if (chosen >= 0) begin
        channel = chosen;
        if (gen_index[channel] == 0) begin
          gen_frames[channel] = gen_frames[channel] - 1;
          gen_length[channel] = (gen_fixed_length > 0) ? gen_fixed_length : random_length(0);
        end
        length = gen_length[channel];
        data   = rand32(0);
        sum_ok = draw(2);
        drive_word(channel, gen_index[channel], length, data, sum_ok);
        reference_word(queue_push, channel, gen_index[channel], length, data, word_is_data,
                       word_is_end, sum_ok);
        gen_index[channel] = (gen_index[channel] == length + 1) ? 0 : gen_index[channel] + 1;
        gen_next_cycle[channel] = cycle_count + WORD_PERIOD +
            ((gen_spacing_extra > 0) ? draw(gen_spacing_extra) : 0);
        if (gen_next_cycle[channel] < next_due) next_due = gen_next_cycle[channel];
      end else if (randomize_idle) begin
        drive_idle_word();
      end
    end
  endtask

  function automatic outstanding(input integer unused);
    integer page;
    begin
      outstanding = (wq_head != wq_tail) || (oq_head != oq_tail) || in_frame;
      for (page = 0; page < PAGES; page = page + 1)
      if (ref_page_state[page] == PAGE_FULL) outstanding = 1'b1;
    end
  endfunction

  // Runs the source until every channel has sent its frames, then drains the output.
  task automatic run_and_drain(input integer limit);
    integer index;
    begin
      index = 0;
      while (source_busy(
          0
      ) && index < limit) begin
        cycle();
        index = index + 1;
      end
      if (source_busy(0)) fail("word source did not finish", index, limit);
      source_enable = 1'b0;
      sink_always_ready();
      index = 0;
      while (outstanding(
          0
      ) && index < 20 * RAM_DEPTH + 1000) begin
        cycle();
        index = index + 1;
      end
      repeat (8) cycle();
      if (wq_head != wq_tail) fail("frames left undelivered", wq_tail - wq_head, 0);
      if (m_frm_valid !== 1'b0 || desc_valid !== 1'b0) fail("outputs busy after the drain", 0, 0);
      source_enable = 1'b1;
    end
  endtask

  // Channel c's first word at start + c * PHASE_STEP + frame_offset[c] * WORD_PERIOD.
  task automatic schedule(input integer frames, input integer fixed_length,
                          input integer group_offset, input integer random_phase);
    integer channel;
    begin
      for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
        gen_index[channel] = 0;
        gen_frames[channel] = frames;
        gen_next_cycle[channel] = cycle_count + 4 +
            (random_phase ? draw(WORD_PERIOD) :
             channel * PHASE_STEP + ((channel >= CHANNELS / 2) ? group_offset : 0) * WORD_PERIOD);
      end
      gen_fixed_length = fixed_length;
      next_due = 0;
    end
  endtask

  // Figures of one phase; FIGURE lines only in the run named for the figures (+figures).
  integer phase_frames_start;
  integer phase_words_start;

  task automatic print_phase_figures(input [8*24-1:0] name);
    begin
      if ($test$plusargs("figures"))
        $display(
            "FIGURE frame_queue_%0s gap_cycles=%0d target=0 frames=%0d words=%0d queue_bound_max=%0d wq_depth=%0d",
            name,
            phase_gap_cycles,
            frames_delivered - phase_frames_start,
            words_delivered - phase_words_start,
            queue_bound_max,
            WQ_DEPTH
        );
      else
        $display(
            "tb_frame_queue %0s: gap_cycles=%0d frames=%0d words=%0d queue_bound_max=%0d wq_depth=%0d",
            name,
            phase_gap_cycles,
            frames_delivered - phase_frames_start,
            words_delivered - phase_words_start,
            queue_bound_max,
            WQ_DEPTH
        );
      phase_gap_cycles = 0;
      queue_bound_max = 0;
      phase_frames_start = frames_delivered;
      phase_words_start = words_delivered;
    end
  endtask

  // ---------------------------------------------------------------- test sequence
  integer seed;
  integer staggered_offset;
  integer random_frames;  // frames per channel in the random phase (+random_frames=N)

  initial begin
    error_count = 0;
    clear_frame_counts();
    gap_cycles = 0;
    phase_gap_cycles = 0;
    low_in_frame_cycles = 0;
    stall_cycles = 0;
    max_length_frames = 0;
    queue_bound = 0;
    queue_bound_max = 0;
    queue_bound_all = 0;
    queue_pushes = 0;
    in_frame = 1'b0;
    previous_ready = 1'b0;
    previous_stalled = 1'b0;
    queue_push = 1'b0;
    phase_name = "reset";
    phase_frames_start = 0;
    phase_words_start = 0;
    read_seed(seed);
    if (!$value$plusargs("random_frames=%d", random_frames)) random_frames = 12;
    seed_random(seed);
    word_port_reset();
    m_frm_ready = 1'b1;
    stall_run = 0;
    max_stall_run = 0;
    ready_permille = 1000;
    gen_spacing_extra = 0;
    gen_length_limit = MAXLEN;
    source_enable = 1'b1;
    randomize_idle = 1'b0;
    next_due = 0;
    reference_pages_reset();
    schedule(0, 1, 0, 0);
    repeat (3) @(negedge clk);
    rst = 1'b0;

    // Worst case, staggered: frames of MAXLEN, channel c one word event behind channel
    // c - 1 in its frame, so at every frame end the other channels' data words fall into
    // that frame's readout. Sink always ready.
    phase_name = "staggered";
    schedule(1, MAXLEN, 0, 0);
    for (staggered_offset = 1; staggered_offset < CHANNELS; staggered_offset = staggered_offset + 1)
    gen_next_cycle[staggered_offset] = gen_next_cycle[staggered_offset] + staggered_offset * WORD_PERIOD;
    run_and_drain(WORD_PERIOD * ((MAXLEN + 2) + CHANNELS + 2));
    print_phase_figures("staggered");

    // Worst case, readouts in a row: two groups of channels half a frame apart; each
    // group's frames end together and leave in a row, while the other group's data words
    // fall into the first readout. Sink always ready.
    phase_name = "in_a_row";
    schedule(1, MAXLEN, (MAXLEN + 2) / 2, 0);
    run_and_drain(WORD_PERIOD * ((MAXLEN + 2) + (MAXLEN + 2) / 2 + 4));
    print_phase_figures("in_a_row");

    // Random lengths, random phases and spacing (never below WORD_PERIOD), random sink
    // stalls in bursts.
    phase_name = "random";
    ready_permille = 800;
    max_stall_run = 40;
    gen_spacing_extra = 4000;
    randomize_idle = 1'b1;
    gen_length_limit = (MAXLEN < 32) ? MAXLEN : 32;
    schedule(random_frames, 0, 0, 1);
    run_and_drain(WORD_PERIOD * random_frames * (gen_length_limit + 2) * 2);
    print_phase_figures("random");

    phase_name = "end";
    // The bound is an upper limit of the occupancy; above WQ_DEPTH the bench cannot show
    // that the queue never overflowed, which fails the test.
    if (queue_bound_all > WQ_DEPTH)
      fail("write queue occupancy bound above WQ_DEPTH", queue_bound_all, WQ_DEPTH);
    if (max_length_frames < 2 * CHANNELS || frames_delivered < (2 + random_frames / 2) * CHANNELS)
      fail("coverage short: MAXLEN frames, frames delivered", max_length_frames, frames_delivered);
    if (stall_cycles < 100) fail("coverage short: sink stall cycles", stall_cycles, 100);
    if ($test$plusargs("figures"))
      $display(
          "FIGURE frame_queue_gap_cycles gap_cycles=%0d target=0 frames=%0d words=%0d channels=%0d maxlen=%0d queue_bound_max=%0d wq_depth=%0d",
          gap_cycles,
          frames_delivered,
          words_delivered,
          CHANNELS,
          MAXLEN,
          queue_bound_all,
          WQ_DEPTH
      );
    $display(
        "tb_frame_queue: %0d frames committed, %0d dropped, %0d delivered, %0d words, %0d queued words, %0d cycles with valid low inside a frame, %0d stall cycles",
        frames_committed, frames_dropped, frames_delivered, words_delivered, queue_pushes,
        low_in_frame_cycles, stall_cycles);
    finish_frame_test(seed);
  end

endmodule
