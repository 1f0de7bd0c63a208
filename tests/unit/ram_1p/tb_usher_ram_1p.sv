// Unit test of usher_ram_1p, behavioural array: writes, read data one cycle after the
// read, read data held across writes and idle cycles, and no effect while enable is low.
// A reference array in the bench gives the expected values.
`timescale 1ns / 1ps

module tb_usher_ram_1p;

  parameter DEPTH = 4096;
  parameter WIDTH = 16;
  parameter SEED = 1;

  localparam BENCH_NAME = "tb_usher_ram_1p";
  localparam ADDR_W = $clog2(DEPTH);
  localparam RANDOM_CYCLES = 40000;
  localparam WATCHDOG_CYCLES = RANDOM_CYCLES + 4 * DEPTH + 10000;
  localparam MAX_REPORTS = 20;

  wire clk;
  reg enable;
  reg write_enable;
  reg [ADDR_W-1:0] address;
  reg [WIDTH-1:0] write_data;
  wire [WIDTH-1:0] read_data;

  tb_clock #(.WATCHDOG_CYCLES(WATCHDOG_CYCLES)) u_clock (.clk(clk));

  usher_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk         (clk),
      .enable      (enable),
      .write_enable(write_enable),
      .address     (address),
      .write_data  (write_data),
      .read_data   (read_data)
  );

  // Reference: contents, which words have been written, and the read data the port must
  // show (known only after a read of a written word).
  reg [WIDTH-1:0] reference_memory[0:DEPTH-1];
  reg reference_written[0:DEPTH-1];
  reg [WIDTH-1:0] expected_read_data;
  reg expected_known;

  integer error_count;
  integer check_count;
  integer cycle_count;
  integer random_state;
  integer read_count;
  integer write_count;
  integer idle_count;

  `include "tb_report.svh"

  // Reference update at the clock edge, from the inputs the bench holds over the edge
  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (enable && write_enable) begin
      reference_memory[address]  <= write_data;
      reference_written[address] <= 1'b1;
    end
    if (enable && !write_enable) begin
      expected_read_data <= reference_memory[address];
      expected_known <= reference_written[address];
    end
  end

  // Every input is driven after the falling edge; the output is checked there too, so
  // each check sees exactly the edges before it.
  task automatic check_read_data;
    begin
      if (expected_known) begin
        check_count = check_count + 1;
        if (read_data !== expected_read_data)
          report_failure($sformatf(
                         "FAIL tb_usher_ram_1p: read data %h, expected %h (cycle %0d)",
                         read_data,
                         expected_read_data,
                         cycle_count
                         ));
      end
    end
  endtask

  task automatic drive(input port_enable, input port_write, input [ADDR_W-1:0] port_address,
                       input [WIDTH-1:0] port_data);
    reg [WIDTH-1:0] data_before;
    begin
      @(negedge clk);
      check_read_data();
      data_before = read_data;
      enable = port_enable;
      write_enable = port_write;
      address = port_address;
      write_data = port_data;
      if (port_enable && port_write) write_count = write_count + 1;
      else if (port_enable) read_count = read_count + 1;
      else idle_count = idle_count + 1;
      #1;
      if (read_data !== data_before)
        report_failure($sformatf(
                       "FAIL tb_usher_ram_1p: read data followed the inputs between edges (cycle %0d)",
                       cycle_count
                       ));
    end
  endtask

  task automatic write_word(input [ADDR_W-1:0] word_address, input [WIDTH-1:0] data);
    drive(1'b1, 1'b1, word_address, data);
  endtask

  task automatic read_word(input [ADDR_W-1:0] word_address);
    drive(1'b1, 1'b0, word_address, {WIDTH{1'b0}});
  endtask

  task automatic idle_cycle(input port_write, input [ADDR_W-1:0] word_address,
                            input [WIDTH-1:0] data);
    drive(1'b0, port_write, word_address, data);
  endtask

  function automatic [WIDTH-1:0] random_word(input integer dummy);
    integer part;
    reg [WIDTH-1:0] word;
    begin
      word = 0;
      for (part = 0; part < WIDTH; part = part + 16) begin
        word = (word << 16) ^ $unsigned($random(random_state));
      end
      random_word = word;
    end
  endfunction

  function automatic [ADDR_W-1:0] random_address(input integer dummy);
    integer draw;
    begin
      draw = $unsigned($random(random_state)) % 8;
      // A few hot words give many read-after-write pairs; the edges of the array are
      // drawn on purpose.
      if (draw == 0) random_address = 0;
      else if (draw == 1) random_address = DEPTH - 1;
      else if (draw < 5)
        random_address = $unsigned($random(random_state)) % ((DEPTH < 8) ? DEPTH : 8);
      else random_address = $unsigned($random(random_state)) % DEPTH;
    end
  endfunction

  integer word_index;
  integer bit_index;
  integer cycle_index;
  integer draw;
  reg [ADDR_W-1:0] hold_address;
  reg [ADDR_W-1:0] draw_address;
  reg [WIDTH-1:0] draw_data;
  reg draw_write;

  initial begin
    error_count = 0;
    check_count = 0;
    cycle_count = 0;
    read_count = 0;
    write_count = 0;
    idle_count = 0;
    random_state = SEED;
    expected_known = 1'b0;
    for (word_index = 0; word_index < DEPTH; word_index = word_index + 1) begin
      reference_written[word_index] = 1'b0;
    end
    enable = 1'b0;
    write_enable = 1'b0;
    address = 0;
    write_data = 0;
    repeat (2) @(posedge clk);

    // Fill every word with its address pattern, read it all back
    for (word_index = 0; word_index < DEPTH; word_index = word_index + 1) begin
      write_word(word_index[ADDR_W-1:0], {(WIDTH / 8 + 1) {8'hA5 ^ word_index[7:0]}});
    end
    for (word_index = 0; word_index < DEPTH; word_index = word_index + 1) begin
      read_word(word_index[ADDR_W-1:0]);
    end

    // Walking ones and zeros through one word
    for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
      write_word(1, {{(WIDTH - 1) {1'b0}}, 1'b1} << bit_index);
      read_word(1);
      write_word(1, ~({{(WIDTH - 1) {1'b0}}, 1'b1} << bit_index));
      read_word(1);
    end

    // Latency exactly one: the data of a read is not on the port before its edge and is
    // there right after it (the drive task also checks that the port never follows the
    // inputs between edges)
    write_word(0, {WIDTH{1'b0}});
    write_word(DEPTH - 1, {WIDTH{1'b1}});
    read_word(DEPTH - 1);
    read_word(0);
    #1;
    if (read_data !== {WIDTH{1'b1}}) begin
      error_count = error_count + 1;
      $display("FAIL tb_usher_ram_1p: read data changed before the clock edge of the read");
    end
    @(posedge clk);
    #1;
    if (read_data !== {WIDTH{1'b0}}) begin
      error_count = error_count + 1;
      $display("FAIL tb_usher_ram_1p: read data not on the port right after the edge of the read");
    end

    // Read data held across writes (also to the word just read) and idle cycles
    hold_address = (DEPTH > 2) ? 2 : 0;
    write_word(hold_address, random_word(0));
    read_word(hold_address);
    write_word(hold_address, random_word(0));
    write_word(DEPTH - 1, random_word(0));
    idle_cycle(1'b0, 0, 0);
    idle_cycle(1'b0, 0, 0);
    read_word(hold_address);

    // Enable low does nothing, even with write_enable high
    write_word(0, {WIDTH{1'b0}});
    idle_cycle(1'b1, 0, {WIDTH{1'b1}});
    idle_cycle(1'b1, DEPTH - 1, {WIDTH{1'b0}});
    read_word(0);
    read_word(DEPTH - 1);
    idle_cycle(1'b0, 0, 0);

    // Random mix of writes, reads and idle cycles, with back-to-back read after write
    for (cycle_index = 0; cycle_index < RANDOM_CYCLES; cycle_index = cycle_index + 1) begin
      // Draws in a fixed order so that both simulators see the same sequence
      draw = $unsigned($random(random_state)) % 10;
      draw_address = random_address(0);
      draw_data = random_word(0);
      draw_write = $random(random_state) % 2 != 0;
      if (draw < 4) write_word(draw_address, draw_data);
      else if (draw < 8) read_word(draw_address);
      else idle_cycle(draw_write, draw_address, draw_data);
    end
    idle_cycle(1'b0, 0, 0);
    @(negedge clk);
    check_read_data();

    if (check_count < RANDOM_CYCLES / 4) begin
      error_count = error_count + 1;
      $display("FAIL tb_usher_ram_1p: only %0d read checks", check_count);
    end
    finish_test($sformatf(
                "DEPTH=%0d WIDTH=%0d (%0d writes, %0d reads, %0d idle, %0d checks, seed %0d)",
                DEPTH,
                WIDTH,
                write_count,
                read_count,
                idle_count,
                check_count,
                SEED
                ));
  end

endmodule
