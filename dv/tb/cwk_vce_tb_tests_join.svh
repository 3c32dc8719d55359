// ============================================================================
// cwk_vce_tb_tests_join.svh : join acceptance tests
// ============================================================================

task automatic dispatch_join(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
