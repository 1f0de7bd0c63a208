// Unit test of usher_status against a reference written from the specification (Link
// status bus): every record that leaves on m_sts is the record that came in after the
// previous one plus the number of records m_sts_dropped says were dropped (saturating at
// 255); a record is dropped only while the status FIFO is full; a sink that is always
// ready loses none; valid/ready protocol; reset in operation. Runs in Verilator and Icarus.
`timescale 1ns / 1ps
module tb_status;

  localparam BENCH_NAME = "tb_status";
  localparam integer STS_DEPTH = 4;
  localparam integer STS_DROP_MAX = 255;
  localparam integer RECORD_W = 26;
  localparam integer RECORDS = 65536;
  localparam integer WATCHDOG_CYCLES = 400000;
  localparam integer MAX_REPORTS = 20;
  localparam integer DRAIN_CYCLES = 24;

  wire clk;
  reg rst;
  reg record_valid;
  reg [3:0] record_channel;
  reg [1:0] record_state;
  reg [5:0] record_sync_errs;
  reg record_polarity;
  reg [3:0] record_miss_count;
  reg [7:0] record_agc_gain;
  reg record_carrier_lock;
  wire m_sts_valid;
  reg m_sts_ready;
  wire [3:0] m_sts_channel;
  wire [1:0] m_sts_state;
  wire [5:0] m_sts_sync_errs;
  wire m_sts_polarity;
  wire [3:0] m_sts_miss_count;
  wire [7:0] m_sts_agc_gain;
  wire m_sts_carrier_lock;
  wire [7:0] m_sts_dropped;

  tb_clock #(.WATCHDOG_CYCLES(WATCHDOG_CYCLES)) u_clock (.clk(clk));

  usher_status dut (
      .clk                (clk),
      .rst                (rst),
      .record_valid       (record_valid),
      .record_channel     (record_channel),
      .record_state       (record_state),
      .record_sync_errs   (record_sync_errs),
      .record_polarity    (record_polarity),
      .record_miss_count  (record_miss_count),
      .record_agc_gain    (record_agc_gain),
      .record_carrier_lock(record_carrier_lock),
      .m_sts_valid        (m_sts_valid),
      .m_sts_ready        (m_sts_ready),
      .m_sts_channel      (m_sts_channel),
      .m_sts_state        (m_sts_state),
      .m_sts_sync_errs    (m_sts_sync_errs),
      .m_sts_polarity     (m_sts_polarity),
      .m_sts_miss_count   (m_sts_miss_count),
      .m_sts_agc_gain     (m_sts_agc_gain),
      .m_sts_carrier_lock (m_sts_carrier_lock),
      .m_sts_dropped      (m_sts_dropped)
  );

  wire [RECORD_W-1:0] m_sts_record = {
    m_sts_channel,
    m_sts_state,
    m_sts_sync_errs,
    m_sts_polarity,
    m_sts_miss_count,
    m_sts_agc_gain,
    m_sts_carrier_lock
  };

  integer error_count;
  integer cycle_count;  // bench cycles (calls of the cycle task)
  reg [8*24-1:0] phase_name;

  `include "tb_report.svh"
  `include "tb_random.svh"

  task automatic fail(input string what, input integer value_a, input integer value_b);
    report_phase_failure(what, value_a, value_b, phase_name, cycle_count);
  endtask

  // ---------------------------------------------------------------- reference
  // Records since the last reset, in arrival order, with the number of m_sts transfers
  // completed before each arrived.
  reg [RECORD_W-1:0] input_record[0:RECORDS-1];
  integer input_transfers_before[0:RECORDS-1];
  integer input_count;  // records since reset
  integer next_input;  // first record not yet resolved as delivered or dropped
  integer delivered_count;  // m_sts transfers since reset (= records resolved as delivered)
  integer sequence_number;

  // Figures and coverage
  integer total_delivered, total_dropped, resets_done, stall_cycles;
  reg seen_dropped_one, seen_dropped_254, seen_exact_255, seen_saturated;

  task automatic reference_reset;
    begin
      input_count = 0;
      next_input = 0;
      delivered_count = 0;
    end
  endtask

  // A record dropped while fewer than STS_DEPTH records waited (FIFO not full) is an error.
  task automatic resolve_dropped(input integer index);
    integer held;
    begin
      held = delivered_count - input_transfers_before[index];
      if (held < STS_DEPTH) fail("record dropped while the status FIFO had room", index, held);
      total_dropped = total_dropped + 1;
    end
  endtask

  task automatic resolve_delivered(input [RECORD_W-1:0] observed, input integer dropped);
    integer expected_index;
    integer index;
    begin
      if (dropped < STS_DROP_MAX) begin
        expected_index = next_input + dropped;
        if (expected_index >= input_count) begin
          fail("m_sts record with no record left to send", dropped, input_count - next_input);
          expected_index = -1;
        end else if (input_record[expected_index] !== observed) begin
          fail("m_sts record differs from the record after the dropped ones", dropped,
               expected_index - next_input);
          expected_index = -1;
        end
        if (dropped == 1) seen_dropped_one = 1'b1;
        if (dropped == 254) seen_dropped_254 = 1'b1;
      end else begin
        // Saturated count: at least 255 records were dropped before this one.
        expected_index = -1;
        for (
            index = next_input + STS_DROP_MAX;
            index < input_count && expected_index < 0;
            index = index + 1
        ) begin
          if (input_record[index] === observed) expected_index = index;
        end
        if (expected_index < 0)
          fail("m_sts record with a saturated drop count not found", dropped, 0);
        else if (expected_index - next_input == STS_DROP_MAX) seen_exact_255 = 1'b1;
        else seen_saturated = 1'b1;
      end
      if (expected_index >= 0) begin
        for (index = next_input; index < expected_index; index = index + 1) resolve_dropped(index);
        next_input = expected_index + 1;
      end
      delivered_count = delivered_count + 1;
      total_delivered = total_delivered + 1;
    end
  endtask

  // ---------------------------------------------------------------- one clock cycle
  reg held_valid;  // m_sts_valid and not ready in the previous cycle
  reg [RECORD_W+7:0] held_payload;
  reg after_reset;

  // At the falling edge: check the outputs, then drive this cycle's inputs. A transfer at
  // the next rising edge needs m_sts_valid (a register) and the ready driven now.
  task automatic cycle(input send, input ready, input reset_now);
    reg [RECORD_W-1:0] value;
    begin
      @(negedge clk);
      cycle_count = cycle_count + 1;
      if (after_reset) begin
        if (m_sts_valid !== 1'b0) fail("m_sts_valid not low after reset", 0, 0);
        after_reset = 1'b0;
        held_valid  = 1'b0;
      end
      if (^{m_sts_valid, m_sts_record, m_sts_dropped} === 1'bx && m_sts_valid !== 1'b0)
        fail("m_sts output unknown", 0, 0);
      if (held_valid && m_sts_valid !== 1'b1) fail("m_sts_valid dropped without ready", 0, 0);
      if (held_valid && {m_sts_record, m_sts_dropped} !== held_payload)
        fail("m_sts payload changed without ready", 0, 0);
      rst = reset_now;
      m_sts_ready = ready;
      record_valid = send;
      value = {rand32(0), rand32(0)};
      // Low twelve bits carry a running number, so that records differ.
      value[11:0] = sequence_number[11:0];
      if (send) sequence_number = sequence_number + 1;
      {record_channel, record_state, record_sync_errs, record_polarity, record_miss_count,
       record_agc_gain, record_carrier_lock} = value;
      if (reset_now) begin
        reference_reset();
        after_reset = 1'b1;
      end else begin
        if (m_sts_valid && ready) resolve_delivered(m_sts_record, m_sts_dropped);
        if (m_sts_valid && !ready) stall_cycles = stall_cycles + 1;
        if (send) begin
          input_record[input_count] = value;
          input_transfers_before[input_count] = delivered_count - ((m_sts_valid && ready) ? 1 : 0);
          input_count = input_count + 1;
          if (input_count >= RECORDS) begin
            fatal_failure("bench record list overflow");
          end
        end
      end
      held_valid   = m_sts_valid && !ready && !reset_now;
      held_payload = {m_sts_record, m_sts_dropped};
    end
  endtask

  // Sink ready, no records, then one marker record that carries the count of any records
  // dropped at the end: afterwards every record is resolved.
  task automatic drain;
    integer index;
    begin
      for (index = 0; index < DRAIN_CYCLES; index = index + 1) cycle(1'b0, 1'b1, 1'b0);
      cycle(1'b1, 1'b1, 1'b0);
      for (index = 0; index < DRAIN_CYCLES; index = index + 1) cycle(1'b0, 1'b1, 1'b0);
      if (next_input != input_count)
        fail("records neither delivered nor counted as dropped", input_count - next_input, 0);
      if (m_sts_valid !== 1'b0) fail("m_sts_valid high after the drain", 0, 0);
    end
  endtask

  task automatic apply_reset(input integer cycles);
    integer index;
    begin
      for (index = 0; index < cycles; index = index + 1) cycle(rand32(0) % 2, rand32(0) % 2, 1'b1);
      resets_done = resets_done + 1;
    end
  endtask

  // Sink stalled while `count` records arrive back to back, then drained.
  task automatic drop_run(input integer count);
    integer index;
    begin
      for (index = 0; index < count; index = index + 1) cycle(1'b1, 1'b0, 1'b0);
      drain();
    end
  endtask

  integer seed;
  integer index;
  integer segment;
  integer send_permille;
  integer ready_permille;
  integer dropped_before;

  initial begin
    error_count = 0;
    cycle_count = 0;
    total_delivered = 0;
    total_dropped = 0;
    resets_done = 0;
    stall_cycles = 0;
    sequence_number = 0;
    seen_dropped_one = 1'b0;
    seen_dropped_254 = 1'b0;
    seen_exact_255 = 1'b0;
    seen_saturated = 1'b0;
    held_valid = 1'b0;
    after_reset = 1'b0;
    phase_name = "reset";
    read_seed(seed);
    seed_random(seed);
    rst = 1'b1;
    record_valid = 1'b0;
    m_sts_ready = 1'b0;
    {record_channel, record_state, record_sync_errs, record_polarity, record_miss_count,
     record_agc_gain, record_carrier_lock} = 0;
    reference_reset();
    apply_reset(3);

    // A sink that is always ready loses none, even with a record in every cycle.
    phase_name = "always_ready";
    dropped_before = total_dropped;
    for (index = 0; index < 2000; index = index + 1) cycle(1'b1, 1'b1, 1'b0);
    drain();
    if (total_dropped != dropped_before)
      fail("records dropped with the sink always ready", total_dropped - dropped_before, 0);

    // Drop runs around the counter's saturation: 1, 2, 254 .. 257 and many drops.
    phase_name = "drop_runs";
    drop_run(STS_DEPTH + 1);
    drop_run(STS_DEPTH + 2);
    for (index = 0; index < 6; index = index + 1) drop_run(STS_DEPTH + 253 + index);
    drop_run(700);

    // Random records and random sink stalls at several rates and burst lengths.
    phase_name = "random";
    for (segment = 0; segment < 8; segment = segment + 1) begin
      send_permille  = (segment % 2 == 0) ? 500 : 900;
      ready_permille = (segment < 4) ? 700 : 300;
      for (index = 0; index < 3000; index = index + 1) begin
        if (segment == 7 && (index / 40) % 2 == 1)
          cycle(rand32(0) % 1000 < send_permille, 1'b0, 1'b0);
        else cycle(rand32(0) % 1000 < send_permille, rand32(0) % 1000 < ready_permille, 1'b0);
      end
      drain();
    end

    // Reset in operation: with a backlog and a running drop count, with a record on
    // m_sts, and with a record arriving in the reset cycle; the count restarts from zero.
    phase_name = "reset";
    for (segment = 0; segment < 3; segment = segment + 1) begin
      for (index = 0; index < 20 + rand32(0) % 200; index = index + 1)
      cycle(rand32(0) % 2, (segment == 2) ? (rand32(0) % 2) : 1'b0, 1'b0);
      apply_reset(1 + rand32(0) % 3);
      for (index = 0; index < 500; index = index + 1) cycle(rand32(0) % 2, rand32(0) % 2, 1'b0);
      drain();
    end

    phase_name = "end";
    if (!seen_dropped_one || !seen_dropped_254 || !seen_exact_255 || !seen_saturated)
      fail("drop counts 1, 254, 255 and saturated not all seen", {seen_dropped_one, seen_dropped_254
           }, {seen_exact_255, seen_saturated});
    if (total_delivered < 10000 || stall_cycles < 1000)
      fail("too little traffic", total_delivered, stall_cycles);
    $display("tb_status: %0d records delivered, %0d dropped, %0d stall cycles, %0d resets",
             total_delivered, total_dropped, stall_cycles, resets_done);
    finish_test($sformatf("seed %0d (%0d cycles)", seed, cycle_count));
  end

endmodule
