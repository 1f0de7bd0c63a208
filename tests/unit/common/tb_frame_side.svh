// Bench parts of tb_frame_out and tb_frame_queue, included after CHANNELS and MAXLEN (it
// brings tb_report.svh): the signals of tb_frame_side, the word port driven as P9 drives it,
// the m_frm sink, and the reference of the page rules and expected frames (specification,
// Frame buffer and output). The module declares BENCH_NAME and clk, counts cycle_count
// (rising edges) and provides random_bits(unused), its random source.

localparam CHANNEL_W = 4;
localparam WORD_W = 16;
localparam WORD_IDX_W = (MAXLEN > 1) ? $clog2(MAXLEN) : 1;
localparam LEN_W = WORD_IDX_W + 1;
localparam PAGE_WORDS = 1 << WORD_IDX_W;
localparam RAM_DEPTH = CHANNELS * 2 * PAGE_WORDS;
localparam RAM_ADDR_W = $clog2(RAM_DEPTH);
localparam PAGES = CHANNELS * 2;
localparam WQ_DEPTH = (CHANNELS > 2) ? CHANNELS : 2;
localparam OVERRUN_WINDOW = 2;
localparam WORD_QUEUE = 65536;
localparam OVERRUN_QUEUE = 256;

localparam PAGE_FREE = 0;
localparam PAGE_FILL = 1;
localparam PAGE_FULL = 2;
localparam MAX_REPORTS = 30;

integer error_count;
integer cycle_count;
reg [8*24-1:0] phase_name;

