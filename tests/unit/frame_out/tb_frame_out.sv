// Unit test of usher_frame_buffer and usher_frame_out together: a word source drives the
// buffer's word and release ports as stage P9 does, a sink with random stalls takes m_frm,
// and a reference model of the page states and descriptor order (specification section 7)
// predicts every descriptor, word, page release and overrun.
`timescale 1ns / 1ps

module tb_frame_out;

  parameter CHANNELS = 8;
  parameter MAXLEN = 256;

  localparam BENCH_NAME = "tb_frame_out";

  // Two samples of one channel are at least seven cycles apart (specification section 4),
  // so P9 never applies a channel's cfg, or writes a word, closer than that to its last.
  localparam CHANNEL_GAP = 7;
  // Word events of one channel are at least 8,729 cycles apart in operation (section 7.2).
  // For the frame side alone MAXLEN + CHANNELS + 4 is enough and keeps the bench short:
  // a word waits behind at most one word of each other channel and the reads of at most
  // one frame (a readout starts only while the write queue is empty, so no further
  // readout starts while the word waits), plus the queue's register and port latency; so
  // it is written before its channel's next word arrives, the queue never holds two words
  // of one channel, and WQ_DEPTH = max(2, CHANNELS) entries never overflow.
  localparam WORD_GAP_MIN = MAXLEN + CHANNELS + 4;
  localparam WORD_GAP = (WORD_GAP_MIN > CHANNEL_GAP) ? WORD_GAP_MIN : CHANNEL_GAP;
  localparam FREE_LATENCY_MAX = 2;
  // The longest phases send a few frames of up to MAXLEN words at WORD_GAP per word.
  localparam WATCHDOG_CYCLES = 60 * (MAXLEN + 2) * (WORD_GAP + 4 * CHANNELS) + 3000000;
  localparam DESC_QUEUE = 4096;

  wire clk;
  integer random_state;

  tb_clock #(.WATCHDOG_CYCLES(WATCHDOG_CYCLES)) u_clock (.clk(clk));

  `include "tb_frame_side.svh"

  // The units under test, connected by name to the signals of tb_frame_side.svh
  tb_frame_side #(
      .CHANNELS(CHANNELS),
      .MAXLEN  (MAXLEN)
  ) u_frame_side (
      .*
  );

  // ---------------------------------------------------------------- bookkeeping
  task automatic begin_phase(input [8*24-1:0] name);
    begin
      phase_name = name;
      $display("tb_frame_out: phase %0s from cycle %0d", name, cycle_count);
    end
  endtask

  // The random source of draw() and of the word data
  function automatic [31:0] random_bits(input integer unused);
    begin
      random_bits = $random(random_state);
    end
  endfunction

  // ---------------------------------------------------------------- reference model
  // Beside the page reference of tb_frame_side.svh: the cycle a FULL page's last word was
  // accepted on m_frm (page not yet freed) and the expected descriptors in completion order
  integer ref_accepted_cycle[0:PAGES-1];
  reg [CHANNEL_W-1:0] dq_channel[0:DESC_QUEUE-1];
  reg dq_page[0:DESC_QUEUE-1];
  integer dq_length[0:DESC_QUEUE-1];
  reg dq_sum_ok[0:DESC_QUEUE-1];
  integer dq_head, dq_tail;
  // Write queue level as section 7.2 and 7.5 define it: a data word that is kept enters
  // unless WQ_DEPTH words wait (ready is the registered "not full"); the head leaves in
  // every cycle without a read of frame out.
  integer wqm_level;
  integer wqm_level_max;  // at the legal spacing
  reg wqm_push;
  reg spacing_legal;  // low only while the directed case breaks the word spacing
  integer queue_full_drops;  // frames dropped because a kept word found the queue full
  integer queue_full_takes;  // of these, at data word 0

  // Figures and coverage counts
  integer frames_started;
  integer overruns_seen, fill_releases, drop_releases, idle_releases, resets_done, stall_cycles;
  integer phase_overruns;
  integer frees_beside_full;  // frees of page 1 while page 0 of the channel is FULL
  integer length_one_frames, length_two_frames, length_max_frames;

  task automatic reference_reset;
    integer index;
    begin
      reference_pages_reset();
      for (index = 0; index < PAGES; index = index + 1) ref_accepted_cycle[index] = -1;
      dq_head   = 0;
      dq_tail   = 0;
      wqm_level = 0;
      wqm_push  = 1'b0;
    end
  endtask

  // A kept data word that finds the write queue full: its frame is dropped whole
  task automatic reference_queue_full(input integer channel, input integer index);
    begin
      if (spacing_legal) fail("write queue full under the legal word spacing", channel, index);
      queue_full_drops = queue_full_drops + 1;
      if (index == 0) queue_full_takes = queue_full_takes + 1;
      expect_drop(channel);
      phase_overruns = phase_overruns + 1;
    end
  endtask

  // A word at P9 as the reference sees it (section 7 table)
  task automatic reference_word(input integer channel, input integer index, input integer length,
                                input [WORD_W-1:0] data, input is_data, input is_end, input sum_ok);
    integer page;
    begin
      if (is_data && index == 0) begin
        if (ref_fill_page[channel] >= 0) begin
          fail("bench error: a frame started over a page in FILL", channel, ref_fill_page[channel]);
          ref_page_state[page_slot(channel, ref_fill_page[channel])] = PAGE_FREE;
          ref_fill_page[channel] = -1;
        end
        page = free_page_of(channel);
        if (page < 0) begin
          expect_drop(channel);
          phase_overruns = phase_overruns + 1;
        end else if (wqm_level >= WQ_DEPTH) begin
          reference_queue_full(channel, index);
        end else begin
          expect_page_taken(channel, page, data);
          wqm_push = 1'b1;
        end
      end else if (is_data) begin
        if (!ref_drop[channel] && ref_fill_page[channel] >= 0) begin
          if (wqm_level >= WQ_DEPTH) begin
            // The FILL page becomes FREE (section 7.1)
            ref_page_state[page_slot(channel, ref_fill_page[channel])] = PAGE_FREE;
            ref_fill_page[channel] = -1;
            reference_queue_full(channel, index);
          end else begin
            ref_page_data[word_slot(channel, ref_fill_page[channel], index)] = data;
            wqm_push = 1'b1;
          end
        end
      end else if (is_end) begin
        if (!ref_drop[channel] && ref_fill_page[channel] >= 0) begin
          page = ref_fill_page[channel];
          dq_channel[dq_tail%DESC_QUEUE] = channel;
          dq_page[dq_tail%DESC_QUEUE] = page;
          dq_length[dq_tail%DESC_QUEUE] = length;
          dq_sum_ok[dq_tail%DESC_QUEUE] = sum_ok;
          dq_tail = dq_tail + 1;
          if (dq_tail - dq_head > DESC_QUEUE) fatal_failure("bench queue overflow");
          expect_frame(channel, page, length, sum_ok);
          if (length == 1) length_one_frames = length_one_frames + 1;
          if (length == 2) length_two_frames = length_two_frames + 1;
          if (length == MAXLEN) length_max_frames = length_max_frames + 1;
        end
        ref_drop[channel] = 1'b0;
      end
    end
  endtask

  task automatic reference_release(input integer channel);
    begin
      if (ref_fill_page[channel] >= 0) begin
        ref_page_state[page_slot(channel, ref_fill_page[channel])] = PAGE_FREE;
        ref_fill_page[channel] = -1;
        fill_releases = fill_releases + 1;
      end else if (ref_drop[channel]) begin
        drop_releases = drop_releases + 1;
      end else begin
        idle_releases = idle_releases + 1;
      end
      ref_drop[channel] = 1'b0;
    end
  endtask

  // ---------------------------------------------------------------- monitor (clock edge)
  reg reset_seen;
  integer monitor_page;
  integer monitor_index;
  reg monitor_last;
  integer read_channel;
  integer read_page;

  initial cycle_count = 0;

  always @(posedge clk) begin
    cycle_count = cycle_count + 1;
    if (rst) begin
      reset_seen = 1'b1;
    end else begin
      if (reset_seen) begin
        // First edge after reset: every control output known and idle
        if (m_frm_valid !== 1'b0) fail("m_frm_valid not low after reset", 0, 0);
        if (desc_valid !== 1'b0) fail("descriptor valid not low after reset", 0, 0);
        if (overrun !== 1'b0) fail("overrun not low after reset", 0, 0);
        if (free_valid !== 1'b0) fail("free_valid not low after reset", 0, 0);
        reset_seen = 1'b0;
      end
      // Write queue model against the empty flag, then one clock of the model
      if (write_queue_empty !== (wqm_level == 0))
        fail("write_queue_empty differs from the queue model", write_queue_empty, wqm_level);
      if (wqm_level > 0 && rd_valid !== 1'b1) wqm_level = wqm_level - 1;
      if (wqm_push) wqm_level = wqm_level + 1;
      wqm_push = 1'b0;
      if (spacing_legal && wqm_level > wqm_level_max) wqm_level_max = wqm_level;
      // Control outputs are never unknown out of reset
      if ((^{m_frm_valid, desc_valid, overrun, free_valid, rd_valid, write_queue_empty, desc_ready}) === 1'bx)
        fail("control output unknown", 0, 0);
      if (m_frm_valid && m_frm_ready) begin
        take_frm_word(monitor_last, monitor_page);
        if (monitor_last) ref_accepted_cycle[monitor_page] = cycle_count;
      end
      if (m_frm_valid && !m_frm_ready) stall_cycles = stall_cycles + 1;
      if (desc_valid && desc_ready) begin
        if (dq_head == dq_tail) begin
          fail("descriptor with no frame committed", desc_channel, desc_page);
        end else begin
          monitor_index = dq_head % DESC_QUEUE;
          if (desc_channel !== dq_channel[monitor_index])
            fail("descriptor channel differs", desc_channel, dq_channel[monitor_index]);
          if (desc_page !== dq_page[monitor_index])
            fail("descriptor page differs (lowest FREE page)", desc_page, dq_page[monitor_index]);
          if (desc_length !== dq_length[monitor_index])
            fail("descriptor length differs", desc_length, dq_length[monitor_index]);
          if (desc_sum_ok !== dq_sum_ok[monitor_index])
            fail("descriptor sum_ok differs", desc_sum_ok, dq_sum_ok[monitor_index]);
          dq_head = dq_head + 1;
        end
      end
      if (rd_valid) begin
        read_channel = rd_address / (2 * PAGE_WORDS);
        read_page = (rd_address / PAGE_WORDS) % 2;
        if (read_channel >= CHANNELS || ref_page_state[page_slot(
                read_channel, read_page
            )] != PAGE_FULL)
          fail("frame out reads a page that is not FULL", read_channel, read_page);
      end
      if (free_valid) begin
        monitor_page = page_slot(free_channel, free_page);
        if (free_channel >= CHANNELS) begin
          fail("free of a channel out of range", free_channel, free_page);
        end else if (ref_page_state[monitor_page] != PAGE_FULL || ref_accepted_cycle[monitor_page] < 0) begin
          fail("page freed before its last word was accepted", free_channel, free_page);
        end else begin
          if (free_page == 1'b1 && ref_page_state[page_slot(free_channel, 0)] == PAGE_FULL)
            frees_beside_full = frees_beside_full + 1;
          ref_page_state[monitor_page] = PAGE_FREE;
          ref_accepted_cycle[monitor_page] = -1;
        end
      end
      for (monitor_page = 0; monitor_page < PAGES; monitor_page = monitor_page + 1) begin
        if (ref_accepted_cycle[monitor_page] >= 0 &&
            cycle_count - ref_accepted_cycle[monitor_page] > FREE_LATENCY_MAX) begin
          fail("page not freed after its last word", monitor_page / 2, monitor_page % 2);
          ref_accepted_cycle[monitor_page] = -1;
          ref_page_state[monitor_page] = PAGE_FREE;
        end
      end
      if (overrun === 1'b1) overruns_seen = overruns_seen + 1;
      else if (overrun !== 1'b0) fail("overrun unknown", 0, 0);
      check_overrun_pulses();
    end
  end

  // ---------------------------------------------------------------- word source and sink
  integer gen_index[0:CHANNELS-1];  // next word index, -1 between frames
  integer gen_length[0:CHANNELS-1];
  integer gen_last_cycle[0:CHANNELS-1];
  integer gen_budget[0:CHANNELS-1];  // frames this channel may still start
  integer gen_fixed_length[0:CHANNELS-1];  // 0: random length per frame
  integer write_permille;
  integer channel_gap;  // cycles between two words of one channel, at least WORD_GAP
  // Releases per 1,000 cycles at the hazard spacing, scaled down by channel_gap /
  // CHANNEL_GAP, so that a channel sees as many releases per word as with the hazard spacing
  integer release_permille;
  reg source_enable;
  integer release_request;  // a channel to release as soon as its spacing allows, or -1
  // Directed case only: channels whose words come every cycle, taking the port first; with
  // burst_wait_read set the burst channel starts only in the cycle of a read of frame out
  // from burst_read_address (a frame's first word), so that its words meet that readout
  integer fast_channel;
  integer burst_channel;
  reg burst_wait_read;
  integer burst_read_address;

  function automatic integer word_spacing(input integer channel);
    begin
      word_spacing = (channel == fast_channel || channel == burst_channel) ? 1 : channel_gap;
    end
  endfunction

  function automatic source_ready(input integer channel);
    begin
      source_ready = cycle_count - gen_last_cycle[channel] >= word_spacing(channel) &&
          (gen_index[channel] >= 0 ||
           (gen_budget[channel] > 0 && !(free_valid && free_channel == channel) &&
            !(channel == burst_channel && burst_wait_read &&
              !(rd_valid === 1'b1 && rd_address == burst_read_address))));
    end
  endfunction

  task automatic source_reset;
    integer channel;
    begin
      for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
        gen_index[channel] = -1;
        gen_length[channel] = 1;
        gen_last_cycle[channel] = -WORD_GAP;
        gen_budget[channel] = 0;
        gen_fixed_length[channel] = 0;
      end
    end
  endtask

  function automatic integer random_length(input integer dummy);
    integer pick;
    begin
      pick = draw(8);
      if (pick == 0) random_length = 1;
      else if (pick == 1) random_length = (MAXLEN >= 2) ? 2 : 1;
      else if (pick == 2) random_length = MAXLEN;
      else if (pick < 6) random_length = 1 + draw((MAXLEN < 8) ? MAXLEN : 8);
      else random_length = 1 + draw(MAXLEN);
    end
  endfunction

  function automatic source_busy(input integer dummy);
    integer channel;
    begin
      source_busy = 1'b0;
      for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
        if (gen_index[channel] >= 0 || gen_budget[channel] > 0) source_busy = 1'b1;
      end
    end
  endfunction

  // One clock cycle: sink ready first (free_valid may follow it in the same cycle), then
  // at most one word write and at most one release, both for channels outside their gap.
  task automatic cycle;
    integer start;
    integer offset;
    integer channel;
    integer chosen;
    integer written;
    integer length;
    reg [WORD_W-1:0] data;
    reg sum_ok;
    begin
      @(negedge clk);
      drive_sink_ready();
      word_valid = 1'b0;
      word_is_data = 1'b0;
      word_is_end = 1'b0;
      release_valid = 1'b0;
      #1;
      written = -1;
      if (source_enable && draw(1000) < write_permille) begin
        start  = draw(CHANNELS);
        chosen = -1;
        if (burst_channel >= 0 && source_ready(burst_channel)) chosen = burst_channel;
        else if (fast_channel >= 0 && source_ready(fast_channel)) chosen = fast_channel;
        for (offset = 0; offset < CHANNELS && chosen < 0; offset = offset + 1) begin
          channel = (start + offset) % CHANNELS;
          if (source_ready(channel)) chosen = channel;
        end
        if (chosen >= 0) begin
          channel = chosen;
          if (gen_index[channel] < 0) begin
            if (channel == burst_channel) burst_wait_read = 1'b0;
            gen_budget[channel] = gen_budget[channel] - 1;
            gen_length[channel] = (gen_fixed_length[channel] > 0) ? gen_fixed_length[channel]
                : random_length(0);
            gen_index[channel] = 0;
            frames_started = frames_started + 1;
          end
          length = gen_length[channel];
          data   = $random(random_state);
          sum_ok = draw(2);
          drive_word(channel, gen_index[channel], length, data, sum_ok);
          reference_word(channel, gen_index[channel], length, data, word_is_data, word_is_end,
                         sum_ok);
          gen_index[channel] = (gen_index[channel] == length + 1) ? -1 : gen_index[channel] + 1;
          gen_last_cycle[channel] = cycle_count;
          written = channel;
        end
      end
      if (release_request >= 0) begin
        channel = release_request;
        if (channel != written && cycle_count - gen_last_cycle[channel] >= CHANNEL_GAP) begin
          release_valid   = 1'b1;
          release_channel = channel;
          reference_release(channel);
          gen_index[channel] = -1;
          gen_last_cycle[channel] = cycle_count;
          release_request = -1;
        end
      end else if (source_enable && release_permille > 0 && draw(
              1000 * channel_gap
          ) < release_permille * CHANNEL_GAP) begin
        // Mostly a channel in the middle of a frame, so that a page in FILL is released
        channel = draw(CHANNELS);
        if (draw(4) != 0) begin
          start = draw(CHANNELS);
          for (offset = 0; offset < CHANNELS; offset = offset + 1) begin
            if (gen_index[(start + offset) % CHANNELS] > 0 &&
                cycle_count - gen_last_cycle[(start + offset) % CHANNELS] >= CHANNEL_GAP)
              channel = (start + offset) % CHANNELS;
          end
        end
        if (channel != written && cycle_count - gen_last_cycle[channel] >= CHANNEL_GAP) begin
          release_valid   = 1'b1;
          release_channel = channel;
          reference_release(channel);
          // The channel restarts in SCAN: its partly sent frame is abandoned. Its next word
          // keeps the word spacing from the release (SCAN needs a sync word first anyway).
          gen_index[channel] = -1;
          gen_last_cycle[channel] = cycle_count;
        end
      end
      if (!word_valid) drive_idle_word();
      if (!release_valid) release_channel = draw(16);
    end
  endtask

  task automatic run_cycles(input integer count);
    integer index;
    begin
      for (index = 0; index < count; index = index + 1) cycle();
    end
  endtask

  // Cycle limit for every channel to send `frames` frames of up to `length` words at the
  // present spacing and write rate: twice the time of the slowest channel, whose word
  // waits at most CHANNELS write slots after its spacing has passed.
  function automatic integer source_time(input integer frames, input integer length);
    begin
      source_time = 2 * frames * (length + 2) * (channel_gap + CHANNELS * 1000 / write_permille)
          + 1000;
    end
  endfunction

  task automatic run_source(input integer limit);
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
    end
  endtask

  function automatic outstanding(input integer dummy);
    integer page;
    begin
      outstanding = (wq_head != wq_tail) || (dq_head != dq_tail) || (oq_head != oq_tail);
      for (page = 0; page < PAGES; page = page + 1) begin
        if (ref_accepted_cycle[page] >= 0) outstanding = 1'b1;
      end
    end
  endfunction

  task automatic drain;
    integer index;
    begin
      source_enable = 1'b0;
      sink_always_ready();
      index = 0;
      while (outstanding(
          0
      ) && index < 20 * RAM_DEPTH + 1000) begin
        cycle();
        index = index + 1;
      end
      run_cycles(8);
      if (outstanding(0)) fail("frames left undelivered", wq_tail - wq_head, dq_tail - dq_head);
      if (m_frm_valid !== 1'b0 || desc_valid !== 1'b0) fail("outputs busy after the drain", 0, 0);
      source_enable = 1'b1;
    end
  endtask

  // Sink ready until `frames` more frames are delivered, then stalled
  task automatic deliver_frames(input integer frames);
    integer target;
    integer index;
    begin
      target = frames_delivered + frames;
      sink_always_ready();
      index = 0;
      while (frames_delivered < target && index < 4 * RAM_DEPTH + 1000) begin
        cycle();
        // Count this cycle's delivery before the next cycle sets the sink ready again
        @(posedge clk);
        #1;
        index = index + 1;
      end
      ready_permille = 0;
      if (frames_delivered < target) fail("frames not delivered", frames_delivered, target);
    end
  endtask

  task automatic set_budgets(input integer frames, input integer fixed_length);
    integer channel;
    begin
      for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
        gen_budget[channel] = frames;
        gen_fixed_length[channel] = fixed_length;
      end
    end
  endtask

  // Every channel's frames of one random length each, 1 .. min(limit, MAXLEN)
  task automatic set_random_lengths(input integer limit);
    integer channel;
    begin
      for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
        gen_fixed_length[channel] = 1 + draw((MAXLEN < limit) ? MAXLEN : limit);
      end
    end
  endtask

  task automatic apply_reset(input integer cycles);
    begin
      @(negedge clk);
      rst = 1'b1;
      word_valid = 1'b0;
      release_valid = 1'b0;
      repeat (cycles) @(negedge clk);
      reference_reset();
      source_reset();
      rst = 1'b0;
      resets_done = resets_done + 1;
    end
  endtask

  // ---------------------------------------------------------------- throughput
  integer burst_first_cycle;
  integer burst_last_cycle;
  integer burst_words;
  integer burst_mcycles;

  task automatic measure_throughput(input integer frame_length, input [8*40-1:0] figure_name);
    integer channel;
    integer index;
    real words_per_cycle;
    begin
      // Fill both pages of every channel with the sink stalled, then open the sink.
      source_enable = 1'b1;
      ready_permille = 0;
      stall_run = 0;
      max_stall_run = 0;
      release_permille = 0;
      write_permille = 1000;
      set_budgets(2, frame_length);
      run_source(source_time(2, frame_length));
      source_enable = 1'b0;
      run_cycles(8);
      burst_first_cycle = -1;
      burst_last_cycle = -1;
      burst_words = 0;
      ready_permille = 1000;
      index = 0;
      while (outstanding(
          0
      ) && index < 4 * RAM_DEPTH + 1000) begin
        cycle();
        // Sampled just before the clock edge; the loop index counts the cycles.
        #3;
        if (m_frm_valid && m_frm_ready) begin
          if (burst_first_cycle < 0) burst_first_cycle = index;
          burst_last_cycle = index;
          burst_words = burst_words + 1;
        end
        index = index + 1;
      end
      if (burst_words != 2 * CHANNELS * frame_length) begin
        fail("throughput burst word count", burst_words, 2 * CHANNELS * frame_length);
      end else begin
        words_per_cycle = burst_words;
        words_per_cycle = words_per_cycle / (burst_last_cycle - burst_first_cycle + 1);
        // Only the run named for the figure prints it, so that each figure appears once.
        if ($test$plusargs("figures"))
          $display(
              "FIGURE %0s words_per_cycle=%0.4f frame_words=%0d channels=%0d words=%0d cycles=%0d",
              figure_name,
              words_per_cycle,
              frame_length,
              CHANNELS,
              burst_words,
              burst_last_cycle - burst_first_cycle + 1
          );
        else
          $display(
              "tb_frame_out: %0s words_per_cycle=%0.4f frame_words=%0d channels=%0d",
              figure_name,
              words_per_cycle,
              frame_length,
              CHANNELS
          );
        // One word per clock while m_frm_ready is high (specification section 7)
        if (burst_last_cycle - burst_first_cycle + 1 != burst_words)
          fail("m_frm not at one word per clock with ready high", burst_words,
               burst_last_cycle - burst_first_cycle + 1);
      end
      drain();
    end
  endtask

  // ---------------------------------------------------------------- test sequence
  integer seed;
  integer phase_index;
  integer length_choice;
  integer lengths[0:2];
  integer index_guard;

  initial begin
    error_count = 0;
    frames_started = 0;
    clear_frame_counts();
    overruns_seen = 0;
    fill_releases = 0;
    drop_releases = 0;
    idle_releases = 0;
    resets_done = 0;
    stall_cycles = 0;
    phase_overruns = 0;
    frees_beside_full = 0;
    wqm_level_max = 0;
    queue_full_drops = 0;
    queue_full_takes = 0;
    spacing_legal = 1'b1;
    fast_channel = -1;
    burst_channel = -1;
    burst_wait_read = 1'b0;
    length_one_frames = 0;
    length_two_frames = 0;
    length_max_frames = 0;
    reset_seen = 1'b0;
    phase_name = "reset";
    read_seed(seed);
    random_state = seed;
    word_port_reset();
    m_frm_ready = 1'b0;
    stall_run = 0;
    max_stall_run = 0;
    source_enable = 1'b1;
    release_request = -1;
    channel_gap = WORD_GAP;
    write_permille = 1000;
    release_permille = 0;
    ready_permille = 1000;
    reference_reset();
    source_reset();
    repeat (3) @(negedge clk);
    rst = 1'b0;

    // Directed frame lengths 1, 2 and MAXLEN on the first and the last channel
    begin_phase("lengths");
    lengths[0] = 1;
    lengths[1] = (MAXLEN >= 2) ? 2 : 1;
    lengths[2] = MAXLEN;
    for (length_choice = 0; length_choice < 3; length_choice = length_choice + 1) begin
      source_reset();
      write_permille = 1000;
      ready_permille = 1000;
      gen_budget[0] = 3;
      gen_fixed_length[0] = lengths[length_choice];
      gen_budget[CHANNELS-1] = 3;
      gen_fixed_length[CHANNELS-1] = lengths[length_choice];
      run_source(source_time(3, lengths[length_choice]));
      drain();
    end

    // Random sink stalls, equal lengths per segment and one word per channel in 24 cycles
    // at most (and in WORD_GAP), so that no channel outruns the sink: no frame may be lost.
    begin_phase("stalls");
    phase_overruns = 0;
    channel_gap = (WORD_GAP > 24) ? WORD_GAP : 24;
    for (phase_index = 0; phase_index < 4; phase_index = phase_index + 1) begin
      source_reset();
      write_permille = 250;
      ready_permille = 850;
      max_stall_run  = 12;
      set_budgets((phase_index == 3) ? 2 : 4,
                  (phase_index == 0) ? 1 : (phase_index == 1) ? lengths[1] :
                  (phase_index == 2) ? ((MAXLEN < 7) ? MAXLEN : 7) : MAXLEN);
      run_source(source_time(4, MAXLEN));
      drain();
    end
    if (phase_overruns != 0) fail("frames dropped under random stalls", phase_overruns, 0);
    channel_gap = WORD_GAP;

    // A long stall: the sink holds its first frame while every channel sends short frames,
    // so whole frames are dropped and flagged; every delivered frame is whole and correct.
    begin_phase("overrun");
    phase_overruns = 0;
    source_reset();
    write_permille = 600;
    ready_permille = 0;
    max_stall_run  = 0;
    set_budgets(6, 0);
    set_random_lengths(3);
    run_source(source_time(6, 3));
    ready_permille = 700;
    max_stall_run  = 6;
    set_budgets(3, 0);
    run_source(source_time(3, MAXLEN));
    drain();
    if (phase_overruns < CHANNELS)
      fail("the long stall dropped too few frames", phase_overruns, CHANNELS);

    // A page refilled while the other waits: both pages of every channel FULL with the sink
    // stalled; the first frame of each channel (page 0, all ending before any second frame
    // at equal lengths) is delivered; each channel refills page 0 with the sink stalled
    // again; then page 1 is freed while page 0 is FULL, on every channel.
    begin_phase("refill");
    source_reset();
    write_permille = 1000;
    ready_permille = 0;
    max_stall_run  = 0;
    set_budgets(2, (MAXLEN < 3) ? MAXLEN : 3);
    run_source(source_time(2, 3));
    // A third frame on every channel finds no page and is dropped; a cfg write to each
    // channel in the middle of it ends the drop.
    set_budgets(1, (MAXLEN < 3) ? MAXLEN : 3);
    for (phase_index = 0; phase_index < CHANNELS; phase_index = phase_index + 1) begin
      index_guard = 0;
      while (gen_index[phase_index] <= 0 && index_guard < source_time(
          1, 3
      )) begin
        cycle();
        index_guard = index_guard + 1;
      end
      if (!ref_drop[phase_index])
        fail("third frame not dropped", phase_index, gen_index[phase_index]);
    end
    write_permille = 0;
    // Each channel released during its dropped frame, then the first one again while idle
    for (phase_index = 0; phase_index <= CHANNELS; phase_index = phase_index + 1) begin
      release_request = phase_index % CHANNELS;
      index_guard = 0;
      while (release_request >= 0 && index_guard < 2 * channel_gap) begin
        cycle();
        index_guard = index_guard + 1;
      end
      if (release_request >= 0) fail("directed release not sent", phase_index, 0);
      release_request = -1;
    end
    write_permille = 1000;
    set_budgets(0, 0);
    run_cycles(8);
    deliver_frames(CHANNELS);
    set_budgets(1, (MAXLEN < 3) ? MAXLEN : 3);
    run_source(source_time(1, 3));
    run_cycles(8);
    phase_index = frees_beside_full;
    ready_permille = 700;
    max_stall_run = 6;
    drain();
    if (frees_beside_full - phase_index < CHANNELS)
      fail("too few frees of page 1 beside a FULL page 0", frees_beside_full - phase_index,
           CHANNELS);

    // Releases on cfg apply, mid-frame and during dropped frames, with random stalls
    begin_phase("release");
    source_reset();
    write_permille = 400;
    release_permille = 60;
    ready_permille = 750;
    max_stall_run = 16;
    set_budgets(30, 0);
    set_random_lengths(24);
    run_source(source_time(30, 24));
    release_permille = 0;
    drain();
    if (fill_releases < 3) fail("too few releases of a page in FILL", fill_releases, 3);

    // One word per clock with ready high
    begin_phase("throughput");
    measure_throughput(MAXLEN, "frame_out_throughput");
    measure_throughput(1, "frame_out_throughput_short");

    // Reset in operation: mid-frame on the source, mid-frame on m_frm, and with frames queued
    begin_phase("reset");
    for (phase_index = 0; phase_index < 3; phase_index = phase_index + 1) begin
      source_reset();
      write_permille = 400;
      release_permille = 5;
      ready_permille = 500;
      max_stall_run = 20;
      set_budgets(1000, 0);
      run_cycles(channel_gap * (4 + draw(40)));
      if (phase_index == 1 && MAXLEN > 1) begin
        index_guard = 0;
        while (!(m_frm_valid && !m_frm_last) && index_guard < source_time(
            2, MAXLEN
        )) begin
          cycle();
          index_guard = index_guard + 1;
        end
        if (index_guard >= source_time(2, MAXLEN))
          fail("no frame in flight on m_frm before the reset", 0, 0);
      end
      apply_reset(1 + draw(3));
      write_permille = 400;
      release_permille = 5;
      ready_permille = 500;
      max_stall_run = 20;
      set_budgets(2, 0);
      run_source(source_time(2, MAXLEN));
      release_permille = 0;
      drain();
    end

    // Words of one channel closer than section 7.2 allows, with +queue_full only: the
    // bound checkers assert that bound, so the runs with this case bind none. Channel A
    // sends a MAXLEN frame one word per cycle while nothing is read (the queue drains as
    // fast); from the first read of its readout, the last channel B sends a frame of
    // WQ_DEPTH + 1 words and then a MAXLEN frame, one word per cycle. B's words fill the
    // queue during the readout: the word that finds it full drops B's frame whole (page
    // released, overrun), and so does a data word 0 that finds it full. The reference
    // predicts every word refused from the queue level of section 7.2; no word of a dropped
    // frame may appear, and A's frame and the frames sent afterwards at the legal spacing
    // must arrive whole. Channel 1 sends short frames at the legal spacing throughout.
    if ($test$plusargs("queue_full")) begin
      begin_phase("queue_full");
      if (MAXLEN <= WQ_DEPTH) begin
        fail("queue-full case not reachable: MAXLEN reads cannot fill WQ_DEPTH entries", MAXLEN,
             WQ_DEPTH);
      end else begin
        source_reset();
        spacing_legal = 1'b0;
        phase_index = queue_full_drops;
        length_choice = queue_full_takes;
        write_permille = 1000;
        release_permille = 0;
        ready_permille = 1000;
        stall_run = 0;
        max_stall_run = 0;
        fast_channel = 0;
        gen_budget[0] = 1;
        gen_fixed_length[0] = MAXLEN;
        if (CHANNELS >= 3) begin
          // Channel 1, indexed by a variable (the array has one entry at CHANNELS 1)
          index_guard = 1;
          gen_budget[index_guard] = 3;
          gen_fixed_length[index_guard] = (MAXLEN < 3) ? MAXLEN : 3;
        end
        burst_read_address = -1;
        index_guard = 0;
        while ((gen_index[0] >= 0 || gen_budget[0] > 0) && index_guard < 4 * MAXLEN + 100) begin
          cycle();
          if (ref_fill_page[0] >= 0) burst_read_address = word_slot(0, ref_fill_page[0], 0);
          index_guard = index_guard + 1;
        end
        fast_channel = -1;
        burst_channel = CHANNELS - 1;
        burst_wait_read = 1'b1;
        gen_budget[burst_channel] = 2;
        gen_fixed_length[burst_channel] = (WQ_DEPTH + 1 < MAXLEN) ? WQ_DEPTH + 1 : MAXLEN;
        index_guard = 0;
        while (gen_budget[burst_channel] > 1 && index_guard < source_time(
            1, MAXLEN
        )) begin
          cycle();
          index_guard = index_guard + 1;
        end
        gen_fixed_length[burst_channel] = MAXLEN;
        while ((gen_index[burst_channel] >= 0 || gen_budget[burst_channel] > 0) &&
               index_guard < source_time(
            1, MAXLEN
        )) begin
          cycle();
          index_guard = index_guard + 1;
        end
        if (burst_wait_read) fail("the burst never met the readout", burst_read_address, 0);
        burst_channel = -1;
        burst_wait_read = 1'b0;
        // The legal spacing again once the queue is empty: A and B recover
        index_guard = 0;
        while (wqm_level != 0 && index_guard < 4 * MAXLEN + 100) begin
          cycle();
          index_guard = index_guard + 1;
        end
        spacing_legal = 1'b1;
        gen_budget[0] = 1;
        gen_fixed_length[0] = (MAXLEN < 3) ? MAXLEN : 3;
        gen_budget[CHANNELS-1] = 1;
        gen_fixed_length[CHANNELS-1] = MAXLEN;
        run_source(source_time(3, MAXLEN));
        drain();
        $display("tb_frame_out: queue_full frames dropped %0d (at data word 0: %0d)",
                 queue_full_drops - phase_index, queue_full_takes - length_choice);
        if (queue_full_drops - queue_full_takes - phase_index + length_choice < 1)
          fail("no frame dropped at a later data word by a full write queue", 0, 0);
        // Data word 0 of B's second frame meets the full queue only if the readout lasts
        // until then: WQ_DEPTH + 1 data words and two Fletcher words after its start.
        if (MAXLEN >= WQ_DEPTH + 4 && queue_full_takes - length_choice < 1)
          fail("no frame dropped at data word 0 by a full write queue", 0, 0);
        if (MAXLEN < WQ_DEPTH + 4)
          $display(
              "tb_frame_out: queue_full at data word 0 not reachable (MAXLEN %0d < %0d)",
              MAXLEN,
              WQ_DEPTH + 4
          );
      end
    end

    begin_phase("end");
    if (frames_delivered < 50 || length_one_frames == 0 || (MAXLEN >= 2 && length_two_frames == 0)
        || length_max_frames == 0
        || overruns_seen == 0 || fill_releases == 0 || drop_releases == 0 || idle_releases == 0
        || frees_beside_full == 0)
      fail("coverage short: frames delivered, overruns", frames_delivered, overruns_seen);
    $display(
        "tb_frame_out: %0d frames started, %0d committed, %0d dropped, %0d delivered (%0d words), %0d overruns, releases %0d fill %0d drop %0d idle, %0d resets, %0d stall cycles, lengths 1/2/MAXLEN %0d/%0d/%0d, %0d frees beside a FULL page, write queue level at most %0d of %0d at the legal spacing",
        frames_started, frames_committed, frames_dropped, frames_delivered, words_delivered,
        overruns_seen, fill_releases, drop_releases, idle_releases, resets_done, stall_cycles,
        length_one_frames, length_two_frames, length_max_frames, frees_beside_full, wqm_level_max,
        WQ_DEPTH);
    finish_frame_test(seed);
  end

endmodule
