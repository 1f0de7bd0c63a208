// Unit test of usher_integrator: replays the vectors of gen_integrator.py (+vectors=FILE),
// one per cycle. Independent vectors drive every input; in a chained stream (R starts it,
// C lines follow) the testbench holds the context and loads it from the unit's next
// values each cycle, as the context register file does.
`timescale 1ns / 1ps

module tb_integrator;

  parameter SMP_W = 12;

  localparam BENCH_NAME = "unit_integrator";
  localparam ACC_W = SMP_W + 13;
  localparam OUTPUTS = 6;
  localparam FIELDS = 7 + OUTPUTS;
  localparam WATCHDOG_CYCLES = 2000000;

  wire clk;
  reg signed [SMP_W-1:0] mix_i;
  reg signed [SMP_W-1:0] mix_q;
  reg signed [ACC_W-1:0] acc_i;
  reg signed [ACC_W-1:0] acc_q;
  reg signed [ACC_W-1:0] first_half_i;
  reg mid_strobe;
  reg boundary_strobe;
  wire signed [ACC_W-1:0] acc_i_next;
  wire signed [ACC_W-1:0] acc_q_next;
  wire signed [ACC_W-1:0] first_half_i_next;
  wire signed [ACC_W-1:0] dump_i;
  wire signed [ACC_W-1:0] dump_q;
  wire signed [ACC_W:0] bit_sum;

  tb_clock #(.WATCHDOG_CYCLES(WATCHDOG_CYCLES)) u_clock (.clk(clk));

  usher_integrator #(
      .SMP_W(SMP_W)
  ) dut (
      .mix_i            (mix_i),
      .mix_q            (mix_q),
      .acc_i            (acc_i),
      .acc_q            (acc_q),
      .first_half_i     (first_half_i),
      .mid_strobe       (mid_strobe),
      .boundary_strobe  (boundary_strobe),
      .acc_i_next       (acc_i_next),
      .acc_q_next       (acc_q_next),
      .first_half_i_next(first_half_i_next),
      .dump_i           (dump_i),
      .dump_q           (dump_q),
      .bit_sum          (bit_sum)
  );

  integer chain_count;
  // Chained context, loaded from the unit's next values after every C vector
  reg signed [ACC_W-1:0] chain_acc_i;
  reg signed [ACC_W-1:0] chain_acc_q;
  reg signed [ACC_W-1:0] chain_first_half_i;

  `include "tb_replay.svh"

  // The inputs as applied, for mismatch reports: a chained vector takes its context from
  // the chain, not from its fields
  task automatic note_inputs;
    vector_text = $sformatf(
        "mix_i=%0d mix_q=%0d acc_i=%0d acc_q=%0d first_half_i=%0d mid=%0d boundary=%0d",
        mix_i,
        mix_q,
        acc_i,
        acc_q,
        first_half_i,
        mid_strobe,
        boundary_strobe
    );
  endtask

  task automatic check_outputs(input integer first);
    begin
      check("acc_i_next", acc_i_next, field[first]);
      check("acc_q_next", acc_q_next, field[first+1]);
      check("first_half_i_next", first_half_i_next, field[first+2]);
      check("dump_i", dump_i, field[first+3]);
      check("dump_q", dump_q, field[first+4]);
      check("bit_sum", bit_sum, field[first+5]);
    end
  endtask

  task automatic apply_vector;
    begin
      if (vector_tag == "R") begin
        read_fields(3);
        chain_acc_i = field[0][ACC_W-1:0];
        chain_acc_q = field[1][ACC_W-1:0];
        chain_first_half_i = field[2][ACC_W-1:0];
        chain_count = chain_count + 1;
      end else if (vector_tag == "C") begin
        read_fields(4 + OUTPUTS);
        mix_i = field[0][SMP_W-1:0];
        mix_q = field[1][SMP_W-1:0];
        acc_i = chain_acc_i;
        acc_q = chain_acc_q;
        first_half_i = chain_first_half_i;
        mid_strobe = field[2][0];
        boundary_strobe = field[3][0];
        #1;
        note_inputs();
        check_outputs(4);
        chain_acc_i = acc_i_next;
        chain_acc_q = acc_q_next;
        chain_first_half_i = first_half_i_next;
      end else begin
        read_fields(7 + OUTPUTS);
        mix_i = field[0][SMP_W-1:0];
        mix_q = field[1][SMP_W-1:0];
        acc_i = field[2][ACC_W-1:0];
        acc_q = field[3][ACC_W-1:0];
        first_half_i = field[4][ACC_W-1:0];
        mid_strobe = field[5][0];
        boundary_strobe = field[6][0];
        #1;
        note_inputs();
        check_outputs(7);
      end
    end
  endtask

  initial begin
    chain_count = 0;
    // Vectors of three kinds, each reading its own fields (apply_vector)
    replay_vectors("", 0);
    if (chain_count == 0) fatal_failure("no chained stream (R line) in the vector file");
    replay_note = $sformatf(", %0d chains", chain_count);
    finish_replay($sformatf("SMP_W=%0d", SMP_W));
  end

endmodule
