// Frame side of the unit testbenches tb_frame_out and tb_frame_queue: usher_frame_buffer
// and usher_frame_out joined as usher_demod joins them, with the descriptor, read and free
// ports brought out so that the benches watch them. The benches connect it by name (.*).
`timescale 1ns / 1ps
module tb_frame_side #(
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
    desc_valid,
    desc_ready,
    desc_channel,
    desc_page,
    desc_length,
    desc_sum_ok,
    rd_valid,
    rd_address,
    rd_data,
    write_queue_empty,
    free_valid,
    free_channel,
    free_page,
    m_frm_valid,
    m_frm_ready,
    m_frm_channel,
    m_frm_data,
    m_frm_first,
    m_frm_last,
    m_frm_sum_ok
);

  localparam CHANNEL_W = 4;
  localparam WORD_W = 16;
  localparam WORD_IDX_W = (MAXLEN > 1) ? $clog2(MAXLEN) : 1;
  localparam LEN_W = WORD_IDX_W + 1;
  localparam RAM_ADDR_W = $clog2(CHANNELS * 2 * (1 << WORD_IDX_W));

  input wire clk;
  input wire rst;
  input wire word_valid;
  input wire [CHANNEL_W-1:0] word_channel;
  input wire [LEN_W-1:0] word_index;
  input wire [WORD_W-1:0] word_data;
  input wire word_is_data;
  input wire word_is_end;
  input wire word_sum_ok;
  input wire [LEN_W-1:0] frame_len;
  input wire release_valid;
  input wire [CHANNEL_W-1:0] release_channel;
  output wire overrun;
  output wire desc_valid;
  output wire desc_ready;
  output wire [CHANNEL_W-1:0] desc_channel;
  output wire desc_page;
  output wire [LEN_W-1:0] desc_length;
  output wire desc_sum_ok;
  output wire rd_valid;
  output wire [RAM_ADDR_W-1:0] rd_address;
  output wire [WORD_W-1:0] rd_data;
  output wire write_queue_empty;
  output wire free_valid;
  output wire [CHANNEL_W-1:0] free_channel;
  output wire free_page;
  output wire m_frm_valid;
  input wire m_frm_ready;
  output wire [CHANNEL_W-1:0] m_frm_channel;
  output wire [WORD_W-1:0] m_frm_data;
  output wire m_frm_first;
  output wire m_frm_last;
  output wire m_frm_sum_ok;

  usher_frame_buffer #(
      .CHANNELS(CHANNELS),
      .MAXLEN  (MAXLEN)
  ) u_frame_buffer (
      .clk              (clk),
      .rst              (rst),
      .word_valid       (word_valid),
      .word_channel     (word_channel),
      .word_index       (word_index),
      .word_data        (word_data),
      .word_is_data     (word_is_data),
      .word_is_end      (word_is_end),
      .word_sum_ok      (word_sum_ok),
      .frame_len        (frame_len),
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
      .s_rd_address     (rd_address),
      .rd_data          (rd_data),
      .write_queue_empty(write_queue_empty),
      .free_valid       (free_valid),
      .free_channel     (free_channel),
      .free_page        (free_page)
  );

  usher_frame_out #(
      .CHANNELS(CHANNELS),
      .MAXLEN  (MAXLEN)
  ) u_frame_out (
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

endmodule
