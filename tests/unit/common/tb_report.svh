// Failure reports and the verdict line of a unit testbench, included inside its module.
// The module declares BENCH_NAME (the first word of its PASS and FAIL lines), MAX_REPORTS
// and error_count (the number of failed checks).

// One failed check: counted, and printed while no more than MAX_REPORTS have failed
task automatic report_failure(input string text);
  begin
    error_count = error_count + 1;
    if (error_count <= MAX_REPORTS) $display("%0s", text);
  end
endtask

// One failed check with two values, in a named phase of the run at a cycle
task automatic report_phase_failure(input string what, input integer value_a, input integer value_b,
                                    input [8*24-1:0] phase, input integer cycle_number);
  report_failure($sformatf(
                 "FAIL %0s: %0s (%0d, %0d) in phase %0s, cycle %0d",
                 BENCH_NAME,
                 what,
                 value_a,
                 value_b,
                 phase,
                 cycle_number
                 ));
endtask

// A run that cannot go on (a plusarg or input file missing or unreadable) ends at once
task automatic fatal_failure(input string what);
  begin
    $display("FAIL %0s: %0s", BENCH_NAME, what);
    $fatal(1);
  end
endtask

// The seed of the bench's random draws, +seed=N
task automatic read_seed(output integer seed_value);
  begin
    if (!$value$plusargs("seed=%d", seed_value)) fatal_failure("no +seed=N given");
  end
endtask

// The vector file, +vectors=FILE, opened for reading
task automatic open_vectors(output integer file);
  string path;
  begin
    if (!$value$plusargs("vectors=%s", path)) fatal_failure("no +vectors=FILE given");
    file = $fopen(path, "r");
    if (file == 0) fatal_failure({"cannot open ", path});
  end
endtask

// PASS and the summary when no check failed; FAIL, the summary and the count otherwise
task automatic finish_test(input string summary);
  begin
    if (error_count == 0) begin
      $display("PASS %0s %0s", BENCH_NAME, summary);
      $finish;
    end else begin
      $display("FAIL %0s %0s: %0d errors", BENCH_NAME, summary, error_count);
      $fatal(1);
    end
  end
endtask
