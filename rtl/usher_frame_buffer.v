// Frame buffer: two pages per channel in one single-port RAM, page and drop state per
// channel, a FIFO of completed-frame descriptors in completion order, and a write queue
// for the pipeline's words, written in every cycle without a read of frame out.
module usher_frame_buffer #(
    parameter CHANNELS = 8,
    parameter MAXLEN   = 256
) (
    clk,
    rst,
    word_valid,
    word_channel,
    word_index,
    word_data,
    word_is_data,
    word_is_end,
    word_sum_ok,
    frame_len,
    release_valid,
    release_channel,
    overrun,
    m_desc_valid,
    m_desc_ready,
    m_desc_channel,
    m_desc_page,
    m_desc_length,
    m_desc_sum_ok,
    s_rd_valid,
    s_rd_address,
    rd_data,
    write_queue_empty,
    free_valid,
    free_channel,
    free_page
);

  `include "usher_defs.vh"

  localparam CH_W = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;
  localparam WORD_IDX_W = (MAXLEN > 1) ? $clog2(MAXLEN) : 1;
  localparam LEN_W = WORD_IDX_W + 1;
  localparam PAGE_WORDS = 1 << WORD_IDX_W;
  localparam RAM_DEPTH = CHANNELS * FRAME_PAGES * PAGE_WORDS;
  localparam RAM_ADDR_W = $clog2(RAM_DEPTH);
  // Channel bits of the RAM address {channel, page, word index}; none for one channel.
  localparam RAM_CH_W = RAM_ADDR_W - PAGE_W - WORD_IDX_W;

  // Page states, FRAME_PAGES pages per channel
  localparam PAGE_STATE_W = 2;
  localparam [PAGE_STATE_W-1:0] PAGE_FREE = 2'd0;
  localparam [PAGE_STATE_W-1:0] PAGE_FILL = 2'd1;
  localparam [PAGE_STATE_W-1:0] PAGE_FULL = 2'd2;
  localparam CHANNEL_STATE_W = FRAME_PAGES * PAGE_STATE_W;

  // Descriptor FIFO {channel, page, length, sum_ok}: one entry per page.
  localparam DESC_DEPTH = FRAME_PAGES * CHANNELS;
  localparam DESC_LEVEL_W = $clog2(DESC_DEPTH + 1);
  localparam DESC_PAGE_LSB = LEN_W + 1;
  localparam DESC_W = CH_W + PAGE_W + LEN_W + 1;

  // Write queue {address, data}: at most one word per channel waits (specification,
  // write queue and the SRAM port), so one entry per channel, at least two.
  localparam WQ_DEPTH = (CHANNELS > 2) ? CHANNELS : 2;
  localparam WQ_LEVEL_W = $clog2(WQ_DEPTH + 1);
  localparam WQ_W = RAM_ADDR_W + WORD_W;

  input clk;
  input rst;
  input word_valid;
  input [CHANNEL_W-1:0] word_channel;
  input [LEN_W-1:0] word_index;
  input [WORD_W-1:0] word_data;
  input word_is_data;
  input word_is_end;
  input word_sum_ok;
  input [LEN_W-1:0] frame_len;
  input release_valid;
  input [CHANNEL_W-1:0] release_channel;
  output overrun;
  output m_desc_valid;
  input m_desc_ready;
  output [CHANNEL_W-1:0] m_desc_channel;
  output [PAGE_W-1:0] m_desc_page;
  output [LEN_W-1:0] m_desc_length;
  output m_desc_sum_ok;
  input s_rd_valid;
  input [RAM_ADDR_W-1:0] s_rd_address;
  output [WORD_W-1:0] rd_data;
  output write_queue_empty;
  input free_valid;
  input [CHANNEL_W-1:0] free_channel;
  input [PAGE_W-1:0] free_page;

  function [CHANNEL_W-1:0] widen_channel;
    input [CH_W-1:0] value;
    begin
      widen_channel = {CHANNEL_W{1'b0}};
      widen_channel[CH_W-1:0] = value;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Page and drop state
  // ---------------------------------------------------------------------------

  reg [CHANNELS*CHANNEL_STATE_W-1:0] page_state_reg;
  reg [CHANNELS*CHANNEL_STATE_W-1:0] page_state_next;
  reg [CHANNELS-1:0] drop_reg;
  reg [CHANNELS-1:0] drop_next;
  reg overrun_reg;

  // Write queue ready (not full), registered in the queue
  wire wq_push_ready;

  // Pages of the word's channel: their states, which are open to a new frame, which is in
  // FILL, and the drop state of the channel
  reg [CHANNEL_STATE_W-1:0] word_pages;
  reg [PAGE_STATE_W-1:0] word_page_state;
  reg word_page_freed;
  reg [FRAME_PAGES-1:0] word_page_open;
  reg [PAGE_W-1:0] take_page;
  reg [PAGE_W-1:0] fill_page;
  reg has_fill;
  reg word_channel_drop;

  integer word_channel_index;
  integer word_page_index;

  always @* begin
    word_pages = {CHANNEL_STATE_W{1'b0}};
    word_channel_drop = 1'b0;
    for (
        word_channel_index = 0;
        word_channel_index < CHANNELS;
        word_channel_index = word_channel_index + 1
    ) begin
      if (word_channel == word_channel_index[CHANNEL_W-1:0]) begin
        word_pages = page_state_reg[word_channel_index*CHANNEL_STATE_W+:CHANNEL_STATE_W];
        word_channel_drop = drop_reg[word_channel_index];
      end
    end

    // A page that frame out frees in this cycle is free for a frame that starts in the
    // same cycle. A FILL page at data word 0 is released before the take (it cannot be in
    // FILL in operation), so it counts as open as well. The lowest open page is taken.
    word_page_open = {FRAME_PAGES{1'b0}};
    take_page = {PAGE_W{1'b0}};
    fill_page = {PAGE_W{1'b0}};
    has_fill = 1'b0;
    for (
        word_page_index = FRAME_PAGES - 1;
        word_page_index >= 0;
        word_page_index = word_page_index - 1
    ) begin
      word_page_state = word_pages[word_page_index*PAGE_STATE_W+:PAGE_STATE_W];
      word_page_freed = free_valid && (free_channel == word_channel)
          && (free_page == word_page_index[PAGE_W-1:0]);
      word_page_open[word_page_index] = (word_page_state != PAGE_FULL) || word_page_freed;
      if (word_page_open[word_page_index]) begin
        take_page = word_page_index[PAGE_W-1:0];
      end
      if (word_page_state == PAGE_FILL) begin
        fill_page = word_page_index[PAGE_W-1:0];
        has_fill  = 1'b1;
      end
    end
  end

  // A word that finds the write queue full is not queued. The specification's bound says
  // this cannot happen in operation (an assertion checks it); if it does, the frame is
  // dropped whole like a frame without a page, never sent truncated or corrupted.
  wire queue_full = !wq_push_ready;
  wire word_take = word_valid && word_is_data && (word_index == {LEN_W{1'b0}});
  wire take_ok = word_take && (|word_page_open) && !queue_full;
  wire word_dropped = word_take && !take_ok;
  wire word_continue_wanted = word_valid && word_is_data && (word_index != {LEN_W{1'b0}})
      && !word_channel_drop && has_fill;
  wire word_continue = word_continue_wanted && !queue_full;
  wire word_lost = word_continue_wanted && queue_full;
  wire word_commit = word_valid && word_is_end && !word_channel_drop && has_fill;
  wire frame_dropped = word_dropped || word_lost;

  wire word_write = take_ok || word_continue;
  wire [PAGE_W-1:0] write_page = word_take ? take_page : fill_page;

  // Per-page update in order: a free from frame out, then the word, then a release on
  // cfg apply; so a page freed in this cycle can be taken again at the same edge.
  reg [PAGE_STATE_W-1:0] page_work;
  reg channel_word_hit;
  reg channel_release_hit;
  reg channel_free_hit;
  reg page_is_free_page;
  reg page_is_take_page;
  reg page_is_fill_page;

  integer state_channel_index;
  integer state_page_index;

  always @* begin
    page_state_next = page_state_reg;
    drop_next = drop_reg;
    for (
        state_channel_index = 0;
        state_channel_index < CHANNELS;
        state_channel_index = state_channel_index + 1
    ) begin
      channel_word_hit = word_valid && (word_channel == state_channel_index[CHANNEL_W-1:0]);
      channel_release_hit = release_valid
          && (release_channel == state_channel_index[CHANNEL_W-1:0]);
      channel_free_hit = free_valid && (free_channel == state_channel_index[CHANNEL_W-1:0]);
      for (
          state_page_index = 0;
          state_page_index < FRAME_PAGES;
          state_page_index = state_page_index + 1
      ) begin
        page_work = page_state_reg[(state_channel_index*FRAME_PAGES+state_page_index)*PAGE_STATE_W
            +:PAGE_STATE_W];
        page_is_free_page = free_page == state_page_index[PAGE_W-1:0];
        page_is_take_page = take_page == state_page_index[PAGE_W-1:0];
        page_is_fill_page = fill_page == state_page_index[PAGE_W-1:0];

        if (channel_free_hit && page_is_free_page && (page_work == PAGE_FULL)) begin
          page_work = PAGE_FREE;
        end
        if (channel_word_hit && word_take && (page_work == PAGE_FILL)) begin
          page_work = PAGE_FREE;
        end
        if (channel_word_hit && take_ok && page_is_take_page) begin
          page_work = PAGE_FILL;
        end
        if (channel_word_hit && word_commit && page_is_fill_page) begin
          page_work = PAGE_FULL;
        end
        // A frame that loses a word to a full write queue releases its page.
        if (channel_word_hit && word_lost && (page_work == PAGE_FILL)) begin
          page_work = PAGE_FREE;
        end
        if (channel_release_hit && (page_work == PAGE_FILL)) begin
          page_work = PAGE_FREE;
        end
        page_state_next[(state_channel_index*FRAME_PAGES+state_page_index)*PAGE_STATE_W
            +:PAGE_STATE_W] = page_work;
      end

      // A frame without a page, or one that lost a word, is dropped whole: the drop state
      // holds from that word to its frame close.
      if (channel_word_hit && frame_dropped) begin
        drop_next[state_channel_index] = 1'b1;
      end else if (channel_word_hit && word_take) begin
        drop_next[state_channel_index] = 1'b0;
      end
      if ((channel_word_hit && word_is_end) || channel_release_hit) begin
        drop_next[state_channel_index] = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      page_state_reg <= {(CHANNELS * CHANNEL_STATE_W) {1'b0}};
      drop_reg <= {CHANNELS{1'b0}};
      overrun_reg <= 1'b0;
    end else begin
      page_state_reg <= page_state_next;
      drop_reg <= drop_next;
      overrun_reg <= frame_dropped;
    end
  end

  assign overrun = overrun_reg;

  // ---------------------------------------------------------------------------
  // Descriptor FIFO: one entry per page, so it cannot overflow.
  // ---------------------------------------------------------------------------

  wire desc_push = word_commit;
  wire desc_push_ready;
  wire [DESC_W-1:0] desc_push_entry = {word_channel[CH_W-1:0], fill_page, frame_len, word_sum_ok};
  wire [DESC_W-1:0] desc_head;
  wire [DESC_LEVEL_W-1:0] desc_count;

  usher_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(desc_push),
      .s_ready(desc_push_ready),
      .s_data (desc_push_entry),
      .m_valid(m_desc_valid),
      .m_ready(m_desc_ready),
      .m_data (desc_head),
      .level  (desc_count)
  );

  assign m_desc_channel = widen_channel(desc_head[DESC_W-1-:CH_W]);
  assign m_desc_page = desc_head[DESC_PAGE_LSB+:PAGE_W];
  assign m_desc_length = desc_head[1+:LEN_W];
  assign m_desc_sum_ok = desc_head[0];

  // ---------------------------------------------------------------------------
  // Write queue and the RAM port: a read of frame out always takes the port, and the
  // queue head is written in every cycle without a read. Frame out starts a frame only
  // while the queue is empty, so its reads never wait and never see a word still queued.
  // ---------------------------------------------------------------------------

  wire [RAM_ADDR_W-1:0] write_address;

  generate
    if (RAM_CH_W > 0) begin : g_write_address
      assign write_address = {word_channel[RAM_CH_W-1:0], write_page, word_index[WORD_IDX_W-1:0]};
    end else begin : g_write_address_one_channel
      assign write_address = {write_page, word_index[WORD_IDX_W-1:0]};
    end
  endgenerate

  wire [WQ_W-1:0] wq_push_entry = {write_address, word_data};
  wire wq_head_valid;
  wire [WQ_W-1:0] wq_head;
  wire [WQ_LEVEL_W-1:0] wq_count;
  wire ram_write = wq_head_valid && !s_rd_valid;
  wire [RAM_ADDR_W-1:0] ram_write_address = wq_head[WORD_W+:RAM_ADDR_W];

  usher_fifo #(
      .WIDTH(WQ_W),
      .DEPTH(WQ_DEPTH)
  ) u_write_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(word_write),
      .s_ready(wq_push_ready),
      .s_data (wq_push_entry),
      .m_valid(wq_head_valid),
      .m_ready(ram_write),
      .m_data (wq_head),
      .level  (wq_count)
  );

  assign write_queue_empty = !wq_head_valid;

  // The RAM is enabled only on an access, so idle cycles cost no array power.
  wire ram_enable = ram_write || s_rd_valid;
  wire [RAM_ADDR_W-1:0] ram_address = s_rd_valid ? s_rd_address : ram_write_address;

  usher_ram_1p #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(WORD_W)
  ) u_frame_ram (
      .clk         (clk),
      .enable      (ram_enable),
      .write_enable(ram_write),
      .address     (ram_address),
      .write_data  (wq_head[0+:WORD_W]),
      .read_data   (rd_data)
  );

endmodule
