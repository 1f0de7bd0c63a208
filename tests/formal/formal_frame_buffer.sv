// Formal harness of usher_frame_buffer: a generator of the pipeline's word events (data
// words, then the frame's end event, per channel; cfg releases; any timing), a reader that
// takes one descriptor at a time, reads at any time and frees its page, the properties of the
// specification (Pages, Write queue and the SRAM port) in its order of events (a page freed
// in the cycle of a frame's word 0 is free for it) and the invariants that make them inductive.
module formal_frame_buffer #(
    parameter CHANNELS = 1,
    parameter MAXLEN   = 2
) (
    input clk,
    input rst,
    input word_valid,
    input [3:0] word_channel,
    input word_sum_ok,
    input release_valid,
    input [3:0] release_channel,
    input [CHANNELS*(((MAXLEN > 1) ? $clog2(MAXLEN) : 1)+1)-1:0] frame_len_all,
    input reader_take,
    input reader_free,
    input rd_valid
);

  `include "usher_defs.vh"

  localparam WORD_IDX_W = (MAXLEN > 1) ? $clog2(MAXLEN) : 1;
  localparam LEN_W = WORD_IDX_W + 1;
  localparam PAGE_WORDS = 1 << WORD_IDX_W;
  localparam RAM_ADDR_W = $clog2(CHANNELS * 2 * PAGE_WORDS);
  localparam CH_INDEX_W = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;

  formal_clock_toggle u_toggle (.clk(clk));

  // Word generator: each channel walks k = 0 .. N + 1 (N data words, an event without data,
  // then the end event that commits the frame); a cfg release restarts it at word 0. Events
  // without data (sum2, sum1) change nothing in the frame buffer, so one of them, at any
  // timing, stands for all.
  reg [LEN_W:0] word_k_reg[0:CHANNELS-1];
  wire [CH_INDEX_W-1:0] word_ch = word_channel[CH_INDEX_W-1:0];
  wire [LEN_W-1:0] word_len = frame_len_all[word_ch*LEN_W+:LEN_W];
  wire [LEN_W:0] word_k = word_k_reg[word_ch];
  wire [LEN_W-1:0] word_index = word_k[LEN_W-1:0];
  wire word_is_data = word_valid && (word_k < word_len);
  wire word_is_end = word_valid && (word_k == word_len + 1);
  integer channel_index;

  always @(posedge clk) begin
    for (channel_index = 0; channel_index < CHANNELS; channel_index = channel_index + 1) begin
      if (rst || (release_valid && (release_channel == channel_index))) begin
        word_k_reg[channel_index] <= 0;
      end else if (word_valid && (word_channel == channel_index)) begin
        word_k_reg[channel_index] <= word_is_end ? 0 : word_k_reg[channel_index] + 1;
      end
    end
  end

  wire overrun;
  wire desc_valid;
  wire [3:0] desc_channel;
  wire desc_page;
  wire [LEN_W-1:0] desc_length;
  wire desc_sum_ok;
  wire [15:0] rd_data;
  wire write_queue_empty;

  // Reader: one frame out at a time, like frame out; its page is freed when it is done
  reg reader_busy_reg;
  reg [3:0] reader_channel_reg;
  reg reader_page_reg;
  wire desc_ready = !reader_busy_reg && reader_take;
  wire free_valid = reader_busy_reg && reader_free;

  always @(posedge clk) begin
    if (rst) begin
      reader_busy_reg <= 1'b0;
    end else if (desc_valid && desc_ready) begin
      reader_busy_reg <= 1'b1;
      reader_channel_reg <= desc_channel;
      reader_page_reg <= desc_page;
    end else if (free_valid) begin
      reader_busy_reg <= 1'b0;
    end
  end

  usher_frame_buffer #(
      .CHANNELS(CHANNELS),
      .MAXLEN  (MAXLEN)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .word_valid       (word_valid),
      .word_channel     (word_channel),
      .word_index       (word_index),
      .word_data        (16'd0),
      .word_is_data     (word_is_data),
      .word_is_end      (word_is_end),
      .word_sum_ok      (word_sum_ok),
      .frame_len        (word_len),
      .release_valid    (release_valid),
      .release_channel  (release_channel),
      .overrun          (overrun),
      .m_desc_valid     (desc_valid),
      .m_desc_ready     (desc_ready),
      .m_desc_channel   (desc_channel),
      .m_desc_page      (desc_page),
      .m_desc_length    (desc_length),
      .m_desc_sum_ok    (desc_sum_ok),
      .s_rd_valid       (rd_valid),
      .s_rd_address     ({RAM_ADDR_W{1'b0}}),
      .rd_data          (rd_data),
      .write_queue_empty(write_queue_empty),
      .free_valid       (free_valid),
      .free_channel     (reader_channel_reg),
      .free_page        (reader_page_reg)
  );

  // Reference pages: FREE 0, FILL 1, FULL 2 per channel and page, from the specification's
  // page table; and the frames dropped at word 0.
  reg [1:0] ref_page_reg[0:2*CHANNELS-1];
  reg [CHANNELS-1:0] ref_dropping_reg;
  reg [CHANNELS-1:0] ref_fill_page_reg;
  // A page that the reader frees in this cycle is free for a frame that starts in it
  wire page0_freed = free_valid && (reader_channel_reg == word_channel) && !reader_page_reg;
  wire page1_freed = free_valid && (reader_channel_reg == word_channel) && reader_page_reg;
  wire [1:0] word_page0 = page0_freed ? 2'd0 : ref_page_reg[2*word_ch];
  wire [1:0] word_page1 = page1_freed ? 2'd0 : ref_page_reg[2*word_ch+1];
  wire word_take = word_is_data && (word_k == 0);
  // A word that finds the write queue full drops its frame (the specification's bound
  // excludes it in operation; the page table defines it)
  wire queue_full = !dut.wq_push_ready;
  wire word_no_page = word_take && (((word_page0 == 2'd2) && (word_page1 == 2'd2)) || queue_full);
  wire word_fill = (word_page0 == 2'd1) || (word_page1 == 2'd1);
  wire continue_wanted = word_is_data && (word_k != 0) && !ref_dropping_reg[word_ch] && word_fill;
  wire word_lost = continue_wanted && queue_full;
  wire word_dropping = word_valid && (word_take ? word_no_page : (ref_dropping_reg[word_ch] || word_lost));
  // A word is queued for the page its frame took; none for a dropped or released frame
  wire expect_write = (word_take && !word_no_page) || (continue_wanted && !queue_full);
  wire expect_commit = word_is_end && !ref_dropping_reg[word_ch] && word_fill;
  wire expect_page = word_take ? (word_page0 == 2'd2) : ref_fill_page_reg[word_ch];
  integer page_index;

  // Page updates: a free from the reader, then the word, then a release on cfg apply
  reg [1:0] ref_page_next[0:2*CHANNELS-1];
  reg [1:0] page_work;
  reg [4*CHANNELS-1:0] ref_page_vector;

  always @* begin
    for (page_index = 0; page_index < 2 * CHANNELS; page_index = page_index + 1) begin
      page_work = ref_page_reg[page_index];
      if (free_valid && (page_index / 2 == reader_channel_reg) &&
          (page_index % 2 == reader_page_reg) && (page_work == 2'd2)) begin
        page_work = 2'd0;
      end
      if (word_take && !word_no_page && (page_index / 2 == word_ch)) begin
        if (page_index % 2 == expect_page) page_work = 2'd1;
        else if (page_work == 2'd1) page_work = 2'd0;
      end
      if (expect_commit && (page_index / 2 == word_ch) &&
          (page_index % 2 == ref_fill_page_reg[word_ch])) begin
        page_work = 2'd2;
      end
      if (word_lost && (page_index / 2 == word_ch) && (page_work == 2'd1)) begin
        page_work = 2'd0;
      end
      if (release_valid && (page_index / 2 == release_channel) && (page_work == 2'd1)) begin
        page_work = 2'd0;
      end
      ref_page_next[page_index] = page_work;
      ref_page_vector[page_index*2+:2] = ref_page_reg[page_index];
    end
  end

  always @(posedge clk) begin
    for (page_index = 0; page_index < 2 * CHANNELS; page_index = page_index + 1) begin
      ref_page_reg[page_index] <= rst ? 2'd0 : ref_page_next[page_index];
    end
    if (rst) begin
      ref_dropping_reg <= {CHANNELS{1'b0}};
    end else begin
      for (channel_index = 0; channel_index < CHANNELS; channel_index = channel_index + 1) begin
        if ((release_valid && (release_channel == channel_index)) ||
            (word_is_end && (word_ch == channel_index))) begin
          ref_dropping_reg[channel_index] <= 1'b0;
        end else if (word_valid && (word_ch == channel_index) && (word_no_page || word_lost)) begin
          ref_dropping_reg[channel_index] <= 1'b1;
        end else if (word_take && (word_ch == channel_index)) begin
          ref_dropping_reg[channel_index] <= 1'b0;
        end
        if (word_take && !word_no_page && (word_ch == channel_index)) begin
          ref_fill_page_reg[channel_index] <= expect_page;
        end
      end
    end
  end

  wire [RAM_ADDR_W-1:0] queued_address = dut.write_address;
  wire queued_page = queued_address[WORD_IDX_W];
  // A queued word's address is {channel, page, word index} of its own channel's page
  wire [RAM_ADDR_W-1:0] expect_address = (word_ch * 2 + expect_page) * PAGE_WORDS + word_index;
  wire [1:0] queued_page_state = queued_page ? word_page1 : word_page0;
  integer count_index;
  reg [4:0] full_count;
  always @* begin
    full_count = 0;
    for (count_index = 0; count_index < 2 * CHANNELS; count_index = count_index + 1) begin
      full_count = full_count + (ref_page_reg[count_index] == 2'd2);
    end
  end

  reg reset_done;
  initial reset_done = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_done <= 1'b1;
  end

  reg [CHANNELS*LEN_W-1:0] frame_len_prev;
  always @(posedge clk) frame_len_prev <= frame_len_all;

  // Environment: channels in range, legal frame lengths held, no release of a channel in
  // its word's cycle (the apply waits for the channel's samples), reads only while a frame
  // is out
  always @* begin
    if (!reset_done) assume (rst);
    if (reset_done) assume (frame_len_all == frame_len_prev);
    for (channel_index = 0; channel_index < CHANNELS; channel_index = channel_index + 1) begin
      assume (frame_len_all[channel_index*LEN_W+:LEN_W] >= 1);
      assume (frame_len_all[channel_index*LEN_W+:LEN_W] <= MAXLEN);
    end
    if (word_valid) assume (word_channel < CHANNELS);
    if (release_valid) assume (release_channel < CHANNELS);
    if (word_valid && release_valid) assume (word_channel != release_channel);
    if (rd_valid) assume (reader_busy_reg);
  end

  wire check = reset_done && !rst;

  fb_page_states :
  assert property (@(posedge clk) !check || (dut.page_state_reg == ref_page_vector));
  fb_word_never_for_full_page :
  assert property (@(posedge clk) !check || !dut.word_write || (queued_page_state != 2'd2));
  fb_words_of_taken_frames_only :
  assert property (@(posedge clk)
      !check || (dut.word_write == expect_write) &&
      (!expect_write || (queued_address == expect_address)));
  fb_frame_dropped_whole :
  assert property (@(posedge clk) !check || !(word_dropping && (dut.word_write || dut.desc_push)));
  fb_overrun_at_drop :
  assert property (@(posedge clk) !check || (dut.frame_dropped == (word_valid && (word_no_page || word_lost))));
  fb_commit_whole_frames :
  assert property (@(posedge clk) !check || (dut.desc_push == expect_commit));
  fb_desc_fifo_no_overflow :
  assert property (@(posedge clk) !check || !(dut.desc_push && !dut.desc_push_ready));
  fb_desc_count_within_pages :
  assert property (@(posedge clk) !check || (dut.desc_count + reader_busy_reg <= full_count));

  // Invariants that tie the registers of the frame buffer, its two FIFOs and the reference
  // together. Each is asserted (proved), never assumed; with them the property set is
  // inductive, so k-induction closes it at several channels (frame_buffer_channels.sby).
  localparam DESC_DEPTH = 2 * CHANNELS;
  localparam DESC_PTR_W = $clog2(DESC_DEPTH);
  localparam DESC_LEVEL_W = $clog2(DESC_DEPTH + 1);
  localparam DESC_W = CH_INDEX_W + 1 + LEN_W + 1;
  localparam WQ_DEPTH = (CHANNELS > 2) ? CHANNELS : 2;
  localparam WQ_LEVEL_W = $clog2(WQ_DEPTH + 1);

  wire [DESC_PTR_W-1:0] desc_read_ptr = dut.u_desc_fifo.read_ptr_reg;
  wire [DESC_PTR_W-1:0] desc_write_ptr = dut.u_desc_fifo.write_ptr_reg;
  wire [DESC_LEVEL_W-1:0] desc_level = dut.u_desc_fifo.level_reg;
  wire [DESC_DEPTH*DESC_W-1:0] desc_entries = dut.u_desc_fifo.entries;
  wire [WQ_LEVEL_W-1:0] wq_level = dut.u_write_queue.level_reg;

  // The descriptors in the FIFO name a channel in range and its frame length; each FULL
  // page is named exactly once, by a descriptor in the FIFO or by the reader; no other page
  // is named.
  reg [DESC_PTR_W:0] slot_offset;
  reg [DESC_W-1:0] slot_entry;
  reg [CH_INDEX_W-1:0] slot_channel;
  reg slot_page;
  reg [LEN_W-1:0] slot_length;
  reg [DESC_LEVEL_W:0] page_holders[0:2*CHANNELS-1];
  reg desc_entries_ok;
  reg page_holders_ok;
  integer slot_index;

  always @* begin
    desc_entries_ok = 1'b1;
    for (page_index = 0; page_index < 2 * CHANNELS; page_index = page_index + 1) begin
      page_holders[page_index] = (reader_busy_reg && (reader_channel_reg * 2 + reader_page_reg
          == page_index)) ? 1 : 0;
    end
    for (slot_index = 0; slot_index < DESC_DEPTH; slot_index = slot_index + 1) begin
      slot_offset = (slot_index >= desc_read_ptr) ? slot_index - desc_read_ptr :
          slot_index + DESC_DEPTH - desc_read_ptr;
      slot_entry = desc_entries[slot_index*DESC_W+:DESC_W];
      slot_channel = slot_entry[DESC_W-1-:CH_INDEX_W];
      slot_page = slot_entry[LEN_W+1];
      slot_length = slot_entry[1+:LEN_W];
      if (slot_offset < desc_level) begin
        if ((slot_channel >= CHANNELS) ||
            (slot_length != frame_len_all[slot_channel*LEN_W+:LEN_W])) begin
          desc_entries_ok = 1'b0;
        end
        for (page_index = 0; page_index < 2 * CHANNELS; page_index = page_index + 1) begin
          if (slot_channel * 2 + slot_page == page_index) begin
            page_holders[page_index] = page_holders[page_index] + 1;
          end
        end
      end
    end
    page_holders_ok = !reader_busy_reg || (reader_channel_reg < CHANNELS);
    for (page_index = 0; page_index < 2 * CHANNELS; page_index = page_index + 1) begin
      if (page_holders[page_index] != ((ref_page_reg[page_index] == 2'd2) ? 1 : 0)) begin
        page_holders_ok = 1'b0;
      end
    end
  end

  // Per channel: the word counter stays inside the frame; a channel has a page in FILL
  // exactly while a frame that was not dropped is being written, and the reference's fill
  // page is that page; the design's drop state is the reference's.
  reg channels_ok;
  reg [1:0] fill_pages;
  always @* begin
    channels_ok = 1'b1;
    for (channel_index = 0; channel_index < CHANNELS; channel_index = channel_index + 1) begin
      fill_pages = (ref_page_reg[2*channel_index] == 2'd1) +
          (ref_page_reg[2*channel_index+1] == 2'd1);
      if (word_k_reg[channel_index] > frame_len_all[channel_index*LEN_W+:LEN_W] + 1) begin
        channels_ok = 1'b0;
      end
      if (ref_dropping_reg[channel_index] && (word_k_reg[channel_index] == 0)) begin
        channels_ok = 1'b0;
      end
      if ((fill_pages != 0) !=
          ((word_k_reg[channel_index] != 0) && !ref_dropping_reg[channel_index])) begin
        channels_ok = 1'b0;
      end
      if ((fill_pages > 1) || ((fill_pages == 1) &&
          (ref_page_reg[2*channel_index+ref_fill_page_reg[channel_index]] != 2'd1))) begin
        channels_ok = 1'b0;
      end
      if (dut.drop_reg[channel_index] != ref_dropping_reg[channel_index]) begin
        channels_ok = 1'b0;
      end
    end
  end

  fb_inv_desc_fifo_state :
  assert property (@(posedge clk)
      !check || (desc_level <= DESC_DEPTH) && (desc_read_ptr < DESC_DEPTH) &&
      (desc_write_ptr == ((desc_read_ptr + desc_level) % DESC_DEPTH)) &&
      (dut.u_desc_fifo.s_ready_reg == (desc_level != DESC_DEPTH)) &&
      (dut.u_desc_fifo.m_valid_reg == (desc_level != 0)));
  fb_inv_write_queue_state :
  assert property (@(posedge clk) !check || (wq_level <= WQ_DEPTH) &&
      (dut.u_write_queue.s_ready_reg == (wq_level != WQ_DEPTH)) &&
      (dut.u_write_queue.m_valid_reg == (wq_level != 0)));
  fb_inv_desc_entries :
  assert property (@(posedge clk) !check || desc_entries_ok);
  fb_inv_page_holders :
  assert property (@(posedge clk) !check || page_holders_ok);
  fb_inv_channels :
  assert property (@(posedge clk) !check || channels_ok);

endmodule
