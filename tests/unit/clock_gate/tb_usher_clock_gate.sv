// Unit test of usher_clock_gate (simulation model): the gated clock pulses only in
// cycles whose enable was high before the rising edge, never glitches when the enable
// moves while clk is high, and flops on the gated clock and on clk exchange data
// without a race. Runs in Icarus and Verilator.
`timescale 1ns / 1ps

module tb_usher_clock_gate;

  localparam BENCH_NAME = "tb_usher_clock_gate";
  localparam HALF_PERIOD = 5;
  localparam SYNC_CYCLES = 4000;
  localparam ASYNC_CYCLES = 4000;
  localparam WATCHDOG_CYCLES = 20000;
  localparam MAX_REPORTS = 20;
  localparam COUNT_W = 16;

  parameter SEED = 1;

  reg  clk;
  wire enable;
  wire test_enable;
  wire gated_clk;

  usher_clock_gate dut (
      .clk        (clk),
      .enable     (enable),
      .test_enable(test_enable),
      .gated_clk  (gated_clk)
  );

  integer error_count;
  integer cycle_count;
  integer random_state;
  integer gated_edge_count;
  integer expected_edge_count;

  // Time and direction of the last clk transition, recorded by the clock generator before
  // it drives clk, so that the glitch monitor below never depends on process order.
  realtime last_clk_change_time;
  reg gate_at_last_rise;

  // Phase of the test: the synchronous phase drives enable from a flop on clk, the
  // asynchronous phase from delayed bench statements.
  reg sync_phase;
  reg sync_enable_reg;
  reg sync_test_enable_reg;
  reg async_enable;
  reg async_test_enable;

  assign enable = sync_phase ? sync_enable_reg : async_enable;
  assign test_enable = sync_phase ? sync_test_enable_reg : async_test_enable;

  // Flops on clk and on gated_clk that hand data to each other
  reg [COUNT_W-1:0] clk_counter_reg;
  reg [COUNT_W-1:0] gated_capture_reg;
  reg [COUNT_W-1:0] gated_counter_reg;
  reg [COUNT_W-1:0] clk_capture_reg;

  `include "tb_report.svh"

  task automatic report_error(input string what);
    report_failure($sformatf(
                   "FAIL tb_usher_clock_gate: %0s at %0t (cycle %0d)", what, $realtime, cycle_count
                   ));
  endtask

  // Clock generator; records the gate value that the latch must hold for this high phase.
  initial begin
    clk = 1'b0;
    last_clk_change_time = 0.0;
    gate_at_last_rise = 1'b0;
    forever begin
      #(HALF_PERIOD);
      gate_at_last_rise = enable | test_enable;
      last_clk_change_time = $realtime;
      clk = 1'b1;
      #(HALF_PERIOD);
      last_clk_change_time = $realtime;
      clk = 1'b0;
    end
  end

  // Glitch monitor: every transition of gated_clk must happen at a clk transition of the
  // same direction; a rise is allowed only when this high phase is enabled.
  always @(gated_clk) begin
    if ($realtime != last_clk_change_time) begin
      report_error("gated_clk moved between clk edges (glitch)");
    end else if (gated_clk === 1'b1 && (clk !== 1'b1 || gate_at_last_rise !== 1'b1)) begin
      report_error("gated_clk rose in a disabled cycle");
    end else if (gated_clk === 1'b0 && clk !== 1'b0) begin
      report_error("gated_clk fell while clk is high");
    end
  end

  // Level check in the middle of each phase: low phase always low, high phase follows the
  // enable seen at the rising edge.
  always @(posedge clk) begin
    cycle_count = cycle_count + 1;
    #(HALF_PERIOD / 2.0);
    if (gated_clk !== gate_at_last_rise) begin
      report_error("gated_clk level in high phase differs from the latched enable");
    end
    if (gate_at_last_rise) begin
      expected_edge_count = expected_edge_count + 1;
    end
  end

  always @(negedge clk) begin
    #(HALF_PERIOD / 2.0);
    if (gated_clk !== 1'b0) begin
      report_error("gated_clk not low in the low phase");
    end
  end

  always @(posedge gated_clk) begin
    gated_edge_count = gated_edge_count + 1;
  end

  // Registered enable, as the design drives it (a valid bit on clk)
  always @(posedge clk) begin
    if (sync_phase) begin
      // Mostly enabled, with runs of disabled cycles and rare test_enable cycles
      sync_enable_reg <= (($random(random_state) & 3) != 0) && $random(random_state) % 2 != 0;
      sync_test_enable_reg <= (($random(random_state) & 31) == 0);
    end
  end

  // Data exchange between the two clock domains: each capture must see the value from
  // before the common edge.
  always @(posedge clk) begin
    clk_counter_reg <= clk_counter_reg + 1'b1;
    clk_capture_reg <= gated_counter_reg;
  end

  always @(posedge gated_clk) begin
    gated_capture_reg <= clk_counter_reg;
    gated_counter_reg <= gated_counter_reg + 1'b1;
  end

  reg [COUNT_W-1:0] clk_counter_before;
  reg [COUNT_W-1:0] gated_counter_before;
  reg gated_edge_this_cycle;

  always @(posedge clk) begin
    clk_counter_before = clk_counter_reg;
    gated_counter_before = gated_counter_reg;
    gated_edge_this_cycle = gate_at_last_rise;
    #1;
    if (clk_counter_reg !== clk_counter_before + 1'b1) begin
      report_error("clk counter did not advance");
    end
    if (clk_capture_reg !== gated_counter_before) begin
      report_error("clk flop did not capture the gated flop's old value");
    end
    if (gated_edge_this_cycle) begin
      if (gated_capture_reg !== clk_counter_before) begin
        report_error("gated flop did not capture the clk flop's old value (race)");
      end
      if (gated_counter_reg !== gated_counter_before + 1'b1) begin
        report_error("gated counter did not advance on an enabled edge");
      end
    end else if (gated_counter_reg !== gated_counter_before) begin
      report_error("gated counter advanced in a disabled cycle");
    end
  end

  // Asynchronous enable changes: several moves inside the high phase (must not reach
  // gated_clk before the next low phase) and inside the low phase (the last value before
  // the rising edge counts). Times stay clear of the clk edges.
  task automatic drive_async_cycle;
    integer moves;
    integer move_index;
    integer low_offset;
    begin
      @(posedge clk);
      moves = $unsigned($random(random_state)) % 4;
      for (move_index = 0; move_index < moves; move_index = move_index + 1) begin
        #(0.5 + ($unsigned($random(random_state)) % 10) * 0.1);
        async_enable = ~async_enable;
        if (($random(random_state) & 15) == 0) begin
          async_test_enable = ~async_test_enable;
        end
      end
      @(negedge clk);
      moves = $unsigned($random(random_state)) % 4;
      for (move_index = 0; move_index < moves; move_index = move_index + 1) begin
        low_offset = $unsigned($random(random_state)) % 10;
        #(0.5 + low_offset * 0.1);
        async_enable = ~async_enable;
      end
      if (($random(random_state) & 7) == 0) begin
        async_test_enable = 1'b0;
      end
    end
  endtask

  initial begin : watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL tb_usher_clock_gate: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1);
  end

  integer cycle_index;

  initial begin
    error_count = 0;
    cycle_count = 0;
    gated_edge_count = 0;
    expected_edge_count = 0;
    random_state = SEED;
    clk_counter_reg = 0;
    gated_counter_reg = 0;
    clk_capture_reg = 0;
    gated_capture_reg = 0;
    sync_enable_reg = 1'b0;
    sync_test_enable_reg = 1'b0;
    async_enable = 1'b0;
    async_test_enable = 1'b0;
    sync_phase = 1'b0;

    // Directed: disabled for a few cycles, then enabled, then only test_enable
    repeat (4) @(posedge clk);
    @(negedge clk);
    async_enable = 1'b1;
    repeat (4) @(negedge clk);
    async_enable = 1'b0;
    async_test_enable = 1'b1;
    repeat (4) @(negedge clk);
    async_test_enable = 1'b0;
    repeat (2) @(negedge clk);
    // A pulse of enable inside the low phase that ends before the edge gives no pulse
    #1 async_enable = 1'b1;
    #2 async_enable = 1'b0;
    repeat (2) @(negedge clk);

    // Random registered enable
    sync_phase = 1'b1;
    repeat (SYNC_CYCLES) @(posedge clk);
    @(negedge clk);
    async_enable = 1'b0;
    async_test_enable = 1'b0;
    sync_phase = 1'b0;

    // Random asynchronous enable
    for (cycle_index = 0; cycle_index < ASYNC_CYCLES; cycle_index = cycle_index + 1) begin
      drive_async_cycle();
    end

    repeat (2) @(posedge clk);
    #(HALF_PERIOD);
    if (gated_edge_count != expected_edge_count) begin
      report_error("number of gated edges differs from the enabled cycles");
      $display("FAIL tb_usher_clock_gate: %0d gated edges, %0d enabled cycles", gated_edge_count,
               expected_edge_count);
    end
    if (expected_edge_count < 1000 || expected_edge_count > cycle_count - 1000) begin
      report_error("random enable did not exercise both gate states");
    end
    finish_test($sformatf(
                "(%0d cycles, %0d gated edges, seed %0d)", cycle_count, gated_edge_count, SEED));
  end

endmodule
