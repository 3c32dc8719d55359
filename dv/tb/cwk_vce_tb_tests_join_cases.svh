// ============================================================================
// cwk_vce_tb_tests_join_cases.svh : join corner cases
// ============================================================================

task automatic dispatch_join_cases(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
