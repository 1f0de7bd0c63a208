// One usher_ctx_rf instance with its own random writes and an array model: after every
// clock edge, each entry is read back through the combinational port; the gated clock of
// each entry must pulse exactly in the cycles that write it (white box: g_entry[k].u_entry_gate).
`timescale 1ns / 1ps
module tb_ctx_rf_lane #(
    parameter integer ENTRIES = 8,
    parameter integer WIDTH = 32,
    parameter integer LANE = 0
) (
    input  wire        clk,
    input  wire        run,
    input  wire [31:0] seed,
    input  wire        writes_on,
    output reg  [31:0] error_count,
    output reg  [31:0] write_count,
    output reg  [31:0] checked_reads
);

  localparam BENCH_NAME = "tb_ctx_rf";
  localparam integer ADDRESS_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;
  localparam integer MAX_REPORTS = 10;

  reg write_enable;
  reg [ADDRESS_W-1:0] write_address;
  reg [WIDTH-1:0] write_data;
  reg [ADDRESS_W-1:0] read_address;
  wire [WIDTH-1:0] read_data;

  usher_ctx_rf #(
      .ENTRIES(ENTRIES),
      .WIDTH  (WIDTH)
  ) dut (
      .clk          (clk),
      .write_enable (write_enable),
      .write_address(write_address),
      .write_data   (write_data),
      .read_address (read_address),
      .read_data    (read_data)
  );

  reg [WIDTH-1:0] model_data[0:ENTRIES-1];
  reg [ENTRIES-1:0] model_known;
  integer expected_pulses[0:ENTRIES-1];
  integer observed_pulses[0:ENTRIES-1];
  integer entry;
  integer chunk;

  `include "tb_report.svh"
  `include "tb_random.svh"

  task automatic report_error(input string what, input integer where);
    string lane_text;
    begin
      lane_text = $sformatf("lane %0d (ENTRIES=%0d WIDTH=%0d)", LANE, ENTRIES, WIDTH);
      report_failure($sformatf(
                     "ERROR tb_ctx_rf %0s at %0t entry %0d: %0s", lane_text, $time, where, what));
    end
  endtask

  initial begin
    error_count = 0;
    write_count = 0;
    checked_reads = 0;
    model_known = {ENTRIES{1'b0}};
    write_enable = 1'b0;
    write_address = {ADDRESS_W{1'b0}};
    write_data = {WIDTH{1'b0}};
    read_address = {ADDRESS_W{1'b0}};
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      expected_pulses[entry] = 0;
      observed_pulses[entry] = 0;
    end
    rng_state = 32'h1;
    wait (run);
    seed_random(seed ^ (32'h9e3779b9 * (LANE + 1)));
  end

  // Gated clock of each entry
  genvar gate_index;
  generate
    for (gate_index = 0; gate_index < ENTRIES; gate_index = gate_index + 1) begin : g_probe
      always @(posedge dut.g_entry[gate_index].u_entry_gate.gated_clk) begin
        if (run) observed_pulses[gate_index] = observed_pulses[gate_index] + 1;
      end
    end
  endgenerate

  // The model takes the write at the rising edge
  always @(posedge clk) begin
    if (run && write_enable === 1'b1) begin
      model_data[write_address] = write_data;
      model_known[write_address] = 1'b1;
      expected_pulses[write_address] = expected_pulses[write_address] + 1;
      write_count = write_count + 1;
    end
  end

  // Falling edge: read every entry back (reads see the state after the last edge and
  // change with read_address alone), compare gate pulses, then drive the next cycle
  always @(negedge clk) begin
    if (run) begin
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        read_address = entry;
        #1;
        if (model_known[entry]) begin
          checked_reads = checked_reads + 1;
          if (read_data !== model_data[entry]) begin
            report_error("read data differs from the last write of the entry", entry);
          end
        end
        if (observed_pulses[entry] != expected_pulses[entry]) begin
          report_error("entry clock pulses differ from its writes", entry);
          observed_pulses[entry] = expected_pulses[entry];
        end
      end
      write_enable  = writes_on && rand32(0) % 2 == 0;
      write_address = rand32(0) % ENTRIES;
      for (chunk = 0; chunk < WIDTH; chunk = chunk + 32) begin
        write_data = {write_data, rand32(0)};
      end
      if (rand32(0) % 8 == 0) write_data = {WIDTH{1'b1}};
      read_address = rand32(0) % ENTRIES;
      // A write pending for the next edge must not show before it
      #1;
      if (model_known[read_address] && read_data !== model_data[read_address]) begin
        report_error("read shows a pending write before the clock edge", read_address);
      end
    end
  end

endmodule
