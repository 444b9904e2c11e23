// Lane repair, degrade and retrain in mid-traffic tests of tb_fwd

task automatic run_retrain_group(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
