// Bench time of a clocked unit testbench, included inside its module (which has clk and
// rst): inputs move at the falling edge, so both tasks return just after one.

task automatic wait_cycles(input integer count);
  integer index;
  begin
    for (index = 0; index < count; index = index + 1) begin
      @(negedge clk);
    end
  end
endtask

// rst high from the next falling edge for `length` cycles
task automatic apply_reset(input integer length);
  begin
    @(negedge clk);
    rst = 1'b1;
    wait_cycles(length);
    rst = 1'b0;
  end
endtask