`include "tb_report.svh"

// One failed check with two values, in the present phase
task automatic fail(input string what, input integer value_a, input integer value_b);
  report_phase_failure(what, value_a, value_b, phase_name, cycle_count);
endtask

reg rst;
reg word_valid;
reg [CHANNEL_W-1:0] word_channel;
reg [LEN_W-1:0] word_index;
reg [WORD_W-1:0] word_data;
reg word_is_data;
reg word_is_end;
reg word_sum_ok;
reg [LEN_W-1:0] frame_len;
reg release_valid;
reg [CHANNEL_W-1:0] release_channel;
wire overrun;
wire desc_valid;
wire desc_ready;
wire [CHANNEL_W-1:0] desc_channel;
wire desc_page;
wire [LEN_W-1:0] desc_length;
wire desc_sum_ok;
wire rd_valid;
wire [RAM_ADDR_W-1:0] rd_address;
wire [WORD_W-1:0] rd_data;
wire write_queue_empty;
wire free_valid;
wire [CHANNEL_W-1:0] free_channel;
wire free_page;
wire m_frm_valid;
reg m_frm_ready;
wire [CHANNEL_W-1:0] m_frm_channel;
wire [WORD_W-1:0] m_frm_data;
wire m_frm_first;
wire m_frm_last;
wire m_frm_sum_ok;

// Reference of the page rules: page states, the FILL page and drop state per channel
integer ref_page_state[0:PAGES-1];
integer ref_fill_page[0:CHANNELS-1];
reg ref_drop[0:CHANNELS-1];
reg [WORD_W-1:0] ref_page_data[0:RAM_DEPTH-1];
// Expected m_frm words in completion order, and the cycles of the expected overrun pulses
reg [CHANNEL_W-1:0] wq_channel[0:WORD_QUEUE-1];
reg [WORD_W-1:0] wq_data[0:WORD_QUEUE-1];
reg wq_page[0:WORD_QUEUE-1];
reg wq_first[0:WORD_QUEUE-1];
reg wq_last[0:WORD_QUEUE-1];
reg wq_sum_ok[0:WORD_QUEUE-1];
integer wq_head, wq_tail;
integer oq_cycle[0:OVERRUN_QUEUE-1];
integer oq_head, oq_tail;
integer frames_committed, frames_dropped, frames_delivered, words_delivered;
// The m_frm sink: ready with probability ready_permille / 1000 in a cycle; a refusal
// starts a stall of up to max_stall_run - 1 more cycles (none with max_stall_run 0)
integer ready_permille;
integer stall_run;
integer max_stall_run;

// A random draw in 0 .. range - 1
function automatic integer draw(input integer range);
  begin
    draw = $unsigned(random_bits(0)) % range;
  end
endfunction

function automatic integer page_slot(input integer channel, input integer page);
  begin
    page_slot = channel * 2 + page;
  end
endfunction

function automatic integer word_slot(input integer channel, input integer page,
                                     input integer index);
  begin
    word_slot = (channel * 2 + page) * PAGE_WORDS + index;
  end
endfunction

// The page a frame starting now takes: the lowest FREE page of its channel, or -1
function automatic integer free_page_of(input integer channel);
  begin
    if (ref_page_state[page_slot(channel, 0)] == PAGE_FREE) free_page_of = 0;
    else if (ref_page_state[page_slot(channel, 1)] == PAGE_FREE) free_page_of = 1;
    else free_page_of = -1;
  end
endfunction

task automatic reference_pages_reset;
  integer index;
  begin
    for (index = 0; index < PAGES; index = index + 1) ref_page_state[index] = PAGE_FREE;
    for (index = 0; index < CHANNELS; index = index + 1) begin
      ref_fill_page[index] = -1;
      ref_drop[index] = 1'b0;
    end
    wq_head = 0;
    wq_tail = 0;
    oq_head = 0;
    oq_tail = 0;
  end
endtask

task automatic clear_frame_counts;
  begin
    frames_committed = 0;
    frames_dropped   = 0;
    frames_delivered = 0;
    words_delivered  = 0;
  end
endtask

// Data word 0 of a kept frame takes `page` of its channel
task automatic expect_page_taken(input integer channel, input integer page,
                                 input [WORD_W-1:0] data);
  begin
    ref_drop[channel] = 1'b0;
    ref_page_state[page_slot(channel, page)] = PAGE_FILL;
    ref_fill_page[channel] = page;
    ref_page_data[word_slot(channel, page, 0)] = data;
  end
endtask

// A frame dropped whole: its channel drops until the frame's end, one overrun pulse due
task automatic expect_drop(input integer channel);
  begin
    ref_drop[channel] = 1'b1;
    frames_dropped = frames_dropped + 1;
    oq_cycle[oq_tail%OVERRUN_QUEUE] = cycle_count;
    oq_tail = oq_tail + 1;
  end
endtask

// The end word of a kept frame: its page becomes FULL and its words are due on m_frm
task automatic expect_frame(input integer channel, input integer page, input integer length,
                            input sum_ok);
  integer word;
  begin
    ref_page_state[page_slot(channel, page)] = PAGE_FULL;
    ref_fill_page[channel] = -1;
    for (word = 0; word < length; word = word + 1) begin
      wq_channel[wq_tail%WORD_QUEUE] = channel;
      wq_data[wq_tail%WORD_QUEUE] = ref_page_data[word_slot(channel, page, word)];
      wq_page[wq_tail%WORD_QUEUE] = page;
      wq_first[wq_tail%WORD_QUEUE] = (word == 0);
      wq_last[wq_tail%WORD_QUEUE] = (word == length - 1);
      wq_sum_ok[wq_tail%WORD_QUEUE] = (word == length - 1) && sum_ok;
      wq_tail = wq_tail + 1;
    end
    if (wq_tail - wq_head > WORD_QUEUE) fatal_failure("bench queue overflow");
    frames_committed = frames_committed + 1;
  end
endtask

// Word port in reset: nothing driven
task automatic word_port_reset;
  begin
    rst = 1'b1;
    word_valid = 1'b0;
    word_channel = 0;
    word_index = 0;
    word_data = 0;
    word_is_data = 1'b0;
    word_is_end = 1'b0;
    word_sum_ok = 1'b0;
    frame_len = 1;
    release_valid = 1'b0;
    release_channel = 0;
  end
endtask

// Word `index` of a frame of `length` data words; index length + 1 is its end word
task automatic drive_word(input integer channel, input integer index, input integer length,
                          input [WORD_W-1:0] data, input sum_ok);
  begin
    word_valid = 1'b1;
    word_channel = channel;
    word_index = index;
    word_data = data;
    word_is_data = index < length;
    word_is_end = index == length + 1;
    word_sum_ok = word_is_end ? sum_ok : draw(2);
    frame_len = length;
  end
endtask

// Idle port values are arbitrary
task automatic drive_idle_word;
  begin
    word_channel = draw(16);
    word_index = draw(1 << LEN_W);
    word_data = random_bits(0);
    word_is_data = draw(2);
    word_is_end = draw(2);
    word_sum_ok = draw(2);
    frame_len = draw(1 << LEN_W);
  end
endtask

task automatic sink_always_ready;
  begin
    ready_permille = 1000;
    stall_run = 0;
    max_stall_run = 0;
  end
endtask

// The sink's ready for the coming cycle
task automatic drive_sink_ready;
  begin
    if (stall_run > 0) begin
      m_frm_ready = 1'b0;
      stall_run   = stall_run - 1;
    end else if (draw(1000) < ready_permille) begin
      m_frm_ready = 1'b1;
    end else begin
      m_frm_ready = 1'b0;
      if (max_stall_run > 0) stall_run = draw(max_stall_run);
    end
  end
endtask

// A word taken on m_frm against the next expected word; last_word and slot (the page
// slot) tell the bench that a frame's last word left
task automatic take_frm_word(output reg last_word, output integer slot);
  integer index;
  begin
    last_word = 1'b0;
    slot = -1;
    if (wq_head == wq_tail) begin
      fail("word on m_frm with no frame committed", m_frm_channel, m_frm_data);
    end else begin
      index = wq_head % WORD_QUEUE;
      if (m_frm_channel !== wq_channel[index])
        fail("m_frm_channel differs", m_frm_channel, wq_channel[index]);
      if (m_frm_data !== wq_data[index]) fail("m_frm_data differs", m_frm_data, wq_data[index]);
      if (m_frm_first !== wq_first[index])
        fail("m_frm_first differs", m_frm_first, wq_first[index]);
      if (m_frm_last !== wq_last[index]) fail("m_frm_last differs", m_frm_last, wq_last[index]);
      if (m_frm_sum_ok !== wq_sum_ok[index])
        fail("m_frm_sum_ok differs", m_frm_sum_ok, wq_sum_ok[index]);
      if (wq_last[index]) begin
        last_word = 1'b1;
        slot = page_slot(wq_channel[index], wq_page[index]);
        frames_delivered = frames_delivered + 1;
      end
      wq_head = wq_head + 1;
      words_delivered = words_delivered + 1;
    end
  end
endtask

task automatic finish_frame_test(input integer seed);
  begin
    finish_test($sformatf(
                "CHANNELS=%0d MAXLEN=%0d seed %0d (%0d cycles)", CHANNELS, MAXLEN, seed, cycle_count
                ));
  end
endtask

// One overrun pulse per dropped frame, within OVERRUN_WINDOW cycles of the drop
task automatic check_overrun_pulses;
  begin
    if (overrun === 1'b1) begin
      if (oq_head == oq_tail) fail("overrun without a dropped frame", 0, 0);
      else oq_head = oq_head + 1;
    end
    if (oq_head != oq_tail && cycle_count - oq_cycle[oq_head%OVERRUN_QUEUE] > OVERRUN_WINDOW) begin
      fail("dropped frame without an overrun pulse", oq_cycle[oq_head%OVERRUN_QUEUE], 0);
      oq_head = oq_head + 1;
    end
  end
endtask
