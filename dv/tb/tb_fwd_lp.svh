// Low-power idle and sideband reports tests of tb_fwd

task automatic run_lp_group(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
