// One usher_fifo instance against a queue model: directed fill, drain, push and pop in
// the same cycle at every level, pushes while full and pops while empty, resets in
// operation, then random traffic with random stalls; level, s_ready, m_valid and the head
// entry are checked after every clock edge.
`timescale 1ns / 1ps
module tb_fifo_lane #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 4,
    parameter integer LANE  = 0
) (
    input  wire        clk,
    input  wire        start,
    input  wire [31:0] seed,
    output reg         done,
    output reg  [31:0] error_count,
    output reg  [31:0] transfer_count,
    output reg  [31:0] both_levels
);

  localparam BENCH_NAME = "tb_fifo";
  localparam integer LEVEL_W = $clog2(DEPTH + 1);
  localparam integer RANDOM_CYCLES = 4000;
  localparam integer MAX_REPORTS = 10;

  reg rst;
  reg s_valid;
  wire s_ready;
  reg [WIDTH-1:0] s_data;
  wire m_valid;
  reg m_ready;
  wire [WIDTH-1:0] m_data;
  wire [LEVEL_W-1:0] level;

  usher_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .level  (level)
  );

  // Queue model: entries in push order, model_head the oldest.
  reg [WIDTH-1:0] model_entry[0:DEPTH-1];
  integer model_head;
  integer model_count;
  reg model_known;  // cleared until the first reset edge: nothing is checked before it
  reg [DEPTH:0] both_seen;  // levels at which a push and a pop met in one cycle
  integer reset_count;
  integer step_count;

  `include "tb_report.svh"
  `include "tb_random.svh"

  task automatic report(input string what, input integer observed, input integer expected);
    string where;
    begin
      where = $sformatf("lane %0d (WIDTH=%0d DEPTH=%0d) step %0d", LANE, WIDTH, DEPTH, step_count);
      report_failure($sformatf(
                     "FAIL tb_fifo %0s: %0s = %0d, model %0d", where, what, observed, expected));
    end
  endtask

  function automatic [WIDTH-1:0] random_data(input integer unused);
    integer chunk;
    reg [WIDTH+31:0] value;
    begin
      value = 0;
      for (chunk = 0; chunk < WIDTH; chunk = chunk + 32) value = (value << 32) | rand32(0);
      random_data = value[WIDTH-1:0];
    end
  endfunction

  // Outputs after the last clock edge against the model (at the falling edge).
  task automatic check_outputs;
    begin
      if (model_known) begin
        if (level !== model_count[LEVEL_W-1:0]) report("level", level, model_count);
        if (s_ready !== (model_count < DEPTH))
          report("s_ready (not full)", s_ready, model_count < DEPTH);
        if (m_valid !== (model_count > 0)) report("m_valid (not empty)", m_valid, model_count > 0);
        if (model_count > 0 && m_data !== model_entry[model_head])
          report("m_data (head entry)", m_data, model_entry[model_head]);
      end
    end
  endtask

  // One cycle: drive the inputs at the falling edge, update the model at the rising edge
  // from the handshake (a transfer needs valid and ready), check at the next falling edge.
  task automatic step(input reset_now);
    reg push;
    reg pop;
    begin
      rst  = reset_now;
      push = s_valid && (model_count < DEPTH);
      pop  = m_ready && (model_count > 0);
      @(posedge clk);
      step_count = step_count + 1;
      if (reset_now) begin
        model_head  = 0;
        model_count = 0;
        model_known = 1'b1;
      end else if (model_known) begin
        if (push && pop) both_seen[model_count] = 1'b1;
        if (push) model_entry[(model_head+model_count)%DEPTH] = s_data;
        if (pop) begin
          model_head = (model_head + 1) % DEPTH;
          model_count = model_count - 1;
          transfer_count = transfer_count + 1;
        end
        if (push) begin
          model_count = model_count + 1;
          transfer_count = transfer_count + 1;
        end
      end
      @(negedge clk);
      check_outputs();
      // A source holds valid and its payload until the transfer.
      if (push) s_valid = 1'b0;
    end
  endtask

  // A new item only when the source is free; otherwise the held one stays.
  task automatic offer(input want);
    begin
      if (!s_valid && want) begin
        s_valid = 1'b1;
        s_data  = random_data(0);
      end
    end
  endtask

  // Reaches a level with the source idle; an item the source holds goes in first (a
  // source never withdraws valid before its transfer).
  task automatic fill_to(input integer target);
    integer guard;
    begin
      guard = 0;
      while ((model_count != target || s_valid) && guard < 4 * DEPTH + 8) begin
        if (s_valid) begin
          m_ready = (model_count == DEPTH);
        end else if (model_count < target) begin
          offer(1'b1);
          m_ready = 1'b0;
        end else begin
          m_ready = 1'b1;
        end
        step(1'b0);
        guard = guard + 1;
      end
      if (model_count != target || s_valid)
        report("bench could not reach level", model_count, target);
    end
  endtask

  task automatic reset_cycles(input integer cycles);
    integer index;
    begin
      for (index = 0; index < cycles; index = index + 1) begin
        offer(rand32(0) % 2);
        m_ready = rand32(0) % 2;
        step(1'b1);
      end
      // Whatever the source held is lost with the reset; it starts afresh.
      s_valid = 1'b0;
      reset_count = reset_count + 1;
    end
  endtask

  integer index;
  integer target;
  integer push_permille;
  integer pop_permille;
  integer segment;
  integer reset_point;

  initial begin
    done = 1'b0;
    error_count = 0;
    transfer_count = 0;
    both_levels = 0;
    both_seen = 0;
    reset_count = 0;
    step_count = 0;
    model_head = 0;
    model_count = 0;
    model_known = 1'b0;
    rst = 1'b1;
    s_valid = 1'b0;
    s_data = {WIDTH{1'b0}};
    m_ready = 1'b0;
    wait (start);
    seed_random(seed ^ (32'h9E3779B9 * (LANE + 1)));
    @(negedge clk);
    reset_cycles(2);

    // Fill with the sink stalled; pushes offered while full are not taken.
    m_ready = 1'b0;
    fill_to(DEPTH);
    for (index = 0; index < 3; index = index + 1) begin
      offer(1'b1);
      step(1'b0);
    end
    // Drain with the source idle beyond the held item; pops asked while empty take nothing.
    m_ready = 1'b1;
    for (index = 0; index < DEPTH + 5; index = index + 1) step(1'b0);
    if (model_count != 0 || s_valid) report("not empty after the directed drain", model_count, 0);

    // Push and pop asked in the same cycle at every level 0 .. DEPTH, twice in a row.
    for (target = 0; target <= DEPTH; target = target + 1) begin
      fill_to(target);
      for (index = 0; index < 2; index = index + 1) begin
        offer(1'b1);
        m_ready = 1'b1;
        step(1'b0);
      end
    end

    // Reset in operation: full, half full and with a push and a pop in the reset cycle.
    fill_to(DEPTH);
    reset_cycles(1);
    fill_to((DEPTH + 1) / 2);
    offer(1'b1);
    m_ready = 1'b1;
    reset_cycles(1 + rand32(0) % 3);
    fill_to(DEPTH);
    m_ready = 1'b0;
    fill_to(0);

    // Random traffic with random stalls: segments that run mostly full, mostly empty,
    // balanced and in bursts; resets at random points.
    for (segment = 0; segment < 8; segment = segment + 1) begin
      case (segment % 4)
        0: begin
          push_permille = 900;
          pop_permille  = 300;
        end
        1: begin
          push_permille = 300;
          pop_permille  = 900;
        end
        2: begin
          push_permille = 600;
          pop_permille  = 600;
        end
        default: begin
          push_permille = 1000;
          pop_permille  = 1000;
        end
      endcase
      reset_point = rand32(0) % (RANDOM_CYCLES / 8);
      for (index = 0; index < RANDOM_CYCLES / 8; index = index + 1) begin
        if (segment % 4 == 3 && (index / 16) % 2 == 1) begin
          // Bursts: alternate runs of a stalled sink and of an idle source.
          offer((index / 32) % 2 == 0);
          m_ready = (index / 32) % 2 == 1;
        end else begin
          offer((rand32(0) % 1000) < push_permille);
          m_ready = (rand32(0) % 1000) < pop_permille;
        end
        if (segment % 2 == 1 && index == reset_point) reset_cycles(1 + rand32(0) % 2);
        else step(1'b0);
      end
    end
    fill_to(0);

    for (index = 0; index <= DEPTH; index = index + 1)
    if (both_seen[index]) both_levels = both_levels + 1;
    // Both were asked at every level 0 .. DEPTH; both are taken at every level but 0 (no
    // pop from empty) and DEPTH (s_ready low when full).
    if (both_levels != DEPTH - 1)
      report("levels with a push and a pop taken in one cycle", both_levels, DEPTH - 1);
    if (reset_count < 7) report("resets in operation", reset_count, 7);
    done = 1'b1;
  end

endmodule
