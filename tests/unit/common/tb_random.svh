// xorshift32 draws of a unit testbench, included inside its module: the same sequence in
// every simulator. seed_random starts the sequence; a zero state would stay zero, so a
// zero seed starts from 1.
reg [31:0] rng_state;

task automatic seed_random(input [31:0] seed_value);
  begin
    rng_state = (seed_value == 32'd0) ? 32'd1 : seed_value;
  end
endtask

function automatic [31:0] rand32(input integer unused);
  reg [31:0] value;
  begin
    value = rng_state;
    value = value ^ (value << 13);
    value = value ^ (value >> 17);
    value = value ^ (value << 5);
    rng_state = value;
    rand32 = value;
  end
endfunction

function automatic integer rand_below(input integer limit);
  reg [31:0] value;
  begin
    value = rand32(0);
    rand_below = value % limit;
  end
endfunction
