// usher-demod shared function: the number of ones in a 32-bit word, as a balanced adder
// tree. Included inside the module bodies of the sync-word correlator (usher_frame_sync)
// and the cfg sync-word check (usher_cfg_store).

// Five levels of adders (16 two-bit, 8 three-bit, 4 four-bit, 2 five-bit nodes, one
// six-bit root) rather than a ripple of 32 increments: both uses sit on long paths, the
// correlator in stage P8 and the check behind the s_cfg input delay.
function [5:0] popcount32;
  input [31:0] value;
  reg [31:0] level1;
  reg [23:0] level2;
  reg [15:0] level3;
  reg [9:0] level4;
  integer node;
  begin
    for (node = 0; node < 16; node = node + 1) begin
      level1[node*2+:2] = {1'b0, value[2*node]} + {1'b0, value[2*node+1]};
    end
    for (node = 0; node < 8; node = node + 1) begin
      level2[node*3+:3] = {1'b0, level1[(2*node)*2+:2]} + {1'b0, level1[(2*node+1)*2+:2]};
    end
    for (node = 0; node < 4; node = node + 1) begin
      level3[node*4+:4] = {1'b0, level2[(2*node)*3+:3]} + {1'b0, level2[(2*node+1)*3+:3]};
    end
    for (node = 0; node < 2; node = node + 1) begin
      level4[node*5+:5] = {1'b0, level3[(2*node)*4+:4]} + {1'b0, level3[(2*node+1)*4+:4]};
    end
    popcount32 = {1'b0, level4[0+:5]} + {1'b0, level4[5+:5]};
  end
endfunction
