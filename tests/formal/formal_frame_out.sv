// Formal harness of usher_frame_out: a free descriptor source that keeps the valid/ready rule
// and offers a page only while it is not out, a RAM whose words hold their own address (so
// each word on m_frm names its channel, page and index), any write-queue state, a free sink,
// the properties of the specification (Frame output) and the invariants that make them
// inductive.
module formal_frame_out #(
    parameter CHANNELS = 1,
    parameter MAXLEN   = 2
) (
    input clk,
    input rst,
    input desc_valid,
    input [3:0] desc_channel,
    input desc_page,
    input [((MAXLEN > 1) ? $clog2(MAXLEN) : 1):0] desc_length,
    input desc_sum_ok,
    input write_queue_empty,
    input m_frm_ready
);

  `include "usher_defs.vh"

  localparam WORD_IDX_W = (MAXLEN > 1) ? $clog2(MAXLEN) : 1;
  localparam LEN_W = WORD_IDX_W + 1;
  localparam PAGE_WORDS = 1 << WORD_IDX_W;
  localparam RAM_ADDR_W = $clog2(CHANNELS * 2 * PAGE_WORDS);

  formal_clock_toggle u_toggle (.clk(clk));

  wire desc_ready;
  wire [15:0] rd_data;
  wire rd_valid;
  wire [RAM_ADDR_W-1:0] rd_address;
  wire free_valid;
  wire [3:0] free_channel;
  wire free_page;
  wire m_frm_valid;
  wire [3:0] m_frm_channel;
  wire [15:0] m_frm_data;
  wire m_frm_first;
  wire m_frm_last;
  wire m_frm_sum_ok;

  usher_frame_out #(
      .CHANNELS(CHANNELS),
      .MAXLEN  (MAXLEN)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .s_desc_valid     (desc_valid),
      .s_desc_ready     (desc_ready),
      .s_desc_channel   (desc_channel),
      .s_desc_page      (desc_page),
      .s_desc_length    (desc_length),
      .s_desc_sum_ok    (desc_sum_ok),
      .m_rd_valid       (rd_valid),
      .m_rd_address     (rd_address),
      .rd_data          (rd_data),
      .write_queue_empty(write_queue_empty),
      .free_valid       (free_valid),
      .free_channel     (free_channel),
      .free_page        (free_page),
      .m_frm_valid      (m_frm_valid),
      .m_frm_ready      (m_frm_ready),
      .m_frm_channel    (m_frm_channel),
      .m_frm_data       (m_frm_data),
      .m_frm_first      (m_frm_first),
      .m_frm_last       (m_frm_last),
      .m_frm_sum_ok     (m_frm_sum_ok)
  );

  // RAM: read data one cycle after the read, the word's own address
  reg [RAM_ADDR_W-1:0] rd_address_reg;
  always @(posedge clk) begin
    if (rd_valid) rd_address_reg <= rd_address;
  end
  assign rd_data = {{(16 - RAM_ADDR_W) {1'b0}}, rd_address_reg};

  // Reference: length and sum_ok of each page out (descriptor taken, page not yet freed)
  localparam PAGES = 2 * CHANNELS;
  localparam PAGE_INDEX_W = $clog2(PAGES);
  reg [PAGES-1:0] page_out_reg;
  reg [LEN_W-1:0] page_length_reg[0:PAGES-1];
  reg [PAGES-1:0] page_sum_ok_reg;
  wire desc_take = desc_valid && desc_ready;
  wire frm_take = m_frm_valid && m_frm_ready;
  wire [PAGE_INDEX_W-1:0] desc_page_index = desc_channel * 2 + desc_page;
  wire [RAM_ADDR_W-1:0] word_address = m_frm_data[RAM_ADDR_W-1:0];
  wire [PAGE_INDEX_W-1:0] word_page_index = word_address[RAM_ADDR_W-1-:PAGE_INDEX_W];
  wire [WORD_IDX_W-1:0] word_index = word_address[WORD_IDX_W-1:0];
  wire [LEN_W-1:0] word_length = page_length_reg[word_page_index];
  wire [PAGE_INDEX_W-1:0] free_page_index = free_channel * 2 + free_page;
  integer page_index;

  always @(posedge clk) begin
    for (page_index = 0; page_index < PAGES; page_index = page_index + 1) begin
      if (rst) begin
        page_out_reg[page_index] <= 1'b0;
      end else if (desc_take && desc_page_index == page_index) begin
        page_out_reg[page_index] <= 1'b1;
        page_length_reg[page_index] <= desc_length;
        page_sum_ok_reg[page_index] <= desc_sum_ok;
      end else if (free_valid && free_page_index == page_index) begin
        page_out_reg[page_index] <= 1'b0;
      end
    end
  end

  reg in_frame_reg;
  reg [PAGE_INDEX_W-1:0] frame_page_reg;
  reg [LEN_W-1:0] out_count_reg;
  reg ready_prev_reg;

  always @(posedge clk) begin
    if (rst) begin
      in_frame_reg   <= 1'b0;
      out_count_reg  <= 0;
      ready_prev_reg <= 1'b0;
    end else begin
      ready_prev_reg <= m_frm_ready;
      if (frm_take) begin
        in_frame_reg   <= !m_frm_last;
        out_count_reg  <= m_frm_last ? 0 : out_count_reg + 1;
        frame_page_reg <= word_page_index;
      end
    end
  end

  reg reset_done;
  initial reset_done = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_done <= 1'b1;
  end

  reg desc_wait_reg;
  reg [4+1+LEN_W+1-1:0] desc_prev_reg;
  always @(posedge clk) begin
    desc_wait_reg <= !rst && desc_valid && !desc_ready;
    desc_prev_reg <= {desc_channel, desc_page, desc_length, desc_sum_ok};
  end

  // Environment: the descriptor FIFO's valid/ready rule and legal descriptors
  always @* begin
    if (!reset_done) assume (rst);
    if (desc_valid) begin
      assume (desc_channel < CHANNELS && desc_length >= 1 && desc_length <= MAXLEN);
      assume (!page_out_reg[desc_page_index]);
    end
    if (desc_wait_reg) begin
      assume (desc_valid && ({desc_channel, desc_page, desc_length, desc_sum_ok} == desc_prev_reg));
    end
  end

  wire check = reset_done && !rst;

  fo_word_of_a_page_out :
  assert property (@(posedge clk) !check || !m_frm_valid || page_out_reg[word_page_index]);
  fo_first_once :
  assert property (@(posedge clk)
      !check || !m_frm_valid || ((m_frm_first == (word_index == 0)) && (m_frm_first == !in_frame_reg)));
  fo_frame_length :
  assert property (@(posedge clk)
      !check || !m_frm_valid || (m_frm_last == (word_index + 1 == word_length)));
  fo_frame_contiguous :
  assert property (@(posedge clk)
      !check || !(m_frm_valid && in_frame_reg) ||
      ((word_page_index == frame_page_reg) && (word_index == out_count_reg)));
  fo_frame_channel :
  assert property (@(posedge clk)
      !check || !m_frm_valid || (m_frm_channel == (word_page_index >> 1)));
  fo_sum_ok_on_last_only :
  assert property (@(posedge clk)
      !check || !m_frm_valid || (m_frm_sum_ok == (m_frm_last && page_sum_ok_reg[word_page_index])));
  fo_no_gap_while_ready :
  assert property (@(posedge clk) !check || !(in_frame_reg && ready_prev_reg) || m_frm_valid);
  fo_page_freed_after_last :
  assert property (@(posedge clk)
      !check || (free_valid == (frm_take && m_frm_last)) &&
      (!free_valid || (free_page_index == word_page_index)));

  // Invariants that tie the read stage, the read in flight, the prefetch FIFO, the output
  // register and the reference together. Each is asserted (proved), never assumed; with
  // them the property set is inductive, so k-induction closes it at several channels
  // (frame_out_channels.sby). The words read and not yet taken form a stream: output
  // register, prefetch entries from the head, then the read in flight. The prefetch FIFO's
  // depth and entry layout are those of usher_frame_out.
  localparam PF_DEPTH = 3;
  localparam PF_LEVEL_W = 2;
  localparam PF_PTR_W = 2;
  localparam PF_FLAGS_W = 3;
  localparam PF_W = 16 + 4 + 1 + PF_FLAGS_W;
  localparam PF_DATA_LSB = PF_W - 16;
  localparam SLOTS = PF_DEPTH + 2;
  localparam SLOT_OUT = 0;
  localparam SLOT_PENDING = SLOTS - 1;

  wire [PF_PTR_W-1:0] pf_read_ptr = dut.u_prefetch_fifo.read_ptr_reg;
  wire [PF_PTR_W-1:0] pf_write_ptr = dut.u_prefetch_fifo.write_ptr_reg;
  wire [PF_LEVEL_W-1:0] pf_level = dut.u_prefetch_fifo.level_reg;
  wire [PF_DEPTH*PF_W-1:0] pf_entries = dut.u_prefetch_fifo.entries;
  wire read_pending = dut.read_pending_reg;
  wire rd_active = dut.rd_active_reg;
  wire [LEN_W-1:0] rd_index = dut.rd_index_reg;
  wire [3:0] rd_channel = dut.rd_channel_reg;
  wire [PAGE_INDEX_W-1:0] rd_page_index = rd_channel * 2 + dut.rd_page_reg;

  reg slot_valid[0:SLOTS-1];
  reg [RAM_ADDR_W-1:0] slot_address[0:SLOTS-1];
  reg [3:0] slot_channel[0:SLOTS-1];
  reg slot_page[0:SLOTS-1];
  reg slot_first[0:SLOTS-1];
  reg slot_last[0:SLOTS-1];
  reg slot_sum_ok[0:SLOTS-1];
  reg [PF_W-1:0] pf_entry;
  reg [PF_PTR_W:0] pf_slot;
  integer slot_index;

  always @* begin
    slot_valid[SLOT_OUT] = m_frm_valid;
    slot_address[SLOT_OUT] = m_frm_data[RAM_ADDR_W-1:0];
    slot_channel[SLOT_OUT] = m_frm_channel;
    slot_page[SLOT_OUT] = free_page;
    slot_first[SLOT_OUT] = m_frm_first;
    slot_last[SLOT_OUT] = m_frm_last;
    slot_sum_ok[SLOT_OUT] = m_frm_sum_ok;
    for (slot_index = 0; slot_index < PF_DEPTH; slot_index = slot_index + 1) begin
      pf_slot = pf_read_ptr + slot_index;
      if (pf_slot >= PF_DEPTH) pf_slot = pf_slot - PF_DEPTH;
      pf_entry = pf_entries[pf_slot*PF_W+:PF_W];
      slot_valid[1+slot_index] = slot_index < pf_level;
      slot_address[1+slot_index] = pf_entry[PF_DATA_LSB+:RAM_ADDR_W];
      slot_channel[1+slot_index] = pf_entry[PF_FLAGS_W+1+:4];
      slot_page[1+slot_index] = pf_entry[PF_FLAGS_W];
      slot_first[1+slot_index] = pf_entry[2];
      slot_last[1+slot_index] = pf_entry[1];
      slot_sum_ok[1+slot_index] = pf_entry[0];
    end
    slot_valid[SLOT_PENDING] = read_pending;
    slot_address[SLOT_PENDING] = rd_address_reg;
    slot_channel[SLOT_PENDING] = dut.pend_channel_reg;
    slot_page[SLOT_PENDING] = dut.pend_page_reg;
    slot_first[SLOT_PENDING] = dut.pend_first_reg;
    slot_last[SLOT_PENDING] = dut.pend_last_reg;
    slot_sum_ok[SLOT_PENDING] = dut.pend_sum_ok_reg;
  end

  // Every word of the stream belongs to a page out and carries its framing flags; the
  // words follow each other in frame order; a page whose last word is in the stream
  // appears nowhere after it; the read stage continues the stream's last frame or starts
  // a new one.
  reg stream_ok;
  reg stream_seen;
  reg [PAGE_INDEX_W-1:0] prev_page_index;
  reg [WORD_IDX_W-1:0] prev_index;
  reg prev_last;
  reg [PAGES-1:0] closed_pages;
  reg [PAGE_INDEX_W-1:0] this_page_index;
  reg [WORD_IDX_W-1:0] this_index;
  reg [LEN_W-1:0] this_length;

  always @* begin
    stream_ok = 1'b1;
    for (page_index = 0; page_index < PAGES; page_index = page_index + 1) begin
      if (page_out_reg[page_index] &&
          ((page_length_reg[page_index] < 1) || (page_length_reg[page_index] > MAXLEN))) begin
        stream_ok = 1'b0;
      end
    end
    stream_seen = 1'b0;
    prev_page_index = 0;
    prev_index = 0;
    prev_last = 1'b0;
    closed_pages = 0;
    for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin
      this_page_index = slot_address[slot_index][RAM_ADDR_W-1-:PAGE_INDEX_W];
      this_index = slot_address[slot_index][WORD_IDX_W-1:0];
      this_length = page_length_reg[this_page_index];
      if (slot_valid[slot_index]) begin
        if ((slot_channel[slot_index] >= CHANNELS) ||
            (slot_channel[slot_index] * 2 + slot_page[slot_index] != this_page_index) ||
            !page_out_reg[this_page_index] || (this_index >= this_length) ||
            (slot_first[slot_index] != (this_index == 0)) ||
            (slot_last[slot_index] != (this_index + 1 == this_length)) ||
            (slot_sum_ok[slot_index] !=
             (slot_last[slot_index] && page_sum_ok_reg[this_page_index])) ||
            closed_pages[this_page_index]) begin
          stream_ok = 1'b0;
        end
        if (!stream_seen && (slot_first[slot_index] != !in_frame_reg)) stream_ok = 1'b0;
        if (stream_seen && !prev_last &&
            ((this_page_index != prev_page_index) || (this_index != prev_index + 1))) begin
          stream_ok = 1'b0;
        end
        if (stream_seen && prev_last && (this_index != 0)) stream_ok = 1'b0;
        if (slot_last[slot_index]) closed_pages[this_page_index] = 1'b1;
        stream_seen = 1'b1;
        prev_page_index = this_page_index;
        prev_index = this_index;
        prev_last = slot_last[slot_index];
      end
    end
    if (rd_active) begin
      if ((rd_channel >= CHANNELS) || !page_out_reg[rd_page_index] ||
          (dut.rd_length_reg != page_length_reg[rd_page_index]) ||
          (dut.rd_sum_ok_reg != page_sum_ok_reg[rd_page_index]) ||
          (rd_index >= dut.rd_length_reg) || closed_pages[rd_page_index]) begin
        stream_ok = 1'b0;
      end
      if (stream_seen && !prev_last &&
          ((rd_page_index != prev_page_index) || (rd_index != prev_index + 1))) begin
        stream_ok = 1'b0;
      end
      if ((!stream_seen || prev_last) && (rd_index != 0)) stream_ok = 1'b0;
    end else if (stream_seen && !prev_last) begin
      stream_ok = 1'b0;
    end
  end

  // Inside a frame the output register holds the frame's next word; the words behind it
  // are read early enough that the sink never waits for one (the prefetch lead).
  wire [PAGE_INDEX_W-1:0] out_page_index = word_page_index;
  wire pf_head_last = slot_last[1];

  fo_inv_prefetch_fifo_state :
  assert property (@(posedge clk)
      !check || (pf_level <= PF_DEPTH) && (pf_read_ptr < PF_DEPTH) &&
      (pf_write_ptr == ((pf_read_ptr + pf_level) % PF_DEPTH)) &&
      (dut.u_prefetch_fifo.s_ready_reg == (pf_level != PF_DEPTH)) &&
      (dut.u_prefetch_fifo.m_valid_reg == (pf_level != 0)) &&
      (pf_level + read_pending <= PF_DEPTH));
  fo_inv_stream :
  assert property (@(posedge clk) !check || stream_ok);
  fo_inv_in_frame :
  assert property (@(posedge clk) !check || (in_frame_reg ?
      (m_frm_valid && (frame_page_reg == out_page_index) && (out_count_reg == word_index)) :
      (out_count_reg == 0)));
  fo_inv_prefetch_lead :
  assert property (@(posedge clk) !check ||
      (!m_frm_valid || m_frm_last || (pf_level >= 1)) &&
      (!m_frm_valid || (word_index + 2 >= word_length) || (pf_level + read_pending >= 2)) &&
      (m_frm_valid || (pf_level <= 1)) &&
      (m_frm_valid || (pf_level == 0) || pf_head_last || read_pending));

endmodule
