// Invariants of usher_frame_buffer (specification section 7), bound into every instance:
// legal page states, descriptor FIFO and write queue that never overflow, a read that
// always wins the RAM port and never sees a queued word, no write to a FULL page, no frame
// started over a page in FILL, frames dropped whole (no page, or a word that found the
// write queue full), a page freed in a cycle open to a frame starting in that cycle, and
// committed pages kept until freed.
module usher_frame_buffer_checker #(
    parameter CHANNELS = 8,
    parameter MAXLEN   = 256
) (
    input clk,
    input rst,
    input word_valid,
    input [3:0] word_channel,
    input [((MAXLEN > 1) ? $clog2(MAXLEN) : 1):0] word_index,
    input word_is_data,
    input word_is_end,
    input release_valid,
    input [3:0] release_channel,
    input free_valid,
    input [3:0] free_channel,
    input free_page,
    input s_rd_valid,
    input [$clog2(CHANNELS*2*(1 << ((MAXLEN > 1) ? $clog2(MAXLEN) : 1)))-1:0] s_rd_address,
    input write_queue_empty,
    input overrun,
    input m_desc_valid,
    input m_desc_ready,
    input [3:0] m_desc_channel,
    input m_desc_page,
    input [((MAXLEN > 1) ? $clog2(MAXLEN) : 1):0] m_desc_length,
    input m_desc_sum_ok,
    input [CHANNELS*4-1:0] page_state,
    input [$clog2(2*CHANNELS+1)-1:0] desc_count,
    input desc_push,
    input desc_push_ready,
    input word_write,
    input [$clog2(CHANNELS*2*(1 << ((MAXLEN > 1) ? $clog2(MAXLEN) : 1)))-1:0] write_address,
    input wq_push_ready,
    input ram_write,
    input [$clog2(CHANNELS*2*(1 << ((MAXLEN > 1) ? $clog2(MAXLEN) : 1)))-1:0] ram_address
);

  localparam WORD_IDX_W = (MAXLEN > 1) ? $clog2(MAXLEN) : 1;
  localparam RAM_ADDR_W = $clog2(CHANNELS * 2 * (1 << WORD_IDX_W));
  localparam PAGES = 2 * CHANNELS;
  localparam WQ_DEPTH = (CHANNELS > 2) ? CHANNELS : 2;
  localparam [1:0] PAGE_FREE = 2'd0;
  localparam [1:0] PAGE_FILL = 2'd1;
  localparam [1:0] PAGE_FULL = 2'd2;

  function automatic [1:0] state_of(input [CHANNELS*4-1:0] states, input integer channel,
                                    input integer page);
    begin
      state_of = states[channel*4+page*2+:2];
    end
  endfunction

  reg [CHANNELS*4-1:0] page_state_before;
  reg free_before;
  reg [3:0] free_channel_before;
  reg free_page_before;
  reg history_valid;
  integer channel;
  integer page;
  integer full_pages;
  integer write_channel;
  integer write_page;

  always @(posedge clk) begin
    if (rst) begin
      history_valid <= 1'b0;
    end else begin
      full_pages = 0;
      for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
        for (page = 0; page < 2; page = page + 1) begin
          assert (state_of(page_state, channel, page) != 2'd3)
          else $error("FBCHK_PAGE_STATE: channel %0d page %0d in an illegal state", channel, page);
          if (state_of(page_state, channel, page) == PAGE_FULL) full_pages = full_pages + 1;
          // A committed page stays FULL until frame out frees it; a frame that starts in
          // the cycle of the free may take it at once (FULL to FILL)
          if (history_valid && state_of(page_state_before, channel, page) == PAGE_FULL) begin
            assert (state_of(
                page_state, channel, page
            ) == PAGE_FULL || (free_before && free_channel_before == channel &&
                               free_page_before == page && state_of(
                page_state, channel, page
            ) != PAGE_FULL))
            else
              $error(
                  "FBCHK_FULL_KEPT: channel %0d page %0d left FULL without a free", channel, page
              );
          end
        end
        assert (!(state_of(
            page_state, channel, 0
        ) == PAGE_FILL && state_of(
            page_state, channel, 1
        ) == PAGE_FILL))
        else $error("FBCHK_PAGE_STATE: channel %0d has two pages in FILL", channel);
      end
      // One descriptor per FULL page: the FIFO of 2 x CHANNELS entries cannot overflow
      assert (desc_count <= PAGES)
      else $error("FBCHK_DESC_OVERFLOW: %0d descriptors in a FIFO of %0d", desc_count, PAGES);
      assert (desc_count <= full_pages)
      else
        $error("FBCHK_DESC_OVERFLOW: %0d descriptors for %0d FULL pages", desc_count, full_pages);
      // A frame's first word never starts over a page in FILL (release first)
      if (word_valid && word_is_data && word_index == 0 && word_channel < CHANNELS &&
          !(release_valid && release_channel == word_channel)) begin
        assert (state_of(
            page_state, word_channel, 0
        ) != PAGE_FILL && state_of(
            page_state, word_channel, 1
        ) != PAGE_FILL)
        else
          $error("FBCHK_FILL_TAKEN: channel %0d starts a frame over a page in FILL", word_channel);
      end
      // No write to a FULL page: neither when a word is queued (unless frame out frees
      // that page in the same cycle) nor when it is written
      if (word_write) begin
        write_channel = write_address >> (WORD_IDX_W + 1);
        write_page = write_address[WORD_IDX_W];
        assert (write_channel < CHANNELS && (state_of(
            page_state, write_channel, write_page
        ) != PAGE_FULL || (free_valid && free_channel == write_channel && free_page == write_page)))
        else
          $error(
              "FBCHK_FILL_TAKEN: word queued for committed page %0d of channel %0d",
              write_page,
              write_channel
          );
      end
      if (ram_write) begin
        write_channel = ram_address >> (WORD_IDX_W + 1);
        write_page = ram_address[WORD_IDX_W];
        assert (write_channel < CHANNELS && state_of(
            page_state, write_channel, write_page
        ) != PAGE_FULL)
        else
          $error(
              "FBCHK_FILL_TAKEN: write into committed page %0d of channel %0d",
              write_page,
              write_channel
          );
      end
      if (free_valid) begin
        assert (free_channel < CHANNELS && state_of(
            page_state, free_channel, free_page
        ) == PAGE_FULL)
        else
          $error(
              "FBCHK_FULL_KEPT: free of channel %0d page %0d that is not FULL",
              free_channel,
              free_page
          );
      end
      history_valid <= 1'b1;
    end
    page_state_before <= page_state;
    free_before <= free_valid;
    free_channel_before <= free_channel;
    free_page_before <= free_page;
  end

  property desc_held;
    @(posedge clk) disable iff (rst) m_desc_valid && !m_desc_ready |=> m_desc_valid && $stable(
        {m_desc_channel, m_desc_page, m_desc_length, m_desc_sum_ok}
    );
  endproperty
  assert property (desc_held)
  else $error("FBCHK_DESC_HELD: descriptor dropped or changed before it was taken");

  // Key control properties of the write queue and the RAM port, each one clocked
  // expression: in operation no word to be queued meets a full write queue (the
  // specification's bound; the design would drop its frame), the descriptor FIFO is never
  // pushed while full, and a read always wins the port. A word is to be queued when it is
  // data word 0 and a page is open to it, or a later data word of a frame that holds a
  // page and is not being dropped.
  reg [CHANNELS-1:0] dropping;
  wire word_in_range = word_channel < CHANNELS;
  wire [1:0] word_state0 = word_in_range ? state_of(page_state, word_channel, 0) : PAGE_FREE;
  wire [1:0] word_state1 = word_in_range ? state_of(page_state, word_channel, 1) : PAGE_FREE;
  wire word_free_here = free_valid && free_channel == word_channel;
  wire word_page_open = word_state0 != PAGE_FULL || (word_free_here && !free_page) ||
      word_state1 != PAGE_FULL || (word_free_here && free_page);
  wire word_has_fill = word_state0 == PAGE_FILL || word_state1 == PAGE_FILL;
  wire word_to_queue = word_valid && word_is_data && word_in_range && (word_index == 0 ?
      word_page_open : !dropping[word_channel] && word_has_fill);

  property write_queue_no_overflow;
    @(posedge clk) disable iff (rst) word_to_queue |-> wq_push_ready;
  endproperty
  assert property (write_queue_no_overflow)
  else $error("FBCHK_WQ_OVERFLOW: a word to be queued arrived with the write queue full");

  property desc_no_overflow;
    @(posedge clk) disable iff (rst) desc_push |-> desc_push_ready;
  endproperty
  assert property (desc_no_overflow)
  else $error("FBCHK_DESC_OVERFLOW: a descriptor arrived with the descriptor FIFO full");

  property read_wins_port;
    @(posedge clk) disable iff (rst) !(ram_write && s_rd_valid);
  endproperty
  assert property (read_wins_port)
  else $error("FBCHK_RD_COLLISION: a queued word written in a read cycle");

  cover property (@(posedge clk) disable iff (rst) s_rd_valid && !write_queue_empty);
  cover property (@(posedge clk) disable iff (rst) overrun);
  cover property (@(posedge clk) disable iff (rst) word_write && !write_queue_empty);
  cover property (@(posedge clk) disable iff (rst)
      word_valid && word_is_data && word_index == 0 && free_valid && free_channel == word_channel);

  // Queued addresses, in order: a read never sees a word that is still queued. Frames
  // dropped whole: from a data word 0 that finds no page (both FULL and neither freed in
  // that cycle) or the write queue full, or from a later data word that finds the queue
  // full, to the frame's close (or a release), no word of the channel is queued and no
  // descriptor is pushed.
  reg [RAM_ADDR_W-1:0] queued_address[0:WQ_DEPTH-1];
  integer queued_head;
  integer queued_count;
  integer queued_index;
  reg expect_overrun;
  reg word_take;
  reg take_dropped;
  reg word_lost;
  reg page_open;
  reg has_fill;

  always @(posedge clk) begin
    if (rst) begin
      queued_head = 0;
      queued_count = 0;
      dropping = {CHANNELS{1'b0}};
      expect_overrun = 1'b0;
    end else begin
      if (s_rd_valid) begin
        for (queued_index = 0; queued_index < queued_count; queued_index = queued_index + 1) begin
          assert (queued_address[(queued_head+queued_index)%WQ_DEPTH] != s_rd_address)
          else
            $error("FBCHK_READ_QUEUED: read of address %0d while its word is queued", s_rd_address);
        end
      end
      if (ram_write && queued_count > 0) begin
        assert (ram_address == queued_address[queued_head])
        else
          $error(
              "FBCHK_WQ_ORDER: write of address %0d, %0d queued first",
              ram_address,
              queued_address[queued_head]
          );
        queued_head  = (queued_head + 1) % WQ_DEPTH;
        queued_count = queued_count - 1;
      end
      if (word_write && wq_push_ready && queued_count < WQ_DEPTH) begin
        queued_address[(queued_head+queued_count)%WQ_DEPTH] = write_address;
        queued_count = queued_count + 1;
      end

      assert (overrun == expect_overrun)
      else $error("FBCHK_DROP_WHOLE: overrun %0d, expected %0d", overrun, expect_overrun);
      expect_overrun = 1'b0;
      if (word_valid && word_channel < CHANNELS) begin
        word_take = word_is_data && word_index == 0;
        page_open = 1'b0;
        has_fill  = 1'b0;
        for (page = 0; page < 2; page = page + 1) begin
          if (state_of(
                  page_state, word_channel, page
              ) != PAGE_FULL || (free_valid && free_channel == word_channel && free_page == page))
            page_open = 1'b1;
          if (state_of(page_state, word_channel, page) == PAGE_FILL) has_fill = 1'b1;
        end
        take_dropped = word_take && (!page_open || !wq_push_ready);
        word_lost = word_is_data && !word_take && !dropping[word_channel] && has_fill &&
            !wq_push_ready;
        if (word_take) begin
          assert (word_write == !take_dropped)
          else
            $error(
                "FBCHK_DROP_WHOLE: data word 0 of channel %0d queued %0d with both pages FULL %0d",
                word_channel,
                word_write,
                take_dropped
            );
          expect_overrun = take_dropped;
          dropping[word_channel] = take_dropped;
        end else if (word_lost) begin
          assert (!word_write)
          else
            $error(
                "FBCHK_DROP_WHOLE: word %0d of channel %0d queued with the write queue full",
                word_index,
                word_channel
            );
          expect_overrun = 1'b1;
          dropping[word_channel] = 1'b1;
        end else if (dropping[word_channel]) begin
          assert (!word_write && !desc_push)
          else
            $error(
                "FBCHK_DROP_WHOLE: word %0d of a dropped frame of channel %0d queued or committed",
                word_index,
                word_channel
            );
        end
        if (word_is_end) dropping[word_channel] = 1'b0;
      end
      if (release_valid && release_channel < CHANNELS) dropping[release_channel] = 1'b0;
    end
  end

endmodule
