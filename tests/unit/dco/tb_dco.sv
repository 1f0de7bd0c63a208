// Unit test of usher_dco: every quarter-wave table entry, sin and cos at every table phase,
// the quadrant symmetries of the outputs, and the phase advance with wrap and frequency
// extremes. Replays the vector file of gen_dco.py (+vectors=FILE), one vector per cycle.
`timescale 1ns / 1ps

module tb_dco;

  parameter PHASE_W = 24;
  parameter DCO_TABLE_W = 10;
  parameter CARRIER_INC = 3355443;

  localparam BENCH_NAME = "unit_dco";
  localparam FREQ_W = PHASE_W - 4;
  localparam DCO_W = 12;
  localparam FULL = 1 << DCO_TABLE_W;
  localparam QUARTER = FULL / 4;
  localparam WATCHDOG_CYCLES = 1000000;
  localparam FIELDS = 3;

  wire clk;
  reg [PHASE_W-1:0] carrier_phase;
  reg signed [FREQ_W-1:0] carrier_freq;
  reg [DCO_TABLE_W-1:0] table_phase;
  wire [PHASE_W-1:0] carrier_phase_advanced;
  wire signed [DCO_W-1:0] dco_sin;
  wire signed [DCO_W-1:0] dco_cos;

  tb_clock #(.WATCHDOG_CYCLES(WATCHDOG_CYCLES)) u_clock (.clk(clk));

  usher_dco #(
      .PHASE_W    (PHASE_W),
      .DCO_TABLE_W(DCO_TABLE_W),
      .CARRIER_INC(CARRIER_INC)
  ) dut (
      .carrier_phase         (carrier_phase),
      .carrier_freq          (carrier_freq),
      .carrier_phase_advanced(carrier_phase_advanced),
      .table_phase           (table_phase),
      .dco_sin               (dco_sin),
      .dco_cos               (dco_cos)
  );

  // DUT outputs at every table phase, for the symmetry checks after the sweep
  integer sin_seen[0:FULL-1];
  integer cos_seen[0:FULL-1];
  reg phase_seen[0:FULL-1];

  `include "tb_replay.svh"

  task automatic check_symmetry;
    integer address;
    begin
      for (address = 0; address < FULL; address = address + 1) begin
        if (!phase_seen[address])
          report_failure($sformatf("FAIL unit_dco: table phase %0d never applied", address));
        // sin(x + pi) = -sin(x); cos(x) = sin(x + pi/2); sin(pi - x) = sin(x); cos(-x) = cos(x)
        else if (sin_seen[(address+FULL/2)%FULL] != -sin_seen[address] ||
                 cos_seen[address] != sin_seen[(address+QUARTER)%FULL] ||
                 sin_seen[(FULL/2-1-address+FULL)%FULL] != sin_seen[address] ||
                 cos_seen[FULL-1-address] != cos_seen[address])
          report_failure($sformatf(
                         "FAIL unit_dco: quadrant symmetry broken at table phase %0d (sin %0d, cos %0d)",
                         address,
                         sin_seen[address],
                         cos_seen[address]
                         ));
      end
    end
  endtask

  // E: a table entry, T: sin and cos at a table phase, A: a phase advance
  task automatic apply_vector;
    begin
      if (vector_tag == "E") begin
        // Table entry i is sin at quadrant 0 address i and cos at address Q-1-i
        read_fields(2);
        vector_text = $sformatf("table entry %0d", field[0]);
        table_phase = field[0][DCO_TABLE_W-1:0];
        #1 check("dco_sin", dco_sin, field[1]);
        table_phase = QUARTER - 1 - field[0];
        #1 check("dco_cos", dco_cos, field[1]);
      end else if (vector_tag == "T") begin
        read_fields(3);
        vector_text = $sformatf("table_phase=%0d", field[0]);
        table_phase = field[0][DCO_TABLE_W-1:0];
        #1 check("dco_sin", dco_sin, field[1]);
        check("dco_cos", dco_cos, field[2]);
        sin_seen[field[0]]   = dco_sin;
        cos_seen[field[0]]   = dco_cos;
        phase_seen[field[0]] = 1'b1;
      end else if (vector_tag == "A") begin
        read_fields(3);
        vector_text   = $sformatf("carrier_phase=%0d carrier_freq=%0d", field[0], field[1]);
        carrier_phase = field[0][PHASE_W-1:0];
        carrier_freq  = field[1][FREQ_W-1:0];
        #1 check("carrier_phase_advanced", {1'b0, carrier_phase_advanced}, field[2]);
      end else begin
        fatal_failure($sformatf("unknown tag '%0s' in vector %0d", vector_tag, vector_count + 1));
      end
    end
  endtask

  initial begin : replay
    integer address;
    for (address = 0; address < FULL; address = address + 1) phase_seen[address] = 1'b0;
    // Vectors of three kinds, each reading its own fields (apply_vector)
    replay_vectors("", 0);
    check_symmetry();
    finish_replay($sformatf("DCO_TABLE_W=%0d", DCO_TABLE_W));
  end

endmodule
