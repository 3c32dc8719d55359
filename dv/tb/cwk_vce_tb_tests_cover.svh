// ============================================================================
// cwk_vce_tb_tests_cover.svh : tests of rare meeting cases
// ============================================================================

task automatic dispatch_cover(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
