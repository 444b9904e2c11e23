// CRC-32 zero-bit steps of the reflected shift register, for constant tables
// (needs CRC_W and CRC_POLY in the including module)

function [CRC_W-1:0] zero_step;
  input [CRC_W-1:0] state;
  begin
    zero_step = {1'b0, state[CRC_W-1:1]} ^ (state[0] ? CRC_POLY : {CRC_W{1'b0}});
  end
endfunction

function [CRC_W-1:0] zero_run;
  input [CRC_W-1:0] state;
  input integer bits;
  integer step;
  begin
    zero_run = state;
    for (step = 0; step < bits; step = step + 1) zero_run = zero_step(zero_run);
  end
endfunction
