// Cascade scene target tests

task automatic scene_test(input string name, output bit found);
  found = 1'b0;
endtask
